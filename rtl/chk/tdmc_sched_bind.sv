// ============================================================================
// tdmc_sched_bind.sv : binds the scheduler checkers into the scheduler
// ============================================================================
// Both checkers judge the scheduler against the registered copy of the
// configuration, which is one cycle behind the register file.
bind tdmc_sched tdmc_sched_chk #(
    .ENTRIES(ENTRIES),
    .RANKS  (RANKS)
) u_sched_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg              (cfg_q),
    .insert_valid     (queue.insert_valid),
    .insert_idx       (queue.insert_idx),
    .insert_pred_valid(insert_pred_valid),
    .insert_pred      (queue.insert_entry.pred),
    .retire_valid     (retire_valid),
    .retire_idx       (retire_idx),
    .valid            (valid),
    .pred_wait        (pred_wait),
    .waiting          (waiting),
    .entry            (entry),
    .older            (older),
    .result_valid     (rd_result.valid),
    .result_info      (rd_result.info),
    .act_ok           (bank.act_ok),
    .pre_ok           (bank.pre_ok),
    .rd_ok            (bank.rd_ok),
    .wr_ok            (bank.wr_ok),
    .prea_ok          (bank.prea_ok),
    .mnt_ok           (bank.mnt_ok),
    .act              (cmd.act),
    .pre              (cmd.pre),
    .cas              (cmd.cas),
    .mnt              (cmd.mnt),
    .rank_block       (rank_block),
    .batch_write      (mode_write),
    .batch_rank       (cur_rank),
    .batch_end_valid  (batch_end_valid),
    .batch_end_cause  (batch_end_cause),
    .end_write        (end_write),
    .end_rank         (end_rank),
    .below_rate       (below_rate),
    .rd_issuable      (rd_issuable),
    .wr_issuable      (wr_issuable),
    .ready            (ready),
    .owns             (owns),
    .owner_pressed    (owner_pressed),
    .owner_member     (owner_member),
    .owner_current    (owner_current),
    .owner_valid      (owner_valid),
    .owner_idx        (owner_idx),
    .owner_hold       (owner_hold),
    .open_row         (bank.open_row),
    .bank_open        (bank.open),
    .pressing         (pressing),
    .init_req         (maint_init.req),
    .init_cmd         (maint_init.cmd),
    .init_gnt         (maint_init.gnt),
    .ref_req          (maint_ref.req),
    .ref_cmd          (maint_ref.cmd),
    .ref_gnt          (maint_ref.gnt),
    .init_close       (maint_init.close),
    .ref_close        (ref_close),
    .bus_idle         (bus_idle)
);

bind tdmc_sched tdmc_sched_age_chk #(
    .ENTRIES(ENTRIES)
) u_sched_age_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg         (cfg_q),
    .insert_valid(queue.insert_valid),
    .insert_idx  (queue.insert_idx),
    .valid       (valid),
    .waiting     (waiting),
    .urgent      (urgent),
    .entry       (entry),
    .older       (older),
    .cas         (cmd.cas),
    .result_valid(rd_result.valid),
    .result_info (rd_result.info),
    .rank_block  (rank_block)
);

bind tdmc_sched_entry tdmc_sched_entry_chk u_entry_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .insert_en   (insert_en),
    .valid       (valid),
    .rank_blocked(rank_blocked),
    .own_cls     (own_cls),
    .own_urgent  (own_urgent)
);
