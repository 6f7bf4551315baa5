// ============================================================================
// tdmc_admit_chk.sv : admission handshake, grant and quota assertions
// ============================================================================
module tdmc_admit_chk
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES,
    parameter int unsigned NUM_REQ = 2 * NUM_PORTS + 2,
    parameter int unsigned NUM_CAND = NUM_PORTS + 1,
    parameter int unsigned KEY_W = 3,
    parameter int unsigned LEVEL_W = 2,
    parameter int unsigned PASS_W = 5,
    parameter int unsigned PASS_LIMIT = 16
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
    input logic      [        NUM_SRC-1:0][5:0] quota_max,

    input logic [ NUM_CAND-1:0]              cand_request,
    input logic [ NUM_CAND-1:0][  KEY_W-1:0] cand_key,
    input logic [ NUM_CAND-1:0]              cand_grant,
    input logic                              accept,
    input logic [ NUM_CAND-1:0][ PASS_W-1:0] passed_q,
    input logic [NUM_PORTS-1:0]              pick_wr,
    input logic [NUM_PORTS-1:0][LEVEL_W-1:0] rd_level,
    input logic [NUM_PORTS-1:0][LEVEL_W-1:0] wr_level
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

  // ==========================================================================
  // Arbitration order
  // ==========================================================================
  logic [KEY_W-1:0] grant_key;
  logic             outranked;

  always_comb begin
    grant_key = '0;
    outranked = 1'b0;
    for (int unsigned c = 0; c < NUM_CAND; c++) begin
      grant_key = grant_key | (cand_key[c] & {KEY_W{cand_grant[c]}});
    end
    for (int unsigned c = 0; c < NUM_CAND; c++) begin
      if (cand_request[c] && cand_key[c] > grant_key) begin
        outranked = 1'b1;
      end
    end
  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      cand_grant
  ) && (cand_grant & ~cand_request) == '0)
  else $error("arbiter grant not one-hot or not requested");

  a_grant_any :
  assert property (@(posedge clk) disable iff (!rst_n) |cand_request |-> |cand_grant)
  else $error("arbiter granted nothing while a candidate requested");

  a_highest_key :
  assert property (@(posedge clk) disable iff (!rst_n) accept && |cand_grant |-> !outranked)
  else $error("grant to a candidate below the highest standing and batch level");

  for (genvar c = 0; c < NUM_CAND; c++) begin : g_pass
    a_pass_limit :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q[c] <= PASS_W'(PASS_LIMIT))
    else $error("candidate %0d pass count above its limit", c);
  end

  // A port forwards its better-matching head
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stream
    a_stream_level :
    assert property (@(posedge clk) disable iff (!rst_n)
                     req_valid[p] && req_valid[NUM_PORTS+p] |->
                     (pick_wr[p] ? wr_level[p] >= rd_level[p] : rd_level[p] >= wr_level[p]))
    else $error("port %0d forwarded its worse-matching head", p);
  end

endmodule
