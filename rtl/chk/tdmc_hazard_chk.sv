// ============================================================================
// tdmc_hazard_chk.sv : same-line chain and entry table assertions
// ============================================================================
// The checker indexes the table with full-width entry indices. At sizes
// below 64 entries the upper index bits are dropped, and a_insert_free and
// a_retire_busy catch any index beyond the table.
/* verilator lint_off WIDTHTRUNC */
module tdmc_hazard_chk
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic   [    ENTRIES-1:0]              busy_q,
    input logic   [    ENTRIES-1:0]              tail_q,
    input logic   [LINE_ADDR_W-1:0]              line_q      [ENTRIES],
    input logic   [    ENTRIES-1:0]              retiring,
    input logic   [            1:0]              retire_valid,
    input logic   [            1:0][ENTRY_W-1:0] retire_idx,
    input logic                                  insert_valid,
    input logic   [    ENTRY_W-1:0]              insert_idx,
    // Only the line address and the chain fields are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input entry_t                                insert_entry
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ==========================================================================
  // Shadow chain with insert-order stamps
  // ==========================================================================
  // Each entry keeps the predecessor it was inserted with and the order in
  // which it was inserted. The wait clears when the predecessor retires, as
  // in the scheduler.
  localparam int unsigned STAMP_W = 32;

  logic [ENTRIES-1:0] wait_q;
  logic [ENTRY_W-1:0] pred_q       [ENTRIES];
  logic [STAMP_W-1:0] stamp_q      [ENTRIES];
  logic [STAMP_W-1:0] next_stamp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q       <= '0;
      next_stamp_q <= '0;
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (wait_q[e] && retiring[pred_q[e]]) begin
          wait_q[e] <= 1'b0;
        end
        if (retiring[e]) begin
          wait_q[e] <= 1'b0;
        end
      end
      if (insert_valid) begin
        wait_q[insert_idx]  <= insert_entry.pred_valid;
        pred_q[insert_idx]  <= insert_entry.pred;
        stamp_q[insert_idx] <= next_stamp_q;
        next_stamp_q        <= next_stamp_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Table invariants
  // ==========================================================================
  logic bad_wait;
  logic dup_tail;
  logic stray_tail;

  always_comb begin
    bad_wait   = 1'b0;
    dup_tail   = 1'b0;
    stray_tail = 1'b0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (busy_q[e] && wait_q[e]) begin
        if (32'(pred_q[e]) >= ENTRIES || !busy_q[pred_q[e]] || stamp_q[pred_q[e]] >= stamp_q[e]) begin
          bad_wait = 1'b1;
        end
      end
      if (tail_q[e] && !busy_q[e]) begin
        stray_tail = 1'b1;
      end
      for (int unsigned o = e + 1; o < ENTRIES; o++) begin
        if (busy_q[e] && tail_q[e] && busy_q[o] && tail_q[o] && line_q[e] == line_q[o]) begin
          dup_tail = 1'b1;
        end
      end
    end
  end

  a_wait_older :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_wait)
  else $error("an entry waits on an invalid or younger entry");

  a_one_tail :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_tail)
  else $error("two tails for one line");

  a_tail_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !stray_tail)
  else $error("tail bit on a free entry");

  // ==========================================================================
  // Insert and retire
  // ==========================================================================
  a_insert_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   insert_valid |-> 32'(insert_idx) < ENTRIES && !busy_q[insert_idx])
  else $error("insert into a busy or missing entry");

  a_pred_live :
  assert property (@(posedge clk) disable iff (!rst_n)
                   insert_valid && insert_entry.pred_valid |->
                   busy_q[insert_entry.pred] && !retiring[insert_entry.pred]
                   && line_q[insert_entry.pred] == insert_entry.line_addr)
  else $error("insert names a predecessor that is free, retiring or of another line");

  for (genvar i = 0; i < 2; i++) begin : g_retire
    a_retire_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
                     retire_valid[i] |-> 32'(retire_idx[i]) < ENTRIES && busy_q[retire_idx[i]])
    else $error("retire of a free entry");
  end

  a_retire_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   &retire_valid |-> retire_idx[0] != retire_idx[1])
  else $error("both retire ports name one entry");

endmodule
/* verilator lint_on WIDTHTRUNC */
