// ============================================================================
// tdmc_dfi_phy_model.sv : DFI 4.0 PHY model at a 1:4 ratio
// ============================================================================

// Write burst being collected from the data phases
class tdmc_dfi_capture;
  int             first;
  int             seen;
  tdmc_dram_burst data;

  function new();
    data = new();
    seen = 0;
  endfunction
endclass

// Read burst waiting for its return phases
class tdmc_dfi_return;
  int             first;
  int             enable;
  bit             stale;
  tdmc_dram_burst data;

  function new();
  endfunction
endclass

// One controller cycle as the PHY saw it, with the handshake levels on the
// pins in that cycle
class tdmc_dfi_cycle;
  int             cycle;
  tdmc_dram_cmd_e kind       [$];
  int             rank       [$];
  int             phase      [$];
  bit             cke_change;
  bit             data_active;
  bit             ctrlupd_req;
  bit             ctrlupd_ack;
  bit             phyupd_req;
  bit             phyupd_ack;
  bit             phymstr_req;
  bit             phymstr_ack;

  function new();
  endfunction

  function bit any_command();
    return kind.size() != 0 || cke_change;
  endfunction

  function string sprint();
    string text = "";
    foreach (kind[i])
      text = {text, i == 0 ? "" : ", ", $sformatf("%s to rank %0d in phase %0d", kind[i].name(), rank[i], phase[i])};
    if (cke_change) text = {text, text == "" ? "" : ", ", "CKE change"};
    return text;
  endfunction
endclass

// Extend and register with the PHY model to see every cycle outside reset
class tdmc_dfi_observer;

  function new();
  endfunction

  virtual function void sample(tdmc_dfi_cycle sampled);
  endfunction

  virtual function void core_reset();
  endfunction

endclass

