// ============================================================================
// tdmc_top.sv : Talitha-DMC controller top level
// ============================================================================
module tdmc_top
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES,
    parameter int unsigned RANKS   = MAX_RANKS,
    parameter int unsigned BANKS   = BANKS_PER_RANK
) (
    // ------------------------------------------------------------------------
    // Core clock domain
    // ------------------------------------------------------------------------
    input logic clk,
    input logic rst_n,

    // ------------------------------------------------------------------------
    // AXI4 slave ports, index p is port p
    // ------------------------------------------------------------------------
    input  logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] s_axi_awid,
    input  logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [NUM_PORTS-1:0][ AXI_LEN_W-1:0] s_axi_awlen,
    input  logic [NUM_PORTS-1:0][           2:0] s_axi_awsize,
    input  logic [NUM_PORTS-1:0][           1:0] s_axi_awburst,
    input  logic [NUM_PORTS-1:0]                 s_axi_awlock,
    input  logic [NUM_PORTS-1:0][           3:0] s_axi_awcache,
    input  logic [NUM_PORTS-1:0][           2:0] s_axi_awprot,
    input  logic [NUM_PORTS-1:0][           3:0] s_axi_awqos,
    input  logic [NUM_PORTS-1:0][           3:0] s_axi_awregion,
    input  logic [NUM_PORTS-1:0]                 s_axi_awvalid,
    output logic [NUM_PORTS-1:0]                 s_axi_awready,

    input  logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [NUM_PORTS-1:0][AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic [NUM_PORTS-1:0]                 s_axi_wlast,
    input  logic [NUM_PORTS-1:0]                 s_axi_wvalid,
    output logic [NUM_PORTS-1:0]                 s_axi_wready,

    output logic [NUM_PORTS-1:0][AXI_ID_W-1:0] s_axi_bid,
    output logic [NUM_PORTS-1:0][         1:0] s_axi_bresp,
    output logic [NUM_PORTS-1:0]               s_axi_bvalid,
    input  logic [NUM_PORTS-1:0]               s_axi_bready,

    input  logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] s_axi_arid,
    input  logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [NUM_PORTS-1:0][ AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [NUM_PORTS-1:0][           2:0] s_axi_arsize,
    input  logic [NUM_PORTS-1:0][           1:0] s_axi_arburst,
    input  logic [NUM_PORTS-1:0]                 s_axi_arlock,
    input  logic [NUM_PORTS-1:0][           3:0] s_axi_arcache,
    input  logic [NUM_PORTS-1:0][           2:0] s_axi_arprot,
    input  logic [NUM_PORTS-1:0][           3:0] s_axi_arqos,
    input  logic [NUM_PORTS-1:0][           3:0] s_axi_arregion,
    input  logic [NUM_PORTS-1:0]                 s_axi_arvalid,
    output logic [NUM_PORTS-1:0]                 s_axi_arready,

    output logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] s_axi_rid,
    output logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] s_axi_rdata,
    output logic [NUM_PORTS-1:0][           1:0] s_axi_rresp,
    output logic [NUM_PORTS-1:0]                 s_axi_rlast,
    output logic [NUM_PORTS-1:0]                 s_axi_rvalid,
    input  logic [NUM_PORTS-1:0]                 s_axi_rready,

    // ------------------------------------------------------------------------
    // APB4 register slave
    // ------------------------------------------------------------------------
    input  logic                    pclk,
    input  logic                    presetn,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    // ------------------------------------------------------------------------
    // DFI 4.0 at 1:4, phase p in bits [p*W +: W]
    // ------------------------------------------------------------------------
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

    output logic [           DFI_PHASES-1:0] dfi_rddata_en,
    output logic [ DFI_PHASES*MAX_RANKS-1:0] dfi_rddata_cs_n,
    input  logic [DFI_PHASES*DFI_DATA_W-1:0] dfi_rddata,
    input  logic [           DFI_PHASES-1:0] dfi_rddata_valid,
    input  logic [DFI_PHASES*DFI_MASK_W-1:0] dfi_rddata_dbi,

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
    input  logic dfi_ctrlupd_ack,

    // ------------------------------------------------------------------------
    // Interrupt
    // ------------------------------------------------------------------------
    output logic irq
);

  // ==========================================================================
  // Unit connections
  // ==========================================================================
  tdmc_cfg_if csr_bus ();
  tdmc_line_req_if port_rd_req[NUM_PORTS] ();
  tdmc_line_req_if port_wr_req[NUM_PORTS] ();
  tdmc_line_req_if scrub_req ();
  tdmc_line_req_if prof_req ();
  tdmc_admit_if grant ();
  tdmc_queue_if queue ();
  tdmc_bank_if bank ();
  tdmc_cmd_if cmd ();
  tdmc_maint_if maint_ref ();
  tdmc_maint_if maint_init ();
  tdmc_wdata_if port_wdata[NUM_PORTS] ();
  tdmc_wdata_if scrub_wdata ();
  tdmc_wdata_if prof_wdata ();
  tdmc_rd_result_if rd_result ();

  ctrl_status_t                             ctrl_status;
  err_status_t                              err_status;
  prof_status_t                             prof_status;
  logic         [                      7:0] int_status;
  logic                                     init_done;
  logic                                     init_busy;
  logic                                     init_error;
  logic                                     mr_busy;
  logic                                     phymstr_active;
  logic                                     phymstr_late;
  logic                                     upd_defer;
  logic                                     upd_stop;
  logic                                     ctrlupd_req;
  logic         [            MAX_RANKS-1:0] ref_forced;
  logic         [          LINE_ADDR_W-1:0] scrub_pos;
  logic         [                     15:0] scrub_passes;
  logic                                     init_done_pulse;
  logic                                     dram_reset_n;
  logic                                     bus_idle;
  batch_hint_t                              batch_hint;
  logic        [NUM_PORTS-1:0][    BUF_W:0] wr_held;
  logic                                     zq_done;
  logic         [            MAX_RANKS-1:0] rank_pending;
  logic         [            MAX_RANKS-1:0] prof_hold;
  logic         [            MAX_RANKS-1:0] rank_sref;
  logic         [            MAX_RANKS-1:0] rank_pdown;
  logic                                     scrub_pass_done;
  logic                                     prof_done;
  logic                                     prof_invalid;
  logic                                     wr_dbi_prog;
  logic                                     rd_dbi_prog;
  logic         [                      5:0] cl_base;
  logic                                     wr_dbi_active;
  logic                                     rd_dbi_active;
  logic                                     lp_suspend;
  logic                                     admit_hold;
  logic                                     dbi_busy;
  logic                                     rd_idle;
  logic                                     mstr_active;
  logic                                     mstr_prep;
  logic         [            MAX_RANKS-1:0] mstr_sr;
  logic         [                      1:0] mstr_type;
  logic                                     mstr_ready;
  logic         [            MAX_RANKS-1:0] clk_stop_ok;
  logic                                     clk_ready;

  logic         [           DFI_PHASES-1:0] wr_phase_en;
  logic         [DFI_PHASES*DFI_DATA_W-1:0] wr_phase_data;
  logic         [DFI_PHASES*DFI_MASK_W-1:0] wr_phase_mask;
  logic         [ DFI_PHASES*MAX_RANKS-1:0] wr_phase_cs_n;
  logic         [           DFI_PHASES-1:0] rd_phase_en;
  logic         [ DFI_PHASES*MAX_RANKS-1:0] rd_phase_cs_n;

  // ==========================================================================
  // Register file
  // ==========================================================================
  tdmc_csr u_csr (
      .pclk         (pclk),
      .presetn      (presetn),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .clk          (clk),
      .rst_n        (rst_n),
      .csr          (csr_bus.csr),
      .wr_dbi_prog  (wr_dbi_prog),
      .rd_dbi_prog  (rd_dbi_prog),
      .cl_base      (cl_base),
      .wr_dbi_active(wr_dbi_active),
      .rd_dbi_active(rd_dbi_active),
      .lp_suspend   (lp_suspend),
      .ctrl_status  (ctrl_status),
      .err_status   (err_status),
      .prof_status  (prof_status),
      .int_status   (int_status)
  );

  // ==========================================================================
  // Port front ends
  // ==========================================================================
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    tdmc_port #(
        .PORT_INDEX(p)
    ) u_port (
        .clk           (clk),
        .rst_n         (rst_n),
        .csr           (csr_bus.unit),
        .enable        (init_done),
        .s_axi_awid    (s_axi_awid[p]),
        .s_axi_awaddr  (s_axi_awaddr[p]),
        .s_axi_awlen   (s_axi_awlen[p]),
        .s_axi_awsize  (s_axi_awsize[p]),
        .s_axi_awburst (s_axi_awburst[p]),
        .s_axi_awlock  (s_axi_awlock[p]),
        .s_axi_awcache (s_axi_awcache[p]),
        .s_axi_awprot  (s_axi_awprot[p]),
        .s_axi_awqos   (s_axi_awqos[p]),
        .s_axi_awregion(s_axi_awregion[p]),
        .s_axi_awvalid (s_axi_awvalid[p]),
        .s_axi_awready (s_axi_awready[p]),
        .s_axi_wdata   (s_axi_wdata[p]),
        .s_axi_wstrb   (s_axi_wstrb[p]),
        .s_axi_wlast   (s_axi_wlast[p]),
        .s_axi_wvalid  (s_axi_wvalid[p]),
        .s_axi_wready  (s_axi_wready[p]),
        .s_axi_bid     (s_axi_bid[p]),
        .s_axi_bresp   (s_axi_bresp[p]),
        .s_axi_bvalid  (s_axi_bvalid[p]),
        .s_axi_bready  (s_axi_bready[p]),
        .s_axi_arid    (s_axi_arid[p]),
        .s_axi_araddr  (s_axi_araddr[p]),
        .s_axi_arlen   (s_axi_arlen[p]),
        .s_axi_arsize  (s_axi_arsize[p]),
        .s_axi_arburst (s_axi_arburst[p]),
        .s_axi_arlock  (s_axi_arlock[p]),
        .s_axi_arcache (s_axi_arcache[p]),
        .s_axi_arprot  (s_axi_arprot[p]),
        .s_axi_arqos   (s_axi_arqos[p]),
        .s_axi_arregion(s_axi_arregion[p]),
        .s_axi_arvalid (s_axi_arvalid[p]),
        .s_axi_arready (s_axi_arready[p]),
        .s_axi_rid     (s_axi_rid[p]),
        .s_axi_rdata   (s_axi_rdata[p]),
        .s_axi_rresp   (s_axi_rresp[p]),
        .s_axi_rlast   (s_axi_rlast[p]),
        .s_axi_rvalid  (s_axi_rvalid[p]),
        .s_axi_rready  (s_axi_rready[p]),
        .rd_req        (port_rd_req[p].requester),
        .wr_req        (port_wr_req[p].requester),
        .wdata         (port_wdata[p].buffer),
        .rd_result     (rd_result.sink)
    );
  end

  // ==========================================================================
  // QoS and admission
  // ==========================================================================
  tdmc_admit #(
      .ENTRIES(ENTRIES)
  ) u_admit (
      .clk       (clk),
      .rst_n     (rst_n),
      .hold      (admit_hold),
      .batch_hint(batch_hint),
      .wr_held   (wr_held),
      .csr       (csr_bus.unit),
      .port_rd   (port_rd_req),
      .port_wr   (port_wr_req),
      .scrub     (scrub_req.admit),
      .prof      (prof_req.admit),
      .grant     (grant.admit)
  );

  // ==========================================================================
  // Address map, regions and hazards
  // ==========================================================================
  tdmc_addr_map #(
      .ENTRIES(ENTRIES)
  ) u_addr_map (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr_bus.unit),
      .grant(grant.map),
      .queue(queue.admit)
  );

  // ==========================================================================
  // Scheduler and timing engine
  // ==========================================================================
  tdmc_sched #(
      .ENTRIES(ENTRIES),
      .RANKS  (RANKS),
      .BANKS  (BANKS)
  ) u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .csr         (csr_bus.unit),
      .queue       (queue.sched),
      .bank        (bank.sched),
      .cmd         (cmd.sched),
      .maint_ref   (maint_ref.sched),
      .maint_init  (maint_init.sched),
      .rd_result   (rd_result.sink),
      .rank_pending(rank_pending),
      .bus_idle    (bus_idle),
      .wr_held     (wr_held),
      .batch_hint  (batch_hint)
  );

  tdmc_timing #(
      .RANKS(RANKS),
      .BANKS(BANKS)
  ) u_timing (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr_bus.unit),
      .cmd  (cmd.sink),
      .bank (bank.timing)
  );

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
      .insert_valid (queue.insert_valid),
      .insert_entry (queue.insert_entry),
      .bank_open    (bank.open),
      .bank_open_row(bank.open_row),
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

  always_comb begin
    ctrl_status                = '0;
    ctrl_status.init_busy      = init_busy;
    ctrl_status.init_done      = init_done;
    ctrl_status.init_error     = init_error;
    ctrl_status.mr_busy        = mr_busy;
    ctrl_status.rank_sref      = rank_sref;
    ctrl_status.rank_pdown     = rank_pdown;
    ctrl_status.phymstr_active = phymstr_active;
    ctrl_status.phymstr_late   = phymstr_late;
    ctrl_status.dbi_busy       = dbi_busy;
  end

  // ==========================================================================
  // Write path and read path
  // ==========================================================================
  tdmc_wpath u_wpath (
      .clk        (clk),
      .rst_n      (rst_n),
      .csr        (csr_bus.unit),
      .cmd        (cmd.sink),
      .port_wdata (port_wdata),
      .scrub_wdata(scrub_wdata.wpath),
      .prof_wdata (prof_wdata.wpath),
      .rd_result  (rd_result.sink),
      .wr_en      (wr_phase_en),
      .wr_data    (wr_phase_data),
      .wr_mask    (wr_phase_mask),
      .wr_cs_n    (wr_phase_cs_n)
  );

  tdmc_rpath u_rpath (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr             (csr_bus.unit),
      .cmd             (cmd.sink),
      .rd_en           (rd_phase_en),
      .rd_cs_n         (rd_phase_cs_n),
      .dfi_rddata      (dfi_rddata),
      .dfi_rddata_valid(dfi_rddata_valid),
      .dfi_rddata_dbi  (dfi_rddata_dbi),
      .rd_result       (rd_result.source),
      .idle            (rd_idle)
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
      .ctrlupd_req         (ctrlupd_req),
      .dfi_ctrlupd_req     (dfi_ctrlupd_req),
      .dfi_ctrlupd_ack     (dfi_ctrlupd_ack),
      .hs_hold             (maint_init.hold),
      .clk_stop_ok         (clk_stop_ok),
      .clk_ready           (clk_ready),
      .wr_en               (wr_phase_en),
      .wr_data             (wr_phase_data),
      .wr_mask             (wr_phase_mask),
      .wr_cs_n             (wr_phase_cs_n),
      .rd_en               (rd_phase_en),
      .rd_cs_n             (rd_phase_cs_n),
      .dfi_address         (dfi_address),
      .dfi_bank            (dfi_bank),
      .dfi_bg              (dfi_bg),
      .dfi_act_n           (dfi_act_n),
      .dfi_cs_n            (dfi_cs_n),
      .dfi_cke             (dfi_cke),
      .dfi_odt             (dfi_odt),
      .dfi_reset_n         (dfi_reset_n),
      .dfi_dram_clk_disable(dfi_dram_clk_disable),
      .dfi_wrdata_en       (dfi_wrdata_en),
      .dfi_wrdata          (dfi_wrdata),
      .dfi_wrdata_mask     (dfi_wrdata_mask),
      .dfi_wrdata_cs_n     (dfi_wrdata_cs_n),
      .dfi_rddata_en       (dfi_rddata_en),
      .dfi_rddata_cs_n     (dfi_rddata_cs_n)
  );

  // ==========================================================================
  // Error manager, scrubber and retention profiler
  // ==========================================================================
  tdmc_errmgr u_errmgr (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr            (csr_bus.unit),
      .rd_result      (rd_result.sink),
      .init_done_pulse(init_done_pulse),
      .scrub_pass_done(scrub_pass_done),
      .prof_done      (prof_done),
      .prof_invalid   (prof_invalid),
      .phymstr_active (phymstr_active),
      .scrub_pos      (scrub_pos),
      .scrub_passes   (scrub_passes),
      .err_status     (err_status),
      .int_status     (int_status),
      .irq            (irq)
  );

  tdmc_scrub u_scrub (
      .clk         (clk),
      .rst_n       (rst_n),
      .csr         (csr_bus.unit),
      .init_done   (init_done),
      .req         (scrub_req.requester),
      .wdata       (scrub_wdata.buffer),
      .rd_result   (rd_result.sink),
      .scrub_pos   (scrub_pos),
      .scrub_passes(scrub_passes),
      .pass_done   (scrub_pass_done)
  );

  tdmc_profiler u_profiler (
      .clk         (clk),
      .rst_n       (rst_n),
      .csr         (csr_bus.unit),
      .req         (prof_req.requester),
      .wdata       (prof_wdata.buffer),
      .rd_result   (rd_result.sink),
      .rank_pending(rank_pending),
      .rank_sref   (rank_sref),
      .hold        (prof_hold),
      .status      (prof_status),
      .done        (prof_done),
      .invalid     (prof_invalid)
  );

endmodule
