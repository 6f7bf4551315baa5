// ============================================================================
// tdmc_admit_chk.sv : admission handshake, grant and quota assertions
// ============================================================================
module tdmc_admit_chk
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES,
    parameter int unsigned NUM_REQ = 2 * NUM_PORTS + 2
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic      [        NUM_REQ-1:0]      req_valid,
    input line_req_t [        NUM_REQ-1:0]      req_line,
    input logic      [        NUM_REQ-1:0]      req_ready,
    input logic                                 lock_q,
    input logic      [$clog2(NUM_REQ)-1:0]      lock_id_q,
    input logic                                 take_valid,
    input logic      [          SRC_W-1:0]      take_src,
    input logic      [        NUM_SRC-1:0][5:0] used_q,
    input logic      [        NUM_SRC-1:0][5:0] used_next,
    input logic      [        NUM_SRC-1:0][5:0] quota_max
);

  // ==========================================================================
  // Requester handshakes
  // ==========================================================================
  logic      [NUM_REQ-1:0]      waiting_q;
  line_req_t [NUM_REQ-1:0]      waiting_line_q;
  logic      [NUM_SRC-1:0][5:0] quota_max_q;

  always_ff @(posedge clk) begin
    waiting_q      <= req_valid & ~req_ready;
    waiting_line_q <= req_line;
    quota_max_q    <= quota_max;
  end

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_req
    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
                     waiting_q[r] |-> req_valid[r] && req_line[r] == waiting_line_q[r])
    else $error("requester %0d changed its request before it was accepted", r);

    a_ready_valid :
    assert property (@(posedge clk) req_ready[r] |-> req_valid[r] && rst_n)
    else $error("requester %0d ready without valid or in reset", r);
  end

  a_one_grant :
  assert property (@(posedge clk) $onehot0(req_ready))
  else $error("more than one requester accepted in a cycle");

  a_lock_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lock_q && |req_ready |-> req_ready[lock_id_q])
  else $error("grant left a locked requester");

  // ==========================================================================
  // Quota counts
  // ==========================================================================
  logic [        7:0] total_used;
  logic [NUM_SRC-1:0] underflow;

  always_comb begin
    total_used = '0;
    for (int unsigned s = 0; s < NUM_SRC; s++) begin
      total_used   = total_used + 8'(used_q[s]);
      underflow[s] = used_next[s] > used_q[s] + 6'(take_valid && take_src == SRC_W'(s));
    end
  end

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) underflow == '0)
  else $error("quota count returned below zero");

  a_total :
  assert property (@(posedge clk) disable iff (!rst_n) total_used <= 8'(ENTRIES))
  else $error("more lines counted than queue entries");

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_quota
    a_quota_max :
    assert property (@(posedge clk) disable iff (!rst_n)
                     take_valid && int'(take_src) == s |-> used_q[s] < quota_max_q[s])
    else $error("source %0d granted at its quota maximum", s);
  end

endmodule