class tdmc_dfi_phy_model;

  localparam int PHASES = tdmc_pkg::DFI_PHASES;
  localparam int RANKS  = tdmc_pkg::MAX_RANKS;
  localparam int ADDR_W = tdmc_pkg::DFI_ADDR_W;
  localparam int DATA_W = tdmc_pkg::DFI_DATA_W;
  localparam int MASK_W = tdmc_pkg::DFI_MASK_W;
  localparam int BEAT_W = tdmc_pkg::BEAT_W;
  localparam int LANES  = tdmc_pkg::LANES;

  virtual tdmc_dfi_if  vif;
  tdmc_ddr4_rank_model dram;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // DFI latencies in nCK, the values firmware programs
  int tphy_wrlat          = 14;
  int tphy_wrdata         = 2;
  int trddata_en          = 20;

  // nCK from the first dfi_rddata_en phase to the first dfi_rddata_valid
  // phase. Values under 8 can put the first phase in the past.
  int rd_latency          = 12;

  // Cycles from dfi_init_start to dfi_init_complete, negative for never
  int init_complete_delay = 32;

  int ctrlupd_ack_delay   = 2;
  bit ctrlupd_ack_enable  = 1'b1;

  // Cycles the PHY holds dfi_ctrlupd_ack before it drops it, negative to hold
  // it until the request drops
  int ctrlupd_busy        = 8;

  // Further cycles dfi_ctrlupd_ack stays high when it is still high as the
  // request drops. The acknowledge is low from ctrlupd_ack_tail + 1 cycles
  // after the request's first low cycle.
  int ctrlupd_ack_tail    = 0;

  // Controller update limits (DFI_CTRLUPD.MIN and MAX), the PHY update
  // response time once the data bus is idle (PHYUPD_RESP), in cycles, and
  // the longest PHY mastership of each type (PHYMSTR_MAX) in T_REFI
  int ctrlupd_min         = 16;
  int ctrlupd_max         = 1023;
  int phyupd_resp         = 64;
  int phymstr_max[4]      = '{1, 2, 4, 8};
  int handshake_timeout   = 131072;  // past a type-3 mastership at the largest T_REFI
  bit report_as_error     = 1'b1;

  // A core reset leaves the PHY running when set, so every read burst whose
  // dfi_rddata_en it has seen still returns, during the reset and after it.
  // When clear, the bursts are dropped with the first cycle under reset.
  bit returns_across_reset = 1'b0;

  // Prints every cycle of read data driven, with its burst's enable
  bit trace_returns        = 1'b0;

  // Told of every cycle outside reset
  tdmc_dfi_observer observers[$];

  // Checks that ACT is in phase 0, PRE and PREA in 1, RD and WR in 2, every
  // other command and every CKE change after initialization in 3, and that
  // no dfi_cs_n is low without a command
  bit check_phases        = 1'b1;

  // ==========================================================================
  // Results
  // ==========================================================================
  int     error_count;
  string  error_log       [$];
  int     cycle;
  int     init_count;
  int     ctrlupd_count;
  int     phyupd_count;
  int     phymstr_count;
  int     init_complete_cycle;
  int     ctrlupd_given_up;
  int     ctrlupd_longest;
  int     phyupd_idle_latency;
  int     phymstr_sref_ranks;
  longint write_bursts;
  longint read_bursts;

  // Phases of bursts kept across a core reset, driven while rst_n was high.
  // The cycle driven at the last reset edge reaches the core out of reset
  // too but is not counted, so the figure is a lower bound.
  longint stale_phases;

  // ==========================================================================
  // State
  // ==========================================================================
  local bit              seen_first;
  local bit [RANKS-1:0]  cke_last;
  local bit              reset_prev;
  local bit              reset_checked;
  local bit              core_running;
  local bit              wren_expect[int];
  local bit              rden_expect[int];
  local tdmc_dfi_capture captures[$];
  local tdmc_dfi_return  returns[$];

  local bit              init_start_q;
  local int              init_countdown;
  local bit              init_complete_drv;
  local int              ctrlupd_wait;
  local bit              ctrlupd_ack_drv;
  local bit              ctrlupd_req_q;
  local bit              ctrlupd_was_acked;
  local bit              ctrlupd_acked_pulse;
  local int              ctrlupd_busy_left;
  local int              ctrlupd_tail_left;
  local int              ctrlupd_start;
  local int              ctrlupd_ack_low;
  local bit              ctrlupd_overlong;
  local int              last_data_cycle;
  local bit [RANKS-1:0]  cke_window;
  local bit [RANKS-1:0]  cke_prev;

  // Handshakes started by tests and driven from step
  local bit              phyupd_want;
  local bit [1:0]        phyupd_type_drv;
  local bit              phyupd_req_drv;
  bit                    phyupd_acked;
  int                    phyupd_ack_cycle;
  int                    phyupd_req_cycle;
  int                    phyupd_drop_cycle;
  local bit              phymstr_want;
  local bit [1:0]        phymstr_type_drv;
  local bit [RANKS-1:0]  phymstr_cs_drv;
  local bit              phymstr_sel_drv;
  local bit              phymstr_req_drv;
  bit                    phymstr_acked;
  int                    phymstr_ack_cycle;
  int                    phymstr_req_cycle;
  int                    phymstr_drop_cycle;
  local bit              phyupd_ack_q;
  local bit              phymstr_ack_q;

  // PHY update raised by step itself a set number of cycles after it sees
  // dfi_ctrlupd_req rise, so the offset does not depend on process order
  local int              phyupd_arm_delay  = -1;
  local int              phyupd_start      = -1;
  local int              ctrlupd_last_busy = -1;
  local tdmc_dfi_cycle   sampled;

  function new(virtual tdmc_dfi_if bus, tdmc_ddr4_rank_model model);
    vif  = bus;
    dram = model;
    cycle     = -1;
  endfunction

  function void set_latencies(int wrlat, int wrdata, int rddata_en);
    tphy_wrlat  = wrlat;
    tphy_wrdata = wrdata;
    trddata_en  = rddata_en;
  endfunction

  function void set_from_cfg(tdmc_pkg::dfi_cfg_t cfg);
    set_latencies(int'(cfg.tphy_wrlat), int'(cfg.tphy_wrdata), int'(cfg.trddata_en));
  endfunction

  function void error(string text);
    error_count++;
    error_log.push_back(text);
    if (report_as_error) $error("DFI %s", text);
    else $display("[%0t] DFI %s", $time, text);
  endfunction

  function bit busy();
    return captures.size() != 0 || returns.size() != 0 || wren_expect.size() != 0 ||
        rden_expect.size() != 0;
  endfunction

  // ==========================================================================
  // Main loop
  // ==========================================================================
  task run();
    drive_outputs('0, '0, '1);
    forever begin
      @(vif.phy_cb);
      step();
    end
  endtask

  local function void drive_outputs(logic [PHASES*DATA_W-1:0] data, logic [PHASES-1:0] valid,
                                    logic [PHASES*MASK_W-1:0] dbi);
    vif.phy_cb.rddata            <= data;
    vif.phy_cb.rddata_valid      <= valid;
    vif.phy_cb.rddata_dbi        <= dbi;
    vif.phy_cb.init_complete     <= init_complete_drv;
    vif.phy_cb.ctrlupd_ack       <= ctrlupd_ack_drv;
    vif.phy_cb.phyupd_req        <= phyupd_req_drv;
    vif.phy_cb.phyupd_type       <= phyupd_type_drv;
    vif.phy_cb.phymstr_req       <= phymstr_req_drv;
    vif.phy_cb.phymstr_type      <= phymstr_type_drv;
    vif.phy_cb.phymstr_cs_state  <= phymstr_cs_drv;
    vif.phy_cb.phymstr_state_sel <= phymstr_sel_drv;
  endfunction

  local function void step();
    bit                          rst_n        = vif.phy_cb.rst_n;
    logic [PHASES*ADDR_W-1:0]    address      = vif.phy_cb.address;
    logic [PHASES*2-1:0]         bank         = vif.phy_cb.bank;
    logic [PHASES*2-1:0]         bg           = vif.phy_cb.bg;
    logic [PHASES-1:0]           act_n        = vif.phy_cb.act_n;
    logic [PHASES*RANKS-1:0]     cs_n         = vif.phy_cb.cs_n;
    logic [PHASES*RANKS-1:0]     cke          = vif.phy_cb.cke;
    logic [PHASES-1:0]           reset_n      = vif.phy_cb.reset_n;
    logic [PHASES-1:0]           clk_disable  = vif.phy_cb.dram_clk_disable;
    logic [PHASES-1:0]           wrdata_en    = vif.phy_cb.wrdata_en;
    logic [PHASES*DATA_W-1:0]    wrdata       = vif.phy_cb.wrdata;
    logic [PHASES*MASK_W-1:0]    wrdata_mask  = vif.phy_cb.wrdata_mask;
    logic [PHASES-1:0]           rddata_en    = vif.phy_cb.rddata_en;
    bit                          init_start   = vif.phy_cb.init_start;
    bit                          ctrlupd_req  = vif.phy_cb.ctrlupd_req;
    bit                          phyupd_ack   = vif.phy_cb.phyupd_ack;
    bit                          phymstr_ack  = vif.phy_cb.phymstr_ack;
    bit                          outputs_reset;
    bit                          any_command  = 1'b0;
    bit                          cke_change   = 1'b0;
    string                       first_command = "";
    bit                          any_cas      = 1'b0;
    bit                          phyupd_window;
    bit                          phymstr_window;
    bit                          ctrlupd_window;

    cycle++;
    core_running = rst_n;
    if (sampled == null) sampled = new();
    sampled.kind.delete();
    sampled.rank.delete();
    sampled.phase.delete();

    // Outputs sampled at the first edge come from before any reset
    if (!seen_first) begin
      seen_first = 1'b1;
      reset_prev = !rst_n;
      drive_outputs('0, '0, '1);
      return;
    end

    // Handshake windows in effect during the sampled cycle
    phyupd_window  = phyupd_req_drv && phyupd_ack;
    phymstr_window = phymstr_req_drv && phymstr_ack;
    ctrlupd_window = ctrlupd_req && ctrlupd_ack_drv;

    // The sampled outputs were produced under reset when the previous edge
    // saw rst_n low
    outputs_reset = reset_prev;
    reset_prev    = !rst_n;
    if (outputs_reset) begin
      if (!reset_checked) begin
        flush();
        check_reset_values(reset_n, cke, cs_n, wrdata_en, rddata_en, init_start, ctrlupd_req,
                           phyupd_ack, phymstr_ack);
        reset_checked = 1'b1;
      end
      for (int p = 0; p < PHASES; p++) begin
        bit write;
        dram.clock_pin(cycle * 4 + p, 1'b0);
        void'(dram.pins(cycle * 4 + p, 1'b0, cke[p*RANKS+:RANKS], '1, 1'b1, '0, '0, '0,
                        write));
      end
      ctrlupd_wait      = 0;
      ctrlupd_ack_drv   = 1'b0;
      ctrlupd_tail_left = 0;
      ctrlupd_req_q     = 1'b0;
      phyupd_ack_q      = 1'b0;
      phymstr_ack_q     = 1'b0;
      cke_prev          = '0;
      foreach (observers[i]) observers[i].core_reset();
      if (returns_across_reset) drive_read_data();
      else drive_outputs('0, '0, '1);
      return;
    end
    reset_checked = 1'b0;

    // Power-down and self-refresh entry and exit other than SRE are CKE
    // edges with every dfi_cs_n high, so they are found by the edge
    for (int p = 0; p < PHASES; p++) begin
      if (cke[p*RANKS+:RANKS] != cke_prev) cke_change = 1'b1;
      cke_prev = cke[p*RANKS+:RANKS];
    end

    // Commands
    for (int p = 0; p < PHASES; p++) begin
      int nck = cycle * 4 + p;
      bit write;
      int rank;
      if (cs_n[p*RANKS+:RANKS] != '1) begin
        tdmc_dram_cmd_e kind;
        any_command = 1'b1;
        for (int r = 0; r < RANKS; r++) begin
          if (!cs_n[p*RANKS+r] && tdmc_ddr4_rank_model::decode(1'b0, act_n[p], address[p*ADDR_W+:ADDR_W], kind)) begin
            if (first_command == "") first_command = $sformatf("%s to rank %0d", kind.name(), r);
            if (observers.size() != 0) begin
              sampled.kind.push_back(kind);
              sampled.rank.push_back(r);
              sampled.phase.push_back(p);
            end
          end
        end
      end
      if (check_phases) check_phase(nck, p, cs_n[p*RANKS+:RANKS], act_n[p], address[p*ADDR_W+:ADDR_W],
                                    cke[p*RANKS+:RANKS]);
      dram.clock_pin(nck, clk_disable[p]);
      rank = dram.pins(nck, reset_n[p], cke[p*RANKS+:RANKS], cs_n[p*RANKS+:RANKS], act_n[p],
                       address[p*ADDR_W+:ADDR_W], bg[p*2+:2], bank[p*2+:2], write);
      if (rank >= 0) begin
        any_cas = 1'b1;
        if (write) schedule_write(nck);
        else schedule_read(nck, rank);
      end
    end
    dram.tick(cycle * 4);

    // Write enables and data
    for (int p = 0; p < PHASES; p++) begin
      int nck      = cycle * 4 + p;
      bit expected = wren_expect.exists(nck);
      if (expected) wren_expect.delete(nck);
      if (wrdata_en[p] && !expected) error($sformatf("dfi_wrdata_en at nCK %0d without a write CAS", nck));
      if (!wrdata_en[p] && expected) error($sformatf("dfi_wrdata_en missing at nCK %0d", nck));
      capture(nck, wrdata[p*DATA_W+:DATA_W], wrdata_mask[p*MASK_W+:MASK_W]);
    end

    // Read enables
    for (int p = 0; p < PHASES; p++) begin
      int nck      = cycle * 4 + p;
      bit expected = rden_expect.exists(nck);
      if (expected) rden_expect.delete(nck);
      if (rddata_en[p] && !expected) error($sformatf("dfi_rddata_en at nCK %0d without a read CAS", nck));
      if (!rddata_en[p] && expected) error($sformatf("dfi_rddata_en missing at nCK %0d", nck));
    end

    if (clk_disable != '0 && clk_disable != '1)
      error($sformatf("dfi_dram_clk_disable differs between the phases of cycle %0d", cycle));
    if (wrdata_en != '0 || rddata_en != '0 || busy() || dram.data_pending()) last_data_cycle = cycle;

    // Bus rules during handshakes
    if (phymstr_window && (any_command || wrdata_en != '0 || rddata_en != '0))
      error($sformatf("controller drove the DFI in cycle %0d while the PHY master was granted", cycle));
    if (phyupd_window && (any_command || wrdata_en != '0 || rddata_en != '0))
      error($sformatf("controller drove the DFI in cycle %0d during a PHY update", cycle));
    if (ctrlupd_window && (any_cas || wrdata_en != '0 || rddata_en != '0 || busy()))
      error($sformatf("data traffic in cycle %0d during a controller update", cycle));
    if (phymstr_ack && !phymstr_ack_q) begin
      for (int r = 0; r < RANKS; r++)
        if (!dram.rank_idle(r)) error($sformatf("PHY master granted in cycle %0d with a bank of rank %0d open", cycle, r));
      if (busy() || dram.data_pending())
        error($sformatf("PHY master granted in cycle %0d with data in flight", cycle));
      phymstr_sref_ranks = 0;
      for (int r = 0; r < RANKS; r++) begin
        if (phymstr_sel_drv && phymstr_cs_drv[r] && dram.state[r] != tdmc_ddr4_rank_model::ST_OFF &&
            !dram.in_self_refresh(r))
          error($sformatf("PHY master granted in cycle %0d with rank %0d out of self-refresh, state_sel 1", cycle, r));
        if (dram.in_self_refresh(r)) phymstr_sref_ranks++;
        else refresh_allowance(r, cycle - phymstr_req_cycle);
      end
      cke_window = cke[RANKS*(PHASES-1)+:RANKS];
    end
    if (phymstr_window && cke[RANKS*(PHASES-1)+:RANKS] != cke_window)
      error($sformatf("CKE changed in cycle %0d while the PHY master was granted", cycle));
    if (phyupd_ack && !phyupd_ack_q && (busy() || dram.data_pending()))
      error($sformatf("PHY update acknowledged in cycle %0d with data in flight", cycle));
    // The controller sees the idle bus through its own pipeline, so four
    // cycles are allowed beyond PHYUPD_RESP. A controller update that runs
    // while the request waits is served first, so the count starts at its
    // end, once dfi_ctrlupd_ack is low after the request has dropped.
    if (ctrlupd_req || ctrlupd_ack_drv) ctrlupd_last_busy = cycle;
    if (phyupd_ack && !phyupd_ack_q && phyupd_req_drv) begin
      int idle_from = last_data_cycle + 1 > phyupd_req_cycle ? last_data_cycle + 1 : phyupd_req_cycle;
      if (ctrlupd_last_busy + 1 > idle_from) idle_from = ctrlupd_last_busy + 1;
      phyupd_idle_latency = cycle - idle_from;
      if (phyupd_idle_latency > phyupd_resp + 4)
        error($sformatf("PHY update acknowledged %0d cycles after the data bus went idle, PHYUPD_RESP %0d",
                        phyupd_idle_latency, phyupd_resp));
    end
    if (observers.size() != 0) begin
      sampled.cycle       = cycle;
      sampled.cke_change  = cke_change;
      sampled.data_active = last_data_cycle == cycle;
      sampled.ctrlupd_req = ctrlupd_req;
      sampled.ctrlupd_ack = ctrlupd_ack_drv;
      sampled.phyupd_req  = phyupd_req_drv;
      sampled.phyupd_ack  = phyupd_ack;
      sampled.phymstr_req = phymstr_req_drv;
      sampled.phymstr_ack = phymstr_ack;
      foreach (observers[i]) observers[i].sample(sampled);
    end
    ctrlupd_rules(ctrlupd_req, any_command, first_command, cke_change);

    handshakes(init_start, ctrlupd_req, phyupd_ack, phymstr_ack);
    drive_read_data();
  endfunction

  local function void check_phase(int nck, int p, logic [RANKS-1:0] cs_n, logic act_n,
                                   logic [ADDR_W-1:0] address, logic [RANKS-1:0] cke);
    for (int r = 0; r < RANKS; r++) begin
      tdmc_dram_cmd_e kind;
      int             slot;
      if (cke[r] != cke_last[r] && p != 3 && dram.state[r] != tdmc_ddr4_rank_model::ST_POWERUP &&
          dram.state[r] != tdmc_ddr4_rank_model::ST_RESET)
        error($sformatf("CKE of rank %0d changes in phase %0d at nCK %0d", r, p, nck));
      cke_last[r] = cke[r];
      if (cs_n[r]) continue;
      if (!tdmc_ddr4_rank_model::decode(cs_n[r], act_n, address, kind)) begin
        error($sformatf("dfi_cs_n of rank %0d low without a command at nCK %0d", r, nck));
        continue;
      end
      case (kind)
        DRAM_ACT:                             slot = 0;
        DRAM_PRE, DRAM_PREA:                  slot = 1;
        DRAM_RD, DRAM_RDA, DRAM_WR, DRAM_WRA: slot = 2;
        default:                              slot = 3;
      endcase
      if (slot != p) error($sformatf("%s to rank %0d in phase %0d at nCK %0d", kind.name(), r, p, nck));
    end
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Kept bursts take their data from the rank model before it is cleared,
  // in command order. A burst with no data ready returns zeros.
  local function void flush();
    tdmc_dfi_return kept[$];
    wren_expect.delete();
    rden_expect.delete();
    captures.delete();
    if (returns_across_reset) begin
      foreach (returns[i]) begin
        if (returns[i].enable >= cycle * 4) continue;
        if (returns[i].data == null) returns[i].data = dram.take_read();
        if (returns[i].data == null) returns[i].data = new();
        returns[i].stale = 1'b1;
        kept.push_back(returns[i]);
      end
    end
    returns = kept;
    dram.abort_pending();
  endfunction

  // Read bursts commanded and not yet fully returned
  function int reads_pending();
    return returns.size();
  endfunction

  local function void check_reset_values(logic [PHASES-1:0] reset_n, logic [PHASES*RANKS-1:0] cke,
                                         logic [PHASES*RANKS-1:0] cs_n, logic [PHASES-1:0] wrdata_en,
                                         logic [PHASES-1:0] rddata_en, bit init_start,
                                         bit ctrlupd_req, bit phyupd_ack, bit phymstr_ack);
    string wrong = "";
    if (reset_n != '0) wrong = {wrong, " dfi_reset_n"};
    if (cke != '0) wrong = {wrong, " dfi_cke"};
    if (cs_n != '1) wrong = {wrong, " dfi_cs_n"};
    if (wrdata_en != '0) wrong = {wrong, " dfi_wrdata_en"};
    if (rddata_en != '0) wrong = {wrong, " dfi_rddata_en"};
    if (init_start) wrong = {wrong, " dfi_init_start"};
    if (ctrlupd_req) wrong = {wrong, " dfi_ctrlupd_req"};
    if (phyupd_ack) wrong = {wrong, " dfi_phyupd_ack"};
    if (phymstr_ack) wrong = {wrong, " dfi_phymstr_ack"};
    if (wrong != "") error($sformatf("not at reset value during core reset:%s", wrong));
  endfunction

  // ==========================================================================
  // Write data
  // ==========================================================================
  local function void schedule_write(int nck);
    tdmc_dfi_capture item = new();
    for (int k = 0; k < 4; k++) wren_expect[nck + tphy_wrlat + k] = 1'b1;
    item.first = nck + tphy_wrlat + tphy_wrdata;
    captures.push_back(item);
  endfunction

  local function void capture(int nck, logic [DATA_W-1:0] data, logic [MASK_W-1:0] mask);
    foreach (captures[i]) begin
      int k = nck - captures[i].first;
      if (k >= 0 && k < 4) begin
        captures[i].data.beat[2*k]    = data[0+:BEAT_W];
        captures[i].data.beat[2*k+1]  = data[BEAT_W+:BEAT_W];
        captures[i].data.dbi_n[2*k]   = mask[0+:LANES];
        captures[i].data.dbi_n[2*k+1] = mask[LANES+:LANES];
        captures[i].seen++;
      end
    end
    while (captures.size() != 0 && captures[0].seen == 4) begin
      tdmc_dfi_capture done = captures.pop_front();
      write_bursts++;
      if (!dram.write_data(done.data)) error($sformatf("write data at nCK %0d with no write waiting", nck));
    end
  endfunction

  // ==========================================================================
  // Read data
  // ==========================================================================
  // The enable follows the latency that MR0 and MR5 give the device, so a
  // controller that switches read DBI without the MR writes, or the MR
  // writes without its own latency, is caught here
  local function void schedule_read(int nck, int rank);
    tdmc_dfi_return item   = new();
    int             enable = nck + trddata_en + dram.read_latency_extra(rank);
    for (int k = 0; k < 4; k++) rden_expect[enable + k] = 1'b1;
    item.enable = enable;
    item.first  = enable + rd_latency;
    if (item.first < (cycle + 1) * 4) begin
      error($sformatf("rd_latency %0d too short for the read CAS at nCK %0d", rd_latency, nck));
      item.first = (cycle + 1) * 4;
    end
    if (returns.size() != 0 && item.first < returns[$].first + 4) item.first = returns[$].first + 4;
    returns.push_back(item);
  endfunction

  // Outputs for the next cycle
  local function void drive_read_data();
    logic [PHASES*DATA_W-1:0] data  = '0;
    logic [PHASES-1:0]        valid = '0;
    logic [PHASES*MASK_W-1:0] dbi   = '1;
    string                    traced = "";
    for (int p = 0; p < PHASES; p++) begin
      int nck = (cycle + 1) * 4 + p;
      int k;
      if (returns.size() == 0 || nck < returns[0].first) continue;
      k = nck - returns[0].first;
      if (returns[0].data == null) begin
        returns[0].data = dram.take_read();
        if (returns[0].data == null) begin
          error($sformatf("no read data available for the burst due at nCK %0d", nck));
          returns[0].data = new();
        end
      end
      data[p*DATA_W+:BEAT_W]            = returns[0].data.beat[2*k];
      data[p*DATA_W+BEAT_W+:BEAT_W]     = returns[0].data.beat[2*k+1];
      dbi[p*MASK_W+:LANES]              = returns[0].data.dbi_n[2*k];
      dbi[p*MASK_W+LANES+:LANES]        = returns[0].data.dbi_n[2*k+1];
      valid[p]                          = 1'b1;
      if (returns[0].stale && core_running) stale_phases++;
      if (trace_returns)
        traced = {traced, $sformatf(" phase %0d beats %0d-%0d enabled at nCK %0d%s", p, 2 * k, 2 * k + 1,
                                    returns[0].enable, returns[0].stale ? " (held)" : "")};
      if (k == 3) begin
        void'(returns.pop_front());
        read_bursts++;
      end
    end
    if (traced != "") $display("[%0t] PHY read data next cycle, rst_n %0d:%s", $time, core_running, traced);
    drive_outputs(data, valid, dbi);
  endfunction

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  // With MIN' = max(MIN, 1) and MAX' = max(MAX, MIN'), dfi_ctrlupd_req is
  // held at least MIN' cycles, given up after exactly MIN' cycles when the
  // PHY has not acknowledged, dropped once the acknowledge falls, and never
  // held past MAX'
  // Across a mastership the refresh gap may reach (P + 1) x T_REFI plus the
  // acknowledge latency, with P = min(PHYMSTR_MAX[type], 8)
  local function void refresh_allowance(int rank, int ack_latency);
    int ahead = phymstr_max[phymstr_type_drv] < 8 ? phymstr_max[phymstr_type_drv] : 8;
    int extra = (ahead - dram.timing.postpone_max) * dram.timing.t_refi;
    dram.refresh_extra[rank] = (extra > 0 ? extra : 0) + 4 * ack_latency;
  endfunction

  local function void ctrlupd_rules(bit ctrlupd_req, bit any_command, string command, bit cke_change);
    int min_hold = ctrlupd_min > 1 ? ctrlupd_min : 1;
    int max_hold = ctrlupd_max > min_hold ? ctrlupd_max : min_hold;
    if (ctrlupd_req && !ctrlupd_req_q) begin
      if (phyupd_arm_delay >= 0) begin
        phyupd_start     = cycle + phyupd_arm_delay;
        phyupd_arm_delay = -1;
      end
      ctrlupd_start     = cycle;
      ctrlupd_was_acked = 1'b0;
      ctrlupd_ack_low   = -1;
      ctrlupd_overlong  = 1'b0;
      if (busy() || dram.data_pending())
        error($sformatf("dfi_ctrlupd_req raised in cycle %0d with data in flight", cycle));
      if (ctrlupd_ack_drv)
        error($sformatf("dfi_ctrlupd_req raised in cycle %0d with dfi_ctrlupd_ack still high", cycle));
    end
    if (ctrlupd_req && ctrlupd_ack_drv) ctrlupd_was_acked = 1'b1;
    if (ctrlupd_req && ctrlupd_was_acked && !ctrlupd_ack_drv && ctrlupd_ack_low < 0) ctrlupd_ack_low = cycle;
    if ((ctrlupd_req || ctrlupd_ack_drv) && any_command)
      error($sformatf("command in cycle %0d during a controller update (%s)", cycle, command));
    if ((ctrlupd_req || ctrlupd_ack_drv) && cke_change)
      error($sformatf("CKE changed in cycle %0d during a controller update (power-down or self-refresh entry or exit)",
                      cycle));
    if (ctrlupd_req && !ctrlupd_overlong && cycle - ctrlupd_start > max_hold + 1) begin
      ctrlupd_overlong = 1'b1;
      error($sformatf("dfi_ctrlupd_req held past DFI_CTRLUPD.MAX' %0d", max_hold));
    end
    if (!ctrlupd_req && ctrlupd_req_q) begin
      int held   = cycle - ctrlupd_start;
      int latest = ctrlupd_start + min_hold;
      if (ctrlupd_ack_low >= 0 && ctrlupd_ack_low + 1 > latest) latest = ctrlupd_ack_low + 1;
      if (held > ctrlupd_longest) ctrlupd_longest = held;
      if (held < min_hold)
        error($sformatf("dfi_ctrlupd_req held %0d cycles, DFI_CTRLUPD.MIN' %0d", held, min_hold));
      if (!ctrlupd_was_acked) ctrlupd_given_up++;
      if ((!ctrlupd_was_acked || ctrlupd_ack_low >= 0) && cycle > latest + 1)
        error($sformatf("dfi_ctrlupd_req dropped in cycle %0d, %0d cycles after it could", cycle,
                        cycle - latest));
    end
    ctrlupd_req_q = ctrlupd_req;
  endfunction

  local function void handshakes(bit init_start, bit ctrlupd_req, bit phyupd_ack, bit phymstr_ack);
    // Initialization
    if (init_start && !init_start_q) begin
      init_count++;
      init_complete_drv = 1'b0;
      init_countdown    = init_complete_delay;
      if (init_complete_delay == 0) begin
        init_complete_drv   = 1'b1;
        init_complete_cycle = cycle + 1;
      end
    end
    init_start_q = init_start;
    if (init_countdown > 0) begin
      init_countdown--;
      if (init_countdown == 0) begin
        init_complete_drv   = 1'b1;
        init_complete_cycle = cycle + 1;
      end
    end

    // Controller update, acknowledged once a request
    if (!ctrlupd_req && ctrlupd_ack_drv && ctrlupd_tail_left > 0) begin
      ctrlupd_tail_left--;
    end else if (!ctrlupd_req) begin
      ctrlupd_wait        = 0;
      ctrlupd_ack_drv     = 1'b0;
      ctrlupd_acked_pulse = 1'b0;
      ctrlupd_tail_left   = 0;
    end else if (ctrlupd_ack_drv) begin
      ctrlupd_tail_left = ctrlupd_ack_tail;
      if (ctrlupd_busy >= 0) begin
        if (ctrlupd_busy_left > 0) ctrlupd_busy_left--;
        else ctrlupd_ack_drv = 1'b0;
      end
    end else if (ctrlupd_ack_enable && !ctrlupd_acked_pulse) begin
      if (ctrlupd_wait >= ctrlupd_ack_delay) begin
        ctrlupd_ack_drv     = 1'b1;
        ctrlupd_acked_pulse = 1'b1;
        ctrlupd_busy_left   = ctrlupd_busy;
        ctrlupd_tail_left   = ctrlupd_ack_tail;
        ctrlupd_count++;
      end else ctrlupd_wait++;
    end

    // PHY update
    if (phyupd_req_drv && phyupd_ack && !phyupd_acked) begin
      phyupd_acked     = 1'b1;
      phyupd_ack_cycle = cycle;
    end
    if (phyupd_start >= 0 && cycle >= phyupd_start) begin
      phyupd_want  = 1'b1;
      phyupd_start = -1;
    end
    if (phyupd_want && !phyupd_req_drv) phyupd_req_cycle = cycle + 1;
    if (!phyupd_want && phyupd_req_drv) phyupd_drop_cycle = cycle + 1;
    phyupd_req_drv = phyupd_want;

    // A PHY update holds back every REF, so each rank's refresh gap may
    // grow by the cycles from the request to its fall
    if (phyupd_req_drv) for (int r = 0; r < RANKS; r++) dram.refresh_extra[r] += 4;
    phyupd_ack_q   = phyupd_ack;

    // PHY master
    if (phymstr_req_drv && phymstr_ack && !phymstr_acked) begin
      phymstr_acked     = 1'b1;
      phymstr_ack_cycle = cycle;
    end
    if (phymstr_want && !phymstr_req_drv) phymstr_req_cycle = cycle + 1;
    if (!phymstr_want && phymstr_req_drv) phymstr_drop_cycle = cycle + 1;
    phymstr_req_drv = phymstr_want;
    phymstr_ack_q   = phymstr_ack;
  endfunction

  // Request a PHY update, hold it for hold_cycles after the acknowledge and
  // return the acknowledge latency in cycles, or -1 when it never came
  task phyupd(int upd_type, int hold_cycles, output int latency);
    phyupd_type_drv = 2'(upd_type);
    phyupd_acked    = 1'b0;
    phyupd_want     = 1'b1;
    @(vif.phy_cb);
    phyupd_finish(hold_cycles, latency);
  endtask

  // As phyupd, with the request raised delay cycles after the cycle in
  // which the PHY first sees the next dfi_ctrlupd_req high, so it is on the
  // pins delay + 1 cycles after that cycle. latency is -2 when no
  // controller update came within handshake_timeout.
  task phyupd_after_ctrlupd(int delay, int upd_type, int hold_cycles, output int latency);
    int start = cycle;
    phyupd_type_drv  = 2'(upd_type);
    phyupd_acked     = 1'b0;
    phyupd_arm_delay = delay;
    while (!phyupd_want && cycle - start < handshake_timeout) @(vif.phy_cb);
    if (!phyupd_want) begin
      phyupd_arm_delay = -1;
      phyupd_start     = -1;
      latency          = -2;
      return;
    end
    phyupd_finish(hold_cycles, latency);
  endtask

  local task phyupd_finish(int hold_cycles, output int latency);
    int start;
    start = cycle;
    while (!phyupd_acked && cycle - start < handshake_timeout) @(vif.phy_cb);
    latency = phyupd_acked ? phyupd_ack_cycle - phyupd_req_cycle : -1;
    if (phyupd_acked) repeat (hold_cycles) @(vif.phy_cb);
    phyupd_want = 1'b0;
    phyupd_count++;
    start = cycle;
    do @(vif.phy_cb); while (phyupd_ack_q && cycle - start < handshake_timeout);
    if (phyupd_ack_q) error("dfi_phyupd_ack stayed high after the request dropped");
  endtask

  // Request the PHY master interface, hold it for hold_cycles after the grant
  // and return the grant latency in cycles, or -1 when it never came
  task phymstr(int mstr_type, bit [RANKS-1:0] cs_state, bit state_sel, int hold_cycles,
               output int latency);
    int start;
    phymstr_type_drv = 2'(mstr_type);
    phymstr_cs_drv   = cs_state;
    phymstr_sel_drv  = state_sel;
    phymstr_acked    = 1'b0;
    phymstr_want     = 1'b1;
    @(vif.phy_cb);
    start = cycle;
    while (!phymstr_acked && cycle - start < handshake_timeout) @(vif.phy_cb);
    latency = phymstr_acked ? phymstr_ack_cycle - phymstr_req_cycle : -1;
    if (phymstr_acked) repeat (hold_cycles) @(vif.phy_cb);
    phymstr_want = 1'b0;
    phymstr_count++;
    start = cycle;
    do @(vif.phy_cb); while (phymstr_ack_q && cycle - start < handshake_timeout);
    if (phymstr_ack_q) error("dfi_phymstr_ack stayed high after the request dropped");
  endtask

endclass
