// ============================================================================
// tdmc_admit.sv : QoS arbitration and admission of line requests
// ============================================================================
module tdmc_admit
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           hold,
    input  batch_hint_t                                    batch_hint,
    output logic                  [NUM_PORTS-1:0][BUF_W:0] wr_held,
           tdmc_cfg_if.unit                                csr,
           tdmc_line_req_if.admit                          port_rd   [NUM_PORTS],
           tdmc_line_req_if.admit                          port_wr   [NUM_PORTS],
           tdmc_line_req_if.admit                          scrub,
           tdmc_line_req_if.admit                          prof,
           tdmc_admit_if.admit                             grant
);

  // ==========================================================================
  // Requester numbering
  // ==========================================================================
  // Quota streams are numbered like the requesters
  localparam int unsigned NUM_REQ = 2 * NUM_PORTS + 2;
  localparam int unsigned REQ_W = $clog2(NUM_REQ);
  localparam int unsigned REQ_WR = NUM_PORTS;
  localparam int unsigned REQ_SCRUB = 2 * NUM_PORTS;
  localparam int unsigned REQ_PROF = 2 * NUM_PORTS + 1;
  localparam int unsigned NUM_CAND = NUM_PORTS + 1;
  localparam int unsigned CAND_PROF = NUM_PORTS;

  // Batch match level of a head
  localparam int unsigned LEVEL_W = 2;
  localparam logic [LEVEL_W-1:0] LEVEL_NONE = 2'd0;
  localparam logic [LEVEL_W-1:0] LEVEL_NEXT = 2'd1;
  localparam logic [LEVEL_W-1:0] LEVEL_CUR = 2'd2;

  // Candidate groups, highest first
  localparam int unsigned NUM_GROUPS = 6;
  localparam int unsigned GROUP_TOP = 0;
  localparam int unsigned GROUP_FULL = 1;
  localparam int unsigned GROUP_CUR = 2;
  localparam int unsigned GROUP_NEXT = 3;
  localparam int unsigned GROUP_GUAR = 4;
  localparam int unsigned GROUP_REST = 5;

  logic      [  NUM_REQ-1:0] req_valid;
  line_req_t [  NUM_REQ-1:0] req_line;
  logic      [NUM_PORTS-1:0] wr_excl_ok;
  logic      [  NUM_REQ-1:0] req_ready;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_flatten
    assign req_valid[p]        = port_rd[p].valid;
    assign req_line[p]         = port_rd[p].req;
    assign req_valid[REQ_WR+p] = port_wr[p].valid;
    assign req_line[REQ_WR+p]  = port_wr[p].req;
    assign wr_excl_ok[p]       = port_wr[p].excl_ok;
    assign port_rd[p].ready    = req_ready[p];
    assign port_wr[p].ready    = req_ready[REQ_WR+p];
  end

  assign req_valid[REQ_SCRUB] = scrub.valid;
  assign req_line[REQ_SCRUB]  = scrub.req;
  assign req_valid[REQ_PROF]  = prof.valid;
  assign req_line[REQ_PROF]   = prof.req;
  assign scrub.ready          = req_ready[REQ_SCRUB];
  assign prof.ready           = req_ready[REQ_PROF];

  function automatic logic [SRC_W-1:0] source_of(int unsigned id);
    if (id == REQ_SCRUB) return SRC_W'(SRC_SCRUB);
    if (id == REQ_PROF) return SRC_W'(SRC_PROF);
    return SRC_W'(id % NUM_PORTS);
  endfunction

  // A port's line counts against the stream that offered it, so a partial
  // write is on the write quota although its first CAS is a read
  function automatic logic [NUM_REQ-1:0] stream_of(logic [SRC_W-1:0] src, logic write);
    logic [NUM_REQ-1:0] hit;
    hit = '0;
    for (int unsigned id = 0; id < NUM_REQ; id++) begin
      if (src == source_of(id) && (id >= REQ_SCRUB || write == (id >= REQ_WR))) begin
        hit[id] = 1'b1;
      end
    end
    return hit;
  endfunction

  function automatic logic is_write_op(req_op_e op);
    return op == OP_WRITE || op == OP_PWRITE || op == OP_FILL;
  endfunction

  // ==========================================================================
  // Complete write lines held at the ports
  // ==========================================================================
  logic [NUM_PORTS-1:0][BUF_W:0] backlog;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_backlog
    assign backlog[p] = port_wr[p].backlog;
  end

  function automatic logic [BUF_W:0] capped(logic [BUF_W:0] count, logic [BUF_W:0] cap);
    return (count > cap) ? cap : count;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_held <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        wr_held[p] <= capped(backlog[p], (BUF_W + 1)'(csr.cfg.port_qos[p].wr_max));
      end
    end
  end

  // ==========================================================================
  // Quotas
  // ==========================================================================
  logic [NUM_REQ-1:0][        5:0] quota_res;
  logic [NUM_REQ-1:0][        5:0] quota_max;
  logic [NUM_REQ-1:0]              quota_ok;
  logic [NUM_REQ-1:0]              take;
  logic [NUM_REQ-1:0]              drop_stream;
  logic [        1:0][NUM_REQ-1:0] free_stream;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      quota_res[p]        = csr.cfg.port_qos[p].rd_res;
      quota_max[p]        = csr.cfg.port_qos[p].rd_max;
      quota_res[REQ_WR+p] = csr.cfg.port_qos[p].wr_res;
      quota_max[REQ_WR+p] = csr.cfg.port_qos[p].wr_max;
    end
    quota_res[REQ_SCRUB] = '0;
    quota_max[REQ_SCRUB] = 6'd1;
    quota_res[REQ_PROF]  = '0;
    quota_max[REQ_PROF]  = csr.cfg.misc.prof_quota;
  end

  assign drop_stream = stream_of(grant.drop_src, grant.drop_write);

  for (genvar i = 0; i < 2; i++) begin : g_free
    assign free_stream[i] = stream_of(grant.free_src[i], grant.free_write[i]);
  end

  tdmc_admit_quota #(
      .ENTRIES(ENTRIES),
      .STREAMS(NUM_REQ)
  ) u_quota (
      .clk       (clk),
      .rst_n     (rst_n),
      .quota_res (quota_res),
      .quota_max (quota_max),
      .take      (take),
      .drop_valid(grant.drop_valid),
      .drop      (drop_stream),
      .free_valid(grant.free_valid),
      .free      (free_stream),
      .quota_ok  (quota_ok)
  );

  // ==========================================================================
  // Token buckets
  // ==========================================================================
  logic [NUM_PORTS-1:0] tokens_guar;
  logic [NUM_PORTS-1:0] tokens_max;
  logic [NUM_PORTS-1:0] guar_full;
  logic [NUM_PORTS-1:0] charge_valid;
  logic                 charge_double;
  logic                 charge_guar;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_bucket
    tdmc_qos_bucket u_bucket (
        .clk          (clk),
        .rst_n        (rst_n),
        .rate_guar    (csr.cfg.port_qos[p].rate_guar),
        .rate_max     (csr.cfg.port_qos[p].rate_max),
        .burst        (csr.cfg.port_qos[p].burst),
        .charge_valid (charge_valid[p]),
        .charge_double(charge_double),
        .charge_guar  (charge_guar),
        .tokens_guar  (tokens_guar[p]),
        .tokens_max   (tokens_max[p]),
        .guar_full    (guar_full[p])
    );
  end

  // ==========================================================================
  // Registered lookups
  // ==========================================================================
  // Geometry is written only while the controller is stopped, so the rank
  // select is decoded into a register and a head's rank is a single AND-OR.
  // The hint is registered to keep the scheduler's paths out of arbitration.
  // The top-class test of each port and AxQOS value is a registered table,
  // so a head's class costs one bit select on the arbitration path.
  logic        [LINE_ADDR_W-1:0]       rank_mask_q;
  batch_hint_t                         hint_q;
  logic        [  NUM_PORTS-1:0][15:0] top_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_mask_q <= '0;
      hint_q      <= '0;
      top_q       <= '0;
    end else begin
      rank_mask_q <= map_select(csr.cfg.geom.map_rank);
      hint_q      <= batch_hint;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        for (int unsigned q = 0; q < 16; q++) begin
          top_q[p][q] <= csr.cfg.qos_map[q] == CLASS_W'(CLASS_TOP) ||
              csr.cfg.port_qos[p].def_class == CLASS_W'(CLASS_TOP);
        end
      end
    end
  end

  // ==========================================================================
  // Batch match and class of each head
  // ==========================================================================
  // A head's direction is that of its first CAS, so a partial write is a read
  function automatic logic [LEVEL_W-1:0] batch_level(req_op_e op, logic [LINE_ADDR_W-1:0] line_addr,
                                                     logic [LINE_ADDR_W-1:0] rank_mask,
                                                     batch_hint_t hint);
    logic [RANK_W-1:0] rank;
    logic              write;
    rank  = map_rank(line_addr, rank_mask);
    write = op == OP_WRITE || op == OP_FILL;
    if (rank == hint.cur_rank && write == hint.cur_write) begin
      return LEVEL_CUR;
    end
    if (rank == hint.next_rank && write == hint.next_write) begin
      return LEVEL_NEXT;
    end
    return LEVEL_NONE;
  endfunction

  logic [NUM_PORTS-1:0][LEVEL_W-1:0] rd_level;
  logic [NUM_PORTS-1:0][LEVEL_W-1:0] wr_level;
  logic [  LEVEL_W-1:0]              prof_level;
  logic [NUM_PORTS-1:0]              rd_top;
  logic [NUM_PORTS-1:0]              wr_top;
  logic [  NUM_REQ-1:0][CLASS_W-1:0] req_cls;

  always_comb begin
    req_cls = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rd_level[p] = batch_level(req_line[p].op, req_line[p].line_addr, rank_mask_q, hint_q);
      wr_level[p] =
          batch_level(req_line[REQ_WR+p].op, req_line[REQ_WR+p].line_addr, rank_mask_q, hint_q);
      rd_top[p] = top_q[p][req_line[p].qos];
      wr_top[p] = top_q[p][req_line[REQ_WR+p].qos];
      for (int unsigned stream = 0; stream < 2; stream++) begin
        logic        [CLASS_W-1:0] mapped;
        int unsigned               id;
        id = p + stream * REQ_WR;
        mapped = csr.cfg.qos_map[req_line[id].qos];
        req_cls[id] = (mapped > csr.cfg.port_qos[p].def_class) ? mapped
                                                               : csr.cfg.port_qos[p].def_class;
      end
    end
    prof_level =
        batch_level(req_line[REQ_PROF].op, req_line[REQ_PROF].line_addr, rank_mask_q, hint_q);
  end

  // ==========================================================================
  // Head offered by each port
  // ==========================================================================
  // Of the heads that pass their quota, a top-class head goes first, then the
  // better batch match, and heads alike in both take turns
  logic [NUM_PORTS-1:0]              last_wr_q;
  logic [NUM_PORTS-1:0]              rd_ok;
  logic [NUM_PORTS-1:0]              wr_ok;
  logic [NUM_PORTS-1:0]              pick_wr;
  logic [NUM_PORTS-1:0]              port_top;
  logic [NUM_PORTS-1:0][LEVEL_W-1:0] port_level;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rd_ok[p] = req_valid[p] & quota_ok[p];
      wr_ok[p] = req_valid[REQ_WR+p] & quota_ok[REQ_WR+p];
      if (!rd_ok[p] || !wr_ok[p]) begin
        pick_wr[p] = wr_ok[p];
      end else if (wr_top[p] != rd_top[p]) begin
        pick_wr[p] = wr_top[p];
      end else if (wr_level[p] != rd_level[p]) begin
        pick_wr[p] = wr_level[p] > rd_level[p];
      end else begin
        pick_wr[p] = ~last_wr_q[p];
      end
      port_top[p]   = pick_wr[p] ? wr_top[p] : rd_top[p];
      port_level[p] = pick_wr[p] ? wr_level[p] : rd_level[p];
    end
  end

  // ==========================================================================
  // Candidates
  // ==========================================================================
  // A port needs a head within its quota and a line of maximum-rate tokens.
  // The profiler stands with the ports that hold only maximum-rate tokens.
  logic [  NUM_CAND-1:0]               cand_request;
  logic [  NUM_CAND-1:0][ LEVEL_W-1:0] cand_level;
  logic [NUM_GROUPS-1:0][NUM_CAND-1:0] member;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      cand_request[p] = (rd_ok[p] | wr_ok[p]) & tokens_max[p];
      cand_level[p]   = port_level[p];
    end
    cand_request[CAND_PROF] = req_valid[REQ_PROF] & quota_ok[REQ_PROF];
    cand_level[CAND_PROF] = prof_level;

    member = '0;
    for (int unsigned c = 0; c < NUM_CAND; c++) begin
      member[GROUP_CUR][c]  = cand_request[c] & (cand_level[c] == LEVEL_CUR);
      member[GROUP_NEXT][c] = cand_request[c] & (cand_level[c] == LEVEL_NEXT);
      member[GROUP_REST][c] = cand_request[c];
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      member[GROUP_TOP][p]  = cand_request[p] & port_top[p];
      member[GROUP_FULL][p] = cand_request[p] & guar_full[p];
      member[GROUP_GUAR][p] = cand_request[p] & tokens_guar[p];
    end
  end

  // ==========================================================================
  // Arbitration
  // ==========================================================================
  logic [  NUM_CAND-1:0] cand_grant;
  logic [NUM_GROUPS-1:0] grant_group;
  logic                  turn_next_q;
  logic                  accept;
  logic                  arb_win;
  logic                  lock_q;
  logic [     REQ_W-1:0] lock_id_q;
  logic [   NUM_REQ-1:0] win;

  // Requests are never accepted while the unit is held in reset or held for
  // a DBI switch. A hold never splits the lines of an exclusive write.
  assign accept  = rst_n & ~lock_q & ~hold;
  assign arb_win = accept & (|cand_grant);

  // The next batch ranks above the current one on its turn
  tdmc_admit_arb #(
      .WIDTH  (NUM_CAND),
      .GROUPS (NUM_GROUPS),
      .SWAP_AT(GROUP_CUR)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .member     (member),
      .swap       (turn_next_q),
      .accept     (arb_win),
      .grant      (cand_grant),
      .grant_group(grant_group)
  );

  // A locked requester keeps the grant without a token test, so the lines of
  // one exclusive write stay back to back. It still needs a free entry.
  always_comb begin
    win = '0;
    if (!rst_n) begin
      win = '0;
    end else if (lock_q) begin
      win[lock_id_q] = req_valid[lock_id_q] & quota_ok[lock_id_q];
    end else if (hold) begin
      win = '0;
    end else if (|cand_grant) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        win[p]        = cand_grant[p] & ~pick_wr[p];
        win[REQ_WR+p] = cand_grant[p] & pick_wr[p];
      end
      win[REQ_PROF] = cand_grant[CAND_PROF];
    end else begin
      win[REQ_SCRUB] = req_valid[REQ_SCRUB] & quota_ok[REQ_SCRUB];
    end
  end

  assign req_ready = win;

  // A grant of either batch hands the turn to the other
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_next_q <= 1'b0;
    end else if (arb_win && grant_group[GROUP_CUR]) begin
      turn_next_q <= 1'b1;
    end else if (arb_win && grant_group[GROUP_NEXT]) begin
      turn_next_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Winner
  // ==========================================================================
  logic                              win_any;
  logic      [            REQ_W-1:0] win_id;
  line_req_t                         win_line;
  logic      [$bits(line_req_t)-1:0] win_bits;
  logic      [            SRC_W-1:0] win_src;
  logic      [          CLASS_W-1:0] win_cls;
  logic                              win_discard;
  logic                              win_guar;
  logic                              granted;

  // The win vector is one-hot, so the winner's fields are an AND-OR mux
  always_comb begin
    win_id      = '0;
    win_bits    = '0;
    win_src     = '0;
    win_cls     = '0;
    win_discard = 1'b0;
    win_guar    = 1'b0;
    for (int unsigned id = 0; id < NUM_REQ; id++) begin
      win_id   = win_id | (REQ_W'(id) & {REQ_W{win[id]}});
      win_bits = win_bits | ({req_line[id]} & {$bits(line_req_t) {win[id]}});
      win_src  = win_src | (source_of(id) & {SRC_W{win[id]}});
      win_cls  = win_cls | (req_cls[id] & {CLASS_W{win[id]}});
    end
    win_line = line_req_t'(win_bits);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (win[REQ_WR+p] && req_line[REQ_WR+p].excl && !wr_excl_ok[p]) begin
        win_discard = 1'b1;
      end
      if (win[p] || win[REQ_WR+p]) begin
        win_guar = tokens_guar[p];
      end
    end
  end

  assign win_any = |win;
  assign granted = win_any & ~win_discard;
  assign take    = win & {NUM_REQ{~win_discard}};

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      charge_valid[p] = granted & (win[p] | win[REQ_WR+p]);
    end
  end

  assign charge_double = win_line.op == OP_PWRITE;
  assign charge_guar   = win_guar;

  // ==========================================================================
  // Lock, stream alternation and grant register
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_q      <= 1'b0;
      lock_id_q   <= '0;
      last_wr_q   <= '0;
      grant.valid <= 1'b0;
    end else begin
      if (win_any) begin
        lock_q    <= win_line.lock;
        lock_id_q <= win_id;
      end
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (win[p]) begin
          last_wr_q[p] <= 1'b0;
        end else if (win[REQ_WR+p]) begin
          last_wr_q[p] <= 1'b1;
        end
      end
      grant.valid <= granted;
    end
  end

  always_ff @(posedge clk) begin
    if (granted) begin
      grant.req <= win_line;
      grant.src <= win_src;
      grant.cls <= win_cls;
    end
  end

  // ==========================================================================
  // Exclusive monitor snoop
  // ==========================================================================
  // The snoop is registered to keep the arbitration off the paths to the four
  // ports. The monitors see a write one cycle after its grant and apply it to
  // every decision of that cycle. The address is the grant register's.
  logic snoop_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snoop_valid_q <= 1'b0;
    end else begin
      snoop_valid_q <= granted & is_write_op(win_line.op) & (win_src != SRC_W'(SRC_SCRUB));
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_snoop
    assign port_rd[p].snoop_valid     = snoop_valid_q;
    assign port_rd[p].snoop_line_addr = grant.req.line_addr;
    assign port_wr[p].snoop_valid     = snoop_valid_q;
    assign port_wr[p].snoop_line_addr = grant.req.line_addr;
  end

  assign scrub.snoop_valid     = 1'b0;
  assign scrub.snoop_line_addr = '0;
  assign prof.snoop_valid      = 1'b0;
  assign prof.snoop_line_addr  = '0;

  // ==========================================================================
  // Responses for dropped lines
  // ==========================================================================
  logic                  resp_valid_q;
  logic      [SRC_W-1:0] resp_src_q;
  logic                  resp_write_q;
  logic      [BUF_W-1:0] resp_buf_idx_q;
  axi_resp_e             resp_code_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= grant.drop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (grant.drop_valid) begin
      resp_src_q     <= grant.drop_src;
      resp_write_q   <= grant.drop_write;
      resp_buf_idx_q <= grant.drop_buf_idx;
      resp_code_q    <= grant.drop_code;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_resp
    assign port_rd[p].resp_valid   = resp_valid_q & (int'(resp_src_q) == p) & ~resp_write_q;
    assign port_rd[p].resp_write   = resp_write_q;
    assign port_rd[p].resp_buf_idx = resp_buf_idx_q;
    assign port_rd[p].resp_code    = resp_code_q;
    assign port_wr[p].resp_valid   = resp_valid_q & (int'(resp_src_q) == p) & resp_write_q;
    assign port_wr[p].resp_write   = resp_write_q;
    assign port_wr[p].resp_buf_idx = resp_buf_idx_q;
    assign port_wr[p].resp_code    = resp_code_q;
  end

  assign scrub.resp_valid   = resp_valid_q & (resp_src_q == SRC_W'(SRC_SCRUB));
  assign scrub.resp_write   = resp_write_q;
  assign scrub.resp_buf_idx = resp_buf_idx_q;
  assign scrub.resp_code    = resp_code_q;
  assign prof.resp_valid    = resp_valid_q & (resp_src_q == SRC_W'(SRC_PROF));
  assign prof.resp_write    = resp_write_q;
  assign prof.resp_buf_idx  = resp_buf_idx_q;
  assign prof.resp_code     = resp_code_q;

endmodule
