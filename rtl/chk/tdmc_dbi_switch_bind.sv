// ============================================================================
// tdmc_dbi_switch_bind.sv : binds the DBI switch checker
// ============================================================================
bind tdmc_dbi_switch tdmc_dbi_switch_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_done    (init_done),
    .init_busy    (init_busy),
    .wr_dbi_prog  (wr_dbi_prog),
    .rd_dbi_prog  (rd_dbi_prog),
    .rank_cfg     (rank_cfg),
    .bus_idle     (bus_idle),
    .rd_idle      (rd_idle),
    .rank_sref    (rank_sref),
    .rank_pdown   (rank_pdown),
    .closed       (closed),
    .mr_busy      (mr_busy),
    .mr_fw_go     (mr_fw_go),
    .mr_go        (mr_go),
    .mr_rank_mask (mr_rank_mask),
    .close        (close),
    .admit_hold   (admit_hold),
    .lp_suspend   (lp_suspend),
    .wr_dbi_active(wr_dbi_active),
    .rd_dbi_active(rd_dbi_active),
    .busy         (busy)
);
