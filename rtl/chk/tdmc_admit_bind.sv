// ============================================================================
// tdmc_admit_bind.sv : binds the admission checker
// ============================================================================
bind tdmc_admit tdmc_admit_chk #(
    .ENTRIES   (ENTRIES),
    .NUM_CAND  (NUM_CAND),
    .KEY_W     (KEY_W),
    .LEVEL_W   (LEVEL_W),
    .PASS_W    (PASS_W),
    .PASS_LIMIT(PASS_LIMIT)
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
    .quota_max (quota_max),

    .cand_request(cand_request),
    .cand_key    (cand_key),
    .cand_grant  (cand_grant),
    .accept      (accept),
    .passed_q    (passed_q),
    .pick_wr     (pick_wr),
    .rd_level    (rd_level),
    .wr_level    (wr_level)
);
