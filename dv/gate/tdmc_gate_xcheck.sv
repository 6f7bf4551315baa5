// ============================================================================
// tdmc_gate_xcheck.sv : netlist reset from X, control outputs known
// ============================================================================
`timescale 1ns / 1ps

module tdmc_gate_xcheck;

  // ==========================================================================
  // Port widths
  // ==========================================================================
  // The widths repeat tdmc_pkg, which Icarus cannot read. A mismatch shows as
  // a port width warning, which fails the run.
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
  localparam int SETTLE_CYCLES = 8;
  localparam int CHECK_CYCLES = 400;
  localparam int MAX_REPORTS = 20;

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b1;
  logic presetn = 1'b1;

  always #1.25 clk = ~clk;

  initial begin
    #3.1;
    forever #5 pclk = ~pclk;
  end

  // Every input but the resets is quiet and known from time zero
  logic [      PORTS*ID_W-1:0] s_axi_awid = '0;
  logic [    PORTS*ADDR_W-1:0] s_axi_awaddr = '0;
  logic [     PORTS*LEN_W-1:0] s_axi_awlen = '0;
  logic [         PORTS*3-1:0] s_axi_awsize = '0;
  logic [         PORTS*2-1:0] s_axi_awburst = '0;
  logic [           PORTS-1:0] s_axi_awlock = '0;
  logic [         PORTS*4-1:0] s_axi_awcache = '0;
  logic [         PORTS*3-1:0] s_axi_awprot = '0;
  logic [         PORTS*4-1:0] s_axi_awqos = '0;
  logic [         PORTS*4-1:0] s_axi_awregion = '0;
  logic [           PORTS-1:0] s_axi_awvalid = '0;
  wire  [           PORTS-1:0] s_axi_awready;
  logic [    PORTS*DATA_W-1:0] s_axi_wdata = '0;
  logic [    PORTS*STRB_W-1:0] s_axi_wstrb = '0;
  logic [           PORTS-1:0] s_axi_wlast = '0;
  logic [           PORTS-1:0] s_axi_wvalid = '0;
  wire  [           PORTS-1:0] s_axi_wready;
  wire  [      PORTS*ID_W-1:0] s_axi_bid;
  wire  [         PORTS*2-1:0] s_axi_bresp;
  wire  [           PORTS-1:0] s_axi_bvalid;
  logic [           PORTS-1:0] s_axi_bready = '1;
  logic [      PORTS*ID_W-1:0] s_axi_arid = '0;
  logic [    PORTS*ADDR_W-1:0] s_axi_araddr = '0;
  logic [     PORTS*LEN_W-1:0] s_axi_arlen = '0;
  logic [         PORTS*3-1:0] s_axi_arsize = '0;
  logic [         PORTS*2-1:0] s_axi_arburst = '0;
  logic [           PORTS-1:0] s_axi_arlock = '0;
  logic [         PORTS*4-1:0] s_axi_arcache = '0;
  logic [         PORTS*3-1:0] s_axi_arprot = '0;
  logic [         PORTS*4-1:0] s_axi_arqos = '0;
  logic [         PORTS*4-1:0] s_axi_arregion = '0;
  logic [           PORTS-1:0] s_axi_arvalid = '0;
  wire  [           PORTS-1:0] s_axi_arready;
  wire  [      PORTS*ID_W-1:0] s_axi_rid;
  wire  [    PORTS*DATA_W-1:0] s_axi_rdata;
  wire  [         PORTS*2-1:0] s_axi_rresp;
  wire  [           PORTS-1:0] s_axi_rlast;
  wire  [           PORTS-1:0] s_axi_rvalid;
  logic [           PORTS-1:0] s_axi_rready = '1;

  logic [      APB_ADDR_W-1:0] paddr = '0;
  logic                        psel = 1'b0;
  logic                        penable = 1'b0;
  logic                        pwrite = 1'b0;
  logic [      APB_DATA_W-1:0] pwdata = '0;
  logic [    APB_DATA_W/8-1:0] pstrb = '0;
  logic [                 2:0] pprot = '0;
  wire  [      APB_DATA_W-1:0] prdata;
  wire                         pready;
  wire                         pslverr;

  wire  [PHASES*DFI_ADDR_W-1:0] dfi_address;
  wire  [          PHASES*2-1:0] dfi_bank;
  wire  [          PHASES*2-1:0] dfi_bg;
  wire  [            PHASES-1:0] dfi_act_n;
  wire  [      PHASES*RANKS-1:0] dfi_cs_n;
  wire  [      PHASES*RANKS-1:0] dfi_cke;
  wire  [      PHASES*RANKS-1:0] dfi_odt;
  wire  [            PHASES-1:0] dfi_reset_n;
  wire  [            PHASES-1:0] dfi_dram_clk_disable;
  wire  [            PHASES-1:0] dfi_wrdata_en;
  wire  [PHASES*DFI_DATA_W-1:0] dfi_wrdata;
  wire  [PHASES*DFI_MASK_W-1:0] dfi_wrdata_mask;
  wire  [      PHASES*RANKS-1:0] dfi_wrdata_cs_n;
  wire  [            PHASES-1:0] dfi_rddata_en;
  wire  [      PHASES*RANKS-1:0] dfi_rddata_cs_n;
  logic [PHASES*DFI_DATA_W-1:0] dfi_rddata = '0;
  logic [            PHASES-1:0] dfi_rddata_valid = '0;
  logic [PHASES*DFI_MASK_W-1:0] dfi_rddata_dbi = '0;
  wire                          dfi_init_start;
  logic                         dfi_init_complete = 1'b0;
  logic                         dfi_phymstr_req = 1'b0;
  logic [             RANKS-1:0] dfi_phymstr_cs_state = '0;
  logic                         dfi_phymstr_state_sel = 1'b0;
  logic [                  1:0] dfi_phymstr_type = '0;
  wire                          dfi_phymstr_ack;
  logic                         dfi_phyupd_req = 1'b0;
  logic [                  1:0] dfi_phyupd_type = '0;
  wire                          dfi_phyupd_ack;
  wire                          dfi_ctrlupd_req;
  logic                         dfi_ctrlupd_ack = 1'b0;
  wire                          irq;

  // PHY stand-in, reset with the core: initialization completes five clk
  // cycles after it starts
  logic [3:0] init_delay = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_delay        <= '0;
      dfi_init_complete <= 1'b0;
    end else begin
      init_delay        <= {init_delay[2:0], dfi_init_start};
      dfi_init_complete <= init_delay[3];
    end
  end

  // ==========================================================================
  // Netlist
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
  // Output check
  // ==========================================================================
  int   error_count = 0;
  int   report_count = 0;
  logic checking = 1'b0;

  // Every checked field is at most 32 bits wide
  task automatic expect_known(input string name, input logic [31:0] value, input int width);
    logic [31:0] mask;
    mask = (width >= 32) ? '1 : ((32'd1 << width) - 1);
    if (^(value & mask) === 1'bx) begin
      error_count++;
      if (report_count < MAX_REPORTS) begin
        report_count++;
        $display("X: %t %s (%0d bits) = %b", $realtime, name, width, value & mask);
      end
    end
  endtask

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
  // Reset sequences
  // ==========================================================================
  task automatic core_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic apb_reset();
    @(posedge pclk);
    presetn <= 1'b0;
    repeat (RESET_CYCLES) @(posedge pclk);
    presetn <= 1'b1;
  endtask

  // Every flop and macro word holds X at time zero. ORDER names the reset
  // applied last, with the other domain already out of reset: core, apb, or
  // both together.
  // Icarus mishandles a case on a string, so the order is matched with
  // $test$plusargs
  initial begin
    string order;
    $timeformat(-9, 2, " ns", 0);
    if ($test$plusargs("ORDER=core")) begin
      order = "core";
      apb_reset();
      repeat (SETTLE_CYCLES) @(posedge pclk);
      core_reset();
    end else if ($test$plusargs("ORDER=apb")) begin
      order = "apb";
      core_reset();
      repeat (SETTLE_CYCLES) @(posedge pclk);
      apb_reset();
    end else if ($test$plusargs("ORDER=both") || !$test$plusargs("ORDER=")) begin
      order = "both";
      fork
        core_reset();
        apb_reset();
      join
    end else begin
      $display("XCHECK FAILED: unknown ORDER");
      $finish;
    end

    @(posedge clk);
    checking = 1'b1;
    repeat (CHECK_CYCLES) @(posedge clk);
    checking = 1'b0;

    if (error_count == 0) begin
      $display("XCHECK PASSED: %s reset, %0d clk cycles checked", order, CHECK_CYCLES);
    end else begin
      $display("XCHECK FAILED: %s reset, %0d unknown outputs in %0d clk cycles", order,
               error_count, CHECK_CYCLES);
    end
    $finish;
  end

endmodule
