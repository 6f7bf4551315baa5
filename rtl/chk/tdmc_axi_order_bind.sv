// ============================================================================
// tdmc_axi_order_bind.sv : binds the AXI order checker to every port
// ============================================================================
bind tdmc_port tdmc_axi_order_chk #(
    .PORT_INDEX(PORT_INDEX),
    .LINES     (LINES)
) u_order_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .enable (enable),
    .cfg    (csr.cfg),
    .arvalid(s_axi_arvalid),
    .arready(s_axi_arready),
    .arid   (s_axi_arid),
    .arlen  (s_axi_arlen),
    .awvalid(s_axi_awvalid),
    .awready(s_axi_awready),
    .awid   (s_axi_awid),
    .awlen  (s_axi_awlen),
    .wvalid (s_axi_wvalid),
    .wready (s_axi_wready),
    .rvalid (s_axi_rvalid),
    .rready (s_axi_rready),
    .rid    (s_axi_rid),
    .rlast  (s_axi_rlast),
    .bvalid (s_axi_bvalid),
    .bready (s_axi_bready),
    .bid    (s_axi_bid)
);
