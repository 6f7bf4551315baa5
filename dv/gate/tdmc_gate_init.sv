// ============================================================================
// tdmc_gate_init.sv : reset from X, initialization and refresh of both ranks
// ============================================================================
`timescale 1ns / 1ps

module tdmc_gate_init;

  `include "tdmc_fw_regs.svh"

  // ==========================================================================
  // Port widths
  // ==========================================================================
  // The widths repeat tdmc_pkg, which Icarus cannot read. A mismatch shows as
  // a port width warning, which fails the build.
  localparam int PORTS = 4;
  localparam int ID_W = 6;
  localparam int ADDR_W = 36;
  localparam int LEN_W = 8;
  localparam int DATA_W = 256;
  localparam int STRB_W = 32;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int PHASES = 4;
  localparam int RANKS = 2;
  localparam int DFI_ADDR_W = 18;
  localparam int DFI_DATA_W = 144;
  localparam int DFI_MASK_W = 18;

  // ==========================================================================
  // Run settings
  // ==========================================================================
  localparam int RESET_CYCLES = 16;
  localparam int MAX_REPORTS = 20;
  localparam int INIT_LIMIT = 20000;
  localparam int INIT_DELAY = 16;
  localparam int CTRLUPD_DELAY = 2;

  // Short refresh and initialization times. T_REFI is in DRAM clocks, four to
  // a controller cycle.
  localparam int T_REFI = 1200;
  localparam int POSTPONE_MAX = 1;
  localparam int PULLIN_MAX = 2;
  localparam int T_RFC = 120;
  localparam int T_XS = 136;
  localparam int T_XPR = 136;
  localparam int T_XSDLL = 1024;
  localparam int T_ZQINIT = 256;
  localparam int DRAM_RESET_CYCLES = 200;
  localparam int CKE_CYCLES = 200;

  // The specification's limit between two REFs of a rank, in cycles
  localparam int REF_LIMIT = (POSTPONE_MAX + 1) * T_REFI / 4;
  localparam int RUN_CYCLES = 4 * REF_LIMIT;

  // Full-line writes to rank 1 from the end of initialization, so that rank
  // 1 is busy while rank 0 pulls refreshes in
  localparam int WRITES = 48;
  localparam int RANK_LINE_BIT = 28;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b1;
  logic presetn = 1'b1;
  int   cycle = 0;

  always #1.25 clk = ~clk;

  initial begin
    #3.1;
    forever #5 pclk = ~pclk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Inputs
  // ==========================================================================
  // Known from time zero. Only port 0 carries traffic.
  logic [       PORTS*ID_W-1:0] s_axi_awid = '0;
  logic [     PORTS*ADDR_W-1:0] s_axi_awaddr = '0;
  logic [      PORTS*LEN_W-1:0] s_axi_awlen = '0;
  logic [          PORTS*3-1:0] s_axi_awsize = '0;
  logic [          PORTS*2-1:0] s_axi_awburst = '0;
  logic [            PORTS-1:0] s_axi_awlock = '0;
  logic [          PORTS*4-1:0] s_axi_awcache = '0;
  logic [          PORTS*3-1:0] s_axi_awprot = '0;
  logic [          PORTS*4-1:0] s_axi_awqos = '0;
  logic [          PORTS*4-1:0] s_axi_awregion = '0;
  logic [            PORTS-1:0] s_axi_awvalid = '0;
  wire  [            PORTS-1:0] s_axi_awready;
  logic [     PORTS*DATA_W-1:0] s_axi_wdata = '0;
  logic [     PORTS*STRB_W-1:0] s_axi_wstrb = '0;
  logic [            PORTS-1:0] s_axi_wlast = '0;
  logic [            PORTS-1:0] s_axi_wvalid = '0;
  wire  [            PORTS-1:0] s_axi_wready;
  wire  [       PORTS*ID_W-1:0] s_axi_bid;
  wire  [          PORTS*2-1:0] s_axi_bresp;
  wire  [            PORTS-1:0] s_axi_bvalid;
  logic [            PORTS-1:0] s_axi_bready = '1;
  logic [       PORTS*ID_W-1:0] s_axi_arid = '0;
  logic [     PORTS*ADDR_W-1:0] s_axi_araddr = '0;
  logic [      PORTS*LEN_W-1:0] s_axi_arlen = '0;
  logic [          PORTS*3-1:0] s_axi_arsize = '0;
  logic [          PORTS*2-1:0] s_axi_arburst = '0;
  logic [            PORTS-1:0] s_axi_arlock = '0;
  logic [          PORTS*4-1:0] s_axi_arcache = '0;
  logic [          PORTS*3-1:0] s_axi_arprot = '0;
  logic [          PORTS*4-1:0] s_axi_arqos = '0;
  logic [          PORTS*4-1:0] s_axi_arregion = '0;
  logic [            PORTS-1:0] s_axi_arvalid = '0;
  wire  [            PORTS-1:0] s_axi_arready;
  wire  [       PORTS*ID_W-1:0] s_axi_rid;
  wire  [     PORTS*DATA_W-1:0] s_axi_rdata;
  wire  [          PORTS*2-1:0] s_axi_rresp;
  wire  [            PORTS-1:0] s_axi_rlast;
  wire  [            PORTS-1:0] s_axi_rvalid;
  logic [            PORTS-1:0] s_axi_rready = '1;

  logic [       APB_ADDR_W-1:0] paddr = '0;
  logic                         psel = 1'b0;
  logic                         penable = 1'b0;
  logic                         pwrite = 1'b0;
  logic [       APB_DATA_W-1:0] pwdata = '0;
  logic [     APB_DATA_W/8-1:0] pstrb = '0;
  logic [                  2:0] pprot = '0;
  wire  [       APB_DATA_W-1:0] prdata;
  wire                          pready;
  wire                          pslverr;

  wire  [PHASES*DFI_ADDR_W-1:0] dfi_address;
  wire  [         PHASES*2-1:0] dfi_bank;
  wire  [         PHASES*2-1:0] dfi_bg;
  wire  [           PHASES-1:0] dfi_act_n;
  wire  [     PHASES*RANKS-1:0] dfi_cs_n;
  wire  [     PHASES*RANKS-1:0] dfi_cke;
  wire  [     PHASES*RANKS-1:0] dfi_odt;
  wire  [           PHASES-1:0] dfi_reset_n;
  wire  [           PHASES-1:0] dfi_dram_clk_disable;
  wire  [           PHASES-1:0] dfi_wrdata_en;
  wire  [PHASES*DFI_DATA_W-1:0] dfi_wrdata;
  wire  [PHASES*DFI_MASK_W-1:0] dfi_wrdata_mask;
  wire  [     PHASES*RANKS-1:0] dfi_wrdata_cs_n;
  wire  [           PHASES-1:0] dfi_rddata_en;
  wire  [     PHASES*RANKS-1:0] dfi_rddata_cs_n;
  logic [PHASES*DFI_DATA_W-1:0] dfi_rddata = '0;
  logic [           PHASES-1:0] dfi_rddata_valid = '0;
  logic [PHASES*DFI_MASK_W-1:0] dfi_rddata_dbi = '0;
  wire                          dfi_init_start;
  logic                         dfi_init_complete = 1'b0;
  logic                         dfi_phymstr_req = 1'b0;
  logic [            RANKS-1:0] dfi_phymstr_cs_state = '0;
  logic                         dfi_phymstr_state_sel = 1'b0;
  logic [                  1:0] dfi_phymstr_type = '0;
  wire                          dfi_phymstr_ack;
  logic                         dfi_phyupd_req = 1'b0;
  logic [                  1:0] dfi_phyupd_type = '0;
  wire                          dfi_phyupd_ack;
  wire                          dfi_ctrlupd_req;
  logic                         dfi_ctrlupd_ack = 1'b0;
  wire                          irq;

  // ==========================================================================
  // PHY stand-in
  // ==========================================================================
  // dfi_init_complete drops at dfi_init_start and rises INIT_DELAY cycles
  // later. A controller update is acknowledged after CTRLUPD_DELAY cycles
  // and released with the request. Nothing is read, so no read data returns.
  int                           init_count = 0;
  logic                         init_start_q = 1'b0;
  int                           ctrlupd_count = 0;
  int                           init_done_cycle = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_start_q      <= 1'b0;
      init_count        <= 0;
      dfi_init_complete <= 1'b0;
      ctrlupd_count     <= 0;
      dfi_ctrlupd_ack   <= 1'b0;
    end else begin
      init_start_q <= (dfi_init_start === 1'b1);
      if (dfi_init_start === 1'b1 && !init_start_q) begin
        dfi_init_complete <= 1'b0;
        init_count        <= INIT_DELAY;
      end else if (init_count > 1) begin
        init_count <= init_count - 1;
      end else if (init_count == 1) begin
        init_count        <= 0;
        dfi_init_complete <= 1'b1;
        if (init_done_cycle < 0) init_done_cycle = cycle + 1;
      end

      if (dfi_ctrlupd_req !== 1'b1) begin
        ctrlupd_count   <= 0;
        dfi_ctrlupd_ack <= 1'b0;
      end else if (ctrlupd_count < CTRLUPD_DELAY) begin
        ctrlupd_count <= ctrlupd_count + 1;
      end else begin
        dfi_ctrlupd_ack <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  tdmc_top u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axi_awid           (s_axi_awid),
      .s_axi_awaddr         (s_axi_awaddr),
      .s_axi_awlen          (s_axi_awlen),
      .s_axi_awsize         (s_axi_awsize),
      .s_axi_awburst        (s_axi_awburst),
      .s_axi_awlock         (s_axi_awlock),
      .s_axi_awcache        (s_axi_awcache),
      .s_axi_awprot         (s_axi_awprot),
      .s_axi_awqos          (s_axi_awqos),
      .s_axi_awregion       (s_axi_awregion),
      .s_axi_awvalid        (s_axi_awvalid),
      .s_axi_awready        (s_axi_awready),
      .s_axi_wdata          (s_axi_wdata),
      .s_axi_wstrb          (s_axi_wstrb),
      .s_axi_wlast          (s_axi_wlast),
      .s_axi_wvalid         (s_axi_wvalid),
      .s_axi_wready         (s_axi_wready),
      .s_axi_bid            (s_axi_bid),
      .s_axi_bresp          (s_axi_bresp),
      .s_axi_bvalid         (s_axi_bvalid),
      .s_axi_bready         (s_axi_bready),
      .s_axi_arid           (s_axi_arid),
      .s_axi_araddr         (s_axi_araddr),
      .s_axi_arlen          (s_axi_arlen),
      .s_axi_arsize         (s_axi_arsize),
      .s_axi_arburst        (s_axi_arburst),
      .s_axi_arlock         (s_axi_arlock),
      .s_axi_arcache        (s_axi_arcache),
      .s_axi_arprot         (s_axi_arprot),
      .s_axi_arqos          (s_axi_arqos),
      .s_axi_arregion       (s_axi_arregion),
      .s_axi_arvalid        (s_axi_arvalid),
      .s_axi_arready        (s_axi_arready),
      .s_axi_rid            (s_axi_rid),
      .s_axi_rdata          (s_axi_rdata),
      .s_axi_rresp          (s_axi_rresp),
      .s_axi_rlast          (s_axi_rlast),
      .s_axi_rvalid         (s_axi_rvalid),
      .s_axi_rready         (s_axi_rready),
      .pclk                 (pclk),
      .presetn              (presetn),
      .paddr                (paddr),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .pprot                (pprot),
      .prdata               (prdata),
      .pready               (pready),
      .pslverr              (pslverr),
      .dfi_address          (dfi_address),
      .dfi_bank             (dfi_bank),
      .dfi_bg               (dfi_bg),
      .dfi_act_n            (dfi_act_n),
      .dfi_cs_n             (dfi_cs_n),
      .dfi_cke              (dfi_cke),
      .dfi_odt              (dfi_odt),
      .dfi_reset_n          (dfi_reset_n),
      .dfi_dram_clk_disable (dfi_dram_clk_disable),
      .dfi_wrdata_en        (dfi_wrdata_en),
      .dfi_wrdata           (dfi_wrdata),
      .dfi_wrdata_mask      (dfi_wrdata_mask),
      .dfi_wrdata_cs_n      (dfi_wrdata_cs_n),
      .dfi_rddata_en        (dfi_rddata_en),
      .dfi_rddata_cs_n      (dfi_rddata_cs_n),
      .dfi_rddata           (dfi_rddata),
      .dfi_rddata_valid     (dfi_rddata_valid),
      .dfi_rddata_dbi       (dfi_rddata_dbi),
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
      .dfi_ctrlupd_req      (dfi_ctrlupd_req),
      .dfi_ctrlupd_ack      (dfi_ctrlupd_ack),
      .irq                  (irq)
  );

  // ==========================================================================
  // Failures
  // ==========================================================================
  int   error_count = 0;
  int   report_count = 0;
  logic checking = 1'b0;

  task automatic fail(input string text);
    error_count++;
    if (report_count < MAX_REPORTS) begin
      report_count++;
      $display("ERROR: cycle %0d: %s", cycle, text);
    end
  endtask

  // Every checked field is at most 32 bits wide
  task automatic expect_known(input string name, input logic [31:0] value, input int width);
    logic [31:0] mask;
    mask = (width >= 32) ? '1 : ((32'd1 << width) - 1);
    if (^(value & mask) === 1'bx) begin
      error_count++;
      if (report_count < MAX_REPORTS) begin
        report_count++;
        $display("X: cycle %0d %s (%0d bits) = %b", cycle, name, width, value & mask);
      end
    end
  endtask

  // ==========================================================================
  // Control outputs known
  // ==========================================================================
  // The address, bank and bank group are checked only in phases with a chip
  // select asserted, and the AXI response fields only with their valid
  always @(negedge clk) begin
    if (checking) begin
      expect_known("s_axi_awready", s_axi_awready, PORTS);
      expect_known("s_axi_wready", s_axi_wready, PORTS);
      expect_known("s_axi_bvalid", s_axi_bvalid, PORTS);
      expect_known("s_axi_arready", s_axi_arready, PORTS);
      expect_known("s_axi_rvalid", s_axi_rvalid, PORTS);
      for (int p = 0; p < PORTS; p++) begin
        if (s_axi_bvalid[p] === 1'b1) begin
          expect_known($sformatf("s_axi_bid[%0d]", p), s_axi_bid[p*ID_W+:ID_W], ID_W);
          expect_known($sformatf("s_axi_bresp[%0d]", p), s_axi_bresp[p*2+:2], 2);
        end
        if (s_axi_rvalid[p] === 1'b1) begin
          expect_known($sformatf("s_axi_rid[%0d]", p), s_axi_rid[p*ID_W+:ID_W], ID_W);
          expect_known($sformatf("s_axi_rresp[%0d]", p), s_axi_rresp[p*2+:2], 2);
          expect_known($sformatf("s_axi_rlast[%0d]", p), s_axi_rlast[p], 1);
        end
      end

      expect_known("pready", pready, 1);

      expect_known("dfi_cs_n", dfi_cs_n, PHASES * RANKS);
      expect_known("dfi_act_n", dfi_act_n, PHASES);
      expect_known("dfi_cke", dfi_cke, PHASES * RANKS);
      expect_known("dfi_odt", dfi_odt, PHASES * RANKS);
      expect_known("dfi_reset_n", dfi_reset_n, PHASES);
      expect_known("dfi_dram_clk_disable", dfi_dram_clk_disable, PHASES);
      expect_known("dfi_wrdata_en", dfi_wrdata_en, PHASES);
      expect_known("dfi_wrdata_cs_n", dfi_wrdata_cs_n, PHASES * RANKS);
      expect_known("dfi_rddata_en", dfi_rddata_en, PHASES);
      for (int k = 0; k < PHASES; k++) begin
        if (dfi_cs_n[k*RANKS+:RANKS] !== {RANKS{1'b1}}) begin
          expect_known($sformatf("dfi_address[%0d]", k), dfi_address[k*DFI_ADDR_W+:DFI_ADDR_W],
                       DFI_ADDR_W);
          expect_known($sformatf("dfi_bank[%0d]", k), dfi_bank[k*2+:2], 2);
          expect_known($sformatf("dfi_bg[%0d]", k), dfi_bg[k*2+:2], 2);
        end
      end

      expect_known("dfi_init_start", dfi_init_start, 1);
      expect_known("dfi_phymstr_ack", dfi_phymstr_ack, 1);
      expect_known("dfi_phyupd_ack", dfi_phyupd_ack, 1);
      expect_known("dfi_ctrlupd_req", dfi_ctrlupd_req, 1);
      expect_known("irq", irq, 1);
    end
  end

  // ==========================================================================
  // Refresh of each rank
  // ==========================================================================
  // REF is ACT_n high with RAS_n and CAS_n low and WE_n high. The first gap
  // of a rank counts from the rise of dfi_init_complete.
  logic armed = 1'b0;
  int ref_count[RANKS];
  int last_ref[RANKS];
  int longest_gap[RANKS];

  initial begin
    for (int r = 0; r < RANKS; r++) begin
      ref_count[r]   = 0;
      last_ref[r]    = 0;
      longest_gap[r] = 0;
    end
  end

  task automatic close_gap(input int rank, input int at, input string what);
    int gap;
    gap = at - last_ref[rank];
    if (gap > longest_gap[rank]) longest_gap[rank] = gap;
    if (gap > REF_LIMIT) begin
      fail($sformatf(
           "rank %0d %s %0d cycles after its last REF, limit %0d", rank, what, gap, REF_LIMIT));
    end
  endtask

  always @(posedge clk) begin
    if (init_done_cycle >= 0 && !armed) begin
      armed = 1'b1;
      for (int r = 0; r < RANKS; r++) last_ref[r] = init_done_cycle;
    end
    if (armed) begin
      for (int k = 0; k < PHASES; k++) begin
        for (int r = 0; r < RANKS; r++) begin
          if (dfi_cs_n[k*RANKS+r] === 1'b0 && dfi_act_n[k] === 1'b1 &&
              dfi_address[k*DFI_ADDR_W+14+:3] === 3'b001) begin
            close_gap(r, cycle, "REF");
            last_ref[r] = cycle;
            ref_count[r]++;
          end
        end
      end
    end
  end

  // ==========================================================================
  // APB master
  // ==========================================================================
  task automatic apb_access(input logic write, input int addr, input logic [31:0] data,
                            output logic [31:0] rdata);
    @(posedge pclk);
    paddr   <= APB_ADDR_W'(addr);
    pwrite  <= write;
    pwdata  <= data;
    pstrb   <= write ? '1 : '0;
    psel    <= 1'b1;
    penable <= 1'b0;
    @(posedge pclk);
    penable <= 1'b1;
    do @(posedge pclk); while (pready !== 1'b1);
    rdata = prdata;
    if (pslverr !== 1'b0)
      fail($sformatf("APB access to 0x%03h ended with PSLVERR %b", addr, pslverr));
    if (!write && ^prdata === 1'bx) fail($sformatf("APB read of 0x%03h returned %h", addr, prdata));
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_write(input int addr, input logic [31:0] data);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, unused);
  endtask

  task automatic apb_read(input int addr, output logic [31:0] data);
    apb_access(1'b0, addr, '0, data);
  endtask

  // ==========================================================================
  // Writes to rank 1
  // ==========================================================================
  // Each write is one line of two 256-bit beats. The bank group, bank and
  // row change from one write to the next, so most of them are row misses.
  int writes_done = 0;
  int responses = 0;

  always @(posedge clk) begin
    if (rst_n && s_axi_bvalid[0] === 1'b1 && s_axi_bready[0]) begin
      responses <= responses + 1;
      if (s_axi_bresp[1:0] !== 2'b00)
        fail($sformatf("write response %b, OKAY expected", s_axi_bresp[1:0]));
    end
  end

  function automatic logic [ADDR_W-1:0] write_addr(input int n);
    logic [ADDR_W-7:0] line;
    line                = '0;
    line[RANK_LINE_BIT] = 1'b1;
    line[1:0]           = 2'(n);
    line[10:9]          = 2'(n >> 2);
    line[27:11]         = 17'(n / 16 + 1);
    return {line, 6'd0};
  endfunction

  task automatic axi_writes();
    for (int n = 0; n < WRITES; n++) begin
      @(posedge clk);
      s_axi_awid[ID_W-1:0]     <= ID_W'(n % 4);
      s_axi_awaddr[ADDR_W-1:0] <= write_addr(n);
      s_axi_awlen[LEN_W-1:0]   <= LEN_W'(1);
      s_axi_awsize[2:0]        <= 3'd5;
      s_axi_awburst[1:0]       <= 2'd1;
      s_axi_awvalid[0]         <= 1'b1;
      do @(posedge clk); while (s_axi_awready[0] !== 1'b1);
      s_axi_awvalid[0] <= 1'b0;
      for (int beat = 0; beat < 2; beat++) begin
        s_axi_wdata[DATA_W-1:0] <= {8{32'(n * 2 + beat) ^ 32'h5a5a_0f0f}};
        s_axi_wstrb[STRB_W-1:0] <= '1;
        s_axi_wlast[0]          <= (beat == 1);
        s_axi_wvalid[0]         <= 1'b1;
        do @(posedge clk); while (s_axi_wready[0] !== 1'b1);
      end
      s_axi_wvalid[0] <= 1'b0;
      s_axi_wlast[0]  <= 1'b0;
      writes_done++;
    end
  endtask

  // ==========================================================================
  // Firmware
  // ==========================================================================
  // The timing registers keep their DDR4-3200 reset values but for refresh,
  // exit and initialization times. The MR table holds the MR values of that
  // set in the JEDEC order.
  function automatic logic [31:0] mr_entry(input int n);
    case (n)
      0: return {1'b1, 9'd0, 2'b11, 1'b0, 3'd3, 2'd0, 14'h0000};
      1: return {1'b1, 9'd0, 2'b11, 1'b0, 3'd6, 2'd0, 14'h1000};
      2: return {1'b1, 9'd0, 2'b11, 1'b0, 3'd5, 2'd0, 14'h0000};
      3: return {1'b1, 9'd0, 2'b11, 1'b0, 3'd4, 2'd0, 14'h0000};
      4: return {1'b1, 9'd0, 2'b11, 1'b0, 3'd2, 2'd0, 14'h0028};
      5: return {1'b1, 9'd0, 2'b11, 1'b0, 3'd1, 2'd0, 14'h0001};
      default: return {1'b1, 9'd0, 2'b11, 1'b0, 3'd0, 2'd0, 14'h0D50};
    endcase
  endfunction

  task automatic program_controller();
    logic [31:0] value;
    apb_read(REG_ID, value);
    if (value !== ID_VALUE) fail($sformatf("ID reads %h, %h expected", value, ID_VALUE));
    apb_write(REG_TIM_RFC, (T_XS << 16) | T_RFC);
    apb_write(REG_TIM_XS, (T_XPR << 16) | T_XSDLL);
    apb_write(REG_TIM_ZQINIT, T_ZQINIT);
    apb_write(REG_TIM_REFI, T_REFI);
    apb_write(REG_REF_CTRL, (PULLIN_MAX << 4) | POSTPONE_MAX);
    apb_write(REG_INIT_RESET, DRAM_RESET_CYCLES);
    apb_write(REG_INIT_CKE, CKE_CYCLES);
    for (int n = 0; n < 7; n++) begin
      apb_write(REG_MRT_VALUE + REG_MRT_STRIDE * n, mr_entry(n));
    end
  endtask

  task automatic run_init(output logic done);
    logic [31:0] status;
    int start;
    done  = 1'b0;
    start = cycle;
    apb_write(REG_INIT_CMD, 32'h1);
    while (!done && cycle - start < INIT_LIMIT) begin
      repeat (64) @(posedge clk);
      apb_read(REG_STATUS, status);
      if (status[STATUS_INIT_ERROR] !== 1'b0) begin
        fail($sformatf("STATUS reads %h during initialization", status));
        return;
      end
      done = (status[STATUS_INIT_DONE] === 1'b1);
    end
    if (!done)
      fail($sformatf("STATUS.INIT_DONE not set %0d cycles after INIT_CMD.START", INIT_LIMIT));
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  // Every flop and macro word holds X at time zero. Both resets are applied
  // together, then the controller is programmed and initialized, and runs
  // for RUN_CYCLES from the end of initialization.
  initial begin
    logic done;
    int   end_cycle;

    fork
      begin
        @(posedge clk);
        rst_n <= 1'b0;
        repeat (RESET_CYCLES) @(posedge clk);
        rst_n <= 1'b1;
      end
      begin
        @(posedge pclk);
        presetn <= 1'b0;
        repeat (RESET_CYCLES) @(posedge pclk);
        presetn <= 1'b1;
      end
    join
    @(posedge clk);
    checking = 1'b1;

    program_controller();
    fork
      axi_writes();
    join_none
    run_init(done);

    if (done) begin
      $display("initialization done at cycle %0d, PHY init complete at cycle %0d", cycle,
               init_done_cycle);
      end_cycle = init_done_cycle + RUN_CYCLES;
      while (cycle < end_cycle && report_count < MAX_REPORTS) @(posedge clk);
      for (int r = 0; r < RANKS; r++) begin
        close_gap(r, cycle, "run end");
        $display("rank %0d: %0d REFs, longest gap %0d cycles, limit %0d", r, ref_count[r],
                 longest_gap[r], REF_LIMIT);
      end
      if (writes_done != WRITES || responses != WRITES) begin
        fail($sformatf("%0d of %0d writes issued, %0d answered", writes_done, WRITES, responses));
      end
    end
    checking = 1'b0;

    if (error_count == 0) begin
      $display("INITCHECK PASSED: %0d clk cycles from the end of initialization, T_REFI %0d nCK",
               RUN_CYCLES, T_REFI);
    end else begin
      $display("INITCHECK FAILED: %0d errors", error_count);
    end
    $finish;
  end

endmodule
