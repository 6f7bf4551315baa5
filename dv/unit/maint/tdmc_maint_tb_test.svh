// ============================================================================
// tdmc_maint_tb_test.svh : directed and random test sequence
// ============================================================================

  // ==========================================================================
  // Configuration
  // ==========================================================================
  function automatic cfg_t base_cfg();
    cfg_t c;
    c = '0;
    c.timing.cl       = 6'd22;
    c.timing.cwl      = 6'd16;
    c.timing.t_ras    = 8'd52;
    c.timing.t_rtp    = 8'd12;
    c.timing.t_wr     = 8'd24;
    c.timing.t_rp     = 8'd22;
    c.timing.t_xp     = 8'd10;
    c.timing.t_rfc    = 11'd160;
    c.timing.t_xpr    = 11'd176;
    c.timing.t_zqcs   = 10'd128;
    c.timing.t_zqinit = 11'd256;
    c.timing.t_refi   = 16'(REFI_NCK);
    c.geom.two_ranks  = 1'b1;

    c.refresh.ref_en       = 1'b1;
    c.refresh.postpone_max = 4'(POSTPONE);
    c.refresh.pullin_max   = 4'(PULLIN);

    c.init.reset_cycles = 20'd40;
    c.init.cke_cycles   = 20'd30;
    c.init.mr_table[0]  = '{valid: 1'b1, rank_mask: 2'b11, mr: 3'd3, value: 14'h0000, wait_cycles: 12'd0};
    c.init.mr_table[1]  = '{valid: 1'b1, rank_mask: 2'b11, mr: 3'd6, value: 14'h1c3f, wait_cycles: 12'd12};
    c.init.mr_table[3]  = '{valid: 1'b1, rank_mask: 2'b01, mr: 3'd5, value: 14'h1400, wait_cycles: 12'd3};
    c.init.mr_table[4]  = '{valid: 1'b0, rank_mask: 2'b11, mr: 3'd7, value: 14'h3fff, wait_cycles: 12'd0};
    c.init.mr_table[6]  = '{valid: 1'b1, rank_mask: 2'b10, mr: 3'd1, value: 14'h0301, wait_cycles: 12'd20};
    c.init.mr_table[15] = '{valid: 1'b1, rank_mask: 2'b11, mr: 3'd0, value: 14'h0a50, wait_cycles: 12'd5};

    c.dfi.odt_wr_map  = '{2'b11, 2'b01};
    c.dfi.odt_rd_map  = '{2'b01, 2'b10};
    c.dfi.phyupd_resp = 12'd4;

    // Register reset values
    c.timing.t_cksre       = 8'd16;
    c.timing.t_cksrx       = 8'd16;
    c.dfi.ctrlupd_min      = 8'd16;
    c.dfi.ctrlupd_max      = 12'd1023;
    c.dfi.phymstr_max      = '{4'd8, 4'd4, 4'd2, 4'd1};
    c.refresh.zq_limit     = 16'd4096;
    c.refresh.zq_guard     = 12'd512;
    return c;
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic pulse_init_start();
    @(posedge clk);
    ccmd.init_start <= 1'b1;
    @(posedge clk);
    ccmd.init_start <= 1'b0;
  endtask

  task automatic run_init();
    int guard;
    pulse_init_start();
    wait_cycles(1);
    guard = 0;
    while (!init_done && !init_error && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    `CHECK(init_done && !init_error, "initialization did not complete")
    wait_cycles(2);
  endtask

  task automatic set_traffic(bit t0, bit t1, bit top0, bit top1);
    traffic[0] <= t0;
    traffic[1] <= t1;
    top[0] <= top0;
    top[1] <= top1;
  endtask

  task automatic random_traffic(int cycles);
    int left;
    left = cycles;
    while (left > 0) begin
      int span;
      span = $urandom_range(500, 30);
      set_traffic(1'($urandom), 1'($urandom), ($urandom_range(3) == 0),
                  ($urandom_range(3) == 0));
      wait_cycles(span);
      left -= span;
    end
  endtask

  task automatic wait_for_sref(logic [1:0] ranks);
    int guard;
    guard = 0;
    while ((rank_sref[1:0] & ranks) != ranks && guard < 8 * REFI_CYC) begin
      @(posedge clk);
      guard++;
    end
    `CHECK((rank_sref[1:0] & ranks) == ranks, "self-refresh not entered")
  endtask

  task automatic wait_for_ctrlupd(int total);
    int guard;
    guard = 0;
    while ((ctrlupd_total < total || dfi_ctrlupd_req) && guard < 8000) begin
      @(posedge clk);
      guard++;
    end
    `CHECK(ctrlupd_total >= total && !dfi_ctrlupd_req, "controller update not completed")
    wait_cycles(2);
  endtask

  // Hold a PHY master request for hold cycles after its grant
  task automatic phymstr_hold(logic [1:0] kind, logic [1:0] cs, bit sel, int hold);
    int guard;
    wait_cycles($urandom_range(100, 10));
    dfi_phymstr_type <= kind;
    dfi_phymstr_cs_state <= cs;
    dfi_phymstr_state_sel <= sel;
    dfi_phymstr_req <= 1'b1;
    guard = 0;
    while (!dfi_phymstr_ack && guard < 6000) begin
      @(posedge clk);
      guard++;
    end
    `CHECK(dfi_phymstr_ack, $sformatf("PHY master type %0d sel %0d not acknowledged", kind, sel))
    wait_cycles(hold);
    dfi_phymstr_req <= 1'b0;
    wait_cycles(2);
  endtask

  task automatic apply_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    rst_n <= 1'b1;
  endtask

  // Raise a PHY update request, wait for its acknowledge and hold it
  task automatic phyupd_hold(string what, int hold);
    int guard;
    dfi_phyupd_req <= 1'b1;
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
    end while (!dfi_phyupd_ack && guard < 3000);
    `CHECK(dfi_phyupd_ack, $sformatf("%s: PHY update not acknowledged", what))
    wait_cycles(hold);
    dfi_phyupd_req <= 1'b0;
    wait_cycles(2);
  endtask

  // MR writes on the pins while the DBI switch runs, in order
  int switch_mrs[$];

  always @(posedge clk) begin
    if (rst_n && u_init.u_dbi_switch.busy && pin_cs(3) != 0 && pin_rcw(3) == 3'b000) begin
      for (int r = 0; r < RANKS; r++) begin
        if (pin_cs(3)[r]) switch_mrs.push_back(10 * r + int'({dfi_bg[3*BG_W], dfi_bank[3*BA_W+:BA_W]}));
      end
    end
  end

  // Requests a DBI switch and a PHY mastership at the point named, and
  // checks the grant and the MR writes of the switch
  task automatic phymstr_in_switch(int point);
    int guard;
    int start;
    string what;
    what = $sformatf("PHY master at switch point %0d", point);
    switch_mrs.delete();
    @(posedge clk);
    cfg.misc.wr_dbi_en <= !cfg.misc.wr_dbi_en;
    cfg.misc.rd_dbi_en <= !cfg.misc.rd_dbi_en;
    start = cyc;
    // Points 0 to 8 count cycles from the CTRL change, the others wait for a
    // step of the switch or of the MR path
    do begin
      @(negedge clk);
    end while (!(point <= 8 ? (cyc - start >= point) :
                 point == 9 ? (u_init.u_dbi_switch.state_q == u_init.u_dbi_switch.S_MR_LOOKUP) :
                 point == 10 ? (u_init.u_dbi_switch.state_q == u_init.u_dbi_switch.S_MR_WAIT) :
                 point == 11 ? (u_init.u_hs.state_q == u_init.u_hs.H_MRW_CLOSE) :
                 (u_init.u_hs.state_q == u_init.u_hs.H_MRW_ISSUE && switch_mrs.size() == 1)) &&
             cyc - start < 2000);
    dfi_phymstr_type = 2'd0;
    dfi_phymstr_cs_state = 2'b00;
    dfi_phymstr_state_sel = 1'b0;
    dfi_phymstr_req = 1'b1;
    guard = 0;
    while (!dfi_phymstr_ack && guard < 6000) begin
      @(posedge clk);
      guard++;
    end
    `CHECK(dfi_phymstr_ack, $sformatf("%s: not acknowledged", what))
    wait_cycles($urandom_range(100, 20));
    dfi_phymstr_req <= 1'b0;
    guard = 0;
    while (u_init.u_dbi_switch.busy && guard < 6000) begin
      @(posedge clk);
      guard++;
    end
    `CHECK(!u_init.u_dbi_switch.busy, $sformatf("%s: DBI switch did not finish", what))
    wait_cycles(2);
    `CHECK(switch_mrs.size() == 2 * rank_count(), $sformatf("%s: %0d MR writes in the switch", what,
                                                            switch_mrs.size()))
    for (int k = 0; k < switch_mrs.size(); k++) begin
      `CHECK(switch_mrs[k] == 10 * (k / 2) + ((k % 2 == 0) ? 0 : 5),
             $sformatf("%s: switch MR write %0d is MR%0d to rank %0d", what, k, switch_mrs[k] % 10,
                       switch_mrs[k] / 10))
    end
    `CHECK(u_init.wr_dbi_active == cfg.misc.wr_dbi_en && u_init.rd_dbi_active == cfg.misc.rd_dbi_en,
           $sformatf("%s: active DBI enables not switched", what))
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int seed = 1;
  int base_forced[RANKS];
  int base_late[RANKS];

  initial begin
    int guard;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    $display("tdmc_maint_tb seed %0d", seed);
    cfg = base_cfg();
    ccmd = '0;
    prof_hold = '0;
    insert_valid = 1'b0;
    insert_entry = '0;
    dfi_phymstr_req = 1'b0;
    dfi_phymstr_cs_state = '0;
    dfi_phymstr_state_sel = 1'b0;
    dfi_phymstr_type = '0;
    dfi_phyupd_req = 1'b0;
    for (int r = 0; r < RANKS; r++) begin
      traffic[r] = 1'b0;
      top[r] = 1'b0;
      refs_seen[r] = 0;
      forced_refs[r] = 0;
      late_blocks[r] = 0;
      zq_seen[r] = 0;
      pdown_cycles[r] = 0;
      sre_seen[r] = 0;
      pde_seen[r] = 0;
    end

    // Reset and initialization
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(10);
    `CHECK(!init_done && !dram_reset_n, "state before initialization")
    run_init();
    `CHECK(init_runs == 1, "initialization order not observed")

    // Random traffic with refresh, postponement and pull-in
    random_traffic(6 * REFI_CYC);
    `CHECK(refs_seen[0] >= 2 && refs_seen[1] >= 2, "too few refreshes under random traffic")

    // Top-class traffic on rank 0 through forced windows
    base_forced[0] = forced_refs[0];
    base_late[0] = late_blocks[0];
    set_traffic(1, 0, 1, 0);
    wait_cycles((POSTPONE + 3) * REFI_CYC);
    `CHECK(forced_refs[0] > base_forced[0], "no forced refresh under top-class traffic")
    `CHECK(late_blocks[0] > base_late[0], "block was not deferred to the last moment")

    // Ordinary traffic on both ranks, forced windows back to back
    base_forced[0] = forced_refs[0];
    base_forced[1] = forced_refs[1];
    set_traffic(1, 1, 0, 0);
    wait_cycles((POSTPONE + 3) * REFI_CYC);
    `CHECK(forced_refs[0] > base_forced[0] || forced_refs[1] > base_forced[1],
           "no forced refresh on busy ranks")
    `CHECK(paired_refs > 0, "busy ranks not refreshed in one window")

    // ZQ calibration with controller updates
    cfg.refresh.zq_en <= 1'b1;
    cfg.refresh.zq_interval <= 16'd1;
    cfg.dfi.ctrlupd_en <= 1'b1;
    random_traffic(5000);
    `CHECK(zq_seen[0] >= 2 && zq_seen[1] >= 2, "too few ZQCS")
    `CHECK(ctrlupd_total >= 2, "too few controller updates")

    // An update the PHY acknowledges for longer than a refresh can wait gives
    // way at the last moment of the forced window, and every REF stays in time
    base_forced[0] = ctrl_cut;
    cfg.dfi.ctrlupd_max <= 12'd4095;
    ctrlupd_ack_len = 1 << 30;
    ctrlupd_ack_tail = 10;
    set_traffic(1, 1, 1, 1);
    wait_cycles(6 * 1024);
    `CHECK(ctrl_cut > base_forced[0], "no controller update gave way to a forced refresh")
    ctrlupd_ack_len = 20;
    ctrlupd_ack_tail = 0;
    cfg.dfi.ctrlupd_max <= 12'd1023;
    set_traffic(0, 0, 0, 0);
    wait_cycles(2000);

    // Power-down and self-refresh
    cfg.refresh.zq_en <= 1'b0;
    cfg.refresh.pd_en <= 1'b1;
    cfg.refresh.pd_idle <= 12'd20;
    set_traffic(0, 0, 0, 0);
    base_forced[0] = pdown_cycles[0];
    base_forced[1] = pdown_cycles[1];
    wait_cycles(400);
    `CHECK(pde_seen[0] >= 1 && pde_seen[1] >= 1, "no power-down entry")
    `CHECK(pdown_cycles[0] > base_forced[0] + 100 && pdown_cycles[1] > base_forced[1] + 100,
           "ranks not reported in power-down")
    set_traffic(1, 0, 0, 0);
    wait_cycles(200);
    set_traffic(0, 0, 0, 0);
    cfg.refresh.sr_en <= 1'b1;
    cfg.refresh.sr_idle <= 16'd2;
    guard = 0;
    while (!(rank_sref[0] && rank_sref[1]) && guard < 6 * REFI_CYC) begin
      @(posedge clk);
      guard++;
    end
    wait_cycles(2);
    `CHECK(sre_seen[0] >= 1 && sre_seen[1] >= 1, "no self-refresh entry")
    wait_cycles(3 * REFI_CYC);
    `CHECK(rank_sref[0] && rank_sref[1], "self-refresh left without a request")
    set_traffic(1, 1, 0, 0);
    wait_cycles(300);
    `CHECK(!rank_sref[0] && !rank_sref[1], "self-refresh not left on a request")
    cfg.refresh.sr_en <= 1'b0;
    cfg.refresh.pd_en <= 1'b0;
    random_traffic(2 * REFI_CYC);

    // Profiler hold on rank 1
    set_traffic(1, 0, 0, 0);
    prof_hold[1] <= 1'b1;
    wait_cycles(3 * REFI_CYC);
    prof_hold[1] <= 1'b0;
    random_traffic(2 * REFI_CYC);

    // PHY update, PHY master and MR write under traffic
    set_traffic(1, 1, 0, 0);
    for (int i = 0; i < 4; i++) begin
      wait_cycles($urandom_range(200, 20));
      dfi_phyupd_req <= 1'b1;
      guard = 0;
      while (!dfi_phyupd_ack && guard < 500) begin
        @(posedge clk);
        guard++;
      end
      wait_cycles($urandom_range(30, 2));
      dfi_phyupd_req <= 1'b0;
    end
    `CHECK(phyupd_acks == 4, "PHY update requests not acknowledged")
    cfg.dfi.phymstr_en <= 1'b1;
    for (int i = 0; i < 3; i++) begin
      wait_cycles($urandom_range(200, 20));
      dfi_phymstr_req <= 1'b1;
      guard = 0;
      while (!dfi_phymstr_ack && guard < 500) begin
        @(posedge clk);
        guard++;
      end
      wait_cycles($urandom_range(60, 10));
      dfi_phymstr_req <= 1'b0;
    end
    `CHECK(phymstr_acks == 3, "PHY master requests not acknowledged")
    for (int i = 0; i < 3; i++) begin
      logic [MR_VALUE_W-1:0] value;
      logic [2:0] mr;
      logic [1:0] mask;
      value = MR_VALUE_W'($urandom);
      mr = 3'($urandom);
      mask = 2'($urandom_range(3, 1));
      @(posedge clk);
      ccmd.mr_go <= 1'b1;
      ccmd.mr_rank_mask <= mask;
      ccmd.mr_num <= mr;
      ccmd.mr_value <= value;
      @(posedge clk);
      ccmd.mr_go <= 1'b0;
      guard = 0;
      while (!pin_mrs && guard < 500) begin
        @(posedge clk);
        guard++;
      end
      `CHECK(pin_mrs && pin_mrs_value == value && pin_mrs_mr == mr && pin_mrs_ranks == mask,
             "run-time MR write")
      wait_cycles(2);
      `CHECK(!mr_busy, "mr_busy after the MR write")
    end

    // A PHY update request during a controller update, or while it waits,
    // holds every command from the cycle it is seen and is acknowledged
    // after the controller update
    $display("[%0d] PHY update during a controller update", cyc);
    cfg.refresh.zq_en <= 1'b1;
    cfg.refresh.zq_interval <= 16'd1;
    cfg.dfi.ctrlupd_en <= 1'b1;
    cfg.dfi.ctrlupd_min <= 8'd8;
    cfg.dfi.ctrlupd_max <= 12'd100;
    ctrlupd_ack_delay = 2;
    ctrlupd_ack_len = 1 << 30;
    set_traffic(1, 1, 0, 0);
    for (int i = 0; i < 8; i++) begin
      guard = 0;
      if (i % 4 == 3) begin
        while (u_init.u_hs.state_q != u_init.u_hs.H_CTRL_WAIT && guard < 4000) begin
          @(posedge clk);
          guard++;
        end
      end else begin
        while (!dfi_ctrlupd_req && guard < 4000) begin
          @(posedge clk);
          guard++;
        end
        wait_cycles((i % 4 == 2) ? 100 : $urandom_range(30, 0));
      end
      `CHECK(guard < 4000, "no controller update for a PHY update to meet")
      phyupd_hold("PHY update in a controller update", $urandom_range(30, 2));
    end
    ctrlupd_ack_delay = 5;
    ctrlupd_ack_len = 20;
    cfg.refresh.zq_en <= 1'b0;
    set_traffic(0, 0, 0, 0);
    wait_cycles(500);
    cfg.dfi.ctrlupd_min <= 8'd16;
    cfg.dfi.ctrlupd_max <= 12'd1023;

    // A PHY update request while a run-time MR write waits for the tRFC of
    // a REF holds the MR write until it drops
    $display("[%0d] PHY update during a run-time MR write", cyc);
    for (int r = 0; r < RANKS; r++) begin
      guard = 0;
      while (!pin_ref[r] && guard < 4 * REFI_CYC) begin
        @(posedge clk);
        guard++;
      end
      `CHECK(pin_ref[r], "no REF for an MR write to meet")
      ccmd.mr_go <= 1'b1;
      ccmd.mr_rank_mask <= MAX_RANKS'(1) << r;
      ccmd.mr_num <= 3'd3;
      ccmd.mr_value <= '0;
      @(posedge clk);
      ccmd.mr_go <= 1'b0;
      // Seen while the MR path closes the rank, or while it waits for tRFC
      do @(negedge clk);
      while (u_init.u_hs.state_q != (r == 0 ? u_init.u_hs.H_MRW_ISSUE : u_init.u_hs.H_MRW_CLOSE));
      phyupd_hold("PHY update in an MR write", $urandom_range(30, 2));
      guard = 0;
      while (!pin_mrs && guard < 500) begin
        @(posedge clk);
        guard++;
      end
      `CHECK(pin_mrs && pin_mrs_ranks == MAX_RANKS'(1) << r && pin_mrs_mr == 3'd3,
             "MR write not issued after the PHY update")
      wait_cycles(2);
    end

    // A PHY master request in each step of a DBI switch
    $display("[%0d] PHY master during a DBI switch", cyc);
    wait_cycles(100);
    for (int point = 0; point < 13; point++) phymstr_in_switch(point);
    random_traffic(REFI_CYC);

    // Core reset in mid-traffic, then a second initialization
    random_traffic(700);
    apply_reset(3);
    wait_cycles(3);
    `CHECK(!init_done && !maint_ref.req && !maint_init.req, "state after reset")
    run_init();
    random_traffic(3 * REFI_CYC);

    // Initialization started again while running, one rank configured
    cfg.geom.two_ranks <= 1'b0;
    set_traffic(1, 0, 0, 0);
    wait_cycles(50);
    run_init();
    `CHECK(init_runs == 3, $sformatf("repeated initialization not observed (%0d runs)", init_runs))
    random_traffic(3 * REFI_CYC);
    cfg.geom.two_ranks <= 1'b1;
    set_traffic(0, 0, 0, 0);

    // First ZQCS a whole interval after initialization
    cfg.refresh.zq_en <= 1'b1;
    cfg.refresh.zq_interval <= 16'd2;
    run_init();
    base_forced[0] = zq_seen[0];
    wait_cycles(3 * 1024);
    `CHECK(zq_seen[0] > base_forced[0], "no ZQCS within three intervals of initialization")
    cfg.refresh.zq_en <= 1'b0;

    // Clock stop in self-refresh, then in precharge power-down
    $display("[%0d] clock stop", cyc);
    set_traffic(0, 0, 0, 0);
    cfg.refresh.sr_en <= 1'b1;
    cfg.refresh.sr_idle <= 16'd1;
    base_forced[0] = clk_stops;
    wait_for_sref(2'b11);
    wait_cycles(200);
    `CHECK(clk_stops > base_forced[0] && dfi_dram_clk_disable == '1,
           "clock not stopped with both ranks in self-refresh")
    base_forced[1] = stopped_exits;
    set_traffic(1, 0, 0, 0);
    wait_cycles(300);
    `CHECK(!rank_sref[0] && rank_sref[1] && dfi_dram_clk_disable == '0,
           "clock not restarted for a self-refresh exit")
    `CHECK(stopped_exits > base_forced[1], "no exit after a clock stop")
    set_traffic(1, 1, 0, 0);
    wait_cycles(300);
    cfg.refresh.sr_en <= 1'b0;
    cfg.refresh.pd_en <= 1'b1;
    cfg.refresh.pd_idle <= 12'd20;
    cfg.refresh.pd_clk_stop <= 1'b1;
    random_traffic(1500);
    set_traffic(0, 0, 0, 0);
    base_forced[0] = clk_stop_cycles;
    wait_cycles(600);
    `CHECK(clk_stop_cycles > base_forced[0] + 50,
           $sformatf("clock stopped %0d of 600 idle cycles in power-down", clk_stop_cycles - base_forced[0]))
    random_traffic(1500);
    cfg.refresh.pd_clk_stop <= 1'b0;
    set_traffic(1, 1, 0, 0);
    wait_cycles(200);
    base_forced[0] = clk_stop_cycles;
    base_forced[1] = pde_seen[0];
    set_traffic(0, 0, 0, 0);
    wait_cycles(600);
    `CHECK(pde_seen[0] > base_forced[1], "no power-down entry")
    `CHECK(clk_stop_cycles == base_forced[0], "clock stopped in power-down without PD_CLK_STOP")
    cfg.refresh.pd_en <= 1'b0;
    random_traffic(600);

    // Controller update: ignored, acknowledged, acknowledge held past MAX
    $display("[%0d] controller update", cyc);
    cfg.refresh.zq_en <= 1'b1;
    cfg.refresh.zq_interval <= 16'd1;
    cfg.dfi.ctrlupd_en <= 1'b1;
    cfg.dfi.ctrlupd_min <= 8'd9;
    cfg.dfi.ctrlupd_max <= 12'd60;
    set_traffic(1, 1, 0, 0);
    ctrlupd_ack_delay = -1;
    base_forced[0] = ctrlupd_total;
    wait_for_ctrlupd(base_forced[0] + 1);
    `CHECK(last_ctrl_len == 9, $sformatf("ignored update held %0d cycles", last_ctrl_len))
    ctrlupd_ack_delay = 3;
    ctrlupd_ack_len = 12;
    wait_for_ctrlupd(ctrlupd_total + 1);
    `CHECK(last_ctrl_len == 16, $sformatf("acknowledged update held %0d cycles", last_ctrl_len))
    ctrlupd_ack_len = 100000;
    wait_for_ctrlupd(ctrlupd_total + 1);
    `CHECK(last_ctrl_len == 60, $sformatf("update held %0d cycles against MAX 60", last_ctrl_len))
    ctrlupd_ack_delay = 5;
    ctrlupd_ack_len = 20;
    cfg.dfi.ctrlupd_en <= 1'b0;
    cfg.refresh.zq_en <= 1'b0;
    wait_cycles(200);

    // PHY master: credit pulled in for each type, then self-refresh by cs_state
    $display("[%0d] PHY master", cyc);
    for (int t = 0; t < 4; t++) begin
      phymstr_hold(2'(t), 2'b00, 1'b0, phymstr_credit(t) * REFI_CYC - 40);
      random_traffic(2 * REFI_CYC);
    end
    phymstr_hold(2'd1, 2'b10, 1'b1, REFI_CYC);
    wait_cycles(200);
    `CHECK(!rank_sref[1], "rank left in self-refresh after the PHY master request")
    base_forced[0] = clk_stops;
    phymstr_hold(2'd0, 2'b11, 1'b1, 300);
    `CHECK(clk_stops > base_forced[0], "clock not stopped with both ranks in self-refresh for the PHY")
    wait_cycles(300);
    `CHECK(!rank_sref[0] && !rank_sref[1], "ranks left in self-refresh after the PHY master request")

    // Run-time MR write to a rank in self-refresh wakes it
    set_traffic(0, 0, 0, 0);
    cfg.refresh.sr_en <= 1'b1;
    cfg.refresh.sr_idle <= 16'd1;
    wait_for_sref(2'b11);
    @(posedge clk);
    ccmd.mr_go <= 1'b1;
    ccmd.mr_rank_mask <= 2'b10;
    ccmd.mr_num <= 3'd2;
    ccmd.mr_value <= 14'h0123;
    @(posedge clk);
    ccmd.mr_go <= 1'b0;
    guard = 0;
    while (!pin_mrs && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    `CHECK(pin_mrs && pin_mrs_ranks == 2'b10 && pin_mrs_value == 14'h0123,
           "MR write to a rank in self-refresh not issued")
    cfg.refresh.sr_en <= 1'b0;
    random_traffic(REFI_CYC);

    // Self-refresh for the PHY on a rank held by the profiler
    $display("[%0d] PHY master on a held rank", cyc);
    prof_hold[1] <= 1'b1;
    phymstr_hold(2'd0, 2'b10, 1'b1, 200);
    prof_hold[1] <= 1'b0;
    random_traffic(REFI_CYC);

    // Initialization started during PHY mastership waits for the request to drop
    $display("[%0d] initialization during PHY mastership", cyc);
    set_traffic(1, 1, 0, 0);
    dfi_phymstr_type <= 2'd0;
    dfi_phymstr_cs_state <= 2'b00;
    dfi_phymstr_state_sel <= 1'b0;
    dfi_phymstr_req <= 1'b1;
    guard = 0;
    while (!dfi_phymstr_ack && guard < 3000) begin
      @(posedge clk);
      guard++;
    end
    `CHECK(dfi_phymstr_ack, "PHY master request not acknowledged")
    base_forced[0] = init_runs;
    pulse_init_start();
    wait_cycles(200);
    `CHECK(dfi_phymstr_ack && init_done && dfi_reset_n[0], "initialization ran during PHY mastership")
    dfi_phymstr_req <= 1'b0;
    guard = 0;
    while (init_runs == base_forced[0] && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    `CHECK(init_runs == base_forced[0] + 1, "held initialization did not run")
    wait_cycles(2);

    // ZQCS forced under a constant top-class stream
    $display("[%0d] forced ZQCS", cyc);
    cfg.refresh.zq_en <= 1'b1;
    cfg.refresh.zq_interval <= 16'd1;
    cfg.refresh.zq_limit <= 16'd700;
    cfg.refresh.zq_guard <= 12'd100;
    set_traffic(1, 1, 1, 1);
    base_forced[0] = forced_zqs[0];
    base_forced[1] = forced_zqs[1];
    wait_cycles(8000);
    `CHECK(forced_zqs[0] > base_forced[0] && forced_zqs[1] > base_forced[1],
           "no ZQCS under a constant top-class stream")
    cfg.refresh.zq_en <= 1'b0;
    set_traffic(0, 0, 0, 0);
    wait_cycles(400);

    // A top-class read that needs a row change in an open window lets the
    // REF go first, and one that hits the open row does not
    $display("[%0d] REF ahead of a top-class row change", cyc);
    set_traffic(1, 0, 1, 0);
    for (int hit = 1; hit >= 0; hit--) begin
      int bank;
      guard = 0;
      bank  = -1;
      while (guard < 20 * REFI_CYC) begin
        @(posedge clk);
        guard++;
        if (tb_window(0) && !maint_ref.block[0] && open_mask[0] != 0 &&
            next_tick[0] - cyc > LEAD_SPEC + 40) begin
          for (int b = 0; b < 16; b++) if (bank < 0 && open_mask[0][b]) bank = b;
          break;
        end
      end
      `CHECK(bank >= 0, "no open refresh window with a bank open on rank 0")
      if (bank >= 0) begin
        insert_entry <= '0;
        insert_entry.op <= OP_READ;
        insert_entry.cls <= CLASS_W'(CLASS_TOP);
        insert_entry.addr.rank <= '0;
        insert_entry.addr.bg <= BG_W'(bank >> 2);
        insert_entry.addr.ba <= BA_W'(bank);
        insert_entry.addr.row <= hit ? open_row[0][bank] : ~open_row[0][bank];
        insert_valid <= 1'b1;
        @(posedge clk);
        insert_valid <= 1'b0;
        wait_cycles(4);
        if (hit) begin
          `CHECK(!maint_ref.block[0], "REF moved ahead by a top-class row hit")
        end else begin
          `CHECK(maint_ref.block[0], "REF not moved ahead of a top-class row change")
        end
        while (maint_ref.block[0]) @(posedge clk);
      end
    end
    set_traffic(0, 0, 0, 0);
    wait_cycles(400);

    // PHY master response limit, flagged when the preparation runs past it
    cfg.dfi.phymstr_resp <= 16'd2;
    phymstr_hold(2'd0, 2'b00, 1'b0, 20);
    `CHECK(phymstr_late, "PHY master preparation past PHYMSTR_RESP not flagged")
    cfg.dfi.phymstr_resp <= 16'd2000;
    phymstr_hold(2'd0, 2'b00, 1'b0, 20);
    `CHECK(!phymstr_late, "PHYMSTR_RESP.LATE set within the response limit")
    wait_cycles(400);

    // DFI init timeout
    phy_init_never = 1'b1;
    pulse_init_start();
    guard = 0;
    while (!init_error && guard < (1 << 21)) begin
      @(posedge clk);
      guard++;
    end
    `CHECK(init_error && !init_done, "no initialization error without dfi_init_complete")
    `CHECK(guard >= (1 << 20) - 10, "initialization timeout shorter than 2^20 cycles")

    $display("refreshes %0d/%0d forced %0d/%0d late blocks %0d zq %0d/%0d ctrlupd %0d sre %0d/%0d pde %0d/%0d cmd cycles %0d",
             refs_seen[0], refs_seen[1], forced_refs[0], forced_refs[1], late_blocks[0],
             zq_seen[0], zq_seen[1], ctrlupd_total, sre_seen[0], sre_seen[1], pde_seen[0],
             pde_seen[1], n_cmd_checked);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #50ms;
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end
