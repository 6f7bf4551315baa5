// ============================================================================
// tdmc_port_live_chk.sv : port work counts and order behind witnesses
// ============================================================================
module tdmc_port_live_chk
  import tdmc_pkg::*;
#(
    parameter  int unsigned OUTSTANDING = PORT_OUTSTANDING,
    parameter  int unsigned LINES       = PORT_LINES,
    parameter  int unsigned LINE_QUEUE  = 4,
    localparam int unsigned TXNS        = OUTSTANDING,
    localparam int unsigned TXN_W       = $clog2(OUTSTANDING),
    localparam int unsigned LINE_IDX_W  = $clog2(LINES),
    localparam int unsigned LQ_W        = $clog2(LINE_QUEUE),
    localparam int unsigned SPLIT_W     = TXN_W + LINE_ADDR_W + 9 + 3 + 2 + AXI_ID_W + 4 + 1,
    localparam int unsigned BURST_W     = TXN_W + AXI_ADDR_W + AXI_LEN_W + 3 + 2 + AXI_ID_W + 4 + 2,
    localparam int unsigned WLINE_W     = TXN_W + LINE_IDX_W + LINE_ADDR_W + 1 + AXI_ID_W + 4 + 2
) (
    input logic clk,
    input logic rst_n,

    // AXI handshakes
    input logic                arvalid,
    input logic                arready,
    input logic                arlock,
    input logic                rvalid,
    input logic                rready,
    input logic                awvalid,
    input logic                awready,
    input logic                awlock,
    input logic                bvalid,
    input logic                bready,
    input logic [AXI_ID_W-1:0] bid,

    // Read intake, split queue and request register
    input logic      [  AXI_ID_W-1:0] arid,
    input logic      [     TXN_W-1:0] ar_txn,
    input logic      [   SPLIT_W-1:0] queue_raw     [TXNS],
    input logic      [     TXN_W-1:0] queue_rd_ptr,
    input logic      [       TXN_W:0] queue_count,
    input logic                       split_active,
    input logic      [   SPLIT_W-1:0] split_raw,
    input logic                       split_emit,
    input logic                       rd_req_valid,
    input logic                       rd_req_ready,
    input line_req_t                  rd_req,
    input logic      [     LINES-1:0] slot_free,
    input logic                       slot_alloc,
    input logic      [     TXN_W-1:0] slot_alloc_txn,
    input logic      [LINE_IDX_W-1:0] slot_alloc_idx,
    input logic                       fill_valid,
    input logic      [LINE_IDX_W-1:0] fill_slot,
    input logic                       rd_drop,
    input logic      [LINE_IDX_W-1:0] rd_drop_slot,

    // Reorder buffer
    input logic [ TXNS-1:0]               rob_txn_valid,
    input logic [ TXNS-1:0][AXI_ID_W-1:0] rob_txn_id,
    input logic [ TXNS-1:0]               rob_txn_succ_valid,
    input logic [ TXNS-1:0][   TXN_W-1:0] rob_txn_succ,
    input logic [ TXNS-1:0][         8:0] rob_txn_left,
    input logic [LINES-1:0]               rob_slot_ready,
    input logic                           seq_active,
    input logic [TXN_W-1:0]               seq_txn,
    input logic [      8:0]               seq_left,
    input logic                           rob_done,
    input logic [TXN_W-1:0]               rob_done_txn,
    input logic                           out_push,
    input logic                           out_last,
    input logic                           out_tail,
    input logic                           out_head,
    input logic [      1:0]               out_count,

    // Write intake, W sequencer and line queue
    input logic [     TXN_W-1:0] aw_txn,
    input logic [   BURST_W-1:0] bq_raw          [      TXNS],
    input logic [     TXN_W-1:0] bq_rd_ptr,
    input logic [       TXN_W:0] bq_count,
    input logic                  w_active,
    input logic [   BURST_W-1:0] w_burst_raw,
    input logic [           8:0] w_left,
    input logic                  w_open,
    input logic [LINE_IDX_W-1:0] w_buf,
    input logic [   WLINE_W-1:0] lq_raw          [LINE_QUEUE],
    input logic [      LQ_W-1:0] lq_rd_ptr,
    input logic [        LQ_W:0] lq_count,
    input logic                  wr_req_fire,
    input logic [LINE_IDX_W-1:0] wr_req_fire_line,

    // Write responses and buffer lines
    input logic [ TXNS-1:0]               bresp_txn_valid,
    input logic [ TXNS-1:0][AXI_ID_W-1:0] bresp_txn_id,
    input logic [ TXNS-1:0]               bresp_txn_succ_valid,
    input logic [ TXNS-1:0][   TXN_W-1:0] bresp_txn_succ,
    input logic [ TXNS-1:0][         8:0] bresp_txn_pending,
    input logic [ TXNS-1:0]               bresp_txn_wdone,
    input logic                           b_load,
    input logic [TXN_W-1:0]               b_txn,
    input logic [LINES-1:0]               line_alloc,
    input logic [LINES-1:0][   TXN_W-1:0] line_txn,
    input logic [LINES-1:0]               line_window,
    input logic [LINES-1:0]               line_done,
    input logic [LINES-1:0]               line_consumed
);

  // Entries of the split queue, the W burst queue and the line queue, laid
  // out as the port declares them
  typedef struct packed {
    logic [TXN_W-1:0]       txn;
    logic [LINE_ADDR_W-1:0] line;
    logic [8:0]             lines;
    logic [2:0]             wrap_lines;
    logic [1:0]             burst;
    logic [AXI_ID_W-1:0]    id;
    logic [3:0]             qos;
    logic                   excl;
  } split_t;

  typedef struct packed {
    logic [TXN_W-1:0]      txn;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [AXI_ID_W-1:0]   id;
    logic [3:0]            qos;
    logic                  excl;
    logic                  illegal;
  } burst_t;

  typedef struct packed {
    logic [TXN_W-1:0]       txn;
    logic [LINE_IDX_W-1:0]  buf_idx;
    logic [LINE_ADDR_W-1:0] line;
    logic                   full;
    logic [AXI_ID_W-1:0]    id;
    logic [3:0]             qos;
    logic                   excl;
    logic                   first;
  } wline_t;

  split_t queue_mem[TXNS];
  split_t split;
  burst_t bq_mem   [TXNS];
  burst_t w_burst;
  wline_t lq_mem   [LINE_QUEUE];

  always_comb begin
    for (int i = 0; i < TXNS; i++) begin
      queue_mem[i] = split_t'(queue_raw[i]);
      bq_mem[i]    = burst_t'(bq_raw[i]);
    end
    for (int i = 0; i < LINE_QUEUE; i++) lq_mem[i] = wline_t'(lq_raw[i]);
    split   = split_t'(split_raw);
    w_burst = burst_t'(w_burst_raw);
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int unsigned WORK_W = 24;

  logic ar_fire;
  logic aw_fire;
  logic r_fire;
  logic b_fire;
  logic rd_req_fire;

  assign ar_fire     = arvalid && arready;
  assign aw_fire     = awvalid && awready;
  assign r_fire      = rvalid && rready;
  assign b_fire      = bvalid && bready;
  assign rd_req_fire = rd_req_valid && rd_req_ready;

  logic pick_read;
  logic pick_write;

  // The pick is random, one handshake in four while no witness is open
  always_ff @(posedge clk) begin
    pick_read  <= ($urandom_range(3) == 0);
    pick_write <= ($urandom_range(3) == 0);
  end

  // ==========================================================================
  // Read witness and the reads accepted before it
  // ==========================================================================
  logic                        rl_live;
  logic                        rl_pick;
  logic [TXN_W-1:0]            rl_txn;
  logic                        rl_issued;
  logic [ TXNS-1:0]            rl_older;
  logic [ TXNS-1:0]            rl_relevant;
  logic [      1:0]            out_relevant;
  logic [      1:0]            out_final;
  logic [LINES-1:0]            owed;
  logic [LINES-1:0][TXN_W-1:0] slot_txn;
  logic [TXN_W-1:0]            req_txn;

  assign rl_pick = ar_fire && pick_read && !rl_live && !arlock;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rl_live <= 1'b0;
    end else if (rl_pick) begin
      rl_live <= 1'b1;
    end else if (r_fire && out_final[out_head]) begin
      rl_live <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rl_pick) begin
      rl_txn    <= ar_txn;
      rl_issued <= 1'b0;
      for (int t = 0; t < TXNS; t++) begin
        rl_older[t] <= rob_txn_valid[t] && !(rob_done && (rob_done_txn == TXN_W'(t)));
      end
    end else begin
      if (rob_done) rl_older[rob_done_txn] <= 1'b0;
      if (rob_done && (rob_done_txn == rl_txn)) rl_issued <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || rl_pick) begin
      out_relevant <= '0;
      out_final    <= '0;
    end else if (out_push) begin
      out_relevant[out_tail] <= rl_relevant[seq_txn];
      out_final[out_tail]    <= rl_live && !rl_issued && (seq_txn == rl_txn) && out_last;
    end
  end

  // Slots handshaken and not answered, the owner of each slot and the read
  // of the pending request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      for (int l = 0; l < LINES; l++) begin
        if (fill_valid && (fill_slot == LINE_IDX_W'(l))) owed[l] <= 1'b0;
        if (rd_drop && (rd_drop_slot == LINE_IDX_W'(l))) owed[l] <= 1'b0;
        if (rd_req_fire && (rd_req.buf_idx == BUF_W'(l))) owed[l] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_alloc) slot_txn[slot_alloc_idx] <= slot_alloc_txn;
    if (split_emit) req_txn <= split.txn;
  end

  // Place of each open read in the R order of its ID
  logic [TXNS-1:0][TXN_W:0] rl_rank;
  logic [ TXN_W:0]          ar_open;

  always_comb begin
    ar_open = '0;
    for (int t = 0; t < TXNS; t++) begin
      if (rob_txn_valid[t] && (rob_txn_id[t] == arid)) ar_open = ar_open + (TXN_W + 1)'(1);
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < TXNS; t++) begin
      if (rob_done && (rob_txn_id[t] == rob_txn_id[rob_done_txn]) && (rl_rank[t] != '0)) begin
        rl_rank[t] <= rl_rank[t] - 1'b1;
      end
    end
    if (ar_fire) begin
      rl_rank[ar_txn] <= ar_open - (TXN_W + 1)'(rob_done && (rob_txn_id[rob_done_txn] == arid));
    end
  end

  always_comb begin
    for (int t = 0; t < TXNS; t++) begin
      rl_relevant[t] = rl_live && (rl_older[t] || ((TXN_W'(t) == rl_txn) && !rl_issued));
    end
  end

  // Queue position of each entry and the lines each read has not split
  logic [TXNS-1:0]            in_queue;
  logic [TXNS-1:0][TXN_W-1:0] queue_pos;
  logic [TXNS-1:0][      8:0] lines_unsplit;
  logic [TXNS-1:0]            holds_slot;
  logic                       unsplit_relevant;

  always_comb begin
    lines_unsplit    = '0;
    holds_slot       = '0;
    unsplit_relevant = split_active && rl_relevant[split.txn];
    for (int i = 0; i < TXNS; i++) begin
      queue_pos[i] = TXN_W'(TXN_W'(i) - queue_rd_ptr);
      in_queue[i]  = {1'b0, queue_pos[i]} < queue_count;
      if (in_queue[i]) begin
        lines_unsplit[queue_mem[i].txn] = queue_mem[i].lines;
        if (rl_relevant[queue_mem[i].txn]) unsplit_relevant = 1'b1;
      end
    end
    if (split_active) lines_unsplit[split.txn] = split.lines;
    for (int l = 0; l < LINES; l++) begin
      if (!slot_free[l]) holds_slot[slot_txn[l]] = 1'b1;
    end
  end

  // Work left ahead of and in the read witness, in the steps of the proof
  logic [WORK_W-1:0] rl_work;
  logic [WORK_W-1:0] rl_work_prev;
  logic              rl_first;

  always_comb begin
    rl_work = '0;
    for (int i = 0; i < TXNS; i++) begin
      if (in_queue[i] && rl_relevant[queue_mem[i].txn]) begin
        rl_work = rl_work + WORK_W'(1) + WORK_W'(3) * WORK_W'(queue_mem[i].lines);
      end
    end
    if (split_active && rl_relevant[split.txn])
      rl_work = rl_work + WORK_W'(3) * WORK_W'(split.lines);
    if (rd_req_valid && rl_relevant[req_txn]) rl_work = rl_work + WORK_W'(2);
    for (int l = 0; l < LINES; l++) begin
      if (owed[l] && rl_relevant[slot_txn[l]]) rl_work = rl_work + WORK_W'(1);
    end
    for (int t = 0; t < TXNS; t++) begin
      if (rl_relevant[t] && rob_txn_valid[t]) begin
        rl_work = rl_work + WORK_W'(2) * ((seq_active && (seq_txn == TXN_W'(t)))
                                          ? WORK_W'(seq_left) : WORK_W'(rob_txn_left[t]));
      end
    end
    for (int p = 0; p < 2; p++) begin
      if ((2'(p) < out_count) && out_relevant[out_head+1'(p)]) rl_work = rl_work + WORK_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    rl_work_prev <= rl_work;
    rl_first     <= rl_pick;
  end

  // ==========================================================================
  // Write witness and the writes accepted before it
  // ==========================================================================
  logic             wl_live;
  logic             wl_pick;
  logic [TXN_W-1:0] wl_txn;
  logic             wl_loaded;
  logic [ TXNS-1:0] wl_older;
  logic [ TXNS-1:0] wl_relevant;
  logic             b_relevant;
  logic             wl_beats;

  assign wl_pick = aw_fire && pick_write && !wl_live && !awlock;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wl_live   <= 1'b0;
      wl_loaded <= 1'b0;
    end else if (wl_pick) begin
      wl_live   <= 1'b1;
      wl_loaded <= 1'b0;
    end else begin
      if (wl_live && b_load && (b_txn == wl_txn) && !wl_loaded) wl_loaded <= 1'b1;
      if (wl_loaded && b_fire) begin
        wl_live   <= 1'b0;
        wl_loaded <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wl_pick) begin
      wl_txn <= aw_txn;
      for (int t = 0; t < TXNS; t++) begin
        wl_older[t] <= bresp_txn_valid[t] && !(b_load && (b_txn == TXN_W'(t)));
      end
    end else if (b_load) begin
      wl_older[b_txn] <= 1'b0;
    end
    if (!rst_n || wl_pick) begin
      b_relevant <= 1'b0;
    end else if (b_load) begin
      b_relevant <= wl_relevant[b_txn];
    end
  end

  logic [TXNS-1:0] bq_live;
  logic [TXNS-1:0][TXN_W-1:0] bq_pos;
  logic [LINE_QUEUE-1:0] lq_live;
  logic [LINE_QUEUE-1:0][LQ_W-1:0] lq_pos;
  logic [LINES-1:0] in_lq;

  always_comb begin
    for (int t = 0; t < TXNS; t++) begin
      wl_relevant[t] = wl_live && (wl_older[t] || ((TXN_W'(t) == wl_txn) && !wl_loaded));
    end
    wl_beats = w_active && wl_relevant[w_burst.txn];
    for (int i = 0; i < TXNS; i++) begin
      bq_pos[i]  = TXN_W'(TXN_W'(i) - bq_rd_ptr);
      bq_live[i] = {1'b0, bq_pos[i]} < bq_count;
      if (bq_live[i] && wl_relevant[bq_mem[i].txn]) wl_beats = 1'b1;
    end
    in_lq = '0;
    for (int i = 0; i < LINE_QUEUE; i++) begin
      lq_pos[i]  = LQ_W'(LQ_W'(i) - lq_rd_ptr);
      lq_live[i] = {1'b0, lq_pos[i]} < lq_count;
      if (lq_live[i]) in_lq[lq_mem[i].buf_idx] = 1'b1;
    end
  end

  // Work left ahead of and in the write witness, in the steps of the proof
  logic [WORK_W-1:0] wl_work;
  logic [WORK_W-1:0] wl_work_prev;
  logic              wl_first;

  always_comb begin
    wl_work = '0;
    for (int i = 0; i < TXNS; i++) begin
      if (bq_live[i] && wl_relevant[bq_mem[i].txn]) begin
        wl_work = wl_work + WORK_W'(3) * (WORK_W'(bq_mem[i].len) + WORK_W'(1));
      end
    end
    if (w_active && wl_relevant[w_burst.txn]) wl_work = wl_work + WORK_W'(3) * WORK_W'(w_left);
    for (int i = 0; i < LINE_QUEUE; i++) begin
      if (lq_live[i] && wl_relevant[lq_mem[i].txn]) wl_work = wl_work + WORK_W'(1);
    end
    for (int t = 0; t < TXNS; t++) begin
      if (wl_relevant[t] && bresp_txn_valid[t]) begin
        wl_work = wl_work + WORK_W'(2) + WORK_W'(bresp_txn_pending[t]);
      end
    end
    if (bvalid && b_relevant) wl_work = wl_work + WORK_W'(1);
  end

  always_ff @(posedge clk) begin
    wl_work_prev <= wl_work;
    wl_first     <= wl_pick;
  end

  // ==========================================================================
  // Witness counts
  // ==========================================================================
  int unsigned read_witnesses = 0;
  int unsigned write_witnesses = 0;
  int unsigned read_work_max = 0;
  int unsigned write_work_max = 0;

  always_ff @(posedge clk) begin
    if (rst_n && rl_live && r_fire && out_final[out_head]) read_witnesses <= read_witnesses + 1;
    if (rst_n && wl_loaded && b_fire) write_witnesses <= write_witnesses + 1;
    if (rst_n && rl_live && (32'(rl_work) > read_work_max)) read_work_max <= 32'(rl_work);
    if (rst_n && wl_live && (32'(wl_work) > write_work_max)) write_work_max <= 32'(wl_work);
  end

  final begin
    $display("%m: %0d read and %0d write witnesses, largest work counts %0d and %0d",
             read_witnesses, write_witnesses, read_work_max, write_work_max);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // Work counts
  a_rl_fall :
  assert property (rl_live && !rl_first |-> rl_work <= rl_work_prev)
  else $error("work ahead of the read witness rose from %0d to %0d", rl_work_prev, rl_work);

  a_wl_fall :
  assert property (wl_live && !wl_first |-> wl_work <= wl_work_prev)
  else $error("work ahead of the write witness rose from %0d to %0d", wl_work_prev, wl_work);

  // Read line stream
  a_rl_req :
  assert property (rd_req_valid |->
      rob_txn_valid[req_txn] && (slot_txn[rd_req.buf_idx[LINE_IDX_W-1:0]] == req_txn) &&
      !slot_free[rd_req.buf_idx[LINE_IDX_W-1:0]])
  else $error("pending read request of a closed read or a slot it does not hold");

  a_rl_stream :
  assert property (rd_req_valid && !rl_relevant[req_txn] |-> !unsplit_relevant)
  else $error("read request of a later read ahead of an earlier read's line");

  a_rl_split :
  assert property (split_active && !rl_relevant[split.txn] |-> !unsplit_relevant)
  else $error("later read in the split register ahead of an earlier read");

  a_rl_split_id :
  assert property (split_active |-> split.id == rob_txn_id[split.txn])
  else $error("split register ID differs from its read");

  for (genvar i = 0; i < TXNS; i++) begin : g_queue
    a_rl_queue_id :
    assert property (in_queue[i] |-> queue_mem[i].id == rob_txn_id[queue_mem[i].txn])
    else $error("split queue entry %0d ID differs from its read", i);

    a_rl_split_rank :
    assert property (in_queue[i] && split_active && (split.id == queue_mem[i].id) |->
        rl_rank[split.txn] < rl_rank[queue_mem[i].txn])
    else $error("split register read behind queued read %0d of its ID", i);

    for (genvar j = 0; j < TXNS; j++) begin : g_other
      if (j != i) begin : g_pair
        a_rl_queue :
        assert property (in_queue[i] && in_queue[j] && (queue_pos[i] < queue_pos[j]) &&
            rl_relevant[queue_mem[j].txn] |-> rl_relevant[queue_mem[i].txn])
        else $error("later read queued ahead of an earlier read");

        a_rl_queue_rank :
        assert property (in_queue[i] && in_queue[j] && (queue_pos[i] < queue_pos[j]) &&
            (queue_mem[i].id == queue_mem[j].id) |->
            rl_rank[queue_mem[i].txn] < rl_rank[queue_mem[j].txn])
        else $error("split queue order differs from the R order of an ID");
      end
    end
  end

  // Reads of one ID
  for (genvar t = 0; t < TXNS; t++) begin : g_read
    a_rl_older :
    assert property (rl_live && rl_older[t] |->
        rob_txn_valid[t] && !((TXN_W'(t) == rl_txn) && !rl_issued))
    else $error("read %0d counted ahead of the witness is not open", t);

    a_rl_slots :
    assert property (unsplit_relevant && !rl_relevant[t] |-> !holds_slot[t])
    else $error("later read %0d holds a slot while an earlier read waits to split", t);

    for (genvar u = 0; u < TXNS; u++) begin : g_other
      if (u != t) begin : g_pair
        a_rl_pred :
        assert property (rob_txn_valid[t] && rob_txn_valid[u] &&
            (rob_txn_id[t] == rob_txn_id[u]) && (rl_rank[u] < rl_rank[t]) &&
            rl_relevant[t] |-> rl_relevant[u])
        else $error("read %0d ahead of an earlier read %0d of its ID", u, t);

        a_rl_split_order :
        assert property (rob_txn_valid[t] && rob_txn_valid[u] &&
            (rob_txn_id[t] == rob_txn_id[u]) && (rl_rank[u] < rl_rank[t]) &&
            (lines_unsplit[u] != '0) |-> !holds_slot[t])
        else $error("read %0d holds a slot before read %0d of its ID has split", t, u);
      end
    end
  end

  for (genvar l = 0; l < LINES; l++) begin : g_slot
    a_rl_held :
    assert property (!slot_free[l] |->
        owed[l] || rob_slot_ready[l] || (rd_req_valid && (rd_req.buf_idx == BUF_W'(l))))
    else $error("read slot %0d held with no request, answer or data", l);
  end

  // Writes
  a_wl_cur :
  assert property (w_active && !wl_relevant[w_burst.txn] |-> !wl_beats)
  else $error("W beats of a later write ahead of an earlier write");

  a_wl_b :
  assert property (wl_live && wl_loaded |-> bvalid && b_relevant)
  else $error("loaded B of the write witness not in the B register");

  for (genvar t = 0; t < TXNS; t++) begin : g_write
    logic       has_burst;
    logic       burst_queued;
    logic [8:0] queued_lines;

    always_comb begin
      has_burst    = w_active && (w_burst.txn == TXN_W'(t));
      burst_queued = 1'b0;
      for (int i = 0; i < TXNS; i++) begin
        if (bq_live[i] && (bq_mem[i].txn == TXN_W'(t))) burst_queued = 1'b1;
      end
      queued_lines = '0;
      for (int i = 0; i < LINE_QUEUE; i++) begin
        if (lq_live[i] && (lq_mem[i].txn == TXN_W'(t))) queued_lines = queued_lines + 9'd1;
      end
    end

    a_wl_older :
    assert property (wl_live && wl_older[t] |->
        bresp_txn_valid[t] && !((TXN_W'(t) == wl_txn) && !wl_loaded))
    else $error("write %0d counted ahead of the witness is not open", t);

    a_wl_idle :
    assert property (wl_beats && bresp_txn_valid[t] && !wl_relevant[t] |->
        (bresp_txn_pending[t] == '0) && !bresp_txn_wdone[t])
    else $error("later write %0d has lines or data before an earlier write's beats", t);

    a_wl_burst :
    assert property (bresp_txn_valid[t] && !bresp_txn_wdone[t] |-> has_burst || burst_queued)
    else $error("write %0d awaits W data with no burst queued", t);

    a_wl_pending :
    assert property (bresp_txn_valid[t] |->
        (queued_lines <= bresp_txn_pending[t]) && (!burst_queued || (bresp_txn_pending[t] == '0)) &&
        (!has_burst || (10'(bresp_txn_pending[t]) + 10'(w_left) <= 10'(w_burst.len) + 10'd1)))
    else $error("write %0d counts more lines than its beats closed", t);

    for (genvar u = 0; u < TXNS; u++) begin : g_other
      if (u != t) begin : g_pair
        a_wl_pred :
        assert property (bresp_txn_valid[u] && bresp_txn_succ_valid[u] &&
            (bresp_txn_succ[u] == TXN_W'(t)) && wl_relevant[t] |-> wl_relevant[u])
        else $error("write %0d ahead of an earlier write %0d of its ID", u, t);
      end
    end
  end

  for (genvar i = 0; i < TXNS; i++) begin : g_bq
    for (genvar j = 0; j < TXNS; j++) begin : g_other
      if (j != i) begin : g_pair
        a_wl_bq :
        assert property (bq_live[i] && bq_live[j] && (bq_pos[i] < bq_pos[j]) &&
            wl_relevant[bq_mem[j].txn] |-> wl_relevant[bq_mem[i].txn])
        else $error("later write queued for W data ahead of an earlier write");
      end
    end
  end

  for (genvar i = 0; i < LINE_QUEUE; i++) begin : g_lq
    a_wl_lq_first :
    assert property (lq_live[i] && wl_beats |-> wl_relevant[lq_mem[i].txn])
    else $error("line of a later write queued before an earlier write's beats");

    a_wl_lq_txn :
    assert property (lq_live[i] |-> lq_mem[i].txn == line_txn[lq_mem[i].buf_idx])
    else $error("queued write line %0d names another write than its buffer line", i);

    for (genvar j = 0; j < LINE_QUEUE; j++) begin : g_other
      if (j != i) begin : g_pair
        a_wl_lq :
        assert property (lq_live[i] && lq_live[j] && (lq_pos[i] < lq_pos[j]) &&
            wl_relevant[lq_mem[j].txn] |-> wl_relevant[lq_mem[i].txn])
        else $error("line of a later write queued ahead of an earlier write's line");
      end
    end
  end

  // A line past its drop window waits for its merge or release, which the
  // proof bounds but the product does not, so here it is only known to have
  // been handshaken
  logic [LINES-1:0] handshaken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handshaken <= '0;
    end else begin
      for (int l = 0; l < LINES; l++) begin
        if (!line_alloc[l]) handshaken[l] <= 1'b0;
        if (wr_req_fire && (wr_req_fire_line == LINE_IDX_W'(l))) handshaken[l] <= 1'b1;
      end
    end
  end

  for (genvar l = 0; l < LINES; l++) begin : g_line
    logic is_open;

    assign is_open = w_open && (w_buf == LINE_IDX_W'(l));

    a_wl_line :
    assert property (line_alloc[l] |-> is_open || in_lq[l] || line_window[l] || handshaken[l])
    else $error("buffer line %0d held outside the open line, line queue and drop window", l);

    a_wl_owner :
    assert property (line_alloc[l] && !line_done[l] && !is_open |-> bresp_txn_valid[line_txn[l]])
    else $error("unsettled buffer line %0d of a write already answered", l);
  end

endmodule
