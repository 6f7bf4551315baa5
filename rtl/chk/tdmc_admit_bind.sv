// ============================================================================
// tdmc_admit_bind.sv : binds the admission checker
// ============================================================================
bind tdmc_admit tdmc_admit_chk #(
    .ENTRIES(ENTRIES)
) u_admit_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .req_valid (req_valid),
    .req_line  (req_line),
    .req_ready (req_ready),
    .lock_q    (lock_q),
    .lock_id_q (lock_id_q),
    .take_valid(take_valid),
    .take_src  (take_src),
    .used_q    (u_quota.used_q),
    .used_next (u_quota.used_next),
    .quota_max (quota_max)
);
