// ============================================================================
// tdmc_profiler_bind.sv : binds the profiler checker
// ============================================================================
bind tdmc_profiler tdmc_profiler_chk u_profiler_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_valid  (req.valid),
    .req_ready  (req.ready),
    .req_payload(req.req),
    .hold       (hold),
    .phase      (phase_q),
    .rd_en      (wdata.rd_en),
    .compare_hit(compare_hit)
);
