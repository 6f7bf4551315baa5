// ============================================================================
// tdmc_coding_bind.sv : binds the coding checker into the write path
// ============================================================================
bind tdmc_wpath tdmc_coding_chk u_coding_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .wr_dbi_en (csr.cfg.misc.wr_dbi_en),
    .e1_mode   (e1_mode),
    .e1_pol    (e1_pol),
    .e1_data   (e1_data),
    .e1_raw_ecc(e1_raw_ecc),
    .e2_valid  (e2_valid),
    .e2_bus    (e2_bus),
    .e2_dbi_n  (e2_dbi_n)
);
