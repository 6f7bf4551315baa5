// ============================================================================
// tdmc_dfi_bind.sv : binds the DFI command phase checker
// ============================================================================
bind tdmc_dfi tdmc_dfi_chk u_dfi_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .dfi_address(dfi_address),
    .dfi_act_n  (dfi_act_n),
    .dfi_cs_n   (dfi_cs_n),
    .dfi_cke    (dfi_cke),
    .dfi_reset_n(dfi_reset_n)
);

bind tdmc_top tdmc_dfi_upd_chk u_dfi_upd_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .dfi_cs_n       (dfi_cs_n),
    .dfi_ctrlupd_req(dfi_ctrlupd_req),
    .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
    .dfi_phyupd_req (dfi_phyupd_req),
    .dfi_phyupd_ack (dfi_phyupd_ack),
    .merge_hold     (u_dfi.upd_hold),
    .merge_arrive   (u_dfi.arrive),
    .merge_parked   (u_dfi.park_valid_q)
);
