// ============================================================================
// tdmc_admit_chk.sv : admission handshake, order and quota assertions
// ============================================================================
module tdmc_admit_chk
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES    = NUM_ENTRIES,
    parameter int unsigned NUM_REQ    = 2 * NUM_PORTS + 2,
    parameter int unsigned NUM_CAND   = NUM_PORTS + 1,
    parameter int unsigned LEVEL_W    = 2,
    parameter int unsigned NUM_GROUPS = 6,
    parameter int unsigned GROUP_TOP  = 0,
    parameter int unsigned GROUP_FULL = 1,
    parameter int unsigned GROUP_CUR  = 2,
    parameter int unsigned GROUP_NEXT = 3,
    parameter int unsigned GROUP_GUAR = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input cfg_t                                 cfg,
    input logic      [        NUM_REQ-1:0]      req_valid,
    input line_req_t [        NUM_REQ-1:0]      req_line,
    input logic      [        NUM_REQ-1:0]      req_ready,
    input logic                                 lock_q,
    input logic      [$clog2(NUM_REQ)-1:0]      lock_id_q,
    input logic      [        NUM_REQ-1:0]      ready_q,
    input logic      [        NUM_REQ-1:0]      take,
    input logic      [        NUM_REQ-1:0][5:0] used_q,
    input logic      [        NUM_REQ-1:0][5:0] used_next,
    input logic      [        NUM_REQ-1:0][5:0] quota_res,
    input logic      [        NUM_REQ-1:0][5:0] quota_max,

    // Arbitration works on the heads that stay for the next cycle, with the
    // quotas and tokens of that cycle
    input logic [NUM_REQ-1:0] offer,
    input logic [NUM_REQ-1:0] quota_ok,

    input logic [ NUM_PORTS-1:0]              tokens_guar,
    input logic [ NUM_PORTS-1:0]              tokens_max,
    input logic [ NUM_PORTS-1:0]              guar_full,
    input logic [  NUM_CAND-1:0]              cand_request,
    input logic [  NUM_CAND-1:0][LEVEL_W-1:0] cand_level,
    input logic [  NUM_CAND-1:0]              cand_grant,
    input logic [NUM_GROUPS-1:0]              grant_group,
    input logic                               turn_next_q,
    input logic                               accept,
    input logic [ NUM_PORTS-1:0]              pick_wr,
    input logic [ NUM_PORTS-1:0][LEVEL_W-1:0] rd_level,
    input logic [ NUM_PORTS-1:0][LEVEL_W-1:0] wr_level,

    input logic [NUM_PORTS-1:0][BUF_W:0] backlog,
    input logic [NUM_PORTS-1:0][BUF_W:0] wr_held
);

  localparam int unsigned REQ_WR = NUM_PORTS;
  localparam int unsigned REQ_SCRUB = 2 * NUM_PORTS;
  localparam int unsigned CAND_PROF = NUM_PORTS;
  localparam logic [LEVEL_W-1:0] LEVEL_NEXT = LEVEL_W'(1);
  localparam logic [LEVEL_W-1:0] LEVEL_CUR = LEVEL_W'(2);

  // ==========================================================================
  // Requester handshakes
  // ==========================================================================
  logic      [NUM_REQ-1:0]      waiting_q;
  line_req_t [NUM_REQ-1:0]      waiting_line_q;
  logic      [NUM_REQ-1:0][5:0] quota_res_q;
  logic      [NUM_REQ-1:0][5:0] quota_max_q;
  cfg_t                         cfg_q;
  cfg_t                         cfg_qq;
  logic                         out_of_reset_q;
  logic                         cfg_settled;

  // A reset clears every requester, so a request seen in the reset cycle
  // is not carried past it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= req_valid & ~req_ready;
    end
  end

  always_ff @(posedge clk) begin
    waiting_line_q <= req_line;
    quota_res_q    <= quota_res;
    quota_max_q    <= quota_max;
    cfg_q          <= cfg;
    cfg_qq         <= cfg_q;
    out_of_reset_q <= rst_n;
  end

  // A register write that races the clock edge in a testbench can reach the
  // design and this checker a cycle apart, so the checks that read the
  // configuration skip the two cycles after a change
  assign cfg_settled = out_of_reset_q && cfg_q == cfg_qq;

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

  // The head behind an accepted one is not arbitrated in the cycle of the
  // handshake, so only the lines of an exclusive write come back to back
  for (genvar r = 0; r < NUM_REQ; r++) begin : g_apart
    a_ready_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
                     req_ready[r] && !req_line[r].lock |=> !req_ready[r])
    else $error("requester %0d ready again after a handshake without the lock", r);
  end

  a_take_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (take & ~req_ready) == '0)
  else $error("quota entry taken without a grant");

  // ==========================================================================
  // Quota counts per stream
  // ==========================================================================
  // The quota unit sees returned entries a cycle late, so its decisions are
  // checked against the current counts, which can only be lower.
  logic [        9:0] total_used;
  logic [        9:0] total_held;
  logic [NUM_REQ-1:0] underflow;

  always_comb begin
    total_used = '0;
    total_held = '0;
    for (int unsigned s = 0; s < NUM_REQ; s++) begin
      total_used   = total_used + 10'(used_q[s]);
      total_held   = total_held + 10'((used_q[s] > quota_res_q[s]) ? used_q[s] : quota_res_q[s]);
      underflow[s] = used_next[s] > used_q[s] + 6'(take[s]);
    end
  end

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) underflow == '0)
  else $error("quota count returned below zero");

  a_total :
  assert property (@(posedge clk) disable iff (!rst_n) total_used <= 10'(ENTRIES))
  else $error("more lines counted than queue entries");

  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) |take |-> total_used < 10'(ENTRIES))
  else $error("entry taken with no free entry");

  for (genvar s = 0; s < NUM_REQ; s++) begin : g_quota
    a_quota_max :
    assert property (@(posedge clk) disable iff (!rst_n)
                     cfg_settled && take[s] |-> used_q[s] < quota_max_q[s])
    else $error("stream %0d granted at its quota maximum", s);

    // A take above the reservation leaves every unused reservation free
    a_quota_res :
    assert property (@(posedge clk) disable iff (!rst_n)
                     cfg_settled && take[s] && used_q[s] >= quota_res_q[s] |->
                     total_held < 10'(ENTRIES))
    else $error("stream %0d took an entry reserved for another stream", s);
  end

  // A read stream below its reservation is never refused for what the
  // port's write stream holds, while an entry is free
  logic [NUM_PORTS-1:0] apart;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      apart[p] = used_q[p] < quota_res[p] && used_q[p] < quota_max[p] &&
          total_used < 10'(ENTRIES) && ready_q == '0;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_direction
    a_direction_apart :
    assert property (@(posedge clk) disable iff (!rst_n) cfg_settled && apart[p] |-> quota_ok[p])
    else $error("port %0d read stream refused below its reservation", p);
  end

  // ==========================================================================
  // Held writes
  // ==========================================================================
  logic [NUM_PORTS-1:0][BUF_W:0] backlog_q;
  logic [NUM_PORTS-1:0][BUF_W:0] held_expected;

  always_ff @(posedge clk) begin
    backlog_q <= backlog;
  end

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      held_expected[p] = backlog_q[p];
      if (backlog_q[p] > (BUF_W + 1)'(cfg_q.port_qos[p].wr_max)) begin
        held_expected[p] = (BUF_W + 1)'(cfg_q.port_qos[p].wr_max);
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_held
    a_wr_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     cfg_settled |-> wr_held[p] == held_expected[p])
    else $error("port %0d held writes not its backlog capped at WR_MAX", p);
  end

  // ==========================================================================
  // Candidate order
  // ==========================================================================
  // The class of the offered head is recomputed from the registers of the
  // last cycle, as the design registers its top-class table
  logic [NUM_PORTS-1:0] cand_top;
  logic [ NUM_CAND-1:0] cand_full;
  logic [ NUM_CAND-1:0] cand_cur;
  logic [ NUM_CAND-1:0] cand_next;
  logic [ NUM_CAND-1:0] cand_guar;
  logic [NUM_PORTS-1:0] rd_top;
  logic [NUM_PORTS-1:0] wr_top;

  function automatic logic is_top(int unsigned p, logic [3:0] qos, cfg_t c);
    return c.qos_map[qos] == CLASS_W'(CLASS_TOP) || c.port_qos[p].def_class == CLASS_W'(CLASS_TOP);
  endfunction

  always_comb begin
    cand_full = '0;
    cand_guar = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rd_top[p]    = is_top(p, req_line[p].qos, cfg_q);
      wr_top[p]    = is_top(p, req_line[REQ_WR+p].qos, cfg_q);
      cand_top[p]  = cand_request[p] & (pick_wr[p] ? wr_top[p] : rd_top[p]);
      cand_full[p] = cand_request[p] & guar_full[p];
      cand_guar[p] = cand_request[p] & tokens_guar[p];
    end
    for (int unsigned c = 0; c < NUM_CAND; c++) begin
      cand_cur[c]  = cand_request[c] & (cand_level[c] == LEVEL_CUR);
      cand_next[c] = cand_request[c] & (cand_level[c] == LEVEL_NEXT);
    end
  end

  logic order_check;
  logic top_any;
  logic full_any;
  logic batch_any;

  assign order_check = accept && |cand_grant && cfg_settled;
  assign top_any     = |cand_top;
  assign full_any    = |cand_full;
  assign batch_any   = |(cand_cur | cand_next);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      cand_grant
  ) && (cand_grant & ~cand_request) == '0)
  else $error("arbiter grant not one-hot or not requested");

  a_grant_any :
  assert property (@(posedge clk) disable iff (!rst_n) |cand_request |-> |cand_grant)
  else $error("arbiter granted nothing while a candidate requested");

  a_candidate_tokens :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (cand_request[NUM_PORTS-1:0] & ~tokens_max) == '0)
  else $error("port without maximum-rate tokens is a candidate");

  a_top_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   order_check && top_any |-> |(cand_grant[NUM_PORTS-1:0] & cand_top))
  else $error("grant to a head below the top class while a top-class head was eligible");

  a_full_next :
  assert property (@(posedge clk) disable iff (!rst_n)
                   order_check && !top_any && full_any |-> |(cand_grant & cand_full))
  else $error("grant passed over a port with a full guaranteed bucket");

  a_batch_next :
  assert property (@(posedge clk) disable iff (!rst_n)
                   order_check && !top_any && !full_any && batch_any |->
                   |(cand_grant & (cand_cur | cand_next)))
  else $error("grant passed over a head of the current or next batch");

  a_batch_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
                   order_check && !top_any && !full_any && |cand_cur && |cand_next |->
                   |(cand_grant & (turn_next_q ? cand_next : cand_cur)))
  else $error("current and next batch heads did not take turns");

  a_guar_next :
  assert property (@(posedge clk) disable iff (!rst_n)
                   order_check && !top_any && !full_any && !batch_any && |cand_guar |->
                   |(cand_grant & cand_guar))
  else $error("grant passed over a port holding guaranteed tokens");

  a_turn_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
                   order_check && (grant_group[GROUP_CUR] || grant_group[GROUP_NEXT]) |=>
                   turn_next_q == $past(
      grant_group[GROUP_CUR]
  ))
  else $error("batch turn not handed to the other batch");

  a_group_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_group))
  else $error("more than one candidate group granted");

  a_scrub_last :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready[REQ_SCRUB] && !lock_q |-> $past(
      cand_request
  ) == '0)
  else $error("scrubber granted while a candidate requested");

  // ==========================================================================
  // Head offered by each port
  // ==========================================================================
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stream
    logic both_ok;
    assign both_ok = offer[p] && quota_ok[p] && offer[REQ_WR+p] && quota_ok[REQ_WR+p];

    a_stream_quota :
    assert property (@(posedge clk) disable iff (!rst_n)
                     cand_request[p] |-> (pick_wr[p] ? offer[REQ_WR+p] && quota_ok[REQ_WR+p]
                                                     : offer[p] && quota_ok[p]))
    else $error("port %0d offered a head outside its quota", p);

    a_stream_top :
    assert property (@(posedge clk) disable iff (!rst_n)
                     cfg_settled && both_ok && rd_top[p] != wr_top[p] |->
                     pick_wr[p] == wr_top[p])
    else $error("port %0d offered its other head before its top-class head", p);

    a_stream_level :
    assert property (@(posedge clk) disable iff (!rst_n)
                     cfg_settled && both_ok && rd_top[p] == wr_top[p] |->
                     (pick_wr[p] ? wr_level[p] >= rd_level[p] : rd_level[p] >= wr_level[p]))
    else $error("port %0d forwarded its worse-matching head", p);
  end

endmodule
