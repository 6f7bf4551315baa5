// ============================================================================
// tdmc_refresh.sv : refresh, ZQ calibration and power-down control
// ============================================================================
module tdmc_refresh
  import tdmc_pkg::*;
#(
    parameter int unsigned RANKS = MAX_RANKS
) (
    input  logic                                clk,
    input  logic                                rst_n,
           tdmc_cfg_if.unit                     csr,
           tdmc_cmd_if.sink                     cmd,
           tdmc_maint_if.source                 maint,
    input  logic                                init_done,
    // Upper bits are unused when RANKS is below MAX_RANKS
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                [MAX_RANKS-1:0] prof_hold,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                [MAX_RANKS-1:0] rank_sref,
    output logic                [MAX_RANKS-1:0] rank_pdown,
    output logic                                zq_done,

    // PHY mastership
    input  logic                 mstr_active,
    input  logic                 mstr_prep,
    // Upper bits are unused when RANKS is below MAX_RANKS
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [MAX_RANKS-1:0] mstr_sr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [          1:0] mstr_type,
    output logic                 mstr_ready,

    // DRAM clock stop
    input  logic                 clk_ready,
    output logic [MAX_RANKS-1:0] clk_stop_ok,

    // Queue insert and open rows, for a top-class row change
    input logic                              insert_valid,
    // Only the operation, class and address of an entry are looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input entry_t                            insert_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [NUM_BANKS-1:0]            bank_open,
    input logic   [NUM_BANKS-1:0][ROW_W-1:0] bank_open_row,

    // Controller update and DBI switch
    output logic                 upd_defer,
    output logic                 upd_stop,
    output logic [MAX_RANKS-1:0] ref_forced
);

  // ==========================================================================
  // Widths and margins
  // ==========================================================================
  localparam int unsigned REFI_W = 14;
  localparam int unsigned LEAD_W = 12;
  localparam int unsigned DEBT_W = 6;
  localparam int unsigned NCK_SUM_W = 13;
  localparam int unsigned KILO_W = 10;
  localparam int unsigned POSTPONE_HW = 8;
  localparam int unsigned BANK_IDX_W = RANK_W + BG_W + BA_W;

  // Covers the block reaching the scheduler, the PREA pick and the REF
  // request. Two tRFC are counted, which also covers a REF of the other rank
  // taking the request slot first.
  localparam int unsigned LEAD_MARGIN = 16;
  localparam int unsigned RFC_W = 9;

  // ==========================================================================
  // Derived configuration
  // ==========================================================================
  // Registered over two stages. The timing fields only change while the
  // controller is not initialized, so the two-cycle lag is never observed.
  logic [NCK_SUM_W-1:0] write_recovery_q;
  logic [NCK_SUM_W-1:0] read_recovery_q;
  logic [NCK_SUM_W-1:0] row_close_q;
  logic [NCK_SUM_W-1:0] wait_sum_q;
  logic [   LEAD_W-1:0] lead_cycles_q;
  logic [    RFC_W-1:0] rfc_wait_q;
  logic [NCK_SUM_W-1:0] close_nck;
  logic [   REFI_W-1:0] refi_cycles;
  logic [          3:0] postpone_limit;
  logic [          3:0] pullin_limit;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MAX_RANKS-1:0] rank_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_recovery_q <= '0;
      read_recovery_q  <= '0;
      row_close_q      <= '0;
      wait_sum_q       <= '0;
      lead_cycles_q    <= '1;
      rfc_wait_q       <= '0;
    end else begin
      write_recovery_q <= NCK_SUM_W'(csr.cfg.timing.cwl) + NCK_SUM_W'(csr.cfg.timing.al) +
                          NCK_SUM_W'(csr.cfg.timing.t_wr) + NCK_SUM_W'(4);
      read_recovery_q <= NCK_SUM_W'(csr.cfg.timing.al) + NCK_SUM_W'(csr.cfg.timing.t_rtp);
      row_close_q <= NCK_SUM_W'(csr.cfg.timing.t_ras);
      wait_sum_q       <= NCK_SUM_W'(csr.cfg.timing.t_rp) + NCK_SUM_W'(csr.cfg.timing.t_xp) +
                          NCK_SUM_W'(csr.cfg.timing.t_zqcs) +
                          (NCK_SUM_W'(csr.cfg.timing.t_rfc) << 1);
      lead_cycles_q <= LEAD_W'((close_nck + wait_sum_q) >> 2) + LEAD_W'(LEAD_MARGIN);
      // Two cycles short of tRFC, the request and its pick
      rfc_wait_q <= (csr.cfg.timing.t_rfc[10:2] > RFC_W'(2)) ?
          csr.cfg.timing.t_rfc[10:2] - RFC_W'(2) : '0;
    end
  end

  always_comb begin
    close_nck = row_close_q;
    if (write_recovery_q > close_nck) begin
      close_nck = write_recovery_q;
    end
    if (read_recovery_q > close_nck) begin
      close_nck = read_recovery_q;
    end
  end

  // Counting in controller cycles rounds tREFI down, never late
  assign refi_cycles = csr.cfg.timing.t_refi[15:2];

  always_comb begin
    postpone_limit = csr.cfg.refresh.postpone_max;
    if (postpone_limit == 4'd0) begin
      postpone_limit = 4'd1;
    end else if (postpone_limit > 4'(POSTPONE_HW)) begin
      postpone_limit = 4'(POSTPONE_HW);
    end
    pullin_limit = csr.cfg.refresh.pullin_max;
    if (pullin_limit > 4'(POSTPONE_HW)) begin
      pullin_limit = 4'(POSTPONE_HW);
    end
  end

  assign rank_cfg = configured_ranks(RANKS, csr.cfg.geom.two_ranks);

  // Refreshes pulled in ahead of a PHY mastership, one a T_REFI it may last
  logic [3:0] mstr_credit;

  always_comb begin
    mstr_credit = csr.cfg.dfi.phymstr_max[mstr_type];
    if (mstr_credit > PHYMSTR_LIMIT) begin
      mstr_credit = PHYMSTR_LIMIT;
    end
  end

  // ==========================================================================
  // ZQ prescaler
  // ==========================================================================
  logic [KILO_W-1:0] kilo_q;
  logic              kilo_tick;

  assign kilo_tick = (kilo_q == '1);

  always_ff @(posedge clk) begin
    if (!rst_n || !init_done) begin
      kilo_q <= '0;
    end else begin
      kilo_q <= kilo_q + KILO_W'(1);
    end
  end

  // ==========================================================================
  // Per-rank control
  // ==========================================================================
  logic    [MAX_RANKS-1:0] rank_req;
  mnt_op_e [MAX_RANKS-1:0] rank_op;
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [MAX_RANKS-1:0] rank_gnt;
  logic    [MAX_RANKS-1:0] rank_traffic;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [MAX_RANKS-1:0] rank_block;
  logic    [MAX_RANKS-1:0] rank_close;
  logic    [MAX_RANKS-1:0] rank_in_ref;
  logic    [MAX_RANKS-1:0] rank_zq;
  logic    [MAX_RANKS-1:0] rank_ready;
  logic    [MAX_RANKS-1:0] rank_upd_defer;
  logic    [MAX_RANKS-1:0] rank_upd_stop;
  // verilator lint_off UNUSEDSIGNAL
  // Ranks above RANKS are unused in the one-rank build
  logic    [MAX_RANKS-1:0] top_conflict_q;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      rank_traffic[r] = (cmd.act.valid && (int'(cmd.act.rank) == r)) ||
                        (cmd.cas.valid && (int'(cmd.cas.rank) == r));
    end
  end

  // A top-class read entering the queue for a bank open to another row
  logic [BANK_IDX_W-1:0] insert_bank;

  assign insert_bank = {insert_entry.addr.rank, insert_entry.addr.bg, insert_entry.addr.ba};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      top_conflict_q <= '0;
    end else begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        top_conflict_q[r] <= insert_valid && (insert_entry.op == OP_READ) &&
                             (insert_entry.cls == CLASS_W'(CLASS_TOP)) &&
                             (int'(insert_entry.addr.rank) == r) && bank_open[insert_bank] &&
                             (bank_open_row[insert_bank] != insert_entry.addr.row);
      end
    end
  end

  for (genvar r = 0; r < MAX_RANKS; r++) begin : g_rank
    if (r < RANKS) begin : g_used
      tdmc_refresh_rank #(
          .REFI_W(REFI_W),
          .LEAD_W(LEAD_W),
          .DEBT_W(DEBT_W),
          .RFC_W (RFC_W)
      ) u_rank (
          .clk           (clk),
          .rst_n         (rst_n),
          .enable        (init_done && rank_cfg[r]),
          .ref_en        (csr.cfg.refresh.ref_en),
          .refi_cycles   (refi_cycles),
          .lead_cycles   (lead_cycles_q),
          .postpone_limit(postpone_limit),
          .pullin_limit  (pullin_limit),
          .zq_en         (csr.cfg.refresh.zq_en),
          .zq_interval   (csr.cfg.refresh.zq_interval),
          .pd_en         (csr.cfg.refresh.pd_en),
          .pd_idle       (csr.cfg.refresh.pd_idle),
          .sr_en         (csr.cfg.refresh.sr_en),
          .sr_idle       (csr.cfg.refresh.sr_idle),
          .pd_clk_stop   (csr.cfg.refresh.pd_clk_stop),
          .zq_limit      (csr.cfg.refresh.zq_limit),
          .zq_guard      (csr.cfg.refresh.zq_guard),
          .rfc_wait      (rfc_wait_q),
          .kilo_tick     (kilo_tick),
          .pending       (maint.pending[r]),
          .top_pending   (maint.top_pending[r]),
          .closed        (maint.closed[r]),
          .traffic       (rank_traffic[r]),
          .hold          (prof_hold[r]),
          .offline       (csr.cfg.misc.rank_offline[r]),
          .partner_ref   (|(rank_in_ref & ~(MAX_RANKS'(1) << r))),
          .top_conflict  (top_conflict_q[r]),
          .mstr_active   (mstr_active),
          .mstr_prep     (mstr_prep),
          .mstr_sr       (mstr_sr[r]),
          .mstr_credit   (mstr_credit),
          .mstr_ready    (rank_ready[r]),
          .clk_ready     (clk_ready),
          .clk_stop_ok   (clk_stop_ok[r]),
          .issue_req     (rank_req[r]),
          .issue_op      (rank_op[r]),
          .gnt           (rank_gnt[r]),
          .block         (rank_block[r]),
          .close         (rank_close[r]),
          .in_forced_ref (rank_in_ref[r]),
          .sref          (rank_sref[r]),
          .pdown         (rank_pdown[r]),
          .zq_issued     (rank_zq[r]),
          .upd_defer     (rank_upd_defer[r]),
          .upd_stop      (rank_upd_stop[r])
      );
    end else begin : g_unused
      assign rank_req[r]       = 1'b0;
      assign rank_op[r]        = MNT_NOP;
      assign rank_block[r]     = 1'b0;
      assign rank_close[r]     = 1'b0;
      assign rank_in_ref[r]    = 1'b0;
      assign rank_sref[r]      = 1'b0;
      assign rank_pdown[r]     = 1'b0;
      assign rank_zq[r]        = 1'b0;
      assign rank_ready[r]     = 1'b1;
      assign rank_upd_defer[r] = 1'b0;
      assign rank_upd_stop[r]  = 1'b0;
      assign clk_stop_ok[r]    = 1'b1;
    end
  end

  // ==========================================================================
  // Command arbiter
  // ==========================================================================
  // The request drops in its grant cycle so that the scheduler never picks it
  // twice. A request left waiting (a REF held by tRFC, say) is withdrawn when
  // the other rank asks, so one rank never stalls the other. A grant in the
  // cycle after a withdrawal still belongs to the withdrawn request. A
  // request whose rank gave it up is withdrawn at once.
  localparam int unsigned WAIT_W = 3;
  localparam int unsigned WAIT_LIMIT = 7;

  logic                 req_q;
  logic                 late_q;
  logic    [RANK_W-1:0] owner_q;
  mnt_op_e              op_q;
  logic    [RANK_W-1:0] last_owner_q;
  logic    [WAIT_W-1:0] wait_q;
  logic                 pick_valid;
  logic    [RANK_W-1:0] pick_rank;
  logic                 other_waiting;
  logic                 withdraw;

  // The candidate is held in an unsigned variable, because a size cast of
  // a signed sum stays signed and would index rank 1 as -1
  always_comb begin
    logic [RANK_W-1:0] candidate;
    pick_valid = 1'b0;
    pick_rank  = '0;
    for (int k = MAX_RANKS; k >= 1; k--) begin
      candidate = RANK_W'(int'(last_owner_q) + k);
      if (rank_req[candidate]) begin
        pick_valid = 1'b1;
        pick_rank  = candidate;
      end
    end
  end

  assign other_waiting = |(rank_req & ~(MAX_RANKS'(1) << owner_q));
  assign withdraw      = req_q && !maint.gnt &&
                         ((other_waiting && (wait_q == WAIT_W'(WAIT_LIMIT))) || !rank_req[owner_q]);

  always_ff @(posedge clk) begin
    if (!rst_n || !init_done) begin
      req_q        <= 1'b0;
      late_q       <= 1'b0;
      owner_q      <= '0;
      op_q         <= MNT_NOP;
      last_owner_q <= '0;
      wait_q       <= '0;
    end else begin
      late_q <= withdraw;
      if (req_q) begin
        wait_q <= (wait_q == WAIT_W'(WAIT_LIMIT)) ? wait_q : wait_q + WAIT_W'(1);
        if (maint.gnt || withdraw) begin
          req_q        <= 1'b0;
          last_owner_q <= owner_q;
        end
      end else if (pick_valid && !late_q) begin
        req_q   <= 1'b1;
        owner_q <= pick_rank;
        op_q    <= rank_op[pick_rank];
        wait_q  <= '0;
      end
    end
  end

  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      rank_gnt[r] = (req_q || late_q) && maint.gnt && (int'(owner_q) == r);
    end
  end

  // ==========================================================================
  // Maintenance interface
  // ==========================================================================
  always_comb begin
    maint.block         = rank_block;
    maint.close         = rank_close;
    maint.hold          = 1'b0;
    maint.req           = req_q && !maint.gnt;
    maint.cmd           = '0;
    maint.cmd.valid     = maint.req;
    maint.cmd.op        = op_q;
    maint.cmd.rank_mask = MAX_RANKS'(1) << owner_q;
  end

  assign upd_defer  = |rank_upd_defer;
  assign upd_stop   = |rank_upd_stop;
  assign ref_forced = rank_in_ref;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zq_done    <= 1'b0;
      mstr_ready <= 1'b0;
    end else begin
      zq_done    <= |rank_zq;
      mstr_ready <= &(rank_ready | ~rank_cfg) && mstr_prep;
    end
  end

endmodule
