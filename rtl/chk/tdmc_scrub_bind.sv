// ============================================================================
// tdmc_scrub_bind.sv : binds the scrubber checker
// ============================================================================
bind tdmc_scrub tdmc_scrub_chk u_scrub_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_valid     (req.valid),
    .req_ready     (req.ready),
    .req_payload   (req.req),
    .resp_valid    (req.resp_valid),
    .resp_buf_idx  (req.resp_buf_idx),
    .rd_en         (wdata.rd_en),
    .rd_line       (wdata.rd_line),
    .release_en    (wdata.release_en),
    .release_line  (wdata.release_line),
    .cancel_en     (wdata.cancel_en),
    .slot_busy     (slot_busy),
    .slot_held     (slot_held),
    .result_hit    (result_hit),
    .result_buf_idx(rd_result.info.tag.buf_idx)
);
