// ============================================================================
// tdmc_admit_bind.sv : binds the admission checker
// ============================================================================
bind tdmc_admit tdmc_admit_chk #(
    .ENTRIES   (ENTRIES),
    .NUM_REQ   (NUM_REQ),
    .NUM_CAND  (NUM_CAND),
    .LEVEL_W   (LEVEL_W),
    .NUM_GROUPS(NUM_GROUPS),
    .GROUP_TOP (GROUP_TOP),
    .GROUP_FULL(GROUP_FULL),
    .GROUP_CUR (GROUP_CUR),
    .GROUP_NEXT(GROUP_NEXT),
    .GROUP_GUAR(GROUP_GUAR)
) u_admit_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .cfg      (csr.cfg),
    .req_valid(req_valid),
    .req_line (req_line),
    .req_ready(req_ready),
    .lock_q   (lock_q),
    .lock_id_q(lock_id_q),
    .ready_q  (ready_q),
    .take     (take),
    .used_q   (u_quota.used_q),
    .used_next(u_quota.used_next),
    .quota_res(quota_res),
    .quota_max(quota_max),
    .offer    (offer),
    .quota_ok (quota_next),

    .tokens_guar (tokens_guar_next),
    .tokens_max  (tokens_max_next),
    .guar_full   (guar_full_next),
    .cand_request(cand_request),
    .cand_level  (cand_level),
    .cand_grant  (cand_grant),
    .grant_group (grant_group),
    .turn_next_q (turn_next_q),
    .accept      (arb_win),
    .pick_wr     (pick_wr),
    .rd_level    (rd_level),
    .wr_level    (wr_level),

    .backlog(backlog),
    .wr_held(wr_held)
);
