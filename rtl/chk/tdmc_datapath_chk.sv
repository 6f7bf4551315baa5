// ============================================================================
// tdmc_datapath_chk.sv : read path tag FIFO and capture assertions
// ============================================================================
module tdmc_datapath_chk (
    input logic clk,
    input logic rst_n,
    input logic tag_push,
    input logic tag_pop,
    input logic tag_full,
    input logic tag_empty,
    input logic cap_valid,
    input logic [1:0] cap_fill,
    input logic syn_valid,
    input logic res_valid
);

  // ==========================================================================
  // Read CAS tag FIFO
  // ==========================================================================
  a_tag_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) tag_push |-> !tag_full)
  else $error("read CAS tag FIFO overflow");

  a_tag_pop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tag_pop |-> !tag_empty)
  else $error("read CAS tag FIFO underflow");

  // Every captured line finds its read CAS tag waiting
  a_line_has_tag :
  assert property (@(posedge clk) disable iff (!rst_n) cap_valid |-> !tag_empty)
  else $error("read data captured with no read CAS outstanding");

  // Each read returns exactly four phases, so the capture is between lines
  // whenever no tag waits
  a_no_part_line_idle :
  assert property (@(posedge clk) disable iff (!rst_n) tag_empty |-> (cap_fill == '0))
  else $error("part of a read line captured with no read CAS outstanding");

  // ==========================================================================
  // One result a cycle, each from one captured line
  // ==========================================================================
  a_result_from_line :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> $past(syn_valid))
  else $error("read result without a decoded line");

  a_line_to_result :
  assert property (@(posedge clk) disable iff (!rst_n) syn_valid |=> res_valid)
  else $error("decoded line lost before the result");

endmodule
