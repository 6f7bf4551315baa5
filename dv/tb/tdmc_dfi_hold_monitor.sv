// ============================================================================
// tdmc_dfi_hold_monitor.sv : command holds around the DFI update handshakes
// ============================================================================

// Checks, cycle by cycle on the DFI command phases, the rules below. A
// command is any dfi_cs_n low or a CKE change (power-down and self-refresh
// entry and exit).
//
// * No command from two cycles before dfi_ctrlupd_req rises until
//   dfi_ctrlupd_ack is low after the request has dropped.
// * No command while dfi_phyupd_req is high, from the third cycle after it
//   reached the pins. The controller registers the request at the end of its
//   first cycle on the pins and holds picks from the next cycle, and a
//   command picked before that passes the pick and DFI output registers
//   (two cycles), so it can still appear in the first two cycles after.
// * dfi_phyupd_ack is never high together with dfi_ctrlupd_req or
//   dfi_ctrlupd_ack, so a PHY update seen while a controller update waits or
//   runs is acknowledged only once dfi_ctrlupd_ack is low after that
//   request's fall, and a pending controller update follows the PHY update.
// * dfi_phyupd_ack rises at most PHYUPD_RESP + 4 cycles after the latest of
//   the request's first cycle, the first cycle with the data bus idle and the
//   first cycle after a controller update ends. The four cycles are the
//   controller's view of the idle bus through its own pipeline, as the PHY
//   model allows.
// * Every ZQCS is followed by a rise of dfi_ctrlupd_req, checked by
//   zqcs_unserved at the end of a run that enables controller updates.
class tdmc_dfi_hold_monitor extends tdmc_dfi_observer;

  localparam int PIPELINE = 2;
  localparam int IDLE_LAG = 4;
  localparam int NEAR_SPAN = 16;
  localparam int CONTEXT_SPAN = 40;

  int     phyupd_resp;
  int     report_limit = 40;

  // Violations, each with its cycle
  string  violations      [$];

  // Latest events, in DFI cycles (the PHY model's count)
  int     ctrlupd_rise    = -1;
  int     ctrlupd_fall    = -1;
  int     ctrlupd_end     = -1;
  int     ctrlupd_count;
  int     phyupd_rise     = -1;
  int     phyupd_ack      = -1;
  int     phyupd_fall     = -1;
  int     phyupd_count;
  int     phyupd_latency  = -1;
  bit     phyupd_in_ctrlupd;
  string  phyupd_from     = "";
  int     phyupd_worst;
  int     zqcs_waiting    [$];

  // Rises of dfi_ctrlupd_req by the distance in cycles to the last command
  // before them, 1 to NEAR_SPAN - 1
  int     near_rise       [NEAR_SPAN];

  local int    last_busy  = -1;
  local int    last_data  = -1;
  local int    last_cmd   = -1;
  local bit    ctrl_req_q;
  local bit    ctrl_busy_q;
  local bit    upd_req_q;
  local bit    upd_ack_q;
  local int    recent_cycle [PIPELINE];
  local string recent_text  [PIPELINE];
  local int    prev_rise    = -1;
  local int    prev_end     = -1;
  local int    past_cycle   [$];
  local string past_text    [$];

  function new(tdmc_dfi_phy_model phy, int resp);
    super.new();
    phyupd_resp = resp;
    foreach (recent_cycle[i]) recent_cycle[i] = -1;
    phy.observers.push_back(this);
  endfunction

  function void violation(string text);
    violations.push_back(text);
    if (violations.size() <= report_limit) $display("[%0t] DFI HOLD: %s", $time, text);
  endfunction

  virtual function void core_reset();
    ctrl_req_q  = 1'b0;
    ctrl_busy_q = 1'b0;
    upd_req_q   = 1'b0;
    upd_ack_q   = 1'b0;
    foreach (recent_cycle[i]) recent_cycle[i] = -1;
    last_cmd  = -1;
    prev_rise = -1;
    prev_end  = -1;
    past_cycle.delete();
    past_text.delete();
    zqcs_waiting.delete();
  endfunction

  virtual function void sample(tdmc_dfi_cycle sampled);
    int    now  = sampled.cycle;
    bit    busy = sampled.ctrlupd_req || sampled.ctrlupd_ack;
    string text = sampled.sprint();

    if (sampled.data_active) last_data = now;

    // Controller update
    if (sampled.ctrlupd_req && !ctrl_req_q) begin
      int later[$];
      ctrlupd_rise = now;
      ctrlupd_count++;
      if (last_cmd >= 0 && now - last_cmd < NEAR_SPAN) near_rise[now-last_cmd]++;
      foreach (recent_cycle[i])
        if (recent_cycle[i] >= now - PIPELINE)
          violation($sformatf("%s in cycle %0d, %0d cycle(s) before dfi_ctrlupd_req rose in cycle %0d (%s)", recent_text[i],
                              recent_cycle[i], now - recent_cycle[i], now, context_text()));
      foreach (zqcs_waiting[i]) if (zqcs_waiting[i] >= now) later.push_back(zqcs_waiting[i]);
      zqcs_waiting = later;
    end
    if (busy && sampled.any_command())
      violation($sformatf("%s in cycle %0d during the controller update whose request rose in cycle %0d", text, now,
                          ctrlupd_rise));
    if (!sampled.ctrlupd_req && ctrl_req_q) ctrlupd_fall = now;
    if (!busy && ctrl_busy_q) begin
      ctrlupd_end = now;
      prev_rise   = ctrlupd_rise;
      prev_end    = now;
    end
    if (busy) last_busy = now;

    // PHY update
    if (sampled.phyupd_req && !upd_req_q) begin
      phyupd_rise       = now;
      phyupd_ack        = -1;
      phyupd_fall       = -1;
      phyupd_latency    = -1;
      phyupd_in_ctrlupd = busy;
      phyupd_count++;
    end
    if (sampled.phyupd_req && sampled.any_command() && now > phyupd_rise + PIPELINE)
      violation($sformatf("%s in cycle %0d while dfi_phyupd_req is high (raised in cycle %0d, %s)", text, now,
                          phyupd_rise, phyupd_ack >= 0 ? $sformatf("acknowledged in %0d", phyupd_ack) :
                          "not yet acknowledged"));
    if (sampled.phyupd_ack && busy)
      violation($sformatf("dfi_phyupd_ack high in cycle %0d during the controller update whose request rose in cycle %0d",
                          now, ctrlupd_rise));
    if (sampled.phyupd_ack && !upd_ack_q && sampled.phyupd_req) begin
      int from = phyupd_rise;
      phyupd_from = "the request";
      if (last_data + 1 > from) begin
        from        = last_data + 1;
        phyupd_from = "the data bus went idle";
      end
      if (last_busy >= 0 && last_busy + 1 > from && !busy) begin
        from        = last_busy + 1;
        phyupd_from = "the controller update ended";
      end
      phyupd_ack     = now;
      phyupd_latency = now - from;
      if (phyupd_latency > phyupd_worst) phyupd_worst = phyupd_latency;
      if (phyupd_latency > phyupd_resp + IDLE_LAG)
        violation($sformatf("dfi_phyupd_ack in cycle %0d, %0d cycles after %s in cycle %0d, bound PHYUPD_RESP + %0d = %0d",
                            now, phyupd_latency, phyupd_from, from, IDLE_LAG, phyupd_resp + IDLE_LAG));
    end
    if (!sampled.phyupd_req && upd_req_q) phyupd_fall = now;

    // ZQCS waiting for its controller update
    foreach (sampled.kind[i]) if (sampled.kind[i] == DRAM_ZQCS) zqcs_waiting.push_back(now);

    // Commands of the last two cycles, for the window ahead of a rise
    for (int i = PIPELINE - 1; i > 0; i--) begin
      recent_cycle[i] = recent_cycle[i-1];
      recent_text[i]  = recent_text[i-1];
    end
    recent_cycle[0] = sampled.any_command() ? now : -1;
    if (sampled.any_command()) begin
      last_cmd = now;
      past_cycle.push_back(now);
      past_text.push_back(text);
    end
    while (past_cycle.size() != 0 && past_cycle[0] < now - CONTEXT_SPAN) begin
      void'(past_cycle.pop_front());
      void'(past_text.pop_front());
    end
    recent_text[0]  = text;

    ctrl_req_q  = sampled.ctrlupd_req;
    ctrl_busy_q = busy;
    upd_req_q   = sampled.phyupd_req;
    upd_ack_q   = sampled.phyupd_ack;
  endfunction

  // The update before and the commands of the last CONTEXT_SPAN cycles
  function string context_text();
    string text = prev_rise >= 0 ? $sformatf("previous update from %0d to %0d", prev_rise, prev_end) :
        "no previous update";
    foreach (past_cycle[i]) text = {text, $sformatf("; %s in %0d", past_text[i], past_cycle[i])};
    return text;
  endfunction

  function string near_text();
    string text = "";
    for (int d = 1; d < NEAR_SPAN; d++) text = {text, $sformatf(" %0d:%0d", d, near_rise[d])};
    return text;
  endfunction

  // ZQCS issued before the given cycle with no controller update after it
  function int zqcs_unserved(int limit_cycle);
    int count = 0;
    foreach (zqcs_waiting[i]) if (zqcs_waiting[i] < limit_cycle) count++;
    return count;
  endfunction

endclass
