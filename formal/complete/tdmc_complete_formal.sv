// ============================================================================
// tdmc_complete_formal.sv : AXI completion, order and data proof harness
// ============================================================================
module tdmc_complete_formal
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned RANKS   = 1,
    parameter int unsigned BANKS   = 2,
    // AXI IDs in use, 1 or 2
    parameter int unsigned IDS     = 2,
    // Open transactions of each direction the master keeps at most
    parameter int unsigned TRACK   = 4
) (
    input logic clk,

    // AXI master
    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [ AXI_LEN_W-1:0] awlen,
    input logic                  awvalid,
    input logic [          63:0] wword,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic                  wlast,
    input logic                  wvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [ AXI_LEN_W-1:0] arlen,
    input logic                  arvalid,
    input logic                  rready,

    // Symbolic line (address bits 8 to 6) and data of its first word, fixed
    // after reset
    input logic [ 2:0] sym_line_in,
    input logic [63:0] sym_data_in,

    // Configuration choices, fixed after reset
    input cell_pol_e    pol_in,
    input logic         wr_dbi_in,
    input logic         rd_dbi_in,
    input page_policy_e policy_in,

    // DRAM model error injection
    input logic [1:0] inject_kind,
    input logic [2:0] inject_beat,
    input logic [6:0] inject_bit_a,
    input logic [6:0] inject_bit_b
);

  localparam int unsigned TRACK_W = $clog2(TRACK + 1);
  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned RQ_DEPTH = 4;
  localparam int unsigned VER_W = 4;
  localparam int unsigned WORD_BYTES = 8;

  // Error injection kinds
  localparam logic [1:0] INJECT_NONE = 2'd0;
  localparam logic [1:0] INJECT_ONE = 2'd1;
  localparam logic [1:0] INJECT_TWO = 2'd2;

  // ==========================================================================
  // Programmed timings in nCK
  // ==========================================================================
  // The DFI write latency lands write data in the DRAM model three cycles
  // after its CAS and read data returns two cycles after its CAS, so every
  // write that the timing engine puts ahead of a read (CWL + 4 + tWTR_S =
  // 15 nCK) has landed when the read samples the line.
  localparam int T_CL = 10;
  localparam int T_CWL = 9;
  localparam int T_RCD = 6;
  localparam int T_RP = 6;
  localparam int T_RAS = 12;
  localparam int T_RC = 18;
  localparam int T_RTP = 4;
  localparam int T_WR = 6;
  localparam int T_CCD_S = 4;
  localparam int T_CCD_L = 5;
  localparam int T_RRD_S = 4;
  localparam int T_RRD_L = 5;
  localparam int T_FAW = 20;
  localparam int T_WTR_S = 2;
  localparam int T_WTR_L = 4;
  localparam int T_RTW = 8;
  localparam int T_RTRS = 2;
  localparam int T_RFC = 24;
  localparam int T_XS = 28;
  localparam int T_XPR = 8;
  localparam int TPHY_WRLAT = 10;
  localparam int TRDDATA_EN = 6;

  // ==========================================================================
  // Reset and fixed choices
  // ==========================================================================
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started;

  logic         [ 2:0] sym_line;
  logic         [63:0] sym_data;
  cell_pol_e           pol;
  logic                wr_dbi_en;
  logic                rd_dbi_en;
  page_policy_e        policy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sym_line  <= sym_line_in;
      sym_data  <= sym_data_in;
      pol       <= pol_in;
      wr_dbi_en <= wr_dbi_in;
      rd_dbi_en <= rd_dbi_in;
      policy    <= policy_in;
    end
  end

  // The symbolic word is the first of its line. W data carries a free
  // word in that position and zero in the others, so that only one code
  // word of a line is symbolic.
  logic [           3:0] sym_beat;
  logic [AXI_DATA_W-1:0] wdata;

  assign sym_beat = {sym_line, 1'b0};
  assign wdata    = AXI_DATA_W'(wword);

  // ==========================================================================
  // Configuration
  // ==========================================================================
  // Line address bit 0 selects the bank, bit 1 the column and bit 2 the
  // row. Select 31 lies above the line address and reads as zero.
  localparam logic [MAP_SEL_W-1:0] SEL_NONE = 5'd31;

  cfg_t cfg;

  always_comb begin
    cfg                 = '0;
    cfg.timing.cl       = 6'(T_CL);
    cfg.timing.cwl      = 6'(T_CWL);
    cfg.timing.t_rcd    = 8'(T_RCD);
    cfg.timing.t_rp     = 8'(T_RP);
    cfg.timing.t_ras    = 8'(T_RAS);
    cfg.timing.t_rc     = 8'(T_RC);
    cfg.timing.t_rtp    = 8'(T_RTP);
    cfg.timing.t_wr     = 8'(T_WR);
    cfg.timing.t_ccd_s  = 8'(T_CCD_S);
    cfg.timing.t_ccd_l  = 8'(T_CCD_L);
    cfg.timing.t_rrd_s  = 8'(T_RRD_S);
    cfg.timing.t_rrd_l  = 8'(T_RRD_L);
    cfg.timing.t_faw    = 8'(T_FAW);
    cfg.timing.t_wtr_s  = 8'(T_WTR_S);
    cfg.timing.t_wtr_l  = 8'(T_WTR_L);
    cfg.timing.t_rtw    = 8'(T_RTW);
    cfg.timing.t_rtrs   = 8'(T_RTRS);
    cfg.timing.t_cke    = 8'd4;
    cfg.timing.t_ckesr  = 8'd5;
    cfg.timing.t_xp     = 8'd6;
    cfg.timing.t_mod    = 8'd8;
    cfg.timing.t_mrd    = 8'd8;
    cfg.timing.t_rfc    = 11'(T_RFC);
    cfg.timing.t_xs     = 11'(T_XS);
    cfg.timing.t_xsdll  = 11'(T_XS);
    cfg.timing.t_xpr    = 11'(T_XPR);
    cfg.timing.t_zqcs   = 10'd16;
    cfg.timing.t_zqoper = 10'd32;
    cfg.timing.t_zqinit = 11'd32;
    cfg.timing.t_refi   = 16'd1560;
    cfg.timing.t_cksre  = 8'd8;
    cfg.timing.t_cksrx  = 8'd8;

    cfg.geom.two_ranks  = 1'b0;
    cfg.geom.row_w      = 5'd17;
    cfg.geom.col_w      = 4'd10;
    cfg.geom.bank_hash  = 1'b0;
    cfg.geom.map_rank   = SEL_NONE;
    cfg.geom.map_bg     = {BG_W{SEL_NONE}};
    cfg.geom.map_ba     = {BA_W{SEL_NONE}};
    cfg.geom.map_row    = {ROW_W{SEL_NONE}};
    cfg.geom.map_col    = {LCOL_W{SEL_NONE}};
    cfg.geom.map_ba[0]  = 5'd0;
    cfg.geom.map_col[0] = 5'd1;
    cfg.geom.map_row[0] = 5'd2;

    cfg.def_pol         = pol;
    cfg.def_mode        = CODE_SECDED;

    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_qos[p].rate_guar = 9'd256;
      cfg.port_qos[p].rate_max  = 9'd256;
      cfg.port_qos[p].burst     = 8'd16;
      cfg.port_qos[p].rd_max = 6'(ENTRIES);
      cfg.port_qos[p].wr_max = 6'(ENTRIES);
    end

    cfg.sched.wm_high      = 6'd6;
    cfg.sched.wm_low       = 6'd2;
    cfg.sched.min_batch    = 8'd1;
    cfg.sched.wr_idle_exit = 8'd4;
    cfg.sched.age_thresh   = 12'd4;
    cfg.sched.page_policy  = policy;

    cfg.dfi.tphy_wrlat     = 6'(TPHY_WRLAT);
    cfg.dfi.tphy_wrdata    = 4'd0;
    cfg.dfi.trddata_en     = 6'(TRDDATA_EN);

    cfg.misc.wr_dbi_en     = wr_dbi_en;
    cfg.misc.rd_dbi_en     = rd_dbi_en;
    cfg.misc.prof_quota    = 6'(ENTRIES);
  end

  // ==========================================================================
  // Design under proof
  // ==========================================================================
  tdmc_cfg_if csr ();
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

  assign csr.cfg = cfg;
  assign csr.cmd = '0;

  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic                  awready;
  logic                  wready;
  logic                  arready;
  logic [  AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  rvalid;

  tdmc_port #(
      .PORT_INDEX(0)
  ) u_port (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr           (csr),
      .enable        (1'b1),
      .s_axi_awid    (awid),
      .s_axi_awaddr  (awaddr),
      .s_axi_awlen   (awlen),
      .s_axi_awsize  (3'd5),
      .s_axi_awburst (2'b01),
      .s_axi_awlock  (1'b0),
      .s_axi_awcache (4'd0),
      .s_axi_awprot  (3'd0),
      .s_axi_awqos   (4'd0),
      .s_axi_awregion(4'd0),
      .s_axi_awvalid (awvalid),
      .s_axi_awready (awready),
      .s_axi_wdata   (wdata),
      .s_axi_wstrb   (wstrb),
      .s_axi_wlast   (wlast),
      .s_axi_wvalid  (wvalid),
      .s_axi_wready  (wready),
      .s_axi_bid     (bid),
      .s_axi_bresp   (bresp),
      .s_axi_bvalid  (bvalid),
      .s_axi_bready  (bready),
      .s_axi_arid    (arid),
      .s_axi_araddr  (araddr),
      .s_axi_arlen   (arlen),
      .s_axi_arsize  (3'd5),
      .s_axi_arburst (2'b01),
      .s_axi_arlock  (1'b0),
      .s_axi_arcache (4'd0),
      .s_axi_arprot  (3'd0),
      .s_axi_arqos   (4'd0),
      .s_axi_arregion(4'd0),
      .s_axi_arvalid (arvalid),
      .s_axi_arready (arready),
      .s_axi_rid     (rid),
      .s_axi_rdata   (rdata),
      .s_axi_rresp   (rresp),
      .s_axi_rlast   (rlast),
      .s_axi_rvalid  (rvalid),
      .s_axi_rready  (rready),
      .rd_req        (port_rd_req[0]),
      .wr_req        (port_wr_req[0]),
      .wdata         (port_wdata[0]),
      .rd_result     (rd_result)
  );

  // Ports 1 to 3, the scrubber and the profiler stay idle
  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_idle_port
    assign port_rd_req[p].valid   = 1'b0;
    assign port_rd_req[p].req     = '0;
    assign port_rd_req[p].excl_ok = 1'b0;
    assign port_wr_req[p].valid   = 1'b0;
    assign port_wr_req[p].req     = '0;
    assign port_wr_req[p].excl_ok = 1'b0;
    assign port_wdata[p].rd_data  = '0;
    assign port_wdata[p].rd_strb  = '0;
    assign port_wdata[p].rd_ecc   = '0;
  end

  assign scrub_req.valid     = 1'b0;
  assign scrub_req.req       = '0;
  assign scrub_req.excl_ok   = 1'b0;
  assign prof_req.valid      = 1'b0;
  assign prof_req.req        = '0;
  assign prof_req.excl_ok    = 1'b0;
  assign scrub_wdata.rd_data = '0;
  assign scrub_wdata.rd_strb = '0;
  assign scrub_wdata.rd_ecc  = '0;
  assign prof_wdata.rd_data  = '0;
  assign prof_wdata.rd_strb  = '0;
  assign prof_wdata.rd_ecc   = '0;

  logic        [MAX_RANKS-1:0] rank_pending;
  logic                        bus_idle;
  batch_hint_t                 batch_hint;

  tdmc_admit #(
      .ENTRIES(ENTRIES)
  ) u_admit (
      .clk       (clk),
      .rst_n     (rst_n),
      .hold      (1'b0),
      .batch_hint(batch_hint),
      .csr       (csr),
      .port_rd   (port_rd_req),
      .port_wr   (port_wr_req),
      .scrub     (scrub_req),
      .prof      (prof_req),
      .grant     (grant)
  );

  tdmc_addr_map #(
      .ENTRIES(ENTRIES)
  ) u_addr_map (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr),
      .grant(grant),
      .queue(queue)
  );

  tdmc_sched #(
      .ENTRIES(ENTRIES),
      .RANKS  (RANKS),
      .BANKS  (BANKS)
  ) u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .csr         (csr),
      .queue       (queue),
      .bank        (bank),
      .cmd         (cmd),
      .maint_ref   (maint_ref),
      .maint_init  (maint_init),
      .rd_result   (rd_result),
      .rank_pending(rank_pending),
      .bus_idle    (bus_idle),
      .batch_hint  (batch_hint)
  );

  tdmc_timing #(
      .RANKS(RANKS),
      .BANKS(BANKS)
  ) u_timing (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr),
      .cmd  (cmd),
      .bank (bank)
  );

  logic [           DFI_PHASES-1:0] wr_en;
  logic [DFI_PHASES*DFI_DATA_W-1:0] wr_data;
  logic [DFI_PHASES*DFI_MASK_W-1:0] wr_mask;
  logic [ DFI_PHASES*MAX_RANKS-1:0] wr_cs_n;
  logic [           DFI_PHASES-1:0] rd_en;
  logic [ DFI_PHASES*MAX_RANKS-1:0] rd_cs_n;
  logic [DFI_PHASES*DFI_DATA_W-1:0] dfi_rddata;
  logic [           DFI_PHASES-1:0] dfi_rddata_valid;
  logic [DFI_PHASES*DFI_MASK_W-1:0] dfi_rddata_dbi;
  logic                             rd_idle;

  tdmc_wpath u_wpath (
      .clk        (clk),
      .rst_n      (rst_n),
      .csr        (csr),
      .cmd        (cmd),
      .port_wdata (port_wdata),
      .scrub_wdata(scrub_wdata),
      .prof_wdata (prof_wdata),
      .rd_result  (rd_result),
      .wr_en      (wr_en),
      .wr_data    (wr_data),
      .wr_mask    (wr_mask),
      .wr_cs_n    (wr_cs_n)
  );

  tdmc_rpath u_rpath (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr             (csr),
      .cmd             (cmd),
      .rd_en           (rd_en),
      .rd_cs_n         (rd_cs_n),
      .dfi_rddata      (dfi_rddata),
      .dfi_rddata_valid(dfi_rddata_valid),
      .dfi_rddata_dbi  (dfi_rddata_dbi),
      .rd_result       (rd_result),
      .idle            (rd_idle)
  );

  // ==========================================================================
  // Maintenance sources
  // ==========================================================================
  // The initialization source asks for CKE once. Refresh, ZQ and power-down
  // stay quiet, and no source blocks, closes or holds.
  logic cke_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cke_done <= 1'b0;
    end else if (maint_init.gnt) begin
      cke_done <= 1'b1;
    end
  end

  always_comb begin
    maint_init.req           = rst_n && !cke_done;
    maint_init.cmd           = '0;
    maint_init.cmd.op        = MNT_CKE;
    maint_init.cmd.rank_mask = 2'b01;
    maint_init.block         = '0;
    maint_init.close         = '0;
    maint_init.hold          = 1'b0;
    maint_ref.req            = 1'b0;
    maint_ref.cmd            = '0;
    maint_ref.block          = '0;
    maint_ref.close          = '0;
    maint_ref.hold           = 1'b0;
  end

  // ==========================================================================
  // DRAM model of the symbolic line
  // ==========================================================================
  // Only the symbolic line is stored, as cells (the bus with write DBI
  // undone). Every other line reads as zero on the bus. A CAS addresses it when its bank, column and the bank's open
  // row match. Bursts leave the DFI data phases in CAS order, so each
  // direction keeps a queue of the CASes still to transfer.
  logic [BANKS-1:0][ROW_W-1:0] open_row;
  logic                        cas_sym;
  logic                        cas_read_axi;

  always_ff @(posedge clk) begin
    if (cmd.act.valid && (int'(cmd.act.ba) < BANKS)) begin
      open_row[cmd.act.ba[0]] <= cmd.act.row;
    end
  end

  assign cas_sym = cmd.cas.valid && (cmd.cas.rank == '0) && (cmd.cas.bg == '0) &&
      (cmd.cas.ba == BA_W'(sym_line[0])) && (cmd.cas.col == LCOL_W'(sym_line[1])) &&
      (open_row[sym_line[0]] == ROW_W'(sym_line[2]));
  assign cas_read_axi = cmd.cas.tag.op == OP_READ;

  typedef struct packed {
    logic             sym;
    logic             axi;
    logic [VER_W-1:0] version;
  } rd_burst_t;

  logic      [  WQ_DEPTH-1:0]                 wq;
  logic      [           2:0]                 wq_count;
  logic      [           1:0]                 wq_pos;
  logic                                       w_cur;
  rd_burst_t [  RQ_DEPTH-1:0]                 rq;
  logic      [           2:0]                 rq_count;
  logic      [           1:0]                 rq_pos;
  rd_burst_t                                  r_cur;
  logic      [           1:0]                 r_kind;
  logic      [           2:0]                 r_beat;
  logic      [           6:0]                 r_bit_a;
  logic      [           6:0]                 r_bit_b;
  logic      [     VER_W-1:0]                 cas_count;
  logic      [     VER_W-1:0]                 land_count;
  logic      [     BEATS-1:0][    BEAT_W-1:0] cells;
  logic      [DFI_PHASES-1:0]                 ret_valid;

  // Next state of the model
  logic      [  WQ_DEPTH-1:0]                 wq_d;
  logic      [           2:0]                 wq_count_d;
  logic      [           1:0]                 wq_pos_d;
  logic                                       w_cur_d;
  rd_burst_t [  RQ_DEPTH-1:0]                 rq_d;
  logic      [           2:0]                 rq_count_d;
  logic      [           1:0]                 rq_pos_d;
  rd_burst_t                                  r_cur_d;
  logic      [           1:0]                 r_kind_d;
  logic      [           2:0]                 r_beat_d;
  logic      [           6:0]                 r_bit_a_d;
  logic      [           6:0]                 r_bit_b_d;
  logic      [     VER_W-1:0]                 cas_count_d;
  logic      [     VER_W-1:0]                 land_count_d;
  logic      [     BEATS-1:0][    BEAT_W-1:0] cells_d;
  logic      [DFI_PHASES-1:0][DFI_DATA_W-1:0] ret_data_d;
  logic      [DFI_PHASES-1:0][DFI_MASK_W-1:0] ret_dbi_d;

  // Model events for the checks
  logic                                       w_underflow;
  logic                                       r_underflow;
  logic                                       w_overflow;
  logic                                       r_overflow;
  logic                                       stale_read;
  logic                                       inject_event;
  logic      [           1:0]                 inject_event_kind;

  function automatic logic [BEAT_W-1:0] undo_write_dbi(logic [BEAT_W-1:0] bus,
                                                       logic [LANES-1:0] dbi_n, logic enable);
    logic [BEAT_W-1:0] value;
    for (int lane = 0; lane < LANES; lane++) begin
      value[8*lane+:8] = bus[8*lane+:8] ^ {8{enable & ~dbi_n[lane]}};
    end
    return value;
  endfunction

  always_comb begin
    wq_d              = wq;
    wq_count_d        = wq_count;
    wq_pos_d          = wq_pos;
    w_cur_d           = w_cur;
    rq_d              = rq;
    rq_count_d        = rq_count;
    rq_pos_d          = rq_pos;
    r_cur_d           = r_cur;
    r_kind_d          = r_kind;
    r_beat_d          = r_beat;
    r_bit_a_d         = r_bit_a;
    r_bit_b_d         = r_bit_b;
    cas_count_d       = cas_count;
    land_count_d      = land_count;
    cells_d           = cells;
    ret_data_d        = '0;
    ret_dbi_d         = '1;
    w_underflow       = 1'b0;
    r_underflow       = 1'b0;
    w_overflow        = 1'b0;
    r_overflow        = 1'b0;
    stale_read        = 1'b0;
    inject_event      = 1'b0;
    inject_event_kind = INJECT_NONE;

    // Write bursts landing
    for (int phase = 0; phase < DFI_PHASES; phase++) begin
      if (wr_en[phase]) begin
        if (wq_pos_d == 2'd0) begin
          w_underflow = w_underflow | (wq_count_d == '0);
          w_cur_d     = wq_d[0];
          wq_d        = wq_d >> 1;
          wq_count_d  = wq_count_d - 3'd1;
        end
        if (w_cur_d) begin
          for (int half = 0; half < 2; half++) begin
            cells_d[2*wq_pos_d+half] = undo_write_dbi(
              wr_data[DFI_DATA_W*phase+BEAT_W*half+:BEAT_W],
              wr_mask[DFI_MASK_W*phase+LANES*half+:LANES],
              wr_dbi_en
            );
          end
          if (wq_pos_d == 2'd3) begin
            land_count_d = land_count_d + VER_W'(1);
          end
        end
        wq_pos_d = wq_pos_d + 2'd1;
      end
    end

    // Read bursts returning one cycle after the read data enable
    for (int phase = 0; phase < DFI_PHASES; phase++) begin
      if (ret_valid[phase]) begin
        if (rq_pos_d == 2'd0) begin
          r_underflow = r_underflow | (rq_count_d == '0);
          r_cur_d     = rq_d[0];
          rq_d        = rq_d >> $bits(rd_burst_t);
          rq_count_d  = rq_count_d - 3'd1;
          r_kind_d    = (r_cur_d.sym && r_cur_d.axi) ? inject_kind : INJECT_NONE;
          r_beat_d    = inject_beat;
          r_bit_a_d   = inject_bit_a;
          r_bit_b_d   = inject_bit_b;
          stale_read  = stale_read | (r_cur_d.sym && (land_count_d != r_cur_d.version));
          if (r_kind_d != INJECT_NONE) begin
            inject_event      = 1'b1;
            inject_event_kind = r_kind_d;
          end
        end
        if (r_cur_d.sym) begin
          for (int half = 0; half < 2; half++) begin
            logic [BEAT_W-1:0] beat_cells;
            logic [ LANES-1:0] beat_dbi_n;
            beat_cells = cells_d[2*rq_pos_d+half];
            if ((r_kind_d != INJECT_NONE) && (r_beat_d == 3'(2 * rq_pos_d + half))) begin
              beat_cells[r_bit_a_d] = ~beat_cells[r_bit_a_d];
              if (r_kind_d == INJECT_TWO) begin
                beat_cells[r_bit_b_d] = ~beat_cells[r_bit_b_d];
              end
            end
            // Read DBI: a byte with more than four zeros is driven inverted
            beat_dbi_n = '1;
            for (int lane = 0; lane < LANES; lane++) begin
              logic invert;
              invert = rd_dbi_en && ($countones(beat_cells[8*lane+:8]) < 4);
              beat_cells[8*lane+:8] = beat_cells[8*lane+:8] ^ {8{invert}};
              if (rd_dbi_en) begin
                beat_dbi_n[lane] = ~invert;
              end
            end
            ret_data_d[phase][BEAT_W*half+:BEAT_W] = beat_cells;
            ret_dbi_d[phase][LANES*half+:LANES]    = beat_dbi_n;
          end
        end
        rq_pos_d = rq_pos_d + 2'd1;
      end
    end

    // New CASes
    if (cmd.cas.valid && cmd.cas.write) begin
      w_overflow = wq_count_d == 3'(WQ_DEPTH);
      wq_d[wq_count_d[1:0]] = cas_sym;
      wq_count_d = wq_count_d + 3'd1;
      if (cas_sym) begin
        cas_count_d = cas_count_d + VER_W'(1);
      end
    end
    if (cmd.cas.valid && !cmd.cas.write) begin
      r_overflow = rq_count_d == 3'(RQ_DEPTH);
      rq_d[rq_count_d[1:0]] = '{sym: cas_sym, axi: cas_read_axi, version: cas_count_d};
      rq_count_d = rq_count_d + 3'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wq         <= '0;
      wq_count   <= '0;
      wq_pos     <= '0;
      w_cur      <= 1'b0;
      rq         <= '0;
      rq_count   <= '0;
      rq_pos     <= '0;
      r_cur      <= '0;
      r_kind     <= INJECT_NONE;
      cas_count  <= '0;
      land_count <= '0;
      ret_valid  <= '0;
    end else begin
      wq         <= wq_d;
      wq_count   <= wq_count_d;
      wq_pos     <= wq_pos_d;
      w_cur      <= w_cur_d;
      rq         <= rq_d;
      rq_count   <= rq_count_d;
      rq_pos     <= rq_pos_d;
      r_cur      <= r_cur_d;
      r_kind     <= r_kind_d;
      cas_count  <= cas_count_d;
      land_count <= land_count_d;
      ret_valid  <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    r_beat         <= r_beat_d;
    r_bit_a        <= r_bit_a_d;
    r_bit_b        <= r_bit_b_d;
    cells          <= cells_d;
    dfi_rddata     <= ret_data_d;
    dfi_rddata_dbi <= ret_dbi_d;
  end

  // The returned phases follow the read data enable by two cycles: one in
  // ret_valid, where the model fills the data, and one in the output
  // register that holds it.
  logic [DFI_PHASES-1:0] ret_valid_q;

  assign dfi_rddata_valid = ret_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_valid_q <= '0;
    end else begin
      ret_valid_q <= ret_valid;
    end
  end

  // ==========================================================================
  // AXI transaction tables
  // ==========================================================================
  // Both tables hold the open transactions in the order of acceptance. A
  // response of one ID belongs to the oldest open entry of that ID.
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  // Writes
  logic [     TRACK-1:0]                 wt_valid;
  logic [     TRACK-1:0][  AXI_ID_W-1:0] wt_id;
  logic [     TRACK-1:0][           3:0] wt_beat;
  logic [     TRACK-1:0]                 wt_len;
  logic [     TRACK-1:0]                 wt_count;
  logic [     TRACK-1:0]                 wt_done;
  logic [     TRACK-1:0]                 wt_line;
  logic [     TRACK-1:0]                 wt_wrote;
  logic [     TRACK-1:0]                 wt_word;

  // Reads
  logic [     TRACK-1:0]                 rt_valid;
  logic [     TRACK-1:0][  AXI_ID_W-1:0] rt_id;
  logic [     TRACK-1:0]                 rt_len;
  logic [     TRACK-1:0]                 rt_count;
  logic [     TRACK-1:0]                 rt_line;
  logic [     TRACK-1:0]                 rt_word;
  logic [     TRACK-1:0]                 rt_word_beat;
  logic [     TRACK-1:0]                 rt_check;
  logic [     TRACK-1:0]                 rt_good;
  logic [     TRACK-1:0][WORD_BYTES-1:0] rt_known;
  logic [     TRACK-1:0][           1:0] rt_inject;

  // Symbolic word state: bytes whose last write carried the symbolic data,
  // and a line that holds a complete code word
  logic [WORD_BYTES-1:0]                 known;
  logic                                  line_good;

  // Lookups
  logic                                  w_hit;
  logic [   TRACK_W-1:0]                 w_idx;
  logic                                  b_hit;
  logic [   TRACK_W-1:0]                 b_idx;
  logic                                  r_hit;
  logic [   TRACK_W-1:0]                 r_idx;
  logic                                  sym_read_open;
  logic [   TRACK_W-1:0]                 sym_read_idx;
  logic [   TRACK_W-1:0]                 wt_used;
  logic [   TRACK_W-1:0]                 rt_used;
  logic                                  sym_write_open;

  always_comb begin
    w_hit         = 1'b0;
    w_idx         = '0;
    b_hit         = 1'b0;
    b_idx         = '0;
    r_hit         = 1'b0;
    r_idx         = '0;
    sym_read_open = 1'b0;
    sym_read_idx  = '0;
    wt_used       = '0;
    rt_used       = '0;
    for (int i = TRACK - 1; i >= 0; i--) begin
      if (wt_valid[i] && !wt_done[i]) begin
        w_hit = 1'b1;
        w_idx = TRACK_W'(i);
      end
      if (wt_valid[i] && (wt_id[i] == bid)) begin
        b_hit = 1'b1;
        b_idx = TRACK_W'(i);
      end
      if (rt_valid[i] && (rt_id[i] == rid)) begin
        r_hit = 1'b1;
        r_idx = TRACK_W'(i);
      end
      if (rt_valid[i] && rt_line[i]) begin
        sym_read_open = 1'b1;
        sym_read_idx  = TRACK_W'(i);
      end
    end
    for (int i = 0; i < TRACK; i++) begin
      wt_used = wt_used + TRACK_W'(wt_valid[i]);
      rt_used = rt_used + TRACK_W'(rt_valid[i]);
    end
    sym_write_open = |(wt_valid & wt_line);
  end

  // Burst coverage of the symbolic line and word, from the first beat
  function automatic logic covers_line(logic [3:0] first, logic len, logic [2:0] line);
    return (first[3:1] == line) || (len && ((first + 4'd1) >> 1) == 4'(line));
  endfunction

  logic [           3:0] aw_first;
  logic [           3:0] ar_first;
  logic                  aw_line;
  logic                  ar_line;
  logic                  ar_word;
  logic                  ar_word_beat;
  logic [           3:0] w_beat;
  logic                  w_in_line;
  logic                  w_in_word;
  logic [WORD_BYTES-1:0] w_word_strb;
  logic [          63:0] w_word_data;

  assign aw_first     = awaddr[8:5];
  assign ar_first     = araddr[8:5];
  assign aw_line      = covers_line(aw_first, awlen[0], sym_line);
  assign ar_line      = covers_line(ar_first, arlen[0], sym_line);
  assign ar_word      = (ar_first == sym_beat) || (arlen[0] && ((ar_first + 4'd1) == sym_beat));
  assign ar_word_beat = ar_first != sym_beat;

  assign w_beat       = wt_beat[w_idx] + 4'(wt_count[w_idx]);
  assign w_word_strb  = wstrb[WORD_BYTES-1:0];
  assign w_word_data  = wword;
  assign w_in_line    = (w_beat[3:1] == sym_line) && (wstrb != '0);
  assign w_in_word    = (w_beat == sym_beat) && (w_word_strb != '0);

  // Beat of the current R transfer and the symbolic word in it
  logic        r_sym_beat;
  logic [63:0] r_word_data;

  logic [63:0] known_bits;

  assign r_sym_beat  = r_hit && rt_word[r_idx] && (rt_count[r_idx] == rt_word_beat[r_idx]);
  assign r_word_data = rdata[63:0];

  always_comb begin
    for (int b = 0; b < WORD_BYTES; b++) begin
      known_bits[8*b+:8] = {8{rt_known[r_idx][b]}};
    end
  end

  always_ff @(posedge clk) begin
    logic [     TRACK-1:0]                 n_wvalid;
    logic [     TRACK-1:0][  AXI_ID_W-1:0] n_wid;
    logic [     TRACK-1:0][           3:0] n_wbeat;
    logic [     TRACK-1:0]                 n_wlen;
    logic [     TRACK-1:0]                 n_wcount;
    logic [     TRACK-1:0]                 n_wdone;
    logic [     TRACK-1:0]                 n_wline;
    logic [     TRACK-1:0]                 n_wwrote;
    logic [     TRACK-1:0]                 n_wword;
    logic [     TRACK-1:0]                 n_rvalid;
    logic [     TRACK-1:0][  AXI_ID_W-1:0] n_rid;
    logic [     TRACK-1:0]                 n_rlen;
    logic [     TRACK-1:0]                 n_rcount;
    logic [     TRACK-1:0]                 n_rline;
    logic [     TRACK-1:0]                 n_rword;
    logic [     TRACK-1:0]                 n_rword_beat;
    logic [     TRACK-1:0]                 n_rcheck;
    logic [     TRACK-1:0]                 n_rgood;
    logic [     TRACK-1:0][WORD_BYTES-1:0] n_rknown;
    logic [     TRACK-1:0][           1:0] n_rinject;
    logic [WORD_BYTES-1:0]                 n_known;
    logic                                  n_good;
    logic [   TRACK_W-1:0]                 slot;

    n_wvalid     = wt_valid;
    n_wid        = wt_id;
    n_wbeat      = wt_beat;
    n_wlen       = wt_len;
    n_wcount     = wt_count;
    n_wdone      = wt_done;
    n_wline      = wt_line;
    n_wwrote     = wt_wrote;
    n_wword      = wt_word;
    n_rvalid     = rt_valid;
    n_rid        = rt_id;
    n_rlen       = rt_len;
    n_rcount     = rt_count;
    n_rline      = rt_line;
    n_rword      = rt_word;
    n_rword_beat = rt_word_beat;
    n_rcheck     = rt_check;
    n_rgood      = rt_good;
    n_rknown     = rt_known;
    n_rinject    = rt_inject;
    n_known      = known;
    n_good       = line_good;

    // W beats, in AW order
    if (w_fire && w_hit) begin
      n_wcount[w_idx] = 1'b1;
      n_wdone[w_idx]  = wt_count[w_idx] == wt_len[w_idx];
      n_wwrote[w_idx] = wt_wrote[w_idx] | w_in_line;
      n_wword[w_idx]  = wt_word[w_idx] | w_in_word;
      if (w_beat == sym_beat) begin
        for (int b = 0; b < WORD_BYTES; b++) begin
          if (w_word_strb[b]) begin
            n_known[b] = w_word_data[8*b+:8] == sym_data[8*b+:8];
          end
        end
      end
    end

    // Error injected into the line read of the open read of the symbolic line
    if (inject_event && sym_read_open) begin
      n_rinject[sym_read_idx] = inject_event_kind;
    end

    // B closes the oldest write of its ID. A write that failed may have
    // left any part of the symbolic word unwritten.
    if (b_fire && b_hit) begin
      if (wt_wrote[b_idx] && (bresp == RESP_OKAY)) begin
        n_good = 1'b1;
      end
      if (wt_word[b_idx] && (bresp != RESP_OKAY)) begin
        n_known = '0;
      end
      for (int i = 0; i < TRACK - 1; i++) begin
        if (TRACK_W'(i) >= b_idx) begin
          n_wvalid[i] = n_wvalid[i+1];
          n_wid[i]    = n_wid[i+1];
          n_wbeat[i]  = n_wbeat[i+1];
          n_wlen[i]   = n_wlen[i+1];
          n_wcount[i] = n_wcount[i+1];
          n_wdone[i]  = n_wdone[i+1];
          n_wline[i]  = n_wline[i+1];
          n_wwrote[i] = n_wwrote[i+1];
          n_wword[i]  = n_wword[i+1];
        end
      end
      n_wvalid[TRACK-1] = 1'b0;
    end

    // R beats, the last one closes the oldest read of its ID
    if (r_fire && r_hit) begin
      n_rcount[r_idx] = 1'b1;
      if (rt_count[r_idx] == rt_len[r_idx]) begin
        for (int i = 0; i < TRACK - 1; i++) begin
          if (TRACK_W'(i) >= r_idx) begin
            n_rvalid[i]     = n_rvalid[i+1];
            n_rid[i]        = n_rid[i+1];
            n_rlen[i]       = n_rlen[i+1];
            n_rcount[i]     = n_rcount[i+1];
            n_rline[i]      = n_rline[i+1];
            n_rword[i]      = n_rword[i+1];
            n_rword_beat[i] = n_rword_beat[i+1];
            n_rcheck[i]     = n_rcheck[i+1];
            n_rgood[i]      = n_rgood[i+1];
            n_rknown[i]     = n_rknown[i+1];
            n_rinject[i]    = n_rinject[i+1];
          end
        end
        n_rvalid[TRACK-1] = 1'b0;
      end
    end

    // A write of the symbolic line accepted while a read of it is open may
    // pass that read, so the read is no longer checked
    if (aw_fire && aw_line) begin
      for (int i = 0; i < TRACK; i++) begin
        if (n_rline[i]) n_rcheck[i] = 1'b0;
      end
    end

    // New transactions
    if (aw_fire) begin
      slot = '0;
      for (int i = 0; i < TRACK; i++) slot = slot + TRACK_W'(n_wvalid[i]);
      n_wvalid[slot] = 1'b1;
      n_wid[slot]    = awid;
      n_wbeat[slot]  = aw_first;
      n_wlen[slot]   = awlen[0];
      n_wcount[slot] = 1'b0;
      n_wdone[slot]  = 1'b0;
      n_wline[slot]  = aw_line;
      n_wwrote[slot] = 1'b0;
      n_wword[slot]  = 1'b0;
    end
    if (ar_fire) begin
      slot = '0;
      for (int i = 0; i < TRACK; i++) slot = slot + TRACK_W'(n_rvalid[i]);
      n_rvalid[slot]     = 1'b1;
      n_rid[slot]        = arid;
      n_rlen[slot]       = arlen[0];
      n_rcount[slot]     = 1'b0;
      n_rline[slot]      = ar_line;
      n_rword[slot]      = ar_word;
      n_rword_beat[slot] = ar_word_beat;
      n_rcheck[slot]     = !sym_write_open && !(aw_fire && aw_line);
      n_rgood[slot]      = line_good;
      n_rknown[slot]     = known;
      n_rinject[slot]    = INJECT_NONE;
    end

    if (!rst_n) begin
      wt_valid  <= '0;
      rt_valid  <= '0;
      known     <= '0;
      line_good <= 1'b0;
    end else begin
      wt_valid  <= n_wvalid;
      rt_valid  <= n_rvalid;
      known     <= n_known;
      line_good <= n_good;
    end
    wt_id        <= n_wid;
    wt_beat      <= n_wbeat;
    wt_len       <= n_wlen;
    wt_count     <= n_wcount;
    wt_done      <= n_wdone;
    wt_line      <= n_wline;
    wt_wrote     <= n_wwrote;
    wt_word      <= n_wword;
    rt_id        <= n_rid;
    rt_len       <= n_rlen;
    rt_count     <= n_rcount;
    rt_line      <= n_rline;
    rt_word      <= n_rword;
    rt_word_beat <= n_rword_beat;
    rt_check     <= n_rcheck;
    rt_good      <= n_rgood;
    rt_known     <= n_rknown;
    rt_inject    <= n_rinject;
  end

  // ==========================================================================
  // Previous cycle of the AXI channels
  // ==========================================================================
  logic                  aw_wait;
  logic                  w_wait;
  logic                  ar_wait;
  logic                  b_wait;
  logic                  r_wait;
  logic [  AXI_ID_W-1:0] awid_q;
  logic [AXI_ADDR_W-1:0] awaddr_q;
  logic [ AXI_LEN_W-1:0] awlen_q;
  logic [          63:0] wword_q;
  logic [AXI_STRB_W-1:0] wstrb_q;
  logic                  wlast_q;
  logic [  AXI_ID_W-1:0] arid_q;
  logic [AXI_ADDR_W-1:0] araddr_q;
  logic [ AXI_LEN_W-1:0] arlen_q;
  logic [  AXI_ID_W-1:0] bid_q;
  logic [           1:0] bresp_q;
  logic [  AXI_ID_W-1:0] rid_q;
  logic [AXI_DATA_W-1:0] rdata_q;
  logic [           1:0] rresp_q;
  logic                  rlast_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_wait <= 1'b0;
      w_wait  <= 1'b0;
      ar_wait <= 1'b0;
      b_wait  <= 1'b0;
      r_wait  <= 1'b0;
    end else begin
      aw_wait <= awvalid && !awready;
      w_wait  <= wvalid && !wready;
      ar_wait <= arvalid && !arready;
      b_wait  <= bvalid && !bready;
      r_wait  <= rvalid && !rready;
    end
    awid_q   <= awid;
    awaddr_q <= awaddr;
    awlen_q  <= awlen;
    wword_q  <= wword;
    wstrb_q  <= wstrb;
    wlast_q  <= wlast;
    arid_q   <= arid;
    araddr_q <= araddr;
    arlen_q  <= arlen;
    bid_q    <= bid;
    bresp_q  <= bresp;
    rid_q    <= rid;
    rdata_q  <= rdata;
    rresp_q  <= rresp;
    rlast_q  <= rlast;
  end

`ifdef FORMAL
  // ==========================================================================
  // Environment rules
  // ==========================================================================
  always_comb begin
    if (!rst_n) begin
      assume (!awvalid && !wvalid && !arvalid);
    end

    assume (policy_in inside {PAGE_OPEN, PAGE_CLOSED, PAGE_ADAPTIVE});
    assume (inject_kind != 2'd3);
    assume ((inject_bit_a < 7'(BEAT_W)) && (inject_bit_b < 7'(BEAT_W)));
    assume (inject_bit_a != inject_bit_b);

    // Valid holds with its payload until the handshake
    if (aw_wait) begin
      assume (awvalid && (awid == awid_q) && (awaddr == awaddr_q) && (awlen == awlen_q));
    end
    if (w_wait) begin
      assume (wvalid && (wword == wword_q) && (wstrb == wstrb_q) && (wlast == wlast_q));
    end
    if (ar_wait) begin
      assume (arvalid && (arid == arid_q) && (araddr == araddr_q) && (arlen == arlen_q));
    end

    // Full-width INCR bursts of one or two beats inside the 512-byte window
    if (awvalid) begin
      assume (awid < AXI_ID_W'(IDS));
      assume (awlen <= 8'd1);
      assume ((awaddr[AXI_ADDR_W-1:9] == '0) && (awaddr[4:0] == '0));
      assume (!(awlen[0] && (aw_first == 4'hf)));
      assume (wt_used < TRACK_W'(TRACK));
    end
    if (arvalid) begin
      assume (arid < AXI_ID_W'(IDS));
      assume (arlen <= 8'd1);
      assume ((araddr[AXI_ADDR_W-1:9] == '0) && (araddr[4:0] == '0));
      assume (!(arlen[0] && (ar_first == 4'hf)));
      assume (rt_used < TRACK_W'(TRACK));
      // One read of the symbolic line at a time, so that an injected error
      // belongs to a known read
      assume (!(ar_line && sym_read_open));
    end
    if (wvalid && w_hit) begin
      assume (wlast == (wt_count[w_idx] == wt_len[w_idx]));
    end
  end

`ifdef DIRECTED_STIMULUS
  // Directed stimulus: a full write of the first beats of the symbolic line
  // and one read of the first beat once the line holds written data. Every
  // valid is raised as early as these rules allow, so that the trace is
  // fixed but for the data and the injected errors.
  logic aw_total;
  logic ar_total;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_total <= 1'b0;
      ar_total <= 1'b0;
    end else begin
      if (aw_fire) aw_total <= 1'b1;
      if (ar_fire) ar_total <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (bready && rready);
      assume (policy == PAGE_OPEN);
      assume (awvalid == !aw_total);
      if (awvalid) begin
        assume ((awid == '0) && (aw_first == sym_beat) && (awlen == 8'd1));
      end
      assume (wvalid == w_hit);
      assume (wstrb == '1);
      assume (arvalid == (!ar_total && line_good && !sym_write_open));
      if (arvalid) begin
        assume ((arid == '0) && (ar_first == sym_beat) && (arlen == 8'd0));
      end
    end
  end
`endif

  // ==========================================================================
  // Completion and order
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      // A W beat belongs to an accepted burst that still expects data
      if (w_fire) a_w_request : assert (w_hit);

      // B only for a write of that ID whose data is complete
      if (bvalid) a_b_request : assert (b_hit && wt_done[b_idx]);

      // R only for an open read of that ID, RLAST on its last beat, so the
      // reads of one ID end in the order they were accepted
      if (rvalid) a_r_request : assert (r_hit);
      if (rvalid && r_hit) a_r_last : assert (rlast == (rt_count[r_idx] == rt_len[r_idx]));

      // Responses hold until their handshake
      if (b_wait) a_b_hold : assert (bvalid && (bid == bid_q) && (bresp == bresp_q));
      if (r_wait) begin
        a_r_hold :
        assert (rvalid && (rid == rid_q) && (rdata == rdata_q) && (rresp == rresp_q) &&
                (rlast == rlast_q));
      end
    end
  end

  // ==========================================================================
  // Data of the symbolic word
  // ==========================================================================
  // A read that started after every write of the symbolic line had its B
  // returns the symbolic bytes that the last writes stored, OKAY. A read
  // whose line carried an uncorrectable error returns SLVERR.
  always_comb begin
    if (rst_n && rvalid && r_sym_beat) begin
      if (rt_inject[r_idx] == INJECT_TWO) begin
        a_poison : assert (rresp == RESP_SLVERR);
      end else if (rt_check[r_idx] && rt_good[r_idx]) begin
        a_okay : assert (rresp == RESP_OKAY);
        a_data : assert (((r_word_data ^ sym_data) & known_bits) == '0);
      end
    end
  end

  // ==========================================================================
  // DRAM model consistency
  // ==========================================================================
  // Each data burst has its CAS, no queue overflows, and a read of the
  // symbolic line sees exactly the writes whose CAS came before its own.
  always_comb begin
    if (rst_n) begin
      a_model_cas : assert (!w_underflow && !r_underflow);
      a_model_room : assert (!w_overflow && !r_overflow);
      a_model_order : assert (!stale_read);
    end
  end

`ifdef WITNESS
  // The round-trip cover as a failing assertion, for engines without cover
  // mode. A counterexample is the witness.
  always_comb begin
    if (rst_n) begin
      assume (inject_kind == INJECT_NONE);
      w_round_trip :
      assert (!(r_fire && r_sym_beat && rt_check[r_idx] && rt_good[r_idx] &&
                (rt_known[r_idx] == '1) && (rt_inject[r_idx] == INJECT_NONE)));
    end
  end
`endif

  // ==========================================================================
  // Covers
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      // Write then read of the symbolic word with every byte checked
      c_round_trip :
      cover (r_fire && r_sym_beat && rt_check[r_idx] && rt_good[r_idx] &&
                            (rt_known[r_idx] == '1) && (rt_inject[r_idx] == INJECT_NONE));
      // The same with a corrected single-bit error
      c_corrected :
      cover (r_fire && r_sym_beat && rt_check[r_idx] && rt_good[r_idx] &&
                           (rt_known[r_idx] != '0) && (rt_inject[r_idx] == INJECT_ONE));
      // A poisoned read of the symbolic word
      c_poisoned : cover (r_fire && r_sym_beat && (rt_inject[r_idx] == INJECT_TWO));
    end
  end
`endif

endmodule
