// ============================================================================
// tdmc_wpath_chk.sv : write path latency and merge assertions
// ============================================================================
module tdmc_wpath_chk
  import tdmc_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             cas_write,
    input logic [SRC_W-1:0] cas_src,
    input logic [      7:0] data_lead,
    input logic             merge_ok,
    input logic             cancel,
    input logic [SRC_W-1:0] result_src
);

  // The encode pipeline needs three cycles from the buffer read to wr_data,
  // which holds for tphy_wrlat + tphy_wrdata of 10 nCK or more.
  a_write_latency :
  assert property (@(posedge clk) disable iff (!rst_n) cas_write |-> (data_lead >= 8'd12))
  else $error("tphy_wrlat + tphy_wrdata below the write path minimum of 10 nCK");

  a_write_source :
  assert property (@(posedge clk) disable iff (!rst_n) cas_write |-> (cas_src < SRC_W'(NUM_SRC)))
  else $error("write CAS from an unknown source");

  a_merge_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      (merge_ok || cancel) |-> (result_src < SRC_W'(NUM_PORTS)))
  else $error("partial write result for a source that is not a port");

  a_merge_or_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) !(merge_ok && cancel))
  else $error("merge and cancel together");

endmodule
