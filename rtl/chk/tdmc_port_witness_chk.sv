// ============================================================================
// tdmc_port_witness_chk.sv : per-ID order, data and response of witnesses
// ============================================================================
module tdmc_port_witness_chk
  import tdmc_pkg::*;
  import tdmc_chk_pkg::*;
#(
    parameter  int unsigned PORT_INDEX  = 0,
    parameter  int unsigned OUTSTANDING = PORT_OUTSTANDING,
    parameter  int unsigned LINES       = PORT_LINES,
    parameter  int unsigned DROP_WINDOW = 8,
    parameter  int unsigned ENTRIES     = NUM_ENTRIES,
    localparam int unsigned TXN_W       = $clog2(OUTSTANDING),
    localparam int unsigned LINE_IDX_W  = $clog2(LINES)
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input cfg_t cfg,

    // AXI read
    input logic                  arvalid,
    input logic                  arready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [ AXI_LEN_W-1:0] arlen,
    input logic [           2:0] arsize,
    input logic [           1:0] arburst,
    input logic                  arlock,
    input logic                  ar_illegal,
    input logic [           8:0] ar_split_lines,
    input logic                  rvalid,
    input logic                  rready,
    input logic [  AXI_ID_W-1:0] rid,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rlast,

    // AXI write
    input logic                  awvalid,
    input logic                  awready,
    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [ AXI_LEN_W-1:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic                  awlock,
    input logic                  wvalid,
    input logic                  wready,
    input logic                  bvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] bid,
    input logic [           1:0] bresp,

    // Read line stream and its answers
    input logic                        rd_req_valid,
    input logic                        rd_req_ready,
    input line_req_t                   rd_req,
    input logic                        rd_drop,
    input logic       [LINE_IDX_W-1:0] rd_drop_slot,
    input axi_resp_e                   rd_drop_code,
    input logic                        fill_valid,
    input logic       [LINE_IDX_W-1:0] fill_slot,
    input rd_status_e                  fill_status,
    input logic       [    LINE_W-1:0] fill_data,

    // Write lines and their answers
    input logic      [     TXN_W-1:0] aw_txn,
    input logic                       line_close,
    input logic      [LINE_IDX_W-1:0] line_close_idx,
    input logic      [     TXN_W-1:0] line_close_txn,
    input logic                       line_close_req,
    input logic                       line_close_full,
    input logic                       wr_req_fire,
    input logic      [LINE_IDX_W-1:0] wr_req_fire_line,
    input logic                       wr_drop,
    input logic      [LINE_IDX_W-1:0] wr_drop_line,
    input axi_resp_e                  wr_drop_code,
    input logic                       merge_en,
    input logic      [LINE_IDX_W-1:0] merge_line,
    input logic                       cancel_en,
    input logic      [LINE_IDX_W-1:0] cancel_line
);

  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned CNT_W = 16;
  localparam int unsigned LINE_HALF = LINE_W / 2;
  localparam int unsigned WORDS = AXI_DATA_W / BEAT_DATA_W;
  localparam logic [1:0] BURST_INCR = 2'b01;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic rd_req_fire;

  assign ar_fire     = arvalid && arready;
  assign r_fire      = rvalid && rready;
  assign aw_fire     = awvalid && awready;
  assign w_fire      = wvalid && wready;
  assign b_fire      = bvalid && bready;
  assign rd_req_fire = rd_req_valid && rd_req_ready;

  // ==========================================================================
  // Read burst geometry
  // ==========================================================================
  logic [12:0] ar_start;
  logic [12:0] ar_end;
  logic [ 8:0] ar_beats;
  logic        ar_legal;
  logic [ 6:0] ar_lines;

  always_comb begin
    ar_start = {1'b0, araddr[11:0] & ~12'((13'd1 << arsize) - 13'd1)};
    ar_beats = 9'(arlen) + 9'd1;
    ar_end   = ar_start + (13'(ar_beats) << arsize) - 13'd1;
    ar_legal = (arsize <= 3'd5) && !ar_end[12] && (arburst == BURST_INCR);
    ar_lines = 7'(ar_end[11:6]) - 7'(araddr[11:6]) + 7'd1;
  end

  // ==========================================================================
  // Read stream counts
  // ==========================================================================
  // Lines still owed to the read line stream by accepted bursts, and beats
  // still owed on R to each ID. Only INCR bursts are picked as witnesses,
  // so the lines of the bursts ahead of one are counted as the port splits
  // them, WRAP and FIXED included.
  logic [CNT_W-1:0]            lines_owed;
  logic [  IDS-1:0][CNT_W-1:0] beats_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_owed <= '0;
    end else begin
      for (int i = 0; i < IDS; i++) begin
        beats_owed[i] <= beats_owed[i]
                       + ((ar_fire && (arid == AXI_ID_W'(i))) ? CNT_W'(ar_beats) : '0)
                       - CNT_W'(r_fire && (rid == AXI_ID_W'(i)));
      end
    end
  end

  // ==========================================================================
  // Read witness
  // ==========================================================================
  logic                   rw_live;
  logic                   rw_pick;
  logic [   AXI_ID_W-1:0] rw_id;
  logic [LINE_ADDR_W-1:0] rw_first_line;
  logic [            6:0] rw_lines;
  logic [  AXI_LEN_W-1:0] rw_len;
  logic [      CNT_W-1:0] rw_lines_ahead;
  logic [      CNT_W-1:0] rw_beats_ahead;
  logic [            6:0] rw_lines_seen;
  logic [  AXI_LEN_W-1:0] rw_beats_seen;
  logic [  AXI_LEN_W-1:0] rw_beat;
  logic [            1:0] rw_word;
  logic [            6:0] rw_line;
  logic                   rw_half;
  logic                   rw_slot_known;
  logic [ LINE_IDX_W-1:0] rw_slot;
  logic                   rw_data_known;
  logic [BEAT_DATA_W-1:0] rw_data;
  logic [            1:0] rw_resp;
  logic                   rw_line_req;
  logic                   rw_beat_out;
  logic [      LINES-1:0] rw_slots;
  logic [  AXI_LEN_W-1:0] pick_raw;
  logic [  AXI_LEN_W-1:0] pick_beat;
  logic [            1:0] pick_word;
  logic                   pick_read;
  logic [           12:0] pick_addr;

  // The pick is random in simulation, where the solver chooses it in the
  // proof harness
  always_ff @(posedge clk) begin
    pick_read <= ($urandom_range(3) == 0);
    pick_raw  <= AXI_LEN_W'($urandom);
    pick_word <= 2'($urandom_range(WORDS - 1));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lines_owed <= '0;
    end else begin
      lines_owed <= lines_owed + ((ar_fire && !ar_illegal) ? CNT_W'(ar_split_lines) : '0)
                  - CNT_W'(rd_req_fire);
    end
  end

  // Any beat of the burst, as the mask keeps the pick at or below AxLEN
  assign pick_beat = pick_raw & arlen;
  assign pick_addr   = (pick_beat == '0) ? {1'b0, araddr[11:0]}
                                         : ar_start + (13'(pick_beat) << arsize);
  assign rw_pick = ar_fire && pick_read && !rw_live && ar_legal && !arlock;
  assign rw_line_req = rw_live && rd_req_fire && (rw_lines_ahead == '0) &&
                       (rw_lines_seen < rw_lines);
  assign rw_beat_out = rw_live && r_fire && (rid == rw_id) && (rw_beats_ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rw_live <= 1'b0;
    end else if (rw_pick) begin
      rw_live <= 1'b1;
    end else if (rw_beat_out && (rw_beats_seen == rw_len)) begin
      rw_live <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rw_pick) begin
      rw_id          <= arid;
      rw_first_line  <= araddr[AXI_ADDR_W-1:LINE_OFS_W];
      rw_lines       <= ar_lines;
      rw_len         <= arlen;
      rw_lines_ahead <= lines_owed - CNT_W'(rd_req_fire);
      rw_beats_ahead <= beats_owed[arid] - CNT_W'(r_fire && (rid == arid));
      rw_lines_seen  <= '0;
      rw_beats_seen  <= '0;
      rw_beat        <= pick_beat;
      rw_word        <= pick_word;
      rw_line        <= 7'(pick_addr[11:6]) - 7'(araddr[11:6]);
      rw_half        <= pick_addr[5];
      rw_slot_known  <= 1'b0;
      rw_data_known  <= 1'b0;
      rw_slots       <= '0;
    end else if (rw_live) begin
      if (rd_req_fire && (rw_lines_ahead != '0)) rw_lines_ahead <= rw_lines_ahead - CNT_W'(1);
      if (r_fire && (rid == rw_id) && (rw_beats_ahead != '0)) begin
        rw_beats_ahead <= rw_beats_ahead - CNT_W'(1);
      end
      if (fill_valid) rw_slots[fill_slot] <= 1'b0;
      if (rd_drop) rw_slots[rd_drop_slot] <= 1'b0;
      if (rw_line_req) begin
        rw_slots[LINE_IDX_W'(rd_req.buf_idx)] <= 1'b1;
        rw_lines_seen <= rw_lines_seen + 7'd1;
        if (rw_lines_seen == rw_line) begin
          rw_slot_known <= 1'b1;
          rw_slot       <= LINE_IDX_W'(rd_req.buf_idx);
        end
      end
      if (rw_beat_out) rw_beats_seen <= rw_beats_seen + AXI_LEN_W'(1);
      if (rw_slot_known && !rw_data_known && fill_valid && (fill_slot == rw_slot)) begin
        rw_data_known <= 1'b1;
        rw_data <= fill_data[LINE_HALF*rw_half+BEAT_DATA_W*rw_word+:BEAT_DATA_W];
        rw_resp       <= ((fill_status == RD_UNCORR) || (fill_status == RD_CONTRA))
                       ? RESP_SLVERR : RESP_OKAY;
      end
      if (rw_slot_known && !rw_data_known && rd_drop && (rd_drop_slot == rw_slot)) begin
        rw_data_known <= 1'b1;
        rw_resp       <= rd_drop_code;
      end
    end
  end

  // ==========================================================================
  // Write witness
  // ==========================================================================
  // W beats come in AW order, so the witness's beats are counted behind the
  // beats owed by earlier writes. Its lines are those the port closes on its
  // beats, each settled when a full line leaves the drop window, a partial
  // line is merged or cancelled, or the line is dropped.
  logic [   CNT_W-1:0]            w_owed;
  logic [     IDS-1:0][CNT_W-1:0] open_writes;
  logic                           ww_live;
  logic                           ww_pick;
  logic                           pick_write;
  logic [AXI_ID_W-1:0]            ww_id;
  logic [   TXN_W-1:0]            ww_txn;
  logic [   CNT_W-1:0]            ww_w_ahead;
  logic [   CNT_W-1:0]            ww_w_left;
  logic [   CNT_W-1:0]            ww_b_ahead;
  logic [         1:0]            ww_resp;
  logic [   LINES-1:0]            ww_line;
  logic [   LINES-1:0]            ww_full;
  logic [   LINES-1:0]            ww_settled;
  logic [   LINES-1:0][      3:0] ww_window;
  logic [   LINES-1:0]            ww_requested;
  logic                           ww_beat;
  logic                           ww_b;
  logic [        12:0]            aw_end;
  logic                           aw_legal;

  assign aw_end   = {1'b0, awaddr[11:0] & ~12'((13'd1 << awsize) - 13'd1)}
                  + ((13'(awlen) + 13'd1) << awsize) - 13'd1;
  assign aw_legal = (awsize <= 3'd5) && !aw_end[12] && (awburst == BURST_INCR);
  assign ww_pick = aw_fire && pick_write && !ww_live && aw_legal && !awlock;
  assign ww_beat = ww_live && w_fire && (ww_w_ahead == '0) && (ww_w_left != '0);
  assign ww_b = ww_live && b_fire && (bid == ww_id) && (ww_b_ahead == '0);

  always_ff @(posedge clk) pick_write <= ($urandom_range(3) == 0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_owed      <= '0;
      open_writes <= '0;
    end else begin
      w_owed <= w_owed + (aw_fire ? CNT_W'(awlen) + CNT_W'(1) : '0) - CNT_W'(w_fire);
      for (int i = 0; i < IDS; i++) begin
        open_writes[i] <= open_writes[i] + CNT_W'(aw_fire && (awid == AXI_ID_W'(i)))
                        - CNT_W'(b_fire && (bid == AXI_ID_W'(i)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ww_live <= 1'b0;
    end else if (ww_pick) begin
      ww_live <= 1'b1;
    end else if (ww_b) begin
      ww_live <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ww_pick) begin
      ww_id        <= awid;
      ww_txn       <= aw_txn;
      ww_w_ahead   <= w_owed - CNT_W'(w_fire);
      ww_w_left    <= CNT_W'(awlen) + CNT_W'(1);
      ww_b_ahead   <= open_writes[awid] - CNT_W'(b_fire && (bid == awid));
      ww_resp      <= RESP_OKAY;
      ww_line      <= '0;
      ww_settled   <= '0;
      ww_requested <= '0;
    end else if (ww_live) begin
      if (w_fire) begin
        if (ww_w_ahead != '0) ww_w_ahead <= ww_w_ahead - CNT_W'(1);
        else if (ww_w_left != '0) ww_w_left <= ww_w_left - CNT_W'(1);
      end
      if (b_fire && (bid == ww_id) && (ww_b_ahead != '0)) ww_b_ahead <= ww_b_ahead - CNT_W'(1);

      for (int l = 0; l < LINES; l++) begin
        if (ww_window[l] == 4'd1) ww_settled[l] <= 1'b1;
        if (ww_line[l] && merge_en && (merge_line == LINE_IDX_W'(l))) ww_settled[l] <= 1'b1;
      end

      // A settled line can be freed and taken by another write before the
      // witness B, so only an unsettled line takes a cancel or a drop
      if (ww_line[cancel_line] && cancel_en && !ww_settled[cancel_line]) begin
        ww_settled[cancel_line] <= 1'b1;
        ww_resp                 <= ww_resp | RESP_SLVERR;
      end
      if (ww_line[wr_drop_line] && wr_drop && !ww_settled[wr_drop_line]) begin
        ww_settled[wr_drop_line] <= 1'b1;
        ww_resp                  <= ww_resp | wr_drop_code;
      end

      if (wr_req_fire && ww_line[wr_req_fire_line]) ww_requested[wr_req_fire_line] <= 1'b1;

      // The port frees the witness's transaction slot when it loads the B,
      // and a new AW can take the slot while BREADY holds that B. Lines are
      // therefore taken by beat, and an index whose witness line has settled
      // can hold a later line of the witness.
      if (ww_beat && line_close && line_close_req &&
          (!ww_line[line_close_idx] || ww_settled[line_close_idx])) begin
        ww_line[line_close_idx]      <= 1'b1;
        ww_full[line_close_idx]      <= line_close_full;
        ww_settled[line_close_idx]   <= 1'b0;
        ww_requested[line_close_idx] <= 1'b0;
      end
    end
  end

  // Drop window of each witness line, counted down from the handshake
  always_ff @(posedge clk) begin
    if (!rst_n || ww_pick) begin
      ww_window <= '0;
    end else begin
      for (int l = 0; l < LINES; l++) begin
        if (ww_window[l] != '0) ww_window[l] <= ww_window[l] - 4'd1;
      end
      if (wr_req_fire && ww_line[wr_req_fire_line] && ww_full[wr_req_fire_line]) begin
        ww_window[wr_req_fire_line] <= 4'(DROP_WINDOW);
      end
    end
  end

  // ==========================================================================
  // Progress bound
  // ==========================================================================
  // A witness is followed in steps, each ended by an event that its answer
  // needs. For a read these are a line request of the read stream while the
  // witness has lines left to request, the fill or drop of a witness line
  // and an R beat of its ID. For a write they are a W beat owed ahead of or
  // in it, a line request of the write stream while a witness line is not
  // yet requested, the settling of a witness line and a B of its ID. Cycles
  // in which the master holds the port up (RVALID without RREADY, BVALID
  // without BREADY, a W beat owed ahead of or in the witness without WVALID)
  // or the port is closed for initialization do not count.
  //
  // Each step is checked against the largest step bound of tdmc_chk_pkg in
  // force since it began. It is not checked while the configuration leaves
  // the step unbounded or the stream's quota maximum is 0.
  port_qos_cfg_t qos;
  step_bound_t   step;

  assign qos  = cfg.port_qos[PORT_INDEX];
  assign step = step_bound(cfg, PORT_INDEX, ENTRIES);

  // Steps of the read witness
  logic  rw_progress;
  logic  rw_held;
  wait_t rw_step;
  wait_t rw_limit_q;
  logic  rw_bounded_q;
  logic  rw_bounded;

  assign rw_bounded = step.bounded && (qos.rd_max != '0);
  assign rw_progress = rw_pick ||
      (rw_live && rd_req_fire && (rw_lines_seen < rw_lines)) ||
      (rw_live && fill_valid && rw_slots[fill_slot]) ||
      (rw_live && rd_drop && rw_slots[rd_drop_slot]) ||
      (rw_live && r_fire && (rid == rw_id));
  assign rw_held = !enable || (rvalid && !rready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rw_step      <= '0;
      rw_limit_q   <= '0;
      rw_bounded_q <= 1'b0;
    end else if (rw_progress) begin
      rw_step      <= '0;
      rw_limit_q   <= step.limit;
      rw_bounded_q <= rw_bounded;
    end else if (rw_live) begin
      if (!rw_held) rw_step <= rw_step + wait_t'(1);
      rw_limit_q   <= larger(rw_limit_q, step.limit);
      rw_bounded_q <= rw_bounded_q && rw_bounded;
    end
  end

  // Steps of the write witness
  logic  ww_progress;
  logic  ww_owed;
  logic  ww_unrequested;
  logic  ww_settle;
  logic  ww_held;
  wait_t ww_step;
  wait_t ww_limit_q;
  logic  ww_bounded_q;
  logic  ww_bounded;

  always_comb begin
    ww_settle = 1'b0;
    for (int l = 0; l < LINES; l++) begin
      if (ww_line[l] && !ww_settled[l] && (ww_window[l] == 4'd1)) ww_settle = 1'b1;
    end
    if (ww_line[merge_line] && !ww_settled[merge_line] && merge_en) ww_settle = 1'b1;
    if (ww_line[cancel_line] && !ww_settled[cancel_line] && cancel_en) ww_settle = 1'b1;
    if (ww_line[wr_drop_line] && !ww_settled[wr_drop_line] && wr_drop) ww_settle = 1'b1;
  end

  assign ww_bounded = step.bounded && (qos.wr_max != '0);
  assign ww_owed = (ww_w_ahead != '0) || (ww_w_left != '0);
  assign ww_unrequested = (ww_w_left != '0) || ((ww_line & ~ww_settled & ~ww_requested) != '0);
  assign ww_progress = ww_pick ||
      (ww_live && w_fire && ww_owed) ||
      (ww_live && wr_req_fire && ww_unrequested) ||
      (ww_live && ww_settle) ||
      (ww_live && b_fire && (bid == ww_id));
  assign ww_held = !enable || (bvalid && !bready) || (ww_owed && !wvalid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ww_step      <= '0;
      ww_limit_q   <= '0;
      ww_bounded_q <= 1'b0;
    end else if (ww_progress) begin
      ww_step      <= '0;
      ww_limit_q   <= step.limit;
      ww_bounded_q <= ww_bounded;
    end else if (ww_live) begin
      if (!ww_held) ww_step <= ww_step + wait_t'(1);
      ww_limit_q   <= larger(ww_limit_q, step.limit);
      ww_bounded_q <= ww_bounded_q && ww_bounded;
    end
  end

  // ==========================================================================
  // Witness counts
  // ==========================================================================
  // Counted across core resets, so the run shows how many witnesses it held
  int unsigned read_witnesses = 0;
  int unsigned read_words = 0;
  int unsigned write_witnesses = 0;
  wait_t       read_step_max = 0;
  wait_t       read_step_bound = 0;
  wait_t       write_step_max = 0;
  wait_t       write_step_bound = 0;

  always_ff @(posedge clk) begin
    if (rst_n && rw_live && rw_bounded_q && (rw_step > read_step_max)) begin
      read_step_max   <= rw_step;
      read_step_bound <= rw_limit_q;
    end
    if (rst_n && ww_live && ww_bounded_q && (ww_step > write_step_max)) begin
      write_step_max   <= ww_step;
      write_step_bound <= ww_limit_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && rw_beat_out && (rw_beats_seen == rw_len)) read_witnesses <= read_witnesses + 1;
    if (rst_n && rw_beat_out && (rw_beats_seen == rw_beat) && (rw_resp == RESP_OKAY)) begin
      read_words <= read_words + 1;
    end
    if (rst_n && ww_b) write_witnesses <= write_witnesses + 1;
  end

  final begin
    $display("%m: %0d read witnesses (%0d data words compared), %0d write witnesses",
             read_witnesses, read_words, write_witnesses);
    $display(
        "%m: longest step %0d cycles of a read witness (bound %0d), %0d of a write witness (bound %0d)",
        read_step_max, read_step_bound, write_step_max, write_step_bound);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_rw_line :
  assert property (rw_line_req |->
      (rd_req.line_addr == rw_first_line + LINE_ADDR_W'(rw_lines_seen)) &&
      (rd_req.axi_id == rw_id) && (rd_req.op == OP_READ))
  else $error("read witness line out of order or with a wrong address");

  a_rw_no_extra_line :
  assert property (rd_req_fire |-> lines_owed != '0)
  else $error("read line request beyond the accepted bursts");

  a_rw_last :
  assert property (rw_beat_out |-> rlast == (rw_beats_seen == rw_len))
  else $error("RLAST not on exactly the last beat of the read witness");

  a_rw_data :
  assert property (rw_beat_out && (rw_beats_seen == rw_beat) |->
      rw_data_known && (rresp == rw_resp) &&
      ((rw_resp != RESP_OKAY) || (rdata[BEAT_DATA_W*rw_word+:BEAT_DATA_W] == rw_data)))
  else $error("read witness beat %0d does not carry the data of its line", rw_beat);

  a_rw_bound :
  assert property (rw_live && rw_bounded_q |-> rw_step <= rw_limit_q)
  else $error("read witness made no progress for %0d cycles, bound %0d", rw_step, rw_limit_q);

  a_ww_line_txn :
  assert property (ww_beat && line_close |-> line_close_txn == ww_txn)
  else $error("write witness line closed for transaction %0d, not %0d", line_close_txn, ww_txn);

  a_ww_b_ready :
  assert property (ww_b |-> (ww_w_left == '0) && ((ww_line & ~ww_settled) == '0))
  else $error("B of the write witness before its data or lines settled");

  a_ww_b_resp :
  assert property (ww_b |-> bresp == ww_resp)
  else $error("B of the write witness with response %0d, expected %0d", bresp, ww_resp);

  a_ww_bound :
  assert property (ww_live && ww_bounded_q |-> ww_step <= ww_limit_q)
  else $error("write witness made no progress for %0d cycles, bound %0d", ww_step, ww_limit_q);

endmodule
