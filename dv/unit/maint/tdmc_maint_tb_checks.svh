// ============================================================================
// tdmc_maint_tb_checks.svh : DFI decoder and maintenance rule checks
// ============================================================================

  // ==========================================================================
  // Pin decode helpers
  // ==========================================================================
  function automatic logic [DFI_ADDR_W-1:0] pin_addr(int p);
    return dfi_address[p*DFI_ADDR_W+:DFI_ADDR_W];
  endfunction

  function automatic logic [MAX_RANKS-1:0] pin_cs(int p);
    return ~dfi_cs_n[p*MAX_RANKS+:MAX_RANKS];
  endfunction

  function automatic logic [3:0] pin_bank(int p);
    return {dfi_bg[p*BG_W+:BG_W], dfi_bank[p*BA_W+:BA_W]};
  endfunction

  // RAS_n, CAS_n, WE_n
  function automatic logic [2:0] pin_rcw(int p);
    logic [DFI_ADDR_W-1:0] a;
    a = pin_addr(p);
    return {a[16], a[15], a[14]};
  endfunction

  function automatic int ceil4(int v);
    return (v + 3) / 4;
  endfunction

  function automatic int rank_count();
    return cfg.geom.two_ranks ? 2 : 1;
  endfunction

  // ==========================================================================
  // Previous-cycle capture
  // ==========================================================================
  act_cmd_t prev_act;
  pre_cmd_t prev_pre;
  cas_cmd_t prev_cas;
  mnt_cmd_t prev_mnt;
  logic prev_reset_n;
  logic prev_rst_n = 1'b0;
  bit clocked = 1'b0;
  logic [DFI_PHASES-1:0]             prev_wr_en;
  logic [DFI_PHASES*DFI_DATA_W-1:0]  prev_wr_data;
  logic [DFI_PHASES*DFI_MASK_W-1:0]  prev_wr_mask;
  logic [DFI_PHASES*MAX_RANKS-1:0]   prev_wr_cs_n;
  logic [DFI_PHASES-1:0]             prev_rd_en;
  logic [DFI_PHASES*MAX_RANKS-1:0]   prev_rd_cs_n;
  bit exp_cke[RANKS];

  typedef struct {
    int nck;
    bit write;
    int rank;
  } cas_event_t;
  cas_event_t cas_events[$];

  // Pin-level events seen in this cycle, for the rule checks below
  bit pin_ref[RANKS];
  bit pin_zqcs[RANKS];
  bit pin_zqcl[RANKS];
  bit pin_mrs;
  bit pin_sre[RANKS];
  bit pin_srx[RANKS];
  bit pin_pde[RANKS];
  bit pin_pdx[RANKS];
  bit pin_cke_on[RANKS];
  bit rank_sref_tb[RANKS];
  bit pin_any_cmd;
  bit pin_cas;
  logic [MR_VALUE_W-1:0] pin_mrs_value;
  logic [2:0] pin_mrs_mr;
  logic [MAX_RANKS-1:0] pin_mrs_ranks;
  int n_cmd_checked = 0;

  task automatic check_pins();
    pin_mrs = 1'b0;
    pin_any_cmd = 1'b0;
    pin_cas = 1'b0;
    for (int r = 0; r < RANKS; r++) begin
      pin_ref[r] = 1'b0;
      pin_zqcs[r] = 1'b0;
      pin_zqcl[r] = 1'b0;
      pin_sre[r] = 1'b0;
      pin_srx[r] = 1'b0;
      pin_pde[r] = 1'b0;
      pin_pdx[r] = 1'b0;
    end

    if (!clocked) begin
      clocked = 1'b1;
    end else if (!prev_rst_n) begin
      // Reset values
      `CHECK(dfi_cs_n == '1 && dfi_cke == '0 && dfi_reset_n == '0 && dfi_odt == '0 &&
             dfi_act_n == '1 && dfi_wrdata_en == '0 && dfi_rddata_en == '0 &&
             dfi_dram_clk_disable == '0, "DFI outputs not at reset values during reset")
      for (int r = 0; r < RANKS; r++) exp_cke[r] = 1'b0;
      cas_events.delete();
    end else begin
      // ----------------------------------------------------------------------
      // Command slots
      // ----------------------------------------------------------------------
      for (int p = 0; p < DFI_PHASES; p++) begin
        if (p != PHASE_ACT) `CHECK(dfi_act_n[p], "ACT_n low outside phase 0")
        if (pin_cs(p) != 0) pin_any_cmd = 1'b1;
      end

      if (prev_act.valid) begin
        `CHECK(pin_cs(0) == (MAX_RANKS'(1) << prev_act.rank) && !dfi_act_n[0] &&
               pin_addr(0) == DFI_ADDR_W'(prev_act.row) &&
               pin_bank(0) == {prev_act.bg, prev_act.ba}, "ACT encoding")
      end else begin
        `CHECK(pin_cs(0) == 0 && dfi_act_n[0], "phase 0 not idle")
      end

      if (prev_pre.valid) begin
        `CHECK(pin_cs(1) == (MAX_RANKS'(1) << prev_pre.rank) && pin_rcw(1) == 3'b010 &&
               pin_addr(1)[10] == prev_pre.all &&
               (prev_pre.all || pin_bank(1) == {prev_pre.bg, prev_pre.ba}), "PRE encoding")
      end else begin
        `CHECK(pin_cs(1) == 0, "phase 1 not idle")
      end

      if (prev_cas.valid) begin
        pin_cas = 1'b1;
        `CHECK(pin_cs(2) == (MAX_RANKS'(1) << prev_cas.rank) &&
               pin_rcw(2) == {2'b10, !prev_cas.write} && pin_addr(2)[10] == prev_cas.ap &&
               pin_addr(2)[12] == 1'b1 && pin_addr(2)[9:0] == {prev_cas.col, 3'b000} &&
               pin_bank(2) == {prev_cas.bg, prev_cas.ba}, "CAS encoding")
      end else begin
        `CHECK(pin_cs(2) == 0, "phase 2 not idle")
      end

      if (prev_mnt.valid && prev_mnt.op inside {MNT_REF, MNT_SRE}) begin
        `CHECK(pin_cs(3) == prev_mnt.rank_mask && pin_rcw(3) == 3'b001, "REF/SRE encoding")
      end else if (prev_mnt.valid && prev_mnt.op == MNT_MRS) begin
        `CHECK(pin_cs(3) == prev_mnt.rank_mask && pin_rcw(3) == 3'b000 &&
               pin_addr(3)[13:0] == prev_mnt.value && pin_addr(3)[17] == 1'b0 &&
               dfi_bank[3*BA_W+:BA_W] == prev_mnt.mr[1:0] &&
               dfi_bg[3*BG_W+:BG_W] == {1'b0, prev_mnt.mr[2]}, "MRS encoding")
      end else if (prev_mnt.valid && prev_mnt.op inside {MNT_ZQCS, MNT_ZQCL}) begin
        `CHECK(pin_cs(3) == prev_mnt.rank_mask && pin_rcw(3) == 3'b110 &&
               pin_addr(3)[10] == (prev_mnt.op == MNT_ZQCL), "ZQ encoding")
      end else begin
        `CHECK(pin_cs(3) == 0, "phase 3 not idle")
      end

      // Decode the maintenance slot from the pins alone
      for (int r = 0; r < RANKS; r++) begin
        if (pin_cs(3)[r] && pin_rcw(3) == 3'b001) begin
          if (dfi_cke[3*MAX_RANKS+r]) pin_ref[r] = 1'b1;
          else pin_sre[r] = 1'b1;
        end
        if (pin_cs(3)[r] && pin_rcw(3) == 3'b110) begin
          if (pin_addr(3)[10]) pin_zqcl[r] = 1'b1;
          else pin_zqcs[r] = 1'b1;
        end
      end
      if (pin_cs(3) != 0 && pin_rcw(3) == 3'b000) begin
        pin_mrs = 1'b1;
        pin_mrs_value = pin_addr(3)[13:0];
        pin_mrs_mr = {dfi_bg[3*BG_W], dfi_bank[3*BA_W+:BA_W]};
        pin_mrs_ranks = pin_cs(3);
      end
      n_cmd_checked++;

      // ----------------------------------------------------------------------
      // CKE levels
      // ----------------------------------------------------------------------
      for (int r = 0; r < RANKS; r++) begin
        bit next;
        next = exp_cke[r];
        if (prev_mnt.valid && prev_mnt.rank_mask[r]) begin
          if (prev_mnt.op inside {MNT_CKE, MNT_PDX, MNT_SRX}) next = 1'b1;
          if (prev_mnt.op inside {MNT_PDE, MNT_SRE}) next = 1'b0;
        end
        if (!prev_reset_n) next = 1'b0;
        for (int p = 0; p < 3; p++) begin
          `CHECK(dfi_cke[p*MAX_RANKS+r] == (prev_reset_n ? exp_cke[r] : 1'b0), "CKE phase 0-2")
          if (!dfi_cke[p*MAX_RANKS+r]) `CHECK(!pin_cs(p)[r], "command to a rank with CKE low")
        end
        `CHECK(dfi_cke[3*MAX_RANKS+r] == next, "CKE phase 3")
        if (!exp_cke[r] && !next) `CHECK(!pin_cs(3)[r], "command to a rank with CKE low")
        if (exp_cke[r] && !next && !pin_sre[r]) pin_pde[r] = 1'b1;
        if (!exp_cke[r] && next) begin
          if (rank_sref_tb[r]) pin_srx[r] = 1'b1;
          else pin_pdx[r] = 1'b1;
        end
        pin_cke_on[r] = next;
        exp_cke[r] = next;
      end

      // ----------------------------------------------------------------------
      // ODT windows
      // ----------------------------------------------------------------------
      if (prev_cas.valid) begin
        cas_events.push_back('{nck: 4 * cyc + PHASE_CAS, write: prev_cas.write,
                               rank: int'(prev_cas.rank)});
      end
      while (cas_events.size() > 0 && cas_events[0].nck < 4 * cyc - 300) cas_events.pop_front();
      for (int r = 0; r < RANKS; r++) begin
        for (int p = 0; p < DFI_PHASES; p++) begin
          bit want;
          int x;
          int offset;
          want = 1'b0;
          x = 4 * cyc + p;
          offset = (cfg.timing.cl > cfg.timing.cwl) ? int'(cfg.timing.cl - cfg.timing.cwl) : 0;
          foreach (cas_events[i]) begin
            if (cas_events[i].write && cfg.dfi.odt_wr_map[cas_events[i].rank][r] &&
                x >= cas_events[i].nck && x < cas_events[i].nck + 6)
              want = 1'b1;
            if (!cas_events[i].write && cfg.dfi.odt_rd_map[cas_events[i].rank][r] &&
                x >= cas_events[i].nck + offset && x < cas_events[i].nck + offset + 6)
              want = 1'b1;
          end
          `CHECK(dfi_odt[p*MAX_RANKS+r] == want, $sformatf("ODT rank %0d phase %0d", r, p))
        end
      end

      // ----------------------------------------------------------------------
      // Data phases and reset
      // ----------------------------------------------------------------------
      `CHECK(dfi_wrdata_en == prev_wr_en && dfi_wrdata == prev_wr_data &&
             dfi_wrdata_mask == prev_wr_mask && dfi_wrdata_cs_n == prev_wr_cs_n,
             "write data phases not one register behind")
      `CHECK(dfi_rddata_en == prev_rd_en && dfi_rddata_cs_n == prev_rd_cs_n,
             "read enable phases not one register behind")
      `CHECK(dfi_reset_n == {4{prev_reset_n}}, "DRAM reset phases")
    end

    prev_rst_n   <= rst_n;
    prev_act     = cmd.act;
    prev_pre     = cmd.pre;
    prev_cas     = cmd.cas;
    prev_mnt     = cmd.mnt;
    prev_reset_n = dram_reset_n;
    prev_wr_en   = wr_en;
    prev_wr_data = wr_data;
    prev_wr_mask = wr_mask;
    prev_wr_cs_n = wr_cs_n;
    prev_rd_en   = rd_en;
    prev_rd_cs_n = rd_cs_n;
  endtask

  // ==========================================================================
  // Initialization order
  // ==========================================================================
  typedef struct {
    bit zq;
    int rank_mask;
    int mr;
    int value;
    int wait_after;
  } init_step_t;
  init_step_t init_steps[$];
  int init_step_idx;
  bit init_watch = 1'b0;
  int reset_low_t;
  int reset_high_t;
  int cke_high_t;
  int last_step_t;
  int last_step_wait;
  int init_runs = 0;
  bit prev_pin_reset;
  bit prev_init_start;

  task automatic init_expect();
    init_steps.delete();
    for (int i = 0; i < MR_TABLE_DEPTH; i++) begin
      mr_entry_t e;
      e = cfg.init.mr_table[i];
      if (e.valid && (e.rank_mask & (cfg.geom.two_ranks ? 2'b11 : 2'b01)) != 0) begin
        init_steps.push_back('{zq: 1'b0, rank_mask: int'(e.rank_mask &
                                (cfg.geom.two_ranks ? 2'b11 : 2'b01)), mr: int'(e.mr),
                               value: int'(e.value), wait_after: int'(e.wait_cycles)});
      end
    end
    for (int r = 0; r < rank_count(); r++) begin
      init_steps.push_back('{zq: 1'b1, rank_mask: 1 << r, mr: 0, value: 0,
                             wait_after: ceil4(int'(cfg.timing.t_zqinit))});
    end
    init_step_idx = 0;
  endtask

  task automatic check_init();
    if (rst_n && ccmd.init_start) begin
      init_expect();
      init_watch = 1'b1;
      reset_low_t = -1;
      reset_high_t = -1;
      cke_high_t = -1;
    end else if (init_watch && prev_rst_n) begin
      bit pin_rst;
      pin_rst = dfi_reset_n[0];
      if (prev_pin_reset && !pin_rst) reset_low_t = cyc;
      if (!prev_pin_reset && pin_rst && reset_low_t >= 0) begin
        reset_high_t = cyc;
        `CHECK(cyc - reset_low_t >= int'(cfg.init.reset_cycles), "DRAM reset too short")
      end
      if (!pin_rst || cke_high_t < 0) begin
        `CHECK(dfi_cs_n == '1 || reset_high_t < 0 && pin_rst,
               "command while DRAM reset or CKE low in initialization")
      end
      if (reset_high_t >= 0 && cke_high_t < 0 && dfi_cke[3*MAX_RANKS]) begin
        cke_high_t = cyc;
        last_step_t = cyc;
        last_step_wait = ceil4(int'(cfg.timing.t_xpr));
        `CHECK(cyc - reset_high_t >= int'(cfg.init.cke_cycles), "CKE raised too early")
        `CHECK(dfi_cke[3*MAX_RANKS+1] == cfg.geom.two_ranks, "CKE rank set")
      end
      if (cke_high_t >= 0 && pin_any_cmd) begin
        bit is_zq;
        is_zq = pin_zqcl[0] || (RANKS > 1 && pin_zqcl[RANKS-1]);
        `CHECK(pin_mrs || is_zq, "unexpected command during initialization")
        if (init_step_idx >= init_steps.size()) begin
          `CHECK(0, "more initialization commands than expected")
        end else begin
          init_step_t s;
          s = init_steps[init_step_idx];
          `CHECK(cyc - last_step_t >= last_step_wait, "initialization step too early")
          if (s.zq) begin
            `CHECK(is_zq && pin_cs(3) == MAX_RANKS'(s.rank_mask), "ZQCL order or rank")
          end else begin
            `CHECK(pin_mrs && int'(pin_mrs_ranks) == s.rank_mask && int'(pin_mrs_mr) == s.mr &&
                   int'(pin_mrs_value) == s.value, "MR table order or content")
          end
          last_step_t = cyc;
          last_step_wait = s.wait_after;
          init_step_idx++;
        end
      end
      if (dfi_init_start && !prev_init_start) begin
        `CHECK(init_step_idx == init_steps.size(), "DFI init before every MR and ZQCL step")
        `CHECK(cyc - last_step_t >= last_step_wait, "DFI init before tZQinit")
      end
      if (dfi_init_start) `CHECK(!init_done, "init_done with dfi_init_start high")
      // A start held behind a PHY handshake leaves init_done high until the
      // handshake ends and DRAM reset is asserted
      if (init_done && reset_low_t >= 0) begin
        `CHECK(init_step_idx == init_steps.size() && cke_high_t >= 0,
               "initialization finished with steps missing")
        init_watch = 1'b0;
        init_runs++;
      end
    end
    if (!rst_n) init_watch = 1'b0;
    prev_pin_reset = dfi_reset_n[0];
    prev_init_start = dfi_init_start;
  endtask

  // ==========================================================================
  // Refresh bookkeeping from the pins
  // ==========================================================================
  // The interval counter starts when init_done rises and restarts at SRX.
  // Tick k falls refi - 1 cycles after that start plus (k - 1) intervals.
  int  next_tick[RANKS];
  int  tb_debt[RANKS];
  int  tb_gap[RANKS];
  int  last_ref_pin[RANKS];
  bit  rank_live[RANKS];
  bit  hold_missed[RANKS];
  int  refs_seen[RANKS];
  int  forced_refs[RANKS];
  int  late_blocks[RANKS];
  int  last_forced_ref[RANKS];
  int  window_low_top[RANKS];
  int  last_ref_at[RANKS];
  int  pair_wait[RANKS];
  int  paired_refs = 0;
  int  pdown_cycles[RANKS];
  int  hold_start[RANKS];
  int  ready_t[RANKS];
  bit  tb_ref_first[RANKS] = '{1'b0, 1'b0};
  bit  prev_block[RANKS];
  bit  prev_top[RANKS];
  bit  top_at_block[RANKS];
  int  last_zqcs[RANKS];
  int  forced_zqs[RANKS];
  int  late_lead[RANKS];
  localparam int ZQ_SLIP = 48;
  int  zq_seen[RANKS];
  bit  zq_first[RANKS];
  int  idle_cycles[RANKS];
  int  sre_seen[RANKS];
  int  pde_seen[RANKS];
  int  wake_t[RANKS];
  bit  prev_init_done = 1'b0;
  bit  prev_hold[RANKS];
  int  postpone_eff;

  function automatic bit tb_window(int r);
    return tb_debt[r] >= postpone_eff || tb_gap[r] >= postpone_eff;
  endfunction

  int trace_from = -1;
  int trace_to = -1;
  initial begin
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
  end

  task automatic check_refresh();
    if (cyc >= trace_from && cyc <= trace_to) begin
      $display("[%0d] tr %b%b top %b%b blk %b cls %b closed %b req %b op %0d mask %b gnt %b ref %b%b debt %0d/%0d gap %0d/%0d next %0d/%0d open %h/%h",
               cyc, traffic[0], traffic[1], top[0], top[1], maint_ref.block, maint_ref.close,
               maint_ref.closed, maint_ref.req, maint_ref.cmd.op, maint_ref.cmd.rank_mask,
               maint_ref.gnt, pin_ref[0], pin_ref[1], tb_debt[0], tb_debt[1], tb_gap[0], tb_gap[1],
               next_tick[0], next_tick[1], open_mask[0], open_mask[1]);
      $display("[%0d]   hs %0d ctrlupd %b%b hold %b defer %b stop %b", cyc, u_init.u_hs.state_q,
               dfi_ctrlupd_req, dfi_ctrlupd_ack, maint_init.hold, upd_defer, upd_stop);
      $display("[%0d]   stop_ok %b clk_dis %b clk_ready %b cke %b%b mstr %b%b ready %b",
               cyc, clk_stop_ok, dfi_dram_clk_disable[0], clk_ready, pin_cke_on[0], pin_cke_on[1],
               mstr_active, mstr_prep, mstr_ready);
    end
    postpone_eff = (cfg.refresh.postpone_max == 0) ? 1 :
                   (cfg.refresh.postpone_max > 8) ? 8 : int'(cfg.refresh.postpone_max);
    for (int r = 0; r < RANKS; r++) begin
      bit live;
      live = rst_n && init_done && (r == 0 || cfg.geom.two_ranks) && cfg.refresh.ref_en;
      if (!live) begin
        rank_live[r] = 1'b0;
        rank_sref_tb[r] = 1'b0;
        tb_debt[r] = 0;
        tb_gap[r] = 0;
        next_tick[r] = cyc + REFI_CYC;
        last_ref_pin[r] = cyc;
        hold_missed[r] = 1'b0;
        last_zqcs[r] = cyc;
        zq_first[r] = 1'b1;
        last_forced_ref[r] = -100000;
        last_ref_at[r] = -100000;
        pair_wait[r] = -1;
        window_low_top[r] = 0;
        late_lead[r] = -1;
        ready_t[r] = -1;
        wake_t[r] = -1;
        idle_cycles[r] = 0;
        continue;
      end
      rank_live[r] = 1'b1;

      // REF seen on the pins was granted in the cycle before
      if (pin_ref[r]) begin
        if (traffic[r] && tb_window(r)) begin
          forced_refs[r]++;
          last_forced_ref[r] = cyc;
        end
        // A busy partner that owes a refresh joins the forced window
        if (RANKS > 1 && traffic[0] && traffic[1] && !top[0] && !top[1] && !cfg.refresh.zq_en) begin
          if (cyc - last_ref_at[1-r] <= PAIR_SPAN) begin
            paired_refs++;
          end else if (tb_window(r) && tb_debt[1-r] >= 1 && pair_wait[1-r] < 0 &&
                       cyc - last_ref_at[1-r] > T_RFC) begin
            pair_wait[1-r] = cyc;
          end
        end
        pair_wait[r] = -1;
        last_ref_at[r] = cyc;
        refs_seen[r]++;
        tb_debt[r]--;
        tb_gap[r] = 0;
        `CHECK(!prof_hold[r] || cyc - hold_start[r] <= 2, "REF to a rank held by the profiler")
        if (!mstr_since_ref[r]) begin
          `CHECK(tb_debt[r] >= -int'(cfg.refresh.pullin_max), "more refreshes pulled in than allowed")
          `CHECK(cyc - last_ref_pin[r] <= (postpone_eff + 1) * REFI_CYC + 2,
                 $sformatf("rank %0d REF gap %0d cycles", r, cyc - last_ref_pin[r]))
        end else begin
          `CHECK(tb_debt[r] >= -8, "more than eight refreshes pulled in")
        end
        if (!dfi_phymstr_req) mstr_since_ref[r] = 1'b0;
        last_ref_pin[r] = cyc;
        if (ready_t[r] >= 0) begin
          `CHECK(cyc - ready_t[r] <= READY_SPAN, "REF not issued as soon as the rank was precharged")
        end
        ready_t[r] = -1;
      end

      // Ticks, checked once the grant of the tick cycle is visible
      if (!rank_sref_tb[r] && cyc == next_tick[r] + 1) begin
        if (prof_hold[r]) begin
          hold_missed[r] = 1'b1;
        end else begin
          tb_debt[r]++;
          if (tb_gap[r] < 15) tb_gap[r]++;
          `CHECK(tb_debt[r] <= postpone_eff && (tb_gap[r] <= postpone_eff || mstr_since_ref[r]),
                 $sformatf("rank %0d refresh deadline missed (owed %0d)", r, tb_debt[r]))
        end
        next_tick[r] += REFI_CYC;
      end
      if (!prev_hold[r] && prof_hold[r]) hold_start[r] = cyc;
      if (prev_hold[r] && !prof_hold[r]) begin
        if (hold_missed[r] && tb_debt[r] < 1) tb_debt[r] = 1;
        hold_missed[r] = 1'b0;
        last_ref_pin[r] = cyc;
      end
      prev_hold[r] = prof_hold[r];

      if (pair_wait[r] >= 0) begin
        `CHECK(cyc - pair_wait[r] <= PAIR_SPAN, "busy partner rank not refreshed in the same window")
        if (!traffic[r] || top[r] || maint_init.close[r]) pair_wait[r] = -1;
      end

      // Self-refresh
      if (pin_sre[r]) begin
        sre_seen[r]++;
        if (dfi_phymstr_req && mstr_sel_tb && mstr_cs_tb[r]) begin
          `CHECK(tb_debt[r] <= 0 || prof_hold[r], "self-refresh for the PHY with refreshes owed")
        end else begin
          `CHECK(tb_debt[r] <= 0, "self-refresh entered with refreshes owed")
          `CHECK(!prof_hold[r] && !cfg.misc.rank_offline[r], "self-refresh on a held or offline rank")
          `CHECK(idle_cycles[r] >= int'(cfg.refresh.sr_idle) * 256, "self-refresh before the idle time")
        end
        rank_sref_tb[r] = 1'b1;
      end
      if (pin_srx[r]) begin
        rank_sref_tb[r] = 1'b0;
        tb_debt[r] = 0;
        tb_gap[r] = 0;
        last_ref_pin[r] = cyc;
        next_tick[r] = cyc - 1 + REFI_CYC;
      end
      if (rank_pdown[r] && !rank_sref[r]) pdown_cycles[r]++;
      if (pin_pde[r]) begin
        pde_seen[r]++;
        `CHECK(idle_cycles[r] >= int'(cfg.refresh.pd_idle), "power-down before the idle time")
      end

      // A waiting rank in a low-power state is woken promptly
      // A stopped clock adds tCKSRX, and a PHY master request holds the rank
      if (traffic[r] && !pin_cke_on[r] && !dfi_phymstr_req && !dfi_phymstr_ack) begin
        if (wake_t[r] < 0) wake_t[r] = cyc;
        `CHECK(cyc - wake_t[r] <= 12 + T_CKE + T_MOD + ceil4(int'(cfg.timing.t_cksrx)) + 2,
               "rank not woken for a request")
      end else begin
        wake_t[r] = -1;
      end

      // Idle time as the refresh unit sees it
      if (traffic[r] || (cmd.act.valid && cmd.act.rank == r) || (cmd.cas.valid && cmd.cas.rank == r))
        idle_cycles[r] = 0;
      else
        idle_cycles[r]++;

      // ------------------------------------------------------------------------
      // Forced refresh window and the top-class rule
      // ------------------------------------------------------------------------
      // A forced REF keeps ZQ_LIMIT.GUARD cycles clear after a ZQCS of the rank
      if (tb_window(r) && !maint_ref.top_pending[r] && !prof_hold[r] && !rank_sref_tb[r] &&
          !mstr_active && cyc - zq_t[r] > int'(cfg.refresh.zq_guard) + 1) begin
        window_low_top[r]++;
        if (window_low_top[r] > 3) begin
          `CHECK(maint_ref.block[r], "forced refresh block not started with no top-class request")
        end
      end else begin
        window_low_top[r] = 0;
      end
      // The rank passes through idle for a cycle between two of its commands
      if (maint_ref.gnt && maint_ref.cmd.rank_mask[r]) window_low_top[r] = 0;
      // A block ahead of a top-class request is either the forced REF at the
      // last moment or a forced ZQCS, told apart by the command that follows
      if (maint_ref.block[r] && !prev_block[r]) begin
        top_at_block[r] = prev_top[r];
        late_lead[r] = (prev_top[r] && tb_window(r) && traffic[r] && !tb_ref_first[r]) ?
            next_tick[r] - cyc : -1;
      end
      if (pin_zqcs[r]) late_lead[r] = -1;
      // A top-class read needing a row change inside the window moves the REF
      // ahead, so its block is not a last-moment block
      if (insert_valid && insert_entry.cls == CLASS_W'(CLASS_TOP) && insert_entry.op == OP_READ &&
          int'(insert_entry.addr.rank) == r && tb_window(r) &&
          open_mask[r][{insert_entry.addr.bg, insert_entry.addr.ba}] &&
          open_row[r][{insert_entry.addr.bg, insert_entry.addr.ba}] != insert_entry.addr.row)
        tb_ref_first[r] = 1'b1;
      if (pin_ref[r]) tb_ref_first[r] = 1'b0;
      if (pin_ref[r] && late_lead[r] >= 0) begin
        `CHECK(late_lead[r] <= LEAD_SPEC + 2,
               $sformatf("block started %0d cycles before the deadline with a top-class request",
                         late_lead[r]))
        late_blocks[r]++;
        late_lead[r] = -1;
      end
      if (maint_ref.block[r] && maint_ref.close[r] && maint_ref.closed[r] &&
          mnt_legal('{valid: 1'b1, op: MNT_REF, rank_mask: MAX_RANKS'(1) << r, mr: 0, value: 0},
                    1'b1) && !maint_init.req && !maint_ref.req && ready_t[r] < 0) begin
        ready_t[r] = cyc;
      end
      // A DFI update holds every command, so the REF is timed from its end
      if (!maint_ref.close[r] || maint_init.close[r] || maint_init.hold) ready_t[r] = -1;
      prev_block[r] = maint_ref.block[r];
      prev_top[r] = maint_ref.top_pending[r];

      // ------------------------------------------------------------------------
      // ZQ calibration
      // ------------------------------------------------------------------------
      if (pin_zqcs[r]) begin
        zq_seen[r]++;
        `CHECK(cyc - last_zqcs[r] >= (int'(cfg.refresh.zq_interval) - 1) * 1024,
               "ZQCS before its interval")
        // The prescaler starts with initialization, so the first ZQCS after it
        // owes a whole interval; a few cycles cover the request pipeline.
        if (zq_first[r]) begin
          `CHECK(cyc - last_zqcs[r] >= int'(cfg.refresh.zq_interval) * 1024 - 8,
                 "first ZQCS before a whole interval after initialization")
        end
        zq_first[r] = 1'b0;
        // A ZQCS ahead of a top-class request is a forced one: its limit has
        // run out, and it keeps clear of the REF before it and of a tick that
        // may force the next REF, unless it was moved to the second half of
        // the interval. The start reaches the pins up to ZQ_SLIP cycles late.
        if (top_at_block[r]) begin
          int to_tick;
          to_tick = next_tick[r] - cyc;
          forced_zqs[r]++;
          `CHECK(cyc - last_zqcs[r] >= (int'(cfg.refresh.zq_interval) - 1) * 1024 +
                 int'(cfg.refresh.zq_limit), "ZQCS ahead of a top-class request before its limit")
          `CHECK(cyc - last_ref_at[r] >= int'(cfg.refresh.zq_guard) || to_tick <= REFI_CYC / 2 + 1,
                 $sformatf("forced ZQCS %0d cycles after a REF", cyc - last_ref_at[r]))
          if (tb_debt[r] + 1 >= postpone_eff)
            `CHECK(to_tick >= int'(cfg.refresh.zq_guard) - ZQ_SLIP || to_tick <= REFI_CYC / 2 + 1,
                   $sformatf("forced ZQCS %0d cycles before a tick that may force a REF", to_tick))
        end
        `CHECK(cyc - last_forced_ref[r] >= ZQ_GAP, "ZQCS straight after a forced REF")
        last_zqcs[r] = cyc;
      end
    end
    prev_init_done = init_done;
  endtask

  // ==========================================================================
  // PHY handshakes
  // ==========================================================================
  int upd_idle_wait = 0;
  int zq_total = 0;
  int ctrlupd_total = 0;
  int phyupd_acks = 0;
  int phymstr_acks = 0;
  bit prev_phyupd_ack = 1'b0;
  bit prev_phymstr_ack = 1'b0;
  bit prev_ctrlupd_req = 1'b0;
  bit prev_ctrlupd_ack = 1'b0;
  bit prev_phyupd_req = 1'b0;
  bit prev_phymstr_req = 1'b0;
  int ctrl_wait = 0;
  int ctrl_len = 0;
  int last_ctrl_len = 0;
  int ctrl_acked = 0;
  int ctrl_cut = 0;
  int upd_high = 0;
  bit cmd_back1 = 1'b0;
  bit cmd_back2 = 1'b0;

  function automatic int ctrl_min_eff();
    return (cfg.dfi.ctrlupd_min == 0) ? 1 : int'(cfg.dfi.ctrlupd_min);
  endfunction

  function automatic int ctrl_max_eff();
    return (int'(cfg.dfi.ctrlupd_max) < ctrl_min_eff()) ? ctrl_min_eff() : int'(cfg.dfi.ctrlupd_max);
  endfunction

  task automatic check_handshakes();
    if (rst_n && prev_rst_n) begin
      for (int r = 0; r < RANKS; r++) if (pin_zqcs[r]) zq_total++;

      // PHY update
      if (dfi_phyupd_ack) `CHECK(prev_phyupd_req, "phyupd_ack without a request")
      if (dfi_phyupd_ack && prev_phyupd_ack) `CHECK(!pin_cas, "CAS during a PHY update")
      if (dfi_phyupd_ack && !prev_phyupd_ack) phyupd_acks++;
      if (prev_phyupd_ack && prev_phyupd_req) `CHECK(dfi_phyupd_ack, "phyupd_ack dropped early")
      // A controller update that waits or runs when the request comes goes
      // first
      if (dfi_phyupd_req && bus_idle && !dfi_phyupd_ack && !dfi_phymstr_ack && !dfi_ctrlupd_req &&
          !dfi_ctrlupd_ack && !mr_busy &&
          !(u_init.u_hs.state_q inside {u_init.u_hs.H_CTRL_WAIT, u_init.u_hs.H_CTRL_HOLD}))
        upd_idle_wait++;
      else
        upd_idle_wait = 0;
      `CHECK(upd_idle_wait <= int'(cfg.dfi.phyupd_resp), "phyupd_ack later than the response time")

      // PHY master
      if (dfi_phymstr_ack) begin
        `CHECK(prev_phymstr_req, "phymstr_ack without a request")
        for (int r = 0; r < rank_count(); r++) `CHECK(open_mask[r] == 0, "PHY master with a bank open")
      end
      if (dfi_phymstr_ack && prev_phymstr_ack) `CHECK(dfi_cs_n == '1, "command during PHY mastership")
      if (dfi_phymstr_ack && !prev_phymstr_ack) phymstr_acks++;
      `CHECK(phymstr_active == dfi_phymstr_ack, "phymstr_active status")

      // Controller update
      if (dfi_ctrlupd_req && !prev_ctrlupd_req) begin
        ctrlupd_total++;
        `CHECK(cfg.dfi.ctrlupd_en && ctrlupd_total <= zq_total, "ctrlupd_req without a ZQCS")
      end
      if (dfi_ctrlupd_req && prev_ctrlupd_req) `CHECK(!pin_cas, "CAS during a controller update")
      // No command of any source from the request until the acknowledge falls
      if (dfi_ctrlupd_req || dfi_ctrlupd_ack)
        `CHECK(dfi_cs_n == '1, "command on the DFI during a controller update")
      if (dfi_phyupd_ack) `CHECK(dfi_cs_n == '1, "command on the DFI during a PHY update")
      // A command picked in the cycle the request is seen still reaches the
      // pins two cycles later, and none after it until the request drops
      upd_high = dfi_phyupd_req ? upd_high + 1 : 0;
      if (upd_high >= 4) `CHECK(dfi_cs_n == '1, "command on the DFI while a PHY update request is held")
      // A PHY update seen during a controller update waits for its end
      if (dfi_phyupd_ack && !prev_phyupd_ack)
        `CHECK(!dfi_ctrlupd_req && !dfi_ctrlupd_ack, "phyupd_ack during a controller update")
      // Two quiet cycles before the controller update request
      if (dfi_ctrlupd_req && !prev_ctrlupd_req)
        `CHECK(!cmd_back1 && !cmd_back2, $sformatf("command on the DFI %0d cycles before ctrlupd_req",
                                                   cmd_back1 ? 1 : 2))
      // An update starts with no forced-refresh window open, one that opened
      // at a tick during the hold cycles aside
      // A PHY update request already holds the REF, so an update waiting
      // with it does not wait for the window
      if (dfi_ctrlupd_req && !prev_ctrlupd_req && !dfi_phyupd_req) begin
        for (int r = 0; r < rank_count(); r++) begin
          if (cfg.refresh.ref_en && !prof_hold[r])
            `CHECK(!tb_window(r) || next_tick[r] - cyc >= REFI_CYC - 6,
                   $sformatf("controller update started with rank %0d in its refresh window", r))
        end
      end
      // The request ends after MIN' cycles with the acknowledge low, at MAX',
      // or after MIN' cycles when a rank reaches the last moment of its window
      if (prev_ctrlupd_req) begin
        bit may_end;
        bit stop_soon;
        bit stop_now;
        stop_soon = 1'b0;
        stop_now  = 1'b0;
        for (int r = 0; r < rank_count(); r++) begin
          if (cfg.refresh.ref_en && !prof_hold[r] && tb_window(r)) begin
            if (next_tick[r] - cyc <= LEAD_SPEC + UPD_MARGIN + 3) stop_soon = 1'b1;
            if (next_tick[r] - cyc <= LEAD_SPEC + UPD_MARGIN - 2) stop_now = 1'b1;
          end
        end
        may_end = (ctrl_len >= ctrl_min_eff() && !prev_ctrlupd_ack) || ctrl_len >= ctrl_max_eff();
        if (ctrl_len >= ctrl_min_eff() && stop_soon && !may_end) begin
          `CHECK(!dfi_ctrlupd_req || !stop_now,
                 $sformatf("ctrlupd_req held %0d cycles into the last moment of a refresh", ctrl_len))
          if (!dfi_ctrlupd_req) ctrl_cut++;
        end else begin
          `CHECK(dfi_ctrlupd_req == !may_end,
                 $sformatf("ctrlupd_req after %0d cycles (ack %0d)", ctrl_len, prev_ctrlupd_ack))
        end
        if (!dfi_ctrlupd_req) last_ctrl_len = ctrl_len;
      end
      if (dfi_ctrlupd_ack && !prev_ctrlupd_ack)
        `CHECK(dfi_ctrlupd_req || prev_ctrlupd_req, "ctrlupd_ack without a request")
      if (dfi_ctrlupd_ack && !prev_ctrlupd_ack) ctrl_acked++;
      ctrl_len = dfi_ctrlupd_req ? ctrl_len + 1 : 0;
      // An open refresh window delays the update until its REF
      if (cfg.dfi.ctrlupd_en && ctrlupd_total < zq_total && !dfi_ctrlupd_req &&
          !(tb_window(0) || (rank_count() > 1 && tb_window(1))))
        ctrl_wait++;
      else ctrl_wait = 0;
      `CHECK(ctrl_wait < 200, "no controller update after a ZQCS")
    end
    cmd_back2 = cmd_back1;
    cmd_back1 = (dfi_cs_n != '1);
    if (!rst_n || !prev_rst_n) upd_high = 0;
    prev_phyupd_ack = dfi_phyupd_ack;
    prev_phymstr_ack = dfi_phymstr_ack;
    prev_ctrlupd_req = dfi_ctrlupd_req;
    prev_ctrlupd_ack = dfi_ctrlupd_ack;
    prev_phyupd_req = dfi_phyupd_req;
    prev_phymstr_req = dfi_phymstr_req;
  endtask

  // ==========================================================================
  // DRAM clock stop
  // ==========================================================================
  int  last_entry_pin = -100000;
  int  restart_t = -100000;
  bit  prev_clk_disable = 1'b0;
  bit  stopped_since_entry[RANKS];
  int  clk_stops = 0;
  int  clk_stop_cycles = 0;
  int  stopped_exits = 0;

  task automatic check_clock();
    bit disable_now;
    disable_now = dfi_dram_clk_disable[0];
    if (!rst_n || !prev_rst_n) begin
      `CHECK(dfi_dram_clk_disable == '0, "clock stopped in reset")
      prev_clk_disable = 1'b0;
      last_entry_pin = -100000;
      for (int r = 0; r < RANKS; r++) stopped_since_entry[r] = 1'b0;
      return;
    end
    `CHECK(dfi_dram_clk_disable == '0 || dfi_dram_clk_disable == '1, "clock disable differs by phase")
    if (!dfi_reset_n[0]) `CHECK(!disable_now, "clock stopped with DRAM reset asserted")

    for (int r = 0; r < RANKS; r++) begin
      if (pin_sre[r] || pin_pde[r]) begin
        last_entry_pin = cyc;
        stopped_since_entry[r] = 1'b0;
      end
      if (pin_pde[r] && cfg.refresh.pd_clk_stop)
        `CHECK(open_mask[r] == 0, "power-down with clock stop entered with a bank open")
    end

    if (disable_now) begin
      clk_stop_cycles++;
      `CHECK(dfi_cs_n == '1, "command with the DRAM clock stopped")
      for (int r = 0; r < rank_count(); r++) begin
        `CHECK(rank_sref_tb[r] || (!pin_cke_on[r] && cfg.refresh.pd_clk_stop),
               $sformatf("clock stopped with rank %0d out of self-refresh and power-down", r))
        stopped_since_entry[r] = 1'b1;
      end
      if (!prev_clk_disable) begin
        clk_stops++;
        `CHECK(4 * cyc >= 4 * last_entry_pin + 3 + int'(cfg.timing.t_cksre),
               $sformatf("clock stopped %0d nCK after SRE or PDE", 4 * (cyc - last_entry_pin) - 3))
      end
    end else if (prev_clk_disable) begin
      restart_t = cyc;
    end

    for (int r = 0; r < RANKS; r++) begin
      if ((pin_srx[r] || pin_pdx[r]) && stopped_since_entry[r]) begin
        stopped_exits++;
        `CHECK(4 * cyc + 3 >= 4 * restart_t + int'(cfg.timing.t_cksrx),
               $sformatf("exit %0d nCK after the clock restarted", 4 * (cyc - restart_t) + 3))
        stopped_since_entry[r] = 1'b0;
      end
    end
    prev_clk_disable = disable_now;
  endtask

  // ==========================================================================
  // PHY master preparation
  // ==========================================================================
  int mstr_credit_tb;
  int mstr_acks_sr = 0;
  int mstr_ack_cycle = -1;
  bit mstr_since_ref[RANKS];
  bit prev_mstr_req_q = 1'b0;
  logic [MAX_RANKS-1:0] mstr_cs_tb;
  bit mstr_sel_tb;

  function automatic int phymstr_credit(int t);
    int c;
    c = int'(cfg.dfi.phymstr_max[t]);
    return (c > 8) ? 8 : c;
  endfunction

  task automatic check_phymstr();
    if (!rst_n || !prev_rst_n) return;
    if (dfi_phymstr_req && !prev_mstr_req_q) begin
      mstr_credit_tb = phymstr_credit(int'(dfi_phymstr_type));
      mstr_cs_tb = dfi_phymstr_cs_state;
      mstr_sel_tb = dfi_phymstr_state_sel;
      for (int r = 0; r < RANKS; r++) mstr_since_ref[r] = 1'b1;
    end
    prev_mstr_req_q = dfi_phymstr_req;
    if (prev_phymstr_ack && prev_phymstr_req)
      `CHECK(dfi_phymstr_ack, "phymstr_ack dropped while requested")
    if (dfi_phymstr_ack && !prev_phymstr_ack) begin
      mstr_ack_cycle = cyc;
      for (int r = 0; r < rank_count(); r++) begin
        if (mstr_sel_tb && mstr_cs_tb[r]) begin
          `CHECK(rank_sref_tb[r], $sformatf("rank %0d not in self-refresh at the PHY master grant", r))
          mstr_acks_sr++;
        end else begin
          `CHECK(pin_cke_on[r] && open_mask[r] == 0, "rank not idle at the PHY master grant")
          if (cfg.refresh.ref_en && !prof_hold[r])
            `CHECK(tb_debt[r] <= 1 - mstr_credit_tb,
                   $sformatf("rank %0d owes %0d at the PHY master grant, credit %0d", r, tb_debt[r],
                             mstr_credit_tb))
        end
      end
    end
  endtask
