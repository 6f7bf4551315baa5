// ============================================================================
// tdmc_hazard_bind.sv : binds the hazard checker
// ============================================================================
bind tdmc_hazard tdmc_hazard_chk #(
    .ENTRIES(ENTRIES)
) u_hazard_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .busy_q      (busy_q),
    .tail_q      (tail_q),
    .line_q      (line_q),
    .retiring    (retiring),
    .retire_valid(retire_valid),
    .retire_idx  (retire_idx),
    .insert_valid(insert_valid),
    .insert_idx  (insert_idx),
    .insert_entry(insert_entry)
);
