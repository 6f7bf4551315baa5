// ============================================================================
// tdmc_datapath_bind.sv : binds the write and read path checkers
// ============================================================================
bind tdmc_rpath tdmc_datapath_chk u_datapath_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .tag_push (tag_push),
    .tag_pop  (tag_pop),
    .tag_full (tag_full),
    .tag_empty(tag_empty),
    .cap_valid(cap_valid),
    .cap_fill (u_capture.fill),
    .syn_valid(syn_valid),
    .res_valid(res_valid)
);

bind tdmc_wpath tdmc_wpath_chk u_wpath_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .cas_write (cmd.cas.valid && cmd.cas.write),
    .cas_src   (cmd.cas.tag.src),
    .data_lead (data_lead),
    .merge_ok  (merge_ok),
    .cancel    (cancel),
    .result_src(rd_result.info.tag.src)
);
