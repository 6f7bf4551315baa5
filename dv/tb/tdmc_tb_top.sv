// ============================================================================
// tdmc_tb_top.sv : top-level testbench of the controller
// ============================================================================
module tdmc_tb_top;
  import tdmc_pkg::*;
  import tdmc_model_pkg::*;
  import tdmc_tb_pkg::*;
  import tdmc_test_list_pkg::*;

  // ==========================================================================
  // Interfaces
  // ==========================================================================
  tdmc_tb_ctrl_if ctrl ();

  tdmc_axi_if axi_bus[NUM_PORTS] (
      .clk   (ctrl.clk),
      .rst_n (ctrl.rst_n)
  );

  tdmc_apb_if apb_bus (
      .pclk    (ctrl.pclk),
      .presetn (ctrl.presetn)
  );

  tdmc_dfi_if dfi_bus (
      .clk   (ctrl.clk),
      .rst_n (ctrl.rst_n)
  );

  // ==========================================================================
  // Clocks
  // ==========================================================================
  // clk is 400 MHz. pclk starts at an offset drawn from the seed and runs at
  // its programmed period, so the two never keep a fixed phase.
  /* verilator lint_off ZERODLY */
  // The pclk delays are set at run time, and are never zero
  initial begin
    ctrl.clk = 1'b0;
    forever #1.25 ctrl.clk = ~ctrl.clk;
  end

  initial begin
    int unsigned seed;
    realtime     period_ns;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if ($value$plusargs("PCLK_NS=%f", period_ns)) ctrl.pclk_half = period_ns / 2.0;
    ctrl.pclk = 1'b0;
    #(real'((seed * 7919) % 9973) / 1000.0);
    forever begin
      #(ctrl.pclk_half);
      ctrl.pclk = ~ctrl.pclk;
    end
  end
  /* verilator lint_on ZERODLY */

  // ==========================================================================
  // Flat AXI ports
  // ==========================================================================
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   s_axi_awid;
  logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0] s_axi_awaddr;
  logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]  s_axi_awlen;
  logic [NUM_PORTS-1:0][2:0]            s_axi_awsize;
  logic [NUM_PORTS-1:0][1:0]            s_axi_awburst;
  logic [NUM_PORTS-1:0]                 s_axi_awlock;
  logic [NUM_PORTS-1:0][3:0]            s_axi_awcache;
  logic [NUM_PORTS-1:0][2:0]            s_axi_awprot;
  logic [NUM_PORTS-1:0][3:0]            s_axi_awqos;
  logic [NUM_PORTS-1:0][3:0]            s_axi_awregion;
  logic [NUM_PORTS-1:0]                 s_axi_awvalid;
  logic [NUM_PORTS-1:0]                 s_axi_awready;
  logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] s_axi_wdata;
  logic [NUM_PORTS-1:0][AXI_STRB_W-1:0] s_axi_wstrb;
  logic [NUM_PORTS-1:0]                 s_axi_wlast;
  logic [NUM_PORTS-1:0]                 s_axi_wvalid;
  logic [NUM_PORTS-1:0]                 s_axi_wready;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   s_axi_bid;
  logic [NUM_PORTS-1:0][1:0]            s_axi_bresp;
  logic [NUM_PORTS-1:0]                 s_axi_bvalid;
  logic [NUM_PORTS-1:0]                 s_axi_bready;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   s_axi_arid;
  logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0] s_axi_araddr;
  logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]  s_axi_arlen;
  logic [NUM_PORTS-1:0][2:0]            s_axi_arsize;
  logic [NUM_PORTS-1:0][1:0]            s_axi_arburst;
  logic [NUM_PORTS-1:0]                 s_axi_arlock;
  logic [NUM_PORTS-1:0][3:0]            s_axi_arcache;
  logic [NUM_PORTS-1:0][2:0]            s_axi_arprot;
  logic [NUM_PORTS-1:0][3:0]            s_axi_arqos;
  logic [NUM_PORTS-1:0][3:0]            s_axi_arregion;
  logic [NUM_PORTS-1:0]                 s_axi_arvalid;
  logic [NUM_PORTS-1:0]                 s_axi_arready;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   s_axi_rid;
  logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] s_axi_rdata;
  logic [NUM_PORTS-1:0][1:0]            s_axi_rresp;
  logic [NUM_PORTS-1:0]                 s_axi_rlast;
  logic [NUM_PORTS-1:0]                 s_axi_rvalid;
  logic [NUM_PORTS-1:0]                 s_axi_rready;

  virtual tdmc_axi_if                   axi_vif [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign s_axi_awid[p]       = axi_bus[p].awid;
    assign s_axi_awaddr[p]     = axi_bus[p].awaddr;
    assign s_axi_awlen[p]      = axi_bus[p].awlen;
    assign s_axi_awsize[p]     = axi_bus[p].awsize;
    assign s_axi_awburst[p]    = axi_bus[p].awburst;
    assign s_axi_awlock[p]     = axi_bus[p].awlock;
    assign s_axi_awcache[p]    = axi_bus[p].awcache;
    assign s_axi_awprot[p]     = axi_bus[p].awprot;
    assign s_axi_awqos[p]      = axi_bus[p].awqos;
    assign s_axi_awregion[p]   = axi_bus[p].awregion;
    assign s_axi_awvalid[p]    = axi_bus[p].awvalid;
    assign axi_bus[p].awready  = s_axi_awready[p];
    assign s_axi_wdata[p]      = axi_bus[p].wdata;
    assign s_axi_wstrb[p]      = axi_bus[p].wstrb;
    assign s_axi_wlast[p]      = axi_bus[p].wlast;
    assign s_axi_wvalid[p]     = axi_bus[p].wvalid;
    assign axi_bus[p].wready   = s_axi_wready[p];
    assign axi_bus[p].bid      = s_axi_bid[p];
    assign axi_bus[p].bresp    = s_axi_bresp[p];
    assign axi_bus[p].bvalid   = s_axi_bvalid[p];
    assign s_axi_bready[p]     = axi_bus[p].bready;
    assign s_axi_arid[p]       = axi_bus[p].arid;
    assign s_axi_araddr[p]     = axi_bus[p].araddr;
    assign s_axi_arlen[p]      = axi_bus[p].arlen;
    assign s_axi_arsize[p]     = axi_bus[p].arsize;
    assign s_axi_arburst[p]    = axi_bus[p].arburst;
    assign s_axi_arlock[p]     = axi_bus[p].arlock;
    assign s_axi_arcache[p]    = axi_bus[p].arcache;
    assign s_axi_arprot[p]     = axi_bus[p].arprot;
    assign s_axi_arqos[p]      = axi_bus[p].arqos;
    assign s_axi_arregion[p]   = axi_bus[p].arregion;
    assign s_axi_arvalid[p]    = axi_bus[p].arvalid;
    assign axi_bus[p].arready  = s_axi_arready[p];
    assign axi_bus[p].rid      = s_axi_rid[p];
    assign axi_bus[p].rdata    = s_axi_rdata[p];
    assign axi_bus[p].rresp    = s_axi_rresp[p];
    assign axi_bus[p].rlast    = s_axi_rlast[p];
    assign axi_bus[p].rvalid   = s_axi_rvalid[p];
    assign s_axi_rready[p]     = axi_bus[p].rready;

    tdmc_axi_checker #(
        .PORT (p)
    ) u_axi_checker (
        .bus (axi_bus[p])
    );

    initial axi_vif[p] = axi_bus[p];
  end

  // ==========================================================================
  // Controller
  // ==========================================================================
  tdmc_top u_dut (
      .clk                   (ctrl.clk),
      .rst_n                 (ctrl.rst_n),
      .s_axi_awid            (s_axi_awid),
      .s_axi_awaddr          (s_axi_awaddr),
      .s_axi_awlen           (s_axi_awlen),
      .s_axi_awsize          (s_axi_awsize),
      .s_axi_awburst         (s_axi_awburst),
      .s_axi_awlock          (s_axi_awlock),
      .s_axi_awcache         (s_axi_awcache),
      .s_axi_awprot          (s_axi_awprot),
      .s_axi_awqos           (s_axi_awqos),
      .s_axi_awregion        (s_axi_awregion),
      .s_axi_awvalid         (s_axi_awvalid),
      .s_axi_awready         (s_axi_awready),
      .s_axi_wdata           (s_axi_wdata),
      .s_axi_wstrb           (s_axi_wstrb),
      .s_axi_wlast           (s_axi_wlast),
      .s_axi_wvalid          (s_axi_wvalid),
      .s_axi_wready          (s_axi_wready),
      .s_axi_bid             (s_axi_bid),
      .s_axi_bresp           (s_axi_bresp),
      .s_axi_bvalid          (s_axi_bvalid),
      .s_axi_bready          (s_axi_bready),
      .s_axi_arid            (s_axi_arid),
      .s_axi_araddr          (s_axi_araddr),
      .s_axi_arlen           (s_axi_arlen),
      .s_axi_arsize          (s_axi_arsize),
      .s_axi_arburst         (s_axi_arburst),
      .s_axi_arlock          (s_axi_arlock),
      .s_axi_arcache         (s_axi_arcache),
      .s_axi_arprot          (s_axi_arprot),
      .s_axi_arqos           (s_axi_arqos),
      .s_axi_arregion        (s_axi_arregion),
      .s_axi_arvalid         (s_axi_arvalid),
      .s_axi_arready         (s_axi_arready),
      .s_axi_rid             (s_axi_rid),
      .s_axi_rdata           (s_axi_rdata),
      .s_axi_rresp           (s_axi_rresp),
      .s_axi_rlast           (s_axi_rlast),
      .s_axi_rvalid          (s_axi_rvalid),
      .s_axi_rready          (s_axi_rready),
      .pclk                  (ctrl.pclk),
      .presetn               (ctrl.presetn),
      .paddr                 (apb_bus.paddr),
      .psel                  (apb_bus.psel),
      .penable               (apb_bus.penable),
      .pwrite                (apb_bus.pwrite),
      .pwdata                (apb_bus.pwdata),
      .pstrb                 (apb_bus.pstrb),
      .pprot                 (apb_bus.pprot),
      .prdata                (apb_bus.prdata),
      .pready                (apb_bus.pready),
      .pslverr               (apb_bus.pslverr),
      .dfi_address           (dfi_bus.address),
      .dfi_bank              (dfi_bus.bank),
      .dfi_bg                (dfi_bus.bg),
      .dfi_act_n             (dfi_bus.act_n),
      .dfi_cs_n              (dfi_bus.cs_n),
      .dfi_cke               (dfi_bus.cke),
      .dfi_odt               (dfi_bus.odt),
      .dfi_reset_n           (dfi_bus.reset_n),
      .dfi_dram_clk_disable  (dfi_bus.dram_clk_disable),
      .dfi_wrdata_en         (dfi_bus.wrdata_en),
      .dfi_wrdata            (dfi_bus.wrdata),
      .dfi_wrdata_mask       (dfi_bus.wrdata_mask),
      .dfi_wrdata_cs_n       (dfi_bus.wrdata_cs_n),
      .dfi_rddata_en         (dfi_bus.rddata_en),
      .dfi_rddata_cs_n       (dfi_bus.rddata_cs_n),
      .dfi_rddata            (dfi_bus.rddata),
      .dfi_rddata_valid      (dfi_bus.rddata_valid),
      .dfi_rddata_dbi        (dfi_bus.rddata_dbi),
      .dfi_init_start        (dfi_bus.init_start),
      .dfi_init_complete     (dfi_bus.init_complete),
      .dfi_phymstr_req       (dfi_bus.phymstr_req),
      .dfi_phymstr_cs_state  (dfi_bus.phymstr_cs_state),
      .dfi_phymstr_state_sel (dfi_bus.phymstr_state_sel),
      .dfi_phymstr_type      (dfi_bus.phymstr_type),
      .dfi_phymstr_ack       (dfi_bus.phymstr_ack),
      .dfi_phyupd_req        (dfi_bus.phyupd_req),
      .dfi_phyupd_type       (dfi_bus.phyupd_type),
      .dfi_phyupd_ack        (dfi_bus.phyupd_ack),
      .dfi_ctrlupd_req       (dfi_bus.ctrlupd_req),
      .dfi_ctrlupd_ack       (dfi_bus.ctrlupd_ack),
      .irq                   (ctrl.irq)
  );

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  string test_name = "";

  initial begin
    longint limit;
    if ($value$plusargs("WATCHDOG=%d", limit)) ctrl.watchdog_limit = limit;
    forever begin
      @(posedge ctrl.clk);
      if (longint'(ctrl.cycle) >= ctrl.watchdog_limit)
        $fatal(1, "WATCHDOG: test %s still running after %0d clk cycles", test_name,
               ctrl.watchdog_limit);
    end
  end

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    int unsigned   seed;
    tdmc_tb_env    env;
    tdmc_test_base test;

    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no test named, run with +TEST=<name>");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;

    // Virtual interfaces are filled in at time zero by the port blocks
    @(posedge ctrl.clk);
    env  = new(ctrl, axi_vif, apb_bus, dfi_bus, test_name, seed);
    if ($test$plusargs("DRAM_TRACE")) env.dram.trace = 1'b1;
    test = tdmc_test_create(test_name, env);
    if (test == null) $fatal(1, "unknown test %s, tests built in: %s", test_name, tdmc_test_names());

    $display("TEST %s seed %0d", test_name, seed);
    env.start();
    env.power_on();
    test.run();

    if (!env.finish()) $fatal(1, "TEST FAILED: %s seed %0d", test_name, seed);
    $display("TEST PASSED: %s seed %0d", test_name, seed);
    $finish;
  end

endmodule
