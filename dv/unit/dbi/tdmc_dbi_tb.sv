// ============================================================================
// tdmc_dbi_tb.sv : DBI switch and run-time MR path testbench
// ============================================================================
module tdmc_dbi_tb;
  import tdmc_pkg::*;

  localparam int TIMEOUT = 200000;
  localparam int SETTLE = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   checks = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      errors++;
      $display("%0d ERROR: %s", cycle, msg);
    end
  endfunction

  // ==========================================================================
  // Device under test: switch and the PHY handshake unit that owns the MR path
  // ==========================================================================
  logic                           wr_prog = 1'b0;
  logic                           rd_prog = 1'b0;
  mr_entry_t [MR_TABLE_DEPTH-1:0] mr_table;
  logic      [               5:0] base_cl = 6'd22;
  logic      [     MAX_RANKS-1:0] rank_cfg = 2'b11;
  logic                           init_done = 1'b0;
  logic                           init_busy = 1'b0;
  logic      [     MAX_RANKS-1:0] rank_pending = '0;
  logic                           bus_idle = 1'b1;
  logic                           rd_idle = 1'b1;
  logic      [     MAX_RANKS-1:0] rank_sref = '0;
  logic      [     MAX_RANKS-1:0] rank_pdown = '0;
  logic      [     MAX_RANKS-1:0] sref_set = '0;
  logic      [     MAX_RANKS-1:0] pdown_set = '0;
  logic      [     MAX_RANKS-1:0] open_set = '0;
  logic      [     MAX_RANKS-1:0] closed;
  logic      [     MAX_RANKS-1:0] open_banks = '0;
  logic                           fw_go = 1'b0;
  logic      [     MAX_RANKS-1:0] fw_mask = 2'b01;
  logic      [               2:0] fw_num = 3'd3;
  logic      [    MR_VALUE_W-1:0] fw_value = 14'h0004;
  logic                           phymstr_req = 1'b0;
  logic      [     MAX_RANKS-1:0] ref_forced = '0;

  logic                           sw_go;
  logic      [     MAX_RANKS-1:0] sw_mask;
  logic      [               2:0] sw_num;
  logic      [    MR_VALUE_W-1:0] sw_value;
  logic      [     MAX_RANKS-1:0] sw_close;
  logic                           hold;
  logic                           suspend;
  logic                           wr_active;
  logic                           rd_active;
  logic                           busy;
  logic                           mr_busy;
  logic                           hs_req;
  mnt_cmd_t                       hs_cmd;
  logic      [     MAX_RANKS-1:0] hs_block;
  logic      [     MAX_RANKS-1:0] hs_close;
  logic                           gnt = 1'b0;
  logic                           phymstr_ack;
  logic                           phyupd_ack;
  logic                           ctrlupd_req;
  logic                           phymstr_active;
  logic                           mstr_active;
  logic                           mstr_prep;
  logic                           mstr_ready = 1'b0;

  assign closed = ~open_banks;

  tdmc_dbi_switch u_switch (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_dbi_prog  (wr_prog),
      .rd_dbi_prog  (rd_prog),
      .mr_table     (mr_table),
      .base_cl      (base_cl),
      .rank_cfg     (rank_cfg),
      .init_done    (init_done),
      .init_busy    (init_busy),
      .rank_pending (rank_pending),
      .bus_idle     (bus_idle),
      .rd_idle      (rd_idle),
      .rank_sref    (rank_sref),
      .rank_pdown   (rank_pdown),
      .closed       (closed),
      .ref_forced   (ref_forced),
      .phy_master   (mstr_active),
      .mr_busy      (mr_busy),
      .mr_fw_go     (fw_go),
      .mr_go        (sw_go),
      .mr_rank_mask (sw_mask),
      .mr_num       (sw_num),
      .mr_value     (sw_value),
      .close        (sw_close),
      .admit_hold   (hold),
      .lp_suspend   (suspend),
      .wr_dbi_active(wr_active),
      .rd_dbi_active(rd_active),
      .busy         (busy)
  );

  tdmc_phy_hs u_hs (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (init_done),
      .quiesce        (1'b0),
      .rank_cfg       (rank_cfg),
      .phymstr_en     (1'b1),
      .ctrlupd_en     (1'b0),
      .ctrlupd_min    (8'd16),
      .ctrlupd_max    (12'd1023),
      .phymstr_resp   (16'd0),
      .upd_defer      (1'b0),
      .upd_stop       (1'b0),
      .mr_go          (fw_go || sw_go),
      .mr_rank_mask   (sw_go ? sw_mask : fw_mask),
      .mr_num         (sw_go ? sw_num : fw_num),
      .mr_value       (sw_go ? sw_value : fw_value),
      .mr_busy        (mr_busy),
      .zq_done        (1'b0),
      .closed         (closed),
      .bus_idle       (bus_idle),
      .gnt            (gnt),
      .req            (hs_req),
      .req_cmd        (hs_cmd),
      .block          (hs_block),
      .close          (hs_close),
      .hold           (),
      .mstr_active    (mstr_active),
      .mstr_prep      (mstr_prep),
      .mstr_sr        (),
      .mstr_type      (),
      .mstr_ready     (mstr_ready),
      .busy           (),
      .mstr_late      (),
      .dfi_phymstr_req(phymstr_req),
      .dfi_phymstr_cs_state('0),
      .dfi_phymstr_state_sel(1'b0),
      .dfi_phymstr_type(2'd0),
      .dfi_phymstr_ack(phymstr_ack),
      .dfi_phyupd_req (1'b0),
      .dfi_phyupd_ack (phyupd_ack),
      .ctrlupd_req    (ctrlupd_req),
      .dfi_ctrlupd_ack(1'b0),
      .phymstr_active (phymstr_active)
  );

  // ==========================================================================
  // Scheduler stand-in
  // ==========================================================================
  // A closed rank precharges its open banks a few cycles later. An MRS is
  // granted one cycle after its request once every target rank is awake and
  // precharged, and it is logged.
  typedef struct {
    int          cycle;
    int          rank;
    int          mr;
    logic [13:0] value;
  } mrs_t;

  mrs_t mrs_log[$];
  int prea_delay[MAX_RANKS];

  always @(posedge clk) begin
    logic [MAX_RANKS-1:0] closing;
    closing = sw_close | hs_close;
    for (int r = 0; r < MAX_RANKS; r++) begin
      if (open_set[r]) begin
        open_banks[r] <= 1'b1;
      end else if (closing[r] && open_banks[r]) begin
        if (prea_delay[r] == 0) prea_delay[r] = 3;
        else if (--prea_delay[r] == 0) open_banks[r] <= 1'b0;
      end
    end
    gnt <= 1'b0;
    if (hs_req && !gnt && ((hs_cmd.rank_mask & (rank_sref | rank_pdown | open_banks)) == '0)) begin
      gnt <= 1'b1;
      for (int r = 0; r < MAX_RANKS; r++) begin
        if (hs_cmd.rank_mask[r]) mrs_log.push_back('{cycle, r, int'(hs_cmd.mr), hs_cmd.value});
      end
    end
  end

  // Refresh stand-in: a forced REF of a rank goes in the first cycle in
  // which no close of the switch or the MR path covers the rank and no MR
  // write to it waits, and the rank is busy for REF_BUSY cycles after it
  localparam int REF_BUSY = 12;
  // An MR write already handed to the MR path finishes first: its close,
  // precharge, grant and the switch's next lookup
  localparam int REF_WAIT_MAX = 10;

  int ref_asked[MAX_RANKS] = '{0, 0};
  int ref_taken[MAX_RANKS] = '{0, 0};
  int ref_due_at[MAX_RANKS] = '{-1, -1};
  int ref_done_at[MAX_RANKS] = '{-1, -1};
  int ref_worst = 0;
  int ref_count = 0;

  always @(posedge clk) begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      if (ref_asked[r] != ref_taken[r] && !ref_forced[r]) begin
        ref_taken[r]  = ref_asked[r];
        ref_forced[r] <= 1'b1;
      end
      if (ref_forced[r] && ref_due_at[r] < 0) ref_due_at[r] = cycle;
      if (ref_forced[r] && ref_done_at[r] < 0 && !sw_close[r] && !hs_close[r] &&
          !(hs_req && hs_cmd.rank_mask[r])) begin
        ref_done_at[r] = cycle;
        ref_count++;
        if (cycle - ref_due_at[r] > ref_worst) ref_worst = cycle - ref_due_at[r];
      end
      if (ref_forced[r] && gnt && hs_cmd.rank_mask[r] && ref_done_at[r] < 0 &&
          cycle - ref_due_at[r] > REF_WAIT_MAX)
        check(1'b0, $sformatf("MR write to rank %0d ahead of its forced refresh", r));
      if (ref_done_at[r] >= 0 && cycle - ref_done_at[r] >= REF_BUSY) begin
        ref_forced[r] <= 1'b0;
        ref_due_at[r]  = -1;
        ref_done_at[r] = -1;
      end
    end
  end

  // Mastership preparation stand-in: every configured rank takes one REF,
  // under the same rule as a forced REF above, and the ranks are ready a
  // cycle after the last one, as the refresh unit reports them
  logic [MAX_RANKS-1:0] prep_done = '0;
  int prep_refs = 0;

  always @(posedge clk) begin
    if (!mstr_prep) begin
      prep_done  <= '0;
      mstr_ready <= 1'b0;
    end else begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        if (rank_cfg[r] && !prep_done[r] && !sw_close[r] && !hs_close[r] &&
            !(hs_req && hs_cmd.rank_mask[r])) begin
          prep_done[r] <= 1'b1;
          prep_refs++;
        end
      end
      mstr_ready <= ((prep_done | ~rank_cfg) == '1);
    end
  end

  // Power-down and self-refresh exits follow the suspension, as the refresh
  // unit does once power-down and self-refresh are disabled
  always @(posedge clk) begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      if (sref_set[r] || pdown_set[r]) begin
        rank_sref[r]  <= sref_set[r];
        rank_pdown[r] <= pdown_set[r];
      end else if (suspend && (rank_sref[r] || rank_pdown[r]) && !sw_close[r] && ($urandom_range(
              7
          ) == 0)) begin
        rank_sref[r]  <= 1'b0;
        rank_pdown[r] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic logic [13:0] table_value(int mr, int rank);
    logic [13:0] value = '0;
    for (int e = 0; e < MR_TABLE_DEPTH; e++) begin
      if (mr_table[e].valid && int'(mr_table[e].mr) == mr && mr_table[e].rank_mask[rank]) begin
        value = mr_table[e].value;
      end
    end
    return value;
  endfunction

  function automatic logic [4:0] cl_code(int cl);
    case (cl)
      9: return 5'd0;
      10: return 5'd1;
      11: return 5'd2;
      12: return 5'd3;
      13: return 5'd4;
      14: return 5'd5;
      15: return 5'd6;
      16: return 5'd7;
      18: return 5'd8;
      20: return 5'd9;
      22: return 5'd10;
      24: return 5'd11;
      23: return 5'd12;
      17: return 5'd13;
      19: return 5'd14;
      21: return 5'd15;
      25: return 5'd16;
      26: return 5'd17;
      27: return 5'd18;
      28: return 5'd19;
      29: return 5'd20;
      30: return 5'd21;
      31: return 5'd22;
      32: return 5'd23;
      default: return 5'h1f;
    endcase
  endfunction

  function automatic logic [13:0] expected_mr(int mr, int rank, bit wr, bit rd);
    logic [13:0] value = table_value(mr, rank);
    logic [ 4:0] code = cl_code(int'(base_cl));
    if (mr == 0) begin
      if (code != 5'h1f) begin
        value[12]  = code[4];
        value[6:4] = code[3:1];
        value[2]   = code[0];
      end
      value[8] = 1'b0;
    end else begin
      value[11] = wr;
      value[12] = rd;
    end
    return value;
  endfunction

  task automatic load_table();
    foreach (mr_table[e]) mr_table[e] = '0;
    // MR3, MR6, MR5 and MR0 for both ranks, then rank 1's own MR5 with
    // RTT_PARK set and an MR0 with DLL reset and another CL
    mr_table[0] = '{1'b1, 2'b11, 3'd3, 14'h0000, 12'd0};
    mr_table[1] = '{1'b1, 2'b11, 3'd6, 14'h0800, 12'd0};
    mr_table[2] = '{1'b1, 2'b11, 3'd5, 14'h0400, 12'd0};
    mr_table[3] = '{1'b1, 2'b10, 3'd5, 14'h01c0, 12'd0};
    mr_table[4] = '{1'b1, 2'b11, 3'd0, 14'h0b34, 12'd0};
    mr_table[5] = '{1'b0, 2'b11, 3'd0, 14'h3fff, 12'd0};
  endtask

  task automatic set_prog(bit wr, bit rd);
    @(posedge clk);
    wr_prog <= wr;
    rd_prog <= rd;
  endtask

  // Waits for the switch to finish and checks its MR writes
  task automatic expect_switch(string what, bit wr, bit rd, int ranks);
    int start = cycle;
    int release_cycle;
    int switch_cycle = -1;
    int first_mrs;
    while (!busy && cycle - start < 10) @(posedge clk);
    check(busy, {what, ": DBI_BUSY not raised"});
    while (busy && cycle - start < 20000) begin
      @(posedge clk);
      if (switch_cycle < 0 && (wr_active == wr) && (rd_active == rd)) switch_cycle = cycle;
    end
    release_cycle = cycle;
    check(!busy, {what, ": switch never finished"});
    check(wr_active == wr && rd_active == rd, $sformatf(
          "%s: active %0d %0d, expected %0d %0d", what, wr_active, rd_active, wr, rd));
    check(mrs_log.size() == 2 * ranks, $sformatf(
          "%s: %0d MR writes, expected %0d", what, mrs_log.size(), 2 * ranks));
    for (int k = 0; k < mrs_log.size() && k < 2 * ranks; k++) begin
      int rank = (ranks == 2) ? k / 2 : ((rank_cfg[0]) ? 0 : 1);
      int mr = (k % 2 == 0) ? 0 : 5;
      logic [13:0] want = expected_mr(mr, rank, wr, rd);
      check(mrs_log[k].rank == rank && mrs_log[k].mr == mr && mrs_log[k].value == want, $sformatf(
            "%s: write %0d is MR%0d rank %0d value %04h, expected MR%0d rank %0d %04h",
            what,
            k,
            mrs_log[k].mr,
            mrs_log[k].rank,
            mrs_log[k].value,
            mr,
            rank,
            want
            ));
      check(mrs_log[k].cycle < switch_cycle, $sformatf("%s: MR write %0d after the switch", what, k
            ));
    end
    check(switch_cycle >= 0 && release_cycle - switch_cycle == SETTLE, $sformatf(
          "%s: admission released %0d cycles after the switch", what, release_cycle - switch_cycle
          ));
    mrs_log.delete();
  endtask

  // ==========================================================================
  // PHY master request points within a switch
  // ==========================================================================
  localparam int MSTR_POINTS = 11;

  function automatic string mstr_point_name(int point);
    case (point)
      0, 1, 2: return $sformatf("PHY master %0d cycles after the CTRL write", 4 * point);
      3: return "PHY master in the precharge check";
      4: return "PHY master at the first MR lookup";
      5: return "PHY master at the first MR handover";
      6: return "PHY master with the first MR write handed over";
      7: return "PHY master with an MR write closing its rank";
      8: return "PHY master with an MR write requested";
      9: return "PHY master with the third MR write handed over";
      default: return "PHY master at the last MR lookup";
    endcase
  endfunction

  // Sampled at the falling edge, so the request is seen at the next rising
  // edge in the state named
  function automatic bit mstr_point(int point, int since);
    case (point)
      0, 1, 2: return since >= 4 * point;
      3: return u_switch.state_q == u_switch.S_CLOSE;
      4: return u_switch.state_q == u_switch.S_MR_LOOKUP;
      5: return u_switch.state_q == u_switch.S_MR_GO;
      6: return u_switch.state_q == u_switch.S_MR_WAIT && u_hs.state_q == u_hs.H_IDLE;
      7: return u_hs.state_q == u_hs.H_MRW_CLOSE && mrs_log.size() == 1;
      8: return u_hs.state_q == u_hs.H_MRW_ISSUE && mrs_log.size() == 2;
      9: return u_switch.state_q == u_switch.S_MR_WAIT && mrs_log.size() == 2;
      default: return u_switch.state_q == u_switch.S_MR_LOOKUP && mrs_log.size() == 3;
    endcase
  endfunction

  // After the request drops, the switch hands over no MR write before its
  // precharge check has passed again
  bit close_owed = 1'b0;
  bit close_checked = 1'b0;

  always @(posedge clk) begin
    if (close_owed) begin
      if (u_switch.state_q == u_switch.S_CLOSE && u_switch.count_q >= 4) close_checked = 1'b1;
      if (sw_go) begin
        check(close_checked, "switch MR write handed over after a mastership without a precharge check");
        close_owed = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Tests
  // ==========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_table();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Before initialization the active enables follow at once
    set_prog(1'b1, 1'b0);
    repeat (2) @(posedge clk);
    check(wr_active && !rd_active && !busy, "active enables do not follow before initialization");
    set_prog(1'b0, 1'b0);

    // Frozen during initialization, switched after it
    @(posedge clk);
    init_busy <= 1'b1;
    set_prog(1'b0, 1'b1);
    repeat (20) @(posedge clk);
    check(!rd_active && !busy, "active enables moved during initialization");
    init_busy <= 1'b0;
    init_done <= 1'b1;
    expect_switch("change during initialization", 1'b0, 1'b1, 2);

    // Drain: pending entries, busy bus and an outstanding read hold the switch
    rank_pending <= 2'b10;
    bus_idle     <= 1'b0;
    rd_idle      <= 1'b0;
    open_set     <= 2'b11;
    set_prog(1'b1, 1'b1);
    open_set <= '0;
    repeat (50) @(posedge clk);
    check(busy && hold && suspend && sw_close == '0 && mrs_log.size() == 0,
          "switch went past the drain with work left");
    rank_pending <= '0;
    repeat (10) @(posedge clk);
    bus_idle <= 1'b1;
    repeat (10) @(posedge clk);
    check(sw_close == '0, "ranks closed before the read path drained");
    rd_idle <= 1'b1;
    expect_switch("drain", 1'b1, 1'b1, 2);
    check(open_banks == '0, "a rank was left open");

    // A rank in self-refresh and one in power-down are woken, not closed
    sref_set  <= 2'b01;
    pdown_set <= 2'b10;
    @(posedge clk);
    sref_set  <= '0;
    pdown_set <= '0;
    set_prog(1'b0, 1'b0);
    expect_switch("sleeping ranks", 1'b0, 1'b0, 2);

    // A second write during the switch runs a second switch
    set_prog(1'b1, 1'b0);
    while (mrs_log.size() == 0) @(posedge clk);
    set_prog(1'b0, 1'b1);
    while (!(wr_active && !rd_active)) @(posedge clk);
    check(busy, "admission released between two switches");
    while (busy) @(posedge clk);
    check(!wr_active && rd_active, "second switch did not apply the new target");
    check(mrs_log.size() == 8, $sformatf("two switches wrote %0d MRs, expected 8", mrs_log.size()));
    mrs_log.delete();

    // An MR_CMD write in the same cycle as the switch's own is not lost
    set_prog(1'b1, 1'b1);
    do @(negedge clk); while (u_switch.state_q != u_switch.S_MR_GO);
    fw_go = 1'b1;
    @(negedge clk);
    fw_go = 1'b0;
    while (busy) @(posedge clk);
    check(mrs_log.size() == 5, $sformatf(
          "%0d MR writes with a firmware write, expected 5", mrs_log.size()));
    check(mrs_log.size() > 0 && mrs_log[0].mr == 3, "firmware MR write not issued first");
    mrs_log.delete();

    // PHY mastership delays the MR writes and keeps admission held
    phymstr_req <= 1'b1;
    repeat (20) @(posedge clk);
    check(phymstr_ack, "PHY master not granted");
    set_prog(1'b0, 1'b0);
    repeat (200) @(posedge clk);
    check(busy && mrs_log.size() == 0, "MR write during PHY mastership");
    phymstr_req <= 1'b0;
    expect_switch("PHY mastership", 1'b0, 1'b0, 2);

    // A PHY master request in each step of a switch, a write waiting in the
    // MR path included, is granted once the preparation has refreshed every
    // rank. The switch then checks the precharge again and goes on with the
    // MR write it had reached.
    for (int point = 0; point < MSTR_POINTS; point++) begin
      automatic bit wr = !point[0];
      automatic int start;
      automatic int granted;
      automatic int writes_at_grant;
      set_prog(wr, 1'b1);
      start = cycle;
      do @(negedge clk); while (!mstr_point(point, cycle - start) && busy && cycle - start < 5000);
      check(busy, $sformatf("%s: switch ended before the request", mstr_point_name(point)));
      phymstr_req = 1'b1;
      while (!phymstr_ack && cycle - start < 5000) @(posedge clk);
      granted = cycle;
      check(phymstr_ack, $sformatf("%s: PHY master request never granted", mstr_point_name(point)));
      writes_at_grant = mrs_log.size();
      repeat (int'($urandom_range(60, 20))) begin
        @(posedge clk);
        check(sw_close == '0, $sformatf("%s: switch closes a rank during the mastership",
                                        mstr_point_name(point)));
      end
      check(mrs_log.size() == writes_at_grant, $sformatf("%s: MR write during the mastership",
                                                         mstr_point_name(point)));
      phymstr_req <= 1'b0;
      close_owed = 1'b1;
      close_checked = 1'b0;
      expect_switch(mstr_point_name(point), wr, 1'b1, 2);
      check(!close_owed, $sformatf("%s: no MR write handed over after the mastership",
                                   mstr_point_name(point)));
      close_owed = 1'b0;
      $display("%s: granted after %0d cycles", mstr_point_name(point), granted - start);
    end

    // A forced refresh that falls due in any step goes between the steps
    for (int step = 0; step < 5; step++) begin
      automatic int refs_before = ref_count;
      automatic int r = step % 2;
      set_prog(step[0], 1'b1);
      open_set <= 2'b11;
      @(posedge clk);
      open_set <= '0;
      // Close, the first lookup and after each of the first three MR writes
      while (!((step < 2 && sw_close != '0) || (step >= 2 && mrs_log.size() >= step - 1)) &&
             busy)
        @(posedge clk);
      repeat (int'($urandom_range(3))) @(posedge clk);
      ref_asked[r]++;
      expect_switch($sformatf("forced refresh in step %0d", step), step[0], 1'b1, 2);
      check(ref_count > refs_before, $sformatf("step %0d: forced refresh never went", step));
      check(ref_worst <= REF_WAIT_MAX, $sformatf(
            "step %0d: forced refresh waited %0d cycles, at most %0d", step, ref_worst, REF_WAIT_MAX));
      while (ref_forced != '0) @(posedge clk);
    end
    $display("forced refresh during a switch: %0d refreshes, worst wait %0d cycles", ref_count,
             ref_worst);

    // One rank
    rank_cfg <= 2'b01;
    set_prog(1'b1, 1'b0);
    expect_switch("one rank", 1'b1, 1'b0, 1);
    rank_cfg <= 2'b11;

    // A CL without a code keeps the table bits
    base_cl  <= 6'd40;
    set_prog(1'b0, 1'b1);
    expect_switch("CL without a code", 1'b0, 1'b1, 2);

    // Every CL of the MR0 code table, each through one switch
    for (int cl = 9; cl <= 32; cl++) begin
      automatic bit wr = (cl % 2 == 1);
      base_cl <= 6'(cl);
      set_prog(wr, 1'b1);
      expect_switch($sformatf("CL %0d", cl), wr, 1'b1, 2);
    end
    base_cl <= 6'd22;

    // A new initialization abandons the switch, a core reset clears it
    set_prog(1'b1, 1'b1);
    while (mrs_log.size() == 0) @(posedge clk);
    init_done <= 1'b0;
    init_busy <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    check(!busy && !hold && sw_close == '0, "switch not abandoned by initialization");
    init_busy <= 1'b0;
    init_done <= 1'b1;
    while (mrs_log.size() < 2) @(posedge clk);
    mrs_log.delete();
    while (busy) @(posedge clk);
    check(wr_active && rd_active, "switch after initialization did not finish");
    mrs_log.delete();
    set_prog(1'b0, 1'b0);
    repeat (30) @(posedge clk);
    rst_n <= 1'b0;
    wr_prog <= 1'b0;
    rd_prog <= 1'b0;
    init_done <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check(!busy && !wr_active && !rd_active, "core reset left the switch running");

    $display("dbi unit test seed %0d: %0d checks, %0d errors", seed, checks, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  initial begin
    #(TIMEOUT * 10);
    $display("FAIL: watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
