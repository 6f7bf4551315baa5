// ============================================================================
// tdmc_sched_mon.sv : scheduler monitor feeding the batch figures
// ============================================================================

module tdmc_sched_mon
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic        [ENTRIES-1:0]           valid,
    input logic        [ENTRIES-1:0]           urgent,
    input logic        [ENTRIES-1:0]           in_cur,
    input logic        [ENTRIES-1:0]           in_next,
    input logic        [ENTRIES-1:0]           cas_ready,
    input logic        [ENTRIES-1:0]           cur_legal,
    input logic                                mode_write,
    input logic        [RANK_W-1:0]            cur_rank,
    input logic                                next_write,
    input logic        [RANK_W-1:0]            next_rank,
    input logic                                batch_end_valid,
    input batch_end_e                          batch_end_cause,
    input act_cmd_t                            act_q,
    input pre_cmd_t                            pre_q,
    input cas_cmd_t                            cas_q,
    input entry_t      [ENTRIES-1:0]           entry,
    input logic        [NUM_BANKS-1:0]         owner_valid,
    input logic        [NUM_BANKS-1:0][ENTRY_W-1:0] owner_idx,
    input logic        [NUM_BANKS-1:0]         owner_hold
);

  tdmc_tb_pkg::tdmc_sched_stats stats;
  longint                       cycle;
  logic             [63:0]      entry_rank;
  logic             [63:0]      entry_write;

  // Direction of each entry's next CAS by its operation
  always_comb begin
    entry_rank  = '0;
    entry_write = '0;
    for (int e = 0; e < int'(ENTRIES); e++) begin
      entry_rank[e]  = entry[e].addr.rank[0];
      entry_write[e] = entry[e].op inside {OP_WRITE, OP_FILL};
    end
  end

  initial begin
    cycle              = 0;
    stats              = tdmc_tb_pkg::tdmc_sched_stats::get();
    stats.bound        = 1'b1;
    stats.owners_bound = 1'b1;
  end

  // The cycle count matches tdmc_tb_ctrl_if.cycle, which also counts clk
  // edges from time zero
  always @(posedge clk) begin
    stats.sample(cycle, rst_n, 64'(valid), 64'(in_cur), 64'(in_next), 64'(cas_ready), 64'(cur_legal),
                 entry_rank, entry_write, mode_write, cur_rank[0], next_write, next_rank[0], batch_end_valid,
                 int'(batch_end_cause), cas_q.valid, cas_q.write, cas_q.rank[0], act_q.valid, pre_q.valid,
                 64'(owner_valid), 64'(owner_hold), owner_idx);
    if (rst_n) stats.add_urgent(longint'($countones(valid & urgent)));
    cycle <= cycle + 1;
  end

  // Cycle trace for a chosen span, +SCHEDMON_TRACE_FROM and _TO
  longint trace_from;
  longint trace_to;

  initial begin
    if (!$value$plusargs("SCHEDMON_TRACE_FROM=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("SCHEDMON_TRACE_TO=%d", trace_to)) trace_to = -1;
  end

  always @(posedge clk) begin
    if (trace_from >= 0 && cycle >= trace_from && cycle <= trace_to)
      $display("SCHEDTRACE %0d batch %s%0d next %s%0d end %0d %s cas %0d %s%0d act %0d pre %0d valid %0d cur %0d next %0d hit %0d legal %0d",
               cycle, mode_write ? "wr" : "rd", cur_rank, next_write ? "wr" : "rd", next_rank, batch_end_valid,
               batch_end_cause.name(), cas_q.valid, cas_q.write ? "wr" : "rd", cas_q.rank, act_q.valid, pre_q.valid,
               $countones(valid), $countones(in_cur), $countones(in_next), $countones(in_cur & cas_ready),
               $countones(cur_legal));
  end

endmodule

// A signal missing from tdmc_sched must fail the build, not become a net
`default_nettype none
bind tdmc_sched tdmc_sched_mon #(
    .ENTRIES(ENTRIES)
) u_sched_mon (
    .clk            (clk),
    .rst_n          (rst_n),
    .valid          (valid),
    .urgent         (urgent),
    .in_cur         (in_cur),
    .in_next        (in_next),
    .cas_ready      (cas_ready),
    .cur_legal      (cur_legal),
    .mode_write     (mode_write),
    .cur_rank       (cur_rank),
    .next_write     (next_write),
    .next_rank      (next_rank),
    .batch_end_valid(batch_end_valid),
    .batch_end_cause(batch_end_cause),
    .act_q          (act_q),
    .pre_q          (pre_q),
    .cas_q          (cas_q),
    .entry          (entry),
    .owner_valid    (owner_valid),
    .owner_idx      (owner_idx),
    .owner_hold     (owner_hold)
);
`default_nettype wire
