// ============================================================================
// tdmc_timing_bind.sv : binds the timing checker into the timing engine
// ============================================================================
bind tdmc_timing tdmc_timing_chk #(
    .RANKS(RANKS)
) u_timing_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .timing(csr.cfg.timing),
    .act   (cmd.act),
    .pre   (cmd.pre),
    .cas   (cmd.cas),
    .mnt   (cmd.mnt)
);
