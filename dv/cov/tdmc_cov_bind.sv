// ============================================================================
// tdmc_cov_bind.sv : binds the cover point modules
// ============================================================================
bind tdmc_top tdmc_cov u_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .pclk           (pclk),
    .presetn        (presetn),
    .s_axi_awvalid  (s_axi_awvalid),
    .s_axi_awready  (s_axi_awready),
    .s_axi_awlock   (s_axi_awlock),
    .s_axi_awid     (s_axi_awid),
    .s_axi_bvalid   (s_axi_bvalid),
    .s_axi_bready   (s_axi_bready),
    .s_axi_bresp    (s_axi_bresp),
    .s_axi_bid      (s_axi_bid),
    .s_axi_arvalid  (s_axi_arvalid),
    .s_axi_arready  (s_axi_arready),
    .s_axi_rvalid   (s_axi_rvalid),
    .s_axi_rready   (s_axi_rready),
    .s_axi_rresp    (s_axi_rresp),
    .s_axi_rlast    (s_axi_rlast),
    .psel           (psel),
    .penable        (penable),
    .pready         (pready),
    .dfi_address    (dfi_address),
    .dfi_act_n      (dfi_act_n),
    .dfi_cs_n       (dfi_cs_n),
    .dfi_cke        (dfi_cke),
    .dfi_init_start (dfi_init_start),
    .dfi_phymstr_req(dfi_phymstr_req),
    .dfi_phyupd_req (dfi_phyupd_req),
    .dfi_ctrlupd_req(dfi_ctrlupd_req),
    .cas            (cmd.cas),
    .wr_dbi_active  (wr_dbi_active),
    .rd_dbi_active  (rd_dbi_active),
    .insert_valid   (queue.insert_valid),
    .insert_idx     (queue.insert_idx),
    .insert_entry   (queue.insert_entry),
    .retire_valid   (queue.retire_valid),
    .drop_valid     (grant.drop_valid),
    .drop_code      (grant.drop_code),
    .drop_write     (grant.drop_write),
    .rd_result_valid(rd_result.valid),
    .rd_result_info (rd_result.info),
    .batch_end_valid(u_sched.batch_end_valid),
    .batch_end_cause(u_sched.batch_end_cause)
);

bind tdmc_refresh_rank tdmc_cov_refresh #(
    .DEBT_W(DEBT_W)
) u_cov_refresh (
    .clk           (clk),
    .rst_n         (rst_n),
    .postpone_limit(postpone_limit),
    .pullin_limit  (pullin_limit),
    .debt_q        (debt_q),
    .issue_req     (issue_req),
    .issue_op      (issue_op),
    .gnt           (gnt)
);
