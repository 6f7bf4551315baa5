// ============================================================================
// tdmc_init.sv : initialization and PHY handshakes
// ============================================================================
module tdmc_init
  import tdmc_pkg::*;
#(
    parameter int unsigned RANKS = MAX_RANKS
) (
    input  logic                clk,
    input  logic                rst_n,
           tdmc_cfg_if.unit     csr,
           tdmc_maint_if.source maint,
    input  logic                bus_idle,
    input  logic                zq_done,
    output logic                dram_reset_n,
    output logic                init_done,
    output logic                init_done_pulse,
    output logic                init_busy,
    output logic                init_error,
    output logic                mr_busy,
    output logic                phymstr_active,
    output logic                phymstr_late,

    // Refresh state
    input logic                 upd_defer,
    input logic                 upd_stop,
    input logic [MAX_RANKS-1:0] ref_forced,

    // DBI switch
    input  logic                 wr_dbi_prog,
    input  logic                 rd_dbi_prog,
    input  logic [          5:0] cl_base,
    input  logic [MAX_RANKS-1:0] rank_pending,
    input  logic                 rd_idle,
    input  logic [MAX_RANKS-1:0] rank_sref,
    input  logic [MAX_RANKS-1:0] rank_pdown,
    output logic                 wr_dbi_active,
    output logic                 rd_dbi_active,
    output logic                 admit_hold,
    output logic                 lp_suspend,
    output logic                 dbi_busy,
    // PHY mastership toward the refresh unit
    output logic                 mstr_active,
    output logic                 mstr_prep,
    output logic [MAX_RANKS-1:0] mstr_sr,
    output logic [          1:0] mstr_type,
    input  logic                 mstr_ready,

    output logic dfi_init_start,
    input  logic dfi_init_complete,

    input  logic                 dfi_phymstr_req,
    input  logic [MAX_RANKS-1:0] dfi_phymstr_cs_state,
    input  logic                 dfi_phymstr_state_sel,
    input  logic [          1:0] dfi_phymstr_type,
    output logic                 dfi_phymstr_ack,

    input  logic       dfi_phyupd_req,
    // Every update type gets the same idle-bus acknowledge
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [1:0] dfi_phyupd_type,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       dfi_phyupd_ack,

    output logic ctrlupd_req,
    input  logic dfi_ctrlupd_ack
);

  // ==========================================================================
  // Configured ranks
  // ==========================================================================
  logic [MAX_RANKS-1:0] rank_cfg;

  assign rank_cfg = configured_ranks(RANKS, csr.cfg.geom.two_ranks);

  // ==========================================================================
  // Start hold
  // ==========================================================================
  // A start written during a PHY handshake waits for the handshake to end,
  // because the sequence would otherwise drop an acknowledge the PHY holds.
  logic hs_busy;
  logic start_pending_q;
  logic start_go;

  assign start_go = (csr.cmd.init_start || start_pending_q) && !hs_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_pending_q <= 1'b0;
    end else begin
      start_pending_q <= (csr.cmd.init_start || start_pending_q) && hs_busy;
    end
  end

  // ==========================================================================
  // Initialization sequence
  // ==========================================================================
  logic                     seq_req;
  mnt_cmd_t                 seq_cmd;
  logic     [MAX_RANKS-1:0] seq_block;
  logic     [MAX_RANKS-1:0] seq_close;

  tdmc_init_seq u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (start_go),
      .init_cfg         (csr.cfg.init),
      .t_xpr            (csr.cfg.timing.t_xpr),
      .t_zqinit         (csr.cfg.timing.t_zqinit),
      .rank_cfg         (rank_cfg),
      .closed           (maint.closed),
      .bus_idle         (bus_idle),
      .gnt              (maint.gnt && init_busy),
      .req              (seq_req),
      .req_cmd          (seq_cmd),
      .block            (seq_block),
      .close            (seq_close),
      .dram_reset_n     (dram_reset_n),
      .dfi_init_start   (dfi_init_start),
      .dfi_init_complete(dfi_init_complete),
      .busy             (init_busy),
      .done             (init_done),
      .done_pulse       (init_done_pulse),
      .error            (init_error)
  );

  // ==========================================================================
  // DBI switch
  // ==========================================================================
  logic                  switch_mr_go;
  logic [ MAX_RANKS-1:0] switch_mr_rank_mask;
  logic [           2:0] switch_mr_num;
  logic [MR_VALUE_W-1:0] switch_mr_value;
  logic [ MAX_RANKS-1:0] switch_close;
  logic                  mr_go;
  logic [ MAX_RANKS-1:0] mr_rank_mask;
  logic [           2:0] mr_num;
  logic [MR_VALUE_W-1:0] mr_value;

  tdmc_dbi_switch u_dbi_switch (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_dbi_prog  (wr_dbi_prog),
      .rd_dbi_prog  (rd_dbi_prog),
      .mr_table     (csr.cfg.init.mr_table),
      .base_cl      (cl_base),
      .rank_cfg     (rank_cfg),
      .init_done    (init_done),
      .init_busy    (init_busy),
      .rank_pending (rank_pending),
      .bus_idle     (bus_idle),
      .rd_idle      (rd_idle),
      .rank_sref    (rank_sref),
      .rank_pdown   (rank_pdown),
      .closed       (maint.closed),
      .ref_forced   (ref_forced),
      .phy_master   (mstr_active),
      .mr_busy      (mr_busy),
      .mr_fw_go     (csr.cmd.mr_go),
      .mr_go        (switch_mr_go),
      .mr_rank_mask (switch_mr_rank_mask),
      .mr_num       (switch_mr_num),
      .mr_value     (switch_mr_value),
      .close        (switch_close),
      .admit_hold   (admit_hold),
      .lp_suspend   (lp_suspend),
      .wr_dbi_active(wr_dbi_active),
      .rd_dbi_active(rd_dbi_active),
      .busy         (dbi_busy)
  );

  // The switch hands a write to the MR path only in a cycle without a GO
  // from MR_CMD, so neither is lost to the other
  always_comb begin
    mr_go        = csr.cmd.mr_go || switch_mr_go;
    mr_rank_mask = switch_mr_go ? switch_mr_rank_mask : csr.cmd.mr_rank_mask;
    mr_num       = switch_mr_go ? switch_mr_num : csr.cmd.mr_num;
    mr_value     = switch_mr_go ? switch_mr_value : csr.cmd.mr_value;
  end

  // ==========================================================================
  // PHY and controller handshakes
  // ==========================================================================
  logic                     hs_req;
  mnt_cmd_t                 hs_cmd;
  logic     [MAX_RANKS-1:0] hs_block;
  logic     [MAX_RANKS-1:0] hs_close;
  logic                     hs_hold;

  tdmc_phy_hs u_hs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .enable               (init_done),
      .quiesce              (start_pending_q || csr.cmd.init_start),
      .rank_cfg             (rank_cfg),
      .phymstr_en           (csr.cfg.dfi.phymstr_en),
      .ctrlupd_en           (csr.cfg.dfi.ctrlupd_en),
      .ctrlupd_min          (csr.cfg.dfi.ctrlupd_min),
      .ctrlupd_max          (csr.cfg.dfi.ctrlupd_max),
      .phymstr_resp         (csr.cfg.dfi.phymstr_resp),
      .upd_defer            (upd_defer),
      .upd_stop             (upd_stop),
      .mr_go                (mr_go),
      .mr_rank_mask         (mr_rank_mask),
      .mr_num               (mr_num),
      .mr_value             (mr_value),
      .mr_busy              (mr_busy),
      .zq_done              (zq_done),
      .closed               (maint.closed),
      .bus_idle             (bus_idle),
      .gnt                  (maint.gnt && init_done),
      .req                  (hs_req),
      .req_cmd              (hs_cmd),
      .block                (hs_block),
      .close                (hs_close),
      .hold                 (hs_hold),
      .mstr_active          (mstr_active),
      .mstr_prep            (mstr_prep),
      .mstr_sr              (mstr_sr),
      .mstr_type            (mstr_type),
      .mstr_ready           (mstr_ready),
      .busy                 (hs_busy),
      .mstr_late            (phymstr_late),
      .dfi_phymstr_req      (dfi_phymstr_req),
      .dfi_phymstr_cs_state (dfi_phymstr_cs_state),
      .dfi_phymstr_state_sel(dfi_phymstr_state_sel),
      .dfi_phymstr_type     (dfi_phymstr_type),
      .dfi_phymstr_ack      (dfi_phymstr_ack),
      .dfi_phyupd_req       (dfi_phyupd_req),
      .dfi_phyupd_ack       (dfi_phyupd_ack),
      .ctrlupd_req          (ctrlupd_req),
      .dfi_ctrlupd_ack      (dfi_ctrlupd_ack),
      .phymstr_active       (phymstr_active)
  );

  // ==========================================================================
  // Maintenance interface
  // ==========================================================================
  always_comb begin
    maint.block = seq_block | hs_block;
    maint.close = seq_close | hs_close | switch_close;
    maint.hold  = hs_hold;
    maint.req   = seq_req | hs_req;
    maint.cmd   = seq_req ? seq_cmd : hs_cmd;
  end

endmodule
