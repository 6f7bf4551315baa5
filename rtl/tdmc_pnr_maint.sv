// ============================================================================
// tdmc_pnr_maint.sv : refresh, initialization and DFI with flat ports
// ============================================================================
module tdmc_pnr_maint
  import tdmc_pkg::*;
#(
    parameter int unsigned RANKS = MAX_RANKS
) (
    input logic clk,
    input logic rst_n,

    // Register file
    input cfg_t     cfg,
    input csr_cmd_t csr_cmd,

    // Command issue
    input act_cmd_t cmd_act,
    input pre_cmd_t cmd_pre,
    input cas_cmd_t cmd_cas,
    input mnt_cmd_t cmd_mnt,

    // Queue inserts and bank state
    input logic                              insert_valid,
    input entry_t                            insert_entry,
    input logic   [NUM_BANKS-1:0]            bank_open,
    input logic   [NUM_BANKS-1:0][ROW_W-1:0] bank_open_row,

    // Refresh maintenance
    output logic     [MAX_RANKS-1:0] maint_ref_block,
    output logic     [MAX_RANKS-1:0] maint_ref_close,
    output logic                     maint_ref_hold,
    output logic                     maint_ref_req,
    output mnt_cmd_t                 maint_ref_cmd,
    input  logic                     maint_ref_gnt,
    input  logic     [MAX_RANKS-1:0] maint_ref_pending,
    input  logic     [MAX_RANKS-1:0] maint_ref_top_pending,
    input  logic     [MAX_RANKS-1:0] maint_ref_closed,

    // Initialization maintenance
    output logic     [MAX_RANKS-1:0] maint_init_block,
    output logic     [MAX_RANKS-1:0] maint_init_close,
    output logic                     maint_init_hold,
    output logic                     maint_init_req,
    output mnt_cmd_t                 maint_init_cmd,
    input  logic                     maint_init_gnt,
    input  logic     [MAX_RANKS-1:0] maint_init_pending,
    input  logic     [MAX_RANKS-1:0] maint_init_top_pending,
    input  logic     [MAX_RANKS-1:0] maint_init_closed,

    // Controller state
    input  logic [MAX_RANKS-1:0] prof_hold,
    input  logic                 bus_idle,
    input  logic [MAX_RANKS-1:0] rank_pending,
    input  logic                 rd_idle,
    output logic [MAX_RANKS-1:0] rank_sref,
    output logic [MAX_RANKS-1:0] rank_pdown,
    output logic                 init_done,
    output logic                 init_done_pulse,
    output logic                 init_busy,
    output logic                 init_error,
    output logic                 mr_busy,
    output logic                 phymstr_active,
    output logic                 phymstr_late,

    // DBI switch
    input  logic       wr_dbi_prog,
    input  logic       rd_dbi_prog,
    input  logic [5:0] cl_base,
    output logic       wr_dbi_active,
    output logic       rd_dbi_active,
    output logic       admit_hold,
    output logic       lp_suspend,
    output logic       dbi_busy,

    // Write and read phases
    input logic [           DFI_PHASES-1:0] wr_en,
    input logic [DFI_PHASES*DFI_DATA_W-1:0] wr_data,
    input logic [DFI_PHASES*DFI_MASK_W-1:0] wr_mask,
    input logic [ DFI_PHASES*MAX_RANKS-1:0] wr_cs_n,
    input logic [           DFI_PHASES-1:0] rd_en,
    input logic [ DFI_PHASES*MAX_RANKS-1:0] rd_cs_n,

    // DFI 4.0 at 1:4
    output logic [DFI_PHASES*DFI_ADDR_W-1:0] dfi_address,
    output logic [      DFI_PHASES*BA_W-1:0] dfi_bank,
    output logic [      DFI_PHASES*BG_W-1:0] dfi_bg,
    output logic [           DFI_PHASES-1:0] dfi_act_n,
    output logic [ DFI_PHASES*MAX_RANKS-1:0] dfi_cs_n,
    output logic [ DFI_PHASES*MAX_RANKS-1:0] dfi_cke,
    output logic [ DFI_PHASES*MAX_RANKS-1:0] dfi_odt,
    output logic [           DFI_PHASES-1:0] dfi_reset_n,
    output logic [           DFI_PHASES-1:0] dfi_dram_clk_disable,

    output logic [           DFI_PHASES-1:0] dfi_wrdata_en,
    output logic [DFI_PHASES*DFI_DATA_W-1:0] dfi_wrdata,
    output logic [DFI_PHASES*DFI_MASK_W-1:0] dfi_wrdata_mask,
    output logic [ DFI_PHASES*MAX_RANKS-1:0] dfi_wrdata_cs_n,

    output logic [          DFI_PHASES-1:0] dfi_rddata_en,
    output logic [DFI_PHASES*MAX_RANKS-1:0] dfi_rddata_cs_n,

    output logic dfi_init_start,
    input  logic dfi_init_complete,

    input  logic                 dfi_phymstr_req,
    input  logic [MAX_RANKS-1:0] dfi_phymstr_cs_state,
    input  logic                 dfi_phymstr_state_sel,
    input  logic [          1:0] dfi_phymstr_type,
    output logic                 dfi_phymstr_ack,

    input  logic       dfi_phyupd_req,
    input  logic [1:0] dfi_phyupd_type,
    output logic       dfi_phyupd_ack,

    output logic dfi_ctrlupd_req,
    input  logic dfi_ctrlupd_ack
);

  tdmc_cfg_if csr_bus ();
  tdmc_cmd_if cmd ();
  tdmc_maint_if maint_ref ();
  tdmc_maint_if maint_init ();

  logic                 dram_reset_n;
  logic                 zq_done;
  logic                 mstr_active;
  logic                 mstr_prep;
  logic [MAX_RANKS-1:0] mstr_sr;
  logic [          1:0] mstr_type;
  logic                 mstr_ready;
  logic [MAX_RANKS-1:0] clk_stop_ok;
  logic                 clk_ready;
  logic                 upd_defer;
  logic                 upd_stop;
  logic [MAX_RANKS-1:0] ref_forced;
  logic                 ctrlupd_req;

  assign csr_bus.cfg            = cfg;
  assign csr_bus.cmd            = csr_cmd;
  assign cmd.act                = cmd_act;
  assign cmd.pre                = cmd_pre;
  assign cmd.cas                = cmd_cas;
  assign cmd.mnt                = cmd_mnt;

  // Maintenance
  assign maint_ref_block        = maint_ref.block;
  assign maint_ref_close        = maint_ref.close;
  assign maint_ref_hold         = maint_ref.hold;
  assign maint_ref_req          = maint_ref.req;
  assign maint_ref_cmd          = maint_ref.cmd;
  assign maint_ref.gnt          = maint_ref_gnt;
  assign maint_ref.pending      = maint_ref_pending;
  assign maint_ref.top_pending  = maint_ref_top_pending;
  assign maint_ref.closed       = maint_ref_closed;
  assign maint_init_block       = maint_init.block;
  assign maint_init_close       = maint_init.close;
  assign maint_init_hold        = maint_init.hold;
  assign maint_init_req         = maint_init.req;
  assign maint_init_cmd         = maint_init.cmd;
  assign maint_init.gnt         = maint_init_gnt;
  assign maint_init.pending     = maint_init_pending;
  assign maint_init.top_pending = maint_init_top_pending;
  assign maint_init.closed      = maint_init_closed;

  // ==========================================================================
  // Refresh, ZQ and power
  // ==========================================================================
  tdmc_refresh #(
      .RANKS(RANKS)
  ) u_refresh (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr          (csr_bus.unit),
      .cmd          (cmd.sink),
      .maint        (maint_ref.source),
      .init_done    (init_done),
      .prof_hold    (prof_hold),
      .rank_sref    (rank_sref),
      .rank_pdown   (rank_pdown),
      .zq_done      (zq_done),
      .mstr_active  (mstr_active),
      .mstr_prep    (mstr_prep),
      .mstr_sr      (mstr_sr),
      .mstr_type    (mstr_type),
      .mstr_ready   (mstr_ready),
      .clk_ready    (clk_ready),
      .clk_stop_ok  (clk_stop_ok),
      .insert_valid (insert_valid),
      .insert_entry (insert_entry),
      .bank_open    (bank_open),
      .bank_open_row(bank_open_row),
      .upd_defer    (upd_defer),
      .upd_stop     (upd_stop),
      .ref_forced   (ref_forced)
  );

  // ==========================================================================
  // Initialization and PHY handshakes
  // ==========================================================================
  tdmc_init #(
      .RANKS(RANKS)
  ) u_init (
      .clk                  (clk),
      .rst_n                (rst_n),
      .csr                  (csr_bus.unit),
      .maint                (maint_init.source),
      .bus_idle             (bus_idle),
      .zq_done              (zq_done),
      .dram_reset_n         (dram_reset_n),
      .init_done            (init_done),
      .init_done_pulse      (init_done_pulse),
      .init_busy            (init_busy),
      .init_error           (init_error),
      .mr_busy              (mr_busy),
      .phymstr_active       (phymstr_active),
      .phymstr_late         (phymstr_late),
      .upd_defer            (upd_defer),
      .upd_stop             (upd_stop),
      .ref_forced           (ref_forced),
      .wr_dbi_prog          (wr_dbi_prog),
      .rd_dbi_prog          (rd_dbi_prog),
      .cl_base              (cl_base),
      .rank_pending         (rank_pending),
      .rd_idle              (rd_idle),
      .rank_sref            (rank_sref),
      .rank_pdown           (rank_pdown),
      .wr_dbi_active        (wr_dbi_active),
      .rd_dbi_active        (rd_dbi_active),
      .admit_hold           (admit_hold),
      .lp_suspend           (lp_suspend),
      .dbi_busy             (dbi_busy),
      .mstr_active          (mstr_active),
      .mstr_prep            (mstr_prep),
      .mstr_sr              (mstr_sr),
      .mstr_type            (mstr_type),
      .mstr_ready           (mstr_ready),
      .dfi_init_start       (dfi_init_start),
      .dfi_init_complete    (dfi_init_complete),
      .dfi_phymstr_req      (dfi_phymstr_req),
      .dfi_phymstr_cs_state (dfi_phymstr_cs_state),
      .dfi_phymstr_state_sel(dfi_phymstr_state_sel),
      .dfi_phymstr_type     (dfi_phymstr_type),
      .dfi_phymstr_ack      (dfi_phymstr_ack),
      .dfi_phyupd_req       (dfi_phyupd_req),
      .dfi_phyupd_type      (dfi_phyupd_type),
      .dfi_phyupd_ack       (dfi_phyupd_ack),
      .ctrlupd_req          (ctrlupd_req),
      .dfi_ctrlupd_ack      (dfi_ctrlupd_ack)
  );

  // ==========================================================================
  // DFI command and data phases
  // ==========================================================================
  tdmc_dfi #(
      .RANKS(RANKS)
  ) u_dfi (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr                 (csr_bus.unit),
      .cmd                 (cmd.sink),
      .dram_reset_n        (dram_reset_n),
      .clk_stop_ok         (clk_stop_ok),
      .clk_ready           (clk_ready),
      .wr_en               (wr_en),
      .wr_data             (wr_data),
      .wr_mask             (wr_mask),
      .wr_cs_n             (wr_cs_n),
      .rd_en               (rd_en),
      .rd_cs_n             (rd_cs_n),
      .dfi_address         (dfi_address),
      .dfi_bank            (dfi_bank),
      .dfi_bg              (dfi_bg),
      .dfi_act_n           (dfi_act_n),
      .dfi_cs_n            (dfi_cs_n),
      .dfi_cke             (dfi_cke),
      .dfi_odt             (dfi_odt),
      .dfi_reset_n         (dfi_reset_n),
      .dfi_dram_clk_disable(dfi_dram_clk_disable),
      .ctrlupd_req         (ctrlupd_req),
      .dfi_ctrlupd_req     (dfi_ctrlupd_req),
      .dfi_ctrlupd_ack     (dfi_ctrlupd_ack),
      .hs_hold             (maint_init.hold),
      .dfi_wrdata_en       (dfi_wrdata_en),
      .dfi_wrdata          (dfi_wrdata),
      .dfi_wrdata_mask     (dfi_wrdata_mask),
      .dfi_wrdata_cs_n     (dfi_wrdata_cs_n),
      .dfi_rddata_en       (dfi_rddata_en),
      .dfi_rddata_cs_n     (dfi_rddata_cs_n)
  );

endmodule
