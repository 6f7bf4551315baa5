// ============================================================================
// tdmc_port_hold_chk.sv : write buffer line hold and line stream checks
// ============================================================================
module tdmc_port_hold_chk
  import tdmc_pkg::*;
#(
    parameter  int unsigned LINES      = PORT_LINES,
    localparam int unsigned LINE_IDX_W = $clog2(LINES)
) (
    input logic clk,
    input logic rst_n,

    // W beats and line closes into the buffer
    input logic                  beat_write,
    input logic [LINE_IDX_W-1:0] beat_line,
    input logic                  line_close,
    input logic [LINE_IDX_W-1:0] line_close_idx,
    input logic                  line_close_req,

    // Line stream and its answers
    input logic                  req_fire,
    input logic [LINE_IDX_W-1:0] req_fire_line,
    input logic                  req_fire_fail,
    input logic                  drop_valid,
    input logic [LINE_IDX_W-1:0] drop_line,
    input logic                  merge_en,
    input logic [LINE_IDX_W-1:0] merge_line,
    input logic                  cancel_en,
    input logic [LINE_IDX_W-1:0] cancel_line,
    input logic                  release_en,
    input logic [LINE_IDX_W-1:0] release_line
);

  // ==========================================================================
  // Line state
  // ==========================================================================
  // A line is held from its close with strobes until it is released,
  // dropped, cancelled or failed as an exclusive write.
  logic [LINES-1:0] held;
  logic [LINES-1:0] queued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held   <= '0;
      queued <= '0;
    end else begin
      if (line_close && line_close_req) begin
        held[line_close_idx]   <= 1'b1;
        queued[line_close_idx] <= 1'b1;
      end
      if (req_fire) queued[req_fire_line] <= 1'b0;
      if (req_fire && req_fire_fail) held[req_fire_line] <= 1'b0;
      if (drop_valid) held[drop_line] <= 1'b0;
      if (cancel_en) held[cancel_line] <= 1'b0;
      if (release_en) held[release_line] <= 1'b0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // No W beat or strobe write reaches a held line
  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n) beat_write |-> !held[beat_line]);

  a_close_hold :
  assert property (@(posedge clk) disable iff (!rst_n) line_close |-> !held[line_close_idx]);

  a_beat_merge :
  assert property (@(posedge clk) disable iff (!rst_n) !(beat_write && merge_en));

  // Each closed line enters admission once
  a_line_once :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> queued[req_fire_line]);

  // Answers name a line that is held and has left the line stream
  a_drop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid |-> held[drop_line] && !queued[drop_line]);

  a_merge_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_en |-> held[merge_line] && !queued[merge_line]);

  a_cancel_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_en |-> held[cancel_line] && !queued[cancel_line]);

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_en |-> held[release_line] && !queued[release_line]);

endmodule
