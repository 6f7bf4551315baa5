// ============================================================================
// tdmc_queue_order_chk.sv : same-line chain and entry lifecycle assertions
// ============================================================================
module tdmc_queue_order_chk
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        insert_valid,
    input logic      [    ENTRY_W-1:0] insert_idx,
    input entry_t                      insert_entry,
    input logic      [            1:0] retire_valid,
    input logic      [1:0][ENTRY_W-1:0] retire_idx,
    input cas_cmd_t                    cas,
    input logic                        result_valid,
    input rd_info_t                    result_info
);

  localparam int unsigned STAMP_W = 32;

  // ==========================================================================
  // Entries as inserted
  // ==========================================================================
  logic    [ENTRIES-1:0]                    queued;
  logic    [ENTRIES-1:0][LINE_ADDR_W-1:0]   line;
  logic    [ENTRIES-1:0][    STAMP_W-1:0]   stamp;
  req_op_e [ENTRIES-1:0]                    op;
  logic    [ENTRIES-1:0]                    has_pred;
  logic    [ENTRIES-1:0][    ENTRY_W-1:0]   pred;
  logic    [ENTRIES-1:0]                    read_done;
  logic    [ENTRIES-1:0]                    merge_done;
  logic    [ENTRIES-1:0]                    write_done;
  logic    [ENTRIES-1:0]                    retiring;
  logic    [STAMP_W-1:0]                    next_stamp;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      retiring[e] = (retire_valid[0] && (retire_idx[0] == ENTRY_W'(e))) ||
                    (retire_valid[1] && (retire_idx[1] == ENTRY_W'(e)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued     <= '0;
      next_stamp <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (insert_valid && (insert_idx == ENTRY_W'(e))) begin
          queued[e]     <= 1'b1;
          line[e]       <= insert_entry.line_addr;
          stamp[e]      <= next_stamp;
          op[e]         <= insert_entry.op;
          has_pred[e]   <= insert_entry.pred_valid;
          pred[e]       <= insert_entry.pred;
          read_done[e]  <= 1'b0;
          merge_done[e] <= 1'b0;
          write_done[e] <= 1'b0;
        end else begin
          if (retiring[e]) queued[e] <= 1'b0;
          if (cas.valid && (cas.tag.entry == ENTRY_W'(e))) begin
            if (cas.write) write_done[e] <= 1'b1;
            else read_done[e] <= 1'b1;
          end
          if (result_valid && (result_info.tag.entry == ENTRY_W'(e))) merge_done[e] <= 1'b1;
        end
      end
      if (insert_valid) next_stamp <= next_stamp + STAMP_W'(1);
    end
  end

  // ==========================================================================
  // Newest queued entry of the inserted line
  // ==========================================================================
  logic               newest_valid;
  logic [ENTRY_W-1:0] newest_idx;

  always_comb begin
    newest_valid = 1'b0;
    newest_idx   = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (queued[e] && !retiring[e] && (line[e] == insert_entry.line_addr) &&
          (!newest_valid || (stamp[e] > stamp[newest_idx]))) begin
        newest_valid = 1'b1;
        newest_idx   = ENTRY_W'(e);
      end
    end
  end

  // ==========================================================================
  // CAS order of one entry
  // ==========================================================================
  logic    cas_known;
  req_op_e cas_op;
  logic    cas_two_phase;
  logic    cas_ok;
  logic    cas_final;

  always_comb begin
    cas_known     = cas.valid && (cas.tag.entry < ENTRY_W'(ENTRIES)) && queued[cas.tag.entry];
    cas_op        = op[cas.tag.entry];
    cas_two_phase = (cas_op == OP_PWRITE) || (cas_op == OP_SCRUB);
    if (!cas.write) begin
      cas_ok = (cas_op inside {OP_READ, OP_PWRITE, OP_SCRUB, OP_COMPARE})
            && !read_done[cas.tag.entry] && !write_done[cas.tag.entry];
    end else begin
      cas_ok = ((cas_op inside {OP_WRITE, OP_FILL}) ||
                (cas_two_phase && merge_done[cas.tag.entry]))
            && !write_done[cas.tag.entry];
    end
    cas_final = cas_two_phase ? cas.write : 1'b1;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_chain_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      insert_valid |-> ((insert_entry.pred_valid == newest_valid) &&
                        (!newest_valid || (insert_entry.pred == newest_idx))))
  else $error("inserted entry not chained behind the newest queued entry of its line");

  a_cas_queued :
  assert property (@(posedge clk) disable iff (!rst_n) cas.valid |-> cas_known)
  else $error("CAS for an entry that is not queued");

  a_cas_after_pred :
  assert property (@(posedge clk) disable iff (!rst_n)
      cas_known |-> !(has_pred[cas.tag.entry] && queued[pred[cas.tag.entry]] &&
                      (stamp[pred[cas.tag.entry]] < stamp[cas.tag.entry])))
  else $error("CAS ahead of the predecessor's final event");

  a_cas_once :
  assert property (@(posedge clk) disable iff (!rst_n) cas_known |-> cas_ok)
  else $error("CAS repeated or out of its operation's order");

  a_retire_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid[0] |-> (cas.valid && (cas.tag.entry == retire_idx[0]) && cas_final))
  else $error("entry retired without its final CAS");

  a_final_retires :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cas_known && cas_final) |-> (retire_valid[0] && (retire_idx[0] == cas.tag.entry)))
  else $error("final CAS without the retire of its entry");

endmodule
