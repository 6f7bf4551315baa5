// ============================================================================
// tdmc_port_wr_formal.sv : port front end write side proof harness
// ============================================================================
module tdmc_port_wr_formal
  import tdmc_pkg::*;
#(
    parameter  int unsigned OUTSTANDING = PORT_OUTSTANDING,
    parameter  int unsigned LINES       = PORT_LINES,
    localparam int unsigned LINE_IDX_W  = $clog2(LINES)
) (
    input logic clk,

    // AXI write master
    input logic [           0:0] awid,
    input logic [          12:0] awaddr,
    input logic [           1:0] awlen,
    input logic [           2:0] awsize,
    input logic                  awvalid,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic                  wvalid,
    input logic                  bready,

    // Admission and data path
    input logic                  req_ready,
    input logic                  drop_valid,
    input logic [LINE_IDX_W-1:0] drop_line,
    input axi_resp_e             drop_code,
    input logic                  merge_valid,
    input logic [LINE_IDX_W-1:0] merge_line,
    input logic                  cancel_valid,
    input logic [LINE_IDX_W-1:0] cancel_line,
    input logic                  release_valid,
    input logic [LINE_IDX_W-1:0] release_line,

    // Witness write, picked at an AW handshake
    input logic pick
);

  localparam int unsigned IDS = 2;
  localparam int unsigned TXNS = OUTSTANDING;
  localparam int unsigned TXN_W = $clog2(TXNS);
  localparam int unsigned LQ = 4;
  localparam int unsigned LQ_W = 2;
  localparam int unsigned WINDOW = 8;
  localparam int unsigned CNT_W = TXN_W + 1;
  localparam int unsigned HALF_BYTES = LINE_BYTES / 2;

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started;

  // ==========================================================================
  // Port
  // ==========================================================================
  tdmc_cfg_if       cfg_bus ();
  tdmc_line_req_if  rd_req ();
  tdmc_line_req_if  wr_req ();
  tdmc_wdata_if     wdata ();
  tdmc_rd_result_if rd_result ();

  logic [  AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  arready;
  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic                  awready;
  logic                  wready;

  assign cfg_bus.cfg = '0;
  assign cfg_bus.cmd = '0;

  assign rd_req.ready           = 1'b0;
  assign rd_req.resp_valid      = 1'b0;
  assign rd_req.resp_write      = 1'b0;
  assign rd_req.resp_buf_idx    = '0;
  assign rd_req.resp_code       = RESP_OKAY;
  assign rd_req.snoop_valid     = 1'b0;
  assign rd_req.snoop_line_addr = '0;
  assign wr_req.ready           = req_ready && rst_n;
  assign wr_req.resp_valid      = drop_valid && rst_n;
  assign wr_req.resp_write      = 1'b1;
  assign wr_req.resp_buf_idx    = drop_line;
  assign wr_req.resp_code       = drop_code;
  assign wr_req.snoop_valid     = 1'b0;
  assign wr_req.snoop_line_addr = '0;

  assign wdata.rd_en        = 1'b0;
  assign wdata.rd_line      = '0;
  assign wdata.rd_line_addr = '0;
  assign wdata.merge_en     = merge_valid && rst_n;
  assign wdata.merge_line   = merge_line;
  assign wdata.merge_data   = '0;
  assign wdata.release_en   = release_valid && rst_n;
  assign wdata.release_line = release_line;
  assign wdata.cancel_en    = cancel_valid && rst_n;
  assign wdata.cancel_line  = cancel_line;

  assign rd_result.valid = 1'b0;
  assign rd_result.info  = '0;
  assign rd_result.data  = '0;
  assign rd_result.ecc   = '0;

  tdmc_port #(
      .PORT_INDEX (0),
      .OUTSTANDING(OUTSTANDING),
      .LINES      (LINES)
  ) u_port (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr           (cfg_bus),
      .enable        (1'b1),
      .s_axi_awid    (AXI_ID_W'(awid)),
      .s_axi_awaddr  (AXI_ADDR_W'(awaddr)),
      .s_axi_awlen   (AXI_LEN_W'(awlen)),
      .s_axi_awsize  (awsize),
      .s_axi_awburst (2'b01),
      .s_axi_awlock  (1'b0),
      .s_axi_awcache ('0),
      .s_axi_awprot  ('0),
      .s_axi_awqos   ('0),
      .s_axi_awregion('0),
      .s_axi_awvalid (awvalid && rst_n),
      .s_axi_awready (awready),
      .s_axi_wdata   ('0),
      .s_axi_wstrb   (wstrb),
      .s_axi_wlast   (1'b0),
      .s_axi_wvalid  (wvalid && rst_n),
      .s_axi_wready  (wready),
      .s_axi_bid     (bid),
      .s_axi_bresp   (bresp),
      .s_axi_bvalid  (bvalid),
      .s_axi_bready  (bready),
      .s_axi_arid    ('0),
      .s_axi_araddr  ('0),
      .s_axi_arlen   ('0),
      .s_axi_arsize  ('0),
      .s_axi_arburst (2'b01),
      .s_axi_arlock  (1'b0),
      .s_axi_arcache ('0),
      .s_axi_arprot  ('0),
      .s_axi_arqos   ('0),
      .s_axi_arregion('0),
      .s_axi_arvalid (1'b0),
      .s_axi_arready (arready),
      .s_axi_rid     (rid),
      .s_axi_rdata   (rdata),
      .s_axi_rresp   (rresp),
      .s_axi_rlast   (rlast),
      .s_axi_rvalid  (rvalid),
      .s_axi_rready  (1'b1),
      .rd_req        (rd_req),
      .wr_req        (wr_req),
      .wdata         (wdata),
      .rd_result     (rd_result)
  );

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic req_fire;

  assign aw_fire  = rst_n && awvalid && awready;
  assign w_fire   = rst_n && wvalid && wready;
  assign b_fire   = rst_n && bvalid && bready;
  assign req_fire = rst_n && wr_req.valid && wr_req.ready;

  // ==========================================================================
  // AXI master rules
  // ==========================================================================
  logic       aw_wait;
  logic [0:0] awid_q;
  logic [12:0] awaddr_q;
  logic [1:0] awlen_q;
  logic [2:0] awsize_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_wait <= 1'b0;
    end else begin
      aw_wait <= awvalid && !awready;
    end
    awid_q   <= awid;
    awaddr_q <= awaddr;
    awlen_q  <= awlen;
    awsize_q <= awsize;
  end

  always_comb begin
    if (rst_n) begin
      assume (awsize <= 3'd5);
      if (aw_wait) begin
        assume (awvalid && (awid == awid_q) && (awaddr == awaddr_q) && (awlen == awlen_q) &&
                (awsize == awsize_q));
      end
    end
  end

  // ==========================================================================
  // AW queue of the harness, in AW order
  // ==========================================================================
  typedef struct packed {
    logic [11:0] addr;
    logic        page;
    logic [1:0]  len;
    logic [2:0]  size;
    logic [0:0]  id;
    logic        legal;
    logic        witness;
  } burst_t;

  burst_t            aw_mem   [TXNS];
  logic [TXN_W-1:0]  aw_wr_ptr;
  logic [TXN_W-1:0]  aw_rd_ptr;
  logic [CNT_W-1:0]  aw_count;
  logic              aw_pop;
  burst_t            aw_new;
  logic [12:0]       aw_end;
  logic              w_pick;
  logic              w_live;
  logic              w_done;

  assign w_pick = aw_fire && pick && !w_live && !w_done;

  always_comb begin
    aw_end           = {1'b0, awaddr[11:0] & ~12'((13'd1 << awsize) - 13'd1)}
                     + ((13'(awlen) + 13'd1) << awsize) - 13'd1;
    aw_new.addr      = awaddr[11:0];
    aw_new.page      = awaddr[12];
    aw_new.len       = awlen;
    aw_new.size      = awsize;
    aw_new.id        = awid;
    aw_new.legal     = !aw_end[12];
    aw_new.witness   = w_pick;
  end

  always_ff @(posedge clk) begin
    if (aw_fire) aw_mem[aw_wr_ptr] <= aw_new;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_wr_ptr <= '0;
      aw_rd_ptr <= '0;
      aw_count  <= '0;
    end else begin
      if (aw_fire) aw_wr_ptr <= aw_wr_ptr + 1'b1;
      if (aw_pop) aw_rd_ptr <= aw_rd_ptr + 1'b1;
      aw_count <= aw_count + CNT_W'(aw_fire) - CNT_W'(aw_pop);
    end
  end

  // ==========================================================================
  // W beats, each placed by the AXI rules
  // ==========================================================================
  logic                  cur_active;
  burst_t                cur;
  logic [          11:0] cur_addr;
  logic [           2:0] cur_left;
  logic                  cur_open;
  logic [LINE_IDX_W-1:0] cur_buf;
  logic [LINE_BYTES-1:0] cur_strb;

  logic [          11:0] size_mask;
  logic [          11:0] next_addr;
  logic                  beat_last;
  logic                  line_end;
  logic [AXI_STRB_W-1:0] lanes;
  logic [AXI_STRB_W-1:0] exp_strb;
  logic [LINE_BYTES-1:0] exp_line_strb;
  logic                  beat_in_line;

  always_comb begin
    size_mask = 12'((13'd1 << cur.size) - 13'd1);
    next_addr = (cur_addr | size_mask) + 12'd1;
    beat_last = cur_left == 3'd1;
    line_end  = beat_last || (next_addr[11:6] != cur_addr[11:6]);
    for (int i = 0; i < AXI_STRB_W; i++) begin
      lanes[i] = ((5'(i) >> cur.size) == (cur_addr[4:0] >> cur.size)) && (5'(i) >= cur_addr[4:0]);
    end
    exp_strb      = wstrb & lanes;
    exp_line_strb = cur_open ? cur_strb : '0;
    if (cur_addr[5]) exp_line_strb[LINE_BYTES-1:HALF_BYTES] =
        exp_line_strb[LINE_BYTES-1:HALF_BYTES] | exp_strb;
    else exp_line_strb[HALF_BYTES-1:0] = exp_line_strb[HALF_BYTES-1:0] | exp_strb;
    beat_in_line = cur_active && cur.legal;
  end

  assign aw_pop = (aw_count != '0) && (!cur_active || (w_fire && beat_last));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_active <= 1'b0;
      cur        <= '0;
      cur_addr   <= '0;
      cur_left   <= '0;
      cur_open   <= 1'b0;
      cur_buf    <= '0;
      cur_strb   <= '0;
    end else begin
      if (w_fire) begin
        cur_addr <= next_addr;
        cur_left <= cur_left - 3'd1;
        if (cur.legal) begin
          cur_open <= !line_end;
          cur_buf  <= u_port.beat_line;
          cur_strb <= exp_line_strb;
        end
      end
      if (aw_pop) begin
        cur_active <= 1'b1;
        cur        <= aw_mem[aw_rd_ptr];
        cur_addr   <= aw_mem[aw_rd_ptr].addr;
        cur_left   <= 3'(aw_mem[aw_rd_ptr].len) + 3'd1;
        cur_open   <= 1'b0;
        cur_strb   <= '0;
      end else if (w_fire && beat_last) begin
        cur_active <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Line requests owed, in the order their lines close
  // ==========================================================================
  typedef struct packed {
    logic [5:0]       line;
    logic             page;
    logic [LINE_IDX_W-1:0] buf_idx;
    logic             full;
    logic [0:0]       id;
    logic             witness;
  } wline_t;

  wline_t            lq_mem   [LQ];
  logic [ LQ_W-1:0]  lq_wr_ptr;
  logic [ LQ_W-1:0]  lq_rd_ptr;
  logic [   LQ_W:0]  lq_count;
  logic              lq_push;
  wline_t            lq_head;

  assign lq_push = w_fire && beat_in_line && line_end && (exp_line_strb != '0);
  assign lq_head = lq_mem[lq_rd_ptr];

  always_ff @(posedge clk) begin
    if (lq_push) begin
      lq_mem[lq_wr_ptr] <= '{
          line: cur_addr[11:6],
          page: cur.page,
          buf_idx: u_port.beat_line,
          full: exp_line_strb == '1,
          id: cur.id,
          witness: cur.witness
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lq_wr_ptr <= '0;
      lq_rd_ptr <= '0;
      lq_count  <= '0;
    end else begin
      if (lq_push) lq_wr_ptr <= lq_wr_ptr + 1'b1;
      if (req_fire) lq_rd_ptr <= lq_rd_ptr + 1'b1;
      lq_count <= lq_count + (LQ_W + 1)'(lq_push) - (LQ_W + 1)'(req_fire);
    end
  end

  // ==========================================================================
  // Buffer lines
  // ==========================================================================
  // A line is held from its first W beat until it closes without a strobe,
  // or until admission drops it or the data path releases or cancels it.
  logic [LINES-1:0] held;
  logic [LINES-1:0] queued;
  logic [LINES-1:0] partial;
  logic [LINES-1:0] merged;
  logic [LINES-1:0] witness_line;
  logic [LINES-1:0] in_window;
  logic [LINES-1:0] admitted;

  logic [WINDOW-1:0]            win_valid;
  logic [WINDOW-1:0][LINE_IDX_W-1:0] win_line;
  logic [WINDOW-1:0][      2:0] win_age;

  always_comb begin
    in_window = '0;
    for (int k = 0; k < WINDOW; k++) begin
      if (win_valid[k]) in_window[win_line[k]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_valid <= '0;
    end else begin
      win_valid <= {win_valid[WINDOW-2:0], req_fire};
    end
    win_line <= {win_line[WINDOW-2:0], lq_head.buf_idx};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held         <= '0;
      queued       <= '0;
      admitted     <= '0;
      merged       <= '0;
      witness_line <= '0;
    end else begin
      if (lq_push) begin
        queued[u_port.beat_line]       <= 1'b1;
        partial[u_port.beat_line]      <= exp_line_strb != '1;
        merged[u_port.beat_line]       <= 1'b0;
        witness_line[u_port.beat_line] <= cur.witness;
      end
      if (w_fire && beat_in_line && !cur_open) held[u_port.beat_line] <= 1'b1;
      if (w_fire && beat_in_line && line_end && (exp_line_strb == '0)) begin
        held[u_port.beat_line] <= 1'b0;
      end
      if (req_fire) begin
        queued[lq_head.buf_idx]   <= 1'b0;
        admitted[lq_head.buf_idx] <= 1'b1;
      end
      if (merge_valid) merged[merge_line] <= 1'b1;
      if (drop_valid) begin
        held[drop_line]         <= 1'b0;
        admitted[drop_line]     <= 1'b0;
      end
      if (cancel_valid) begin
        held[cancel_line]         <= 1'b0;
        admitted[cancel_line]     <= 1'b0;
        witness_line[cancel_line] <= 1'b0;
      end
      if (release_valid) begin
        held[release_line]     <= 1'b0;
        admitted[release_line] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Admission and data path rules
  // ==========================================================================
  // A drop comes within the drop window of its handshake. A line that is not
  // dropped is released once, a partial line after its merge, or a partial
  // line is cancelled. None of these comes in the cycle of the handshake.
  logic [LINES-1:0] droppable;

  always_comb begin
    droppable = '0;
    for (int k = 0; k < WINDOW; k++) begin
      if (win_valid[k]) droppable[win_line[k]] = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (drop_valid) begin
        assume (admitted[drop_line] && droppable[drop_line] && !merged[drop_line]);
        assume ((drop_code == RESP_SLVERR) || (drop_code == RESP_DECERR));
      end
      if (merge_valid) assume (admitted[merge_line] && partial[merge_line] && !merged[merge_line]);
      if (cancel_valid) assume (admitted[cancel_line] && partial[cancel_line] && !merged[cancel_line]);
      if (release_valid) begin
        assume (admitted[release_line] && (!partial[release_line] || merged[release_line]));
      end
      assume (!(drop_valid && merge_valid && (drop_line == merge_line)));
      assume (!(drop_valid && cancel_valid && (drop_line == cancel_line)));
      assume (!(drop_valid && release_valid && (drop_line == release_line)));
      assume (!(merge_valid && cancel_valid && (merge_line == cancel_line)));
      assume (!(merge_valid && release_valid));
      assume (!(cancel_valid && release_valid && (cancel_line == release_line)));
    end
  end

  // ==========================================================================
  // Open writes of each ID and the witness
  // ==========================================================================
  logic [IDS-1:0][CNT_W-1:0] open_writes;
  logic [CNT_W-1:0]          w_ahead;
  logic [0:0]                w_id;
  logic                      w_beats_done;
  logic [1:0]                w_resp;
  logic                      w_b;
  logic                      w_unsettled;
  logic [TXN_W-1:0]          w_txn;
  logic [TXNS-1:0][CNT_W-1:0] rank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_writes <= '0;
    end else begin
      for (int i = 0; i < IDS; i++) begin
        open_writes[i] <= open_writes[i] + CNT_W'(aw_fire && (awid == 1'(i)))
                        - CNT_W'(b_fire && (bid == AXI_ID_W'(i)));
      end
    end
  end

  // Place of each open write in the B order of its ID, kept by the port's
  // transaction index
  always_ff @(posedge clk) begin
    for (int t = 0; t < TXNS; t++) begin
      if (b_fire && (bid == AXI_ID_W'(u_port.u_bresp.txn_id[t][0])) && (rank[t] != '0)) begin
        rank[t] <= rank[t] - 1'b1;
      end
    end
    if (aw_fire) begin
      rank[u_port.u_wr.aw_txn] <= open_writes[awid] - CNT_W'(b_fire && (bid == AXI_ID_W'(awid)));
    end
  end

  assign w_b = w_live && b_fire && (bid == AXI_ID_W'(w_id)) && (w_ahead == '0);

  // Lines of the witness that admission can still drop or whose merge is due
  always_comb begin
    w_unsettled = 1'b0;
    for (int l = 0; l < LINES; l++) begin
      if (witness_line[l] && (queued[l] || (partial[l] ? (admitted[l] && !merged[l]) : in_window[l]))) begin
        w_unsettled = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_live       <= 1'b0;
      w_done       <= 1'b0;
      w_ahead      <= '0;
      w_id         <= '0;
      w_beats_done <= 1'b0;
      w_resp       <= RESP_OKAY;
    end else begin
      if (w_pick) begin
        w_txn        <= u_port.u_wr.aw_txn;
        w_live       <= 1'b1;
        w_id         <= awid;
        w_ahead      <= open_writes[awid] - CNT_W'(b_fire && (bid == AXI_ID_W'(awid)));
        w_beats_done <= 1'b0;
        w_resp       <= aw_new.legal ? RESP_OKAY : RESP_SLVERR;
      end else if (w_live) begin
        if (b_fire && (bid == AXI_ID_W'(w_id)) && (w_ahead != '0)) w_ahead <= w_ahead - 1'b1;
        if (w_fire && cur.witness && beat_last) w_beats_done <= 1'b1;
        if (drop_valid && witness_line[drop_line]) w_resp <= w_resp | drop_code;
        if (cancel_valid && witness_line[cancel_line]) w_resp <= w_resp | RESP_SLVERR;
        if (drop_valid && cancel_valid && witness_line[drop_line] && witness_line[cancel_line]) begin
          w_resp <= w_resp | drop_code | RESP_SLVERR;
        end
        if (w_b) begin
          w_live <= 1'b0;
          w_done <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      // W beats into the buffer, each at its place in its line
      a_w_owed: assert (!w_fire || cur_active);
      a_beat_write: assert (u_port.beat_write == (w_fire && cur.legal));
      a_beat_half: assert (!u_port.beat_write || (u_port.beat_half == cur_addr[5]));
      a_beat_strb: assert (!u_port.beat_write || (u_port.beat_strb == exp_strb));
      a_beat_line: assert (!(u_port.beat_write && cur_open) || (u_port.beat_line == cur_buf));
      a_beat_free: assert (!(u_port.beat_write && !cur_open) || !held[u_port.beat_line]);
      a_strb_write: assert (u_port.line_close == (w_fire && beat_in_line && line_end));
      a_strb_value: assert (!u_port.line_close || (u_port.line_close_strb == exp_line_strb));

      // Write lines enter admission once each, in order, with their fields
      a_no_extra_line: assert (!wr_req.valid || (lq_count != '0));
      a_line_req: assert (!req_fire ||
                          ((wr_req.req.line_addr == LINE_ADDR_W'({lq_head.page, lq_head.line})) &&
                           (wr_req.req.buf_idx == lq_head.buf_idx) &&
                           (wr_req.req.axi_id == AXI_ID_W'(lq_head.id)) &&
                           (wr_req.req.op == (lq_head.full ? OP_WRITE : OP_PWRITE)) &&
                           !wr_req.req.excl));

`ifdef PORT_WR_B
      // B once per write, in AW order per ID, after its lines
      a_b_owed: assert (!b_fire || ((bid < AXI_ID_W'(IDS)) && (open_writes[bid[0]] != '0)));
      a_w_b_ready: assert (!w_b || (w_beats_done && !w_unsettled));
      a_w_b_resp: assert (!w_b || (bresp == w_resp));
`endif
    end
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // The harness queues and lines are tied to the port's burst queue, beat
  // sequencer, line queue and line state.
  logic [CNT_W-1:0] txn_busy;

  always_comb begin
    txn_busy = '0;
    for (int t = 0; t < TXNS; t++) txn_busy = txn_busy + CNT_W'(u_port.u_bresp.txn_valid[t] &&
                                              !u_port.u_bresp.txn_wdone[t]);
  end

  always_comb begin
    if (rst_n) begin
      a_inv_txn_room: assert (aw_count + CNT_W'(cur_active) <= txn_busy);
      a_inv_txn_free: assert (u_port.u_wr.txn_free == ~u_port.u_bresp.txn_valid);
      a_inv_bq_count: assert ((aw_count == u_port.u_wr.bq_count) &&
                              (aw_wr_ptr == u_port.u_wr.bq_wr_ptr) &&
                              (aw_rd_ptr == u_port.u_wr.bq_rd_ptr) &&
                              (aw_count <= CNT_W'(TXNS)) &&
                              (TXN_W'(aw_wr_ptr - aw_rd_ptr) == TXN_W'(aw_count)));
      a_inv_cur_active: assert (cur_active == u_port.u_wr.w_active);
      a_inv_cur: assert (!cur_active ||
                         ((cur_addr == u_port.u_wr.w_addr) &&
                          (9'(cur_left) == u_port.u_wr.w_left) &&
                          (cur_left != 3'd0) &&
                          (cur_left <= 3'(cur.len) + 3'd1) &&
                          (cur.addr == u_port.u_wr.w_burst.addr[11:0]) &&
                          (cur.page == u_port.u_wr.w_burst.addr[12]) &&
                          (u_port.u_wr.w_burst.addr[AXI_ADDR_W-1:13] == '0) &&
                          (AXI_LEN_W'(cur.len) == u_port.u_wr.w_burst.len) &&
                          (cur.size == u_port.u_wr.w_burst.size) &&
                          (cur.size <= 3'd5) &&
                          (u_port.u_wr.w_burst.burst == 2'b01) &&
                          (AXI_ID_W'(cur.id) == u_port.u_wr.w_burst.id) &&
                          (cur.legal == !u_port.u_wr.w_burst.illegal) &&
                          !u_port.u_wr.w_burst.excl &&
                          (cur_open == u_port.u_wr.w_open) &&
                          (!cur_open || ((cur_buf == u_port.u_wr.w_buf) &&
                                         (cur_strb == u_port.u_wr.w_strb) &&
                                         held[cur_buf] && cur.legal))));
      a_inv_cur_idle: assert (cur_active || !cur_open);
      a_inv_lq_count: assert ((lq_count == u_port.u_wr.lq_count) &&
                              (lq_wr_ptr == u_port.u_wr.lq_wr_ptr) &&
                              (lq_rd_ptr == u_port.u_wr.lq_rd_ptr) &&
                              (lq_count <= (LQ_W + 1)'(LQ)) &&
                              (LQ_W'(lq_wr_ptr - lq_rd_ptr) == LQ_W'(lq_count)));
      a_inv_win: assert (win_valid == u_port.u_bresp.win_valid);
    end
  end

  // Offsets are formed at the pointer width, so that they wrap
  logic [TXNS-1:0]       aw_live;
  logic [  LQ-1:0]       lq_live;
  logic [LINES-1:0] in_queue;

  always_comb begin
    for (int i = 0; i < TXNS; i++) begin
      logic [TXN_W-1:0] offset;
      offset     = TXN_W'(i) - aw_rd_ptr;
      aw_live[i] = {1'b0, offset} < aw_count;
    end
    in_queue = '0;
    for (int i = 0; i < LQ; i++) begin
      logic [LQ_W-1:0] offset;
      offset     = LQ_W'(i) - lq_rd_ptr;
      lq_live[i] = {1'b0, offset} < lq_count;
      if (lq_live[i]) in_queue[lq_mem[i].buf_idx] = 1'b1;
    end
  end

  for (genvar i = 0; i < TXNS; i++) begin : g_bq
    always_comb begin
      if (rst_n && aw_live[i]) begin
        a_inv_bq_entry: assert ((aw_mem[i].addr == u_port.u_wr.bq_mem[i].addr[11:0]) &&
                                (aw_mem[i].page == u_port.u_wr.bq_mem[i].addr[12]) &&
                                (u_port.u_wr.bq_mem[i].addr[AXI_ADDR_W-1:13] == '0) &&
                                (AXI_LEN_W'(aw_mem[i].len) == u_port.u_wr.bq_mem[i].len) &&
                                (aw_mem[i].size == u_port.u_wr.bq_mem[i].size) &&
                                (aw_mem[i].size <= 3'd5) &&
                                (u_port.u_wr.bq_mem[i].burst == 2'b01) &&
                                (AXI_ID_W'(aw_mem[i].id) == u_port.u_wr.bq_mem[i].id) &&
                                (aw_mem[i].legal == !u_port.u_wr.bq_mem[i].illegal) &&
                                !u_port.u_wr.bq_mem[i].excl);
      end
    end
  end

  for (genvar i = 0; i < LQ; i++) begin : g_lq
    always_comb begin
      if (rst_n && lq_live[i]) begin
        a_inv_lq_entry: assert ((u_port.u_wr.lq_mem[i].line ==
                                 LINE_ADDR_W'({lq_mem[i].page, lq_mem[i].line})) &&
                                (u_port.u_wr.lq_mem[i].buf_idx == lq_mem[i].buf_idx) &&
                                (u_port.u_wr.lq_mem[i].full == lq_mem[i].full) &&
                                (u_port.u_wr.lq_mem[i].id == AXI_ID_W'(lq_mem[i].id)) &&
                                !u_port.u_wr.lq_mem[i].excl &&
                                queued[lq_mem[i].buf_idx] &&
                                (partial[lq_mem[i].buf_idx] == !lq_mem[i].full) &&
                                (!cur_open || (lq_mem[i].buf_idx != cur_buf)));
      end
    end

    for (genvar j = i + 1; j < LQ; j++) begin : g_other
      always_comb begin
        if (rst_n && lq_live[i] && lq_live[j]) begin
          a_inv_lq_distinct: assert (lq_mem[i].buf_idx != lq_mem[j].buf_idx);
        end
      end
    end
  end

  for (genvar k = 0; k < WINDOW; k++) begin : g_win
    always_comb begin
      if (rst_n && win_valid[k]) begin
        a_inv_win_line: assert ((win_line[k] == u_port.u_bresp.win_line[k]) &&
                                u_port.u_bresp.line_alloc[win_line[k]]);
      end
    end

    for (genvar m = k + 1; m < WINDOW; m++) begin : g_other
      always_comb begin
        if (rst_n && win_valid[k] && win_valid[m]) begin
          a_inv_win_distinct: assert (win_line[k] != win_line[m]);
        end
      end
    end
  end

  for (genvar l = 0; l < LINES; l++) begin : g_line
    logic is_open;

    assign is_open = cur_open && (cur_buf == LINE_IDX_W'(l));

    always_comb begin
      if (rst_n) begin
        a_inv_held: assert (!held[l] || (u_port.u_bresp.line_alloc[l] &&
                                         !u_port.u_bresp.line_consumed[l]));
        a_inv_queued: assert (!queued[l] || (held[l] && !admitted[l] && !in_window[l] &&
                                             !is_open));
        a_inv_in_queue: assert (queued[l] == in_queue[l]);
        a_inv_admitted: assert (!admitted[l] || held[l]);
        a_inv_window: assert ((u_port.u_bresp.line_window[l] == in_window[l]) &&
                              (!in_window[l] || (u_port.u_bresp.line_alloc[l] && !is_open)));
        a_inv_fresh: assert (!(queued[l] || is_open) ||
                             (!u_port.u_bresp.line_done[l] && !u_port.u_bresp.line_dropped[l]));
        a_inv_unmerged: assert (!queued[l] || !merged[l]);
        a_inv_admitted_state: assert (!admitted[l] ||
                                      (!u_port.u_bresp.line_dropped[l] &&
                                       (u_port.u_bresp.line_done[l] ==
                                        (partial[l] ? merged[l] : !in_window[l]))));
        a_inv_full: assert (!(queued[l] || admitted[l]) ||
                            (u_port.u_bresp.line_full[l] == !partial[l]));
        a_inv_held_state: assert (!held[l] || queued[l] || admitted[l] || is_open);
        a_inv_open: assert (!is_open || (held[l] && !admitted[l] && !in_window[l]));
      end
    end
  end

`ifdef PORT_WR_B
  // B order: the port's transaction table holds one chain per ID in AW
  // order, and each open write's place is its rank
  logic [IDS-1:0]            txn_open;
  logic [IDS-1:0][CNT_W-1:0] txn_count;
  logic [IDS-1:0]            b_held;
  logic                      w_loaded;

  always_comb begin
    txn_open  = '0;
    txn_count = '0;
    for (int t = 0; t < TXNS; t++) begin
      if (u_port.u_bresp.txn_valid[t]) begin
        txn_open[u_port.u_bresp.txn_id[t][0]]  = 1'b1;
        txn_count[u_port.u_bresp.txn_id[t][0]] = txn_count[u_port.u_bresp.txn_id[t][0]] + 1'b1;
      end
    end
    for (int i = 0; i < IDS; i++) begin
      b_held[i] = u_port.u_bresp.bvalid && (bid == AXI_ID_W'(i));
    end
  end

  // The witness B sits in the B register from its load until its handshake.
  // Its transaction slot is free from the load on and can take a new write.
  always_ff @(posedge clk) begin
    if (!rst_n || w_pick || w_b) begin
      w_loaded <= 1'b0;
    end else if (w_live && u_port.u_bresp.b_load && (u_port.u_bresp.b_txn == w_txn)) begin
      w_loaded <= 1'b1;
    end
  end

  // Every ID with an open transaction has a tail, so a new write of that ID
  // is chained behind it
  logic [IDS-1:0] has_tail;

  always_comb begin
    has_tail = '0;
    for (int t = 0; t < TXNS; t++) begin
      if (u_port.u_bresp.txn_valid[t] && u_port.u_bresp.txn_tail[t]) begin
        has_tail[u_port.u_bresp.txn_id[t][0]] = 1'b1;
      end
    end
  end

  logic [TXNS-1:0] has_pred_link;
  logic [TXNS-1:0][CNT_W:0] line_count;

  // Closed lines each transaction still waits for
  always_comb begin
    line_count = '0;
    for (int l = 0; l < LINES; l++) begin
      if (u_port.u_bresp.line_alloc[l] && !u_port.u_bresp.line_done[l] &&
          !(cur_open && (cur_buf == LINE_IDX_W'(l)))) begin
        line_count[u_port.u_bresp.line_txn[l]] = line_count[u_port.u_bresp.line_txn[l]] + 1'b1;
      end
    end
  end

  always_comb begin
    has_pred_link = '0;
    for (int p = 0; p < TXNS; p++) begin
      if (u_port.u_bresp.txn_valid[p] && u_port.u_bresp.txn_succ_valid[p]) begin
        has_pred_link[u_port.u_bresp.txn_succ[p]] = 1'b1;
      end
    end
  end

  // Lines of the witness still counted by the port, and the codes of those
  // dropped but not yet out of the drop window
  logic [CNT_W:0] w_pending;
  logic [    1:0] w_drop_codes;

  always_comb begin
    w_pending    = '0;
    w_drop_codes = RESP_OKAY;
    for (int l = 0; l < LINES; l++) begin
      if (u_port.u_bresp.line_alloc[l] && !u_port.u_bresp.line_done[l] &&
          (u_port.u_bresp.line_txn[l] == w_txn) && !(cur_open && (cur_buf == LINE_IDX_W'(l)))) begin
        w_pending = w_pending + 1'b1;
        if (u_port.u_bresp.line_dropped[l]) w_drop_codes = w_drop_codes | u_port.u_bresp.line_code[l];
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // With a transaction open the tail rank gives the count
      a_inv_open_writes_0: assert (txn_open[0] || (open_writes[0] == CNT_W'(b_held[0])));
      a_inv_open_writes_1: assert (txn_open[1] || (open_writes[1] == CNT_W'(b_held[1])));
      a_inv_bid: assert (!u_port.u_bresp.bvalid || (bid < AXI_ID_W'(IDS)));
      a_inv_tail_exists: assert (txn_open == has_tail);
      // The count bounds the ranks, which the chain alone bounds only
      // through a walk along it
      a_inv_open_count: assert ((open_writes[0] == txn_count[0] + CNT_W'(b_held[0])) &&
                                (open_writes[1] == txn_count[1] + CNT_W'(b_held[1])));
      a_inv_w_txn: assert (!w_live || w_loaded ||
                           (u_port.u_bresp.txn_valid[w_txn] &&
                            (u_port.u_bresp.txn_id[w_txn] == AXI_ID_W'(w_id)) &&
                            (rank[w_txn] == w_ahead)));
      a_inv_cur_txn: assert (!cur_active ||
                             (u_port.u_bresp.txn_valid[u_port.u_wr.w_burst.txn] &&
                              !u_port.u_bresp.txn_wdone[u_port.u_wr.w_burst.txn]));
      a_inv_w_none: assert (w_live || w_done || ((witness_line == '0) && !(cur_active && cur.witness)));
      a_inv_w_beats_done: assert (!w_beats_done || !(cur_active && cur.witness));
      a_inv_w_beats: assert (!w_live || w_loaded ||
                             (u_port.u_bresp.txn_wdone[w_txn] == w_beats_done));
      a_inv_w_cur: assert (!(w_live && !w_loaded && cur_active) ||
                           (cur.witness == (u_port.u_wr.w_burst.txn == w_txn)));
      a_inv_w_pending: assert (!w_live || w_loaded ||
                               (u_port.u_bresp.txn_pending[w_txn] == 9'(w_pending)));
      a_inv_w_resp: assert (!w_live || w_loaded ||
                            (w_resp == (u_port.u_bresp.txn_resp[w_txn] | w_drop_codes)));
      a_inv_w_loaded: assert (!w_loaded || (w_live && u_port.u_bresp.bvalid &&
                                            (bid == AXI_ID_W'(w_id)) && (w_ahead == '0) &&
                                            (bresp == w_resp) && w_beats_done && !w_unsettled));
    end
  end

  for (genvar t = 0; t < TXNS; t++) begin : g_txn
    logic valid;
    logic head_b;

    assign valid  = u_port.u_bresp.txn_valid[t];
    assign head_b = u_port.u_bresp.bvalid && (bid == u_port.u_bresp.txn_id[t]);

    always_comb begin
      if (rst_n && valid) begin
        a_inv_txn_id: assert ((u_port.u_bresp.txn_id[t] < AXI_ID_W'(IDS)) &&
                              !u_port.u_bresp.txn_excl[t]);
        a_inv_txn_resp: assert (u_port.u_bresp.txn_resp[t] != RESP_EXOKAY);
      end
      if (rst_n) begin
        a_inv_line_count: assert (u_port.u_bresp.txn_pending[t] == 9'(line_count[t]));
      end
      if (rst_n && valid) begin
        a_inv_head: assert (u_port.u_bresp.txn_has_pred[t] || (rank[t] == CNT_W'(head_b)));
        a_inv_pred: assert (!u_port.u_bresp.txn_has_pred[t] ||
                            ((rank[t] > CNT_W'(head_b)) && has_pred_link[t]));
        a_inv_succ: assert (!u_port.u_bresp.txn_succ_valid[t] ||
                            (u_port.u_bresp.txn_valid[u_port.u_bresp.txn_succ[t]] &&
                             u_port.u_bresp.txn_has_pred[u_port.u_bresp.txn_succ[t]] &&
                             (u_port.u_bresp.txn_id[u_port.u_bresp.txn_succ[t]] ==
                              u_port.u_bresp.txn_id[t]) &&
                             (rank[u_port.u_bresp.txn_succ[t]] == rank[t] + 1'b1)));
        a_inv_tail: assert (u_port.u_bresp.txn_tail[t] == !u_port.u_bresp.txn_succ_valid[t]);
        a_inv_rank: assert (rank[t] < open_writes[u_port.u_bresp.txn_id[t][0]]);
        a_inv_tail_rank: assert (!u_port.u_bresp.txn_tail[t] ||
                                 (rank[t] == open_writes[u_port.u_bresp.txn_id[t][0]] - 1'b1));
      end
    end

    for (genvar u = t + 1; u < TXNS; u++) begin : g_other
      always_comb begin
        if (rst_n && valid && u_port.u_bresp.txn_valid[u] &&
            (u_port.u_bresp.txn_id[u] == u_port.u_bresp.txn_id[t])) begin
          a_inv_rank_distinct: assert (rank[u] != rank[t]);
        end
      end
    end
  end

  for (genvar l = 0; l < LINES; l++) begin : g_line_w
    always_comb begin
      if (rst_n && u_port.u_bresp.line_alloc[l] && !u_port.u_bresp.line_done[l] &&
          !(cur_open && (cur_buf == LINE_IDX_W'(l)))) begin
        a_inv_line_txn: assert (!(w_live && !w_loaded && (u_port.u_bresp.line_txn[l] == w_txn)) ||
                                witness_line[l]);
        a_inv_line_code: assert (u_port.u_bresp.txn_valid[u_port.u_bresp.line_txn[l]] &&
                                (!u_port.u_bresp.line_dropped[l] ||
                                 (u_port.u_bresp.line_code[l] == RESP_SLVERR) ||
                                 (u_port.u_bresp.line_code[l] == RESP_DECERR)));
      end
      if (rst_n && in_window[l] && (u_port.u_bresp.line_full[l] || u_port.u_bresp.line_dropped[l])) begin
        a_inv_window_done: assert (!u_port.u_bresp.line_done[l]);
      end
    end

    always_comb begin
      if (rst_n && w_live && !w_loaded && witness_line[l] &&
          (queued[l] || (partial[l] ? (admitted[l] && !merged[l]) : in_window[l]))) begin
        a_inv_w_line: assert (u_port.u_bresp.line_alloc[l] && !u_port.u_bresp.line_done[l] &&
                              (u_port.u_bresp.line_txn[l] == w_txn) &&
                              (u_port.u_bresp.line_full[l] == !partial[l]));
      end
    end
  end

  for (genvar i = 0; i < TXNS; i++) begin : g_bq_w
    for (genvar j = i + 1; j < TXNS; j++) begin : g_other
      always_comb begin
        if (rst_n && aw_live[i] && aw_live[j]) begin
          a_inv_bq_distinct: assert (u_port.u_wr.bq_mem[i].txn != u_port.u_wr.bq_mem[j].txn);
        end
      end
    end

    always_comb begin
      if (rst_n && aw_live[i] && w_live && !w_loaded) begin
        a_inv_w_bq: assert (aw_mem[i].witness == (u_port.u_wr.bq_mem[i].txn == w_txn));
      end
      if (rst_n && aw_live[i]) begin
        a_inv_bq_txn: assert (u_port.u_bresp.txn_valid[u_port.u_wr.bq_mem[i].txn] &&
                              !u_port.u_bresp.txn_wdone[u_port.u_wr.bq_mem[i].txn] &&
                              !(cur_active &&
                                (u_port.u_wr.bq_mem[i].txn == u_port.u_wr.w_burst.txn)));
      end
      if (rst_n && aw_live[i] && ((!w_live && !w_done) || w_beats_done)) begin
        a_inv_w_bq_none: assert (!aw_mem[i].witness);
      end
    end
  end
`endif

`ifdef PORT_WR_LIVE
  // ==========================================================================
  // Fair environment
  // ==========================================================================
  // WVALID is never low in two cycles in a row, nor BREADY or admission's
  // ready while they are awaited. A handshaken partial line is merged,
  // cancelled or dropped within MERGE_LAT cycles and every handshaken line
  // is released, cancelled or dropped within RELEASE_LAT cycles.
  localparam int unsigned MERGE_LAT = 3;
  localparam int unsigned RELEASE_LAT = 6;

  logic                  wvalid_low;
  logic                  bready_low;
  logic                  admit_low;
  logic [LINES-1:0][2:0] line_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wvalid_low <= 1'b0;
      bready_low <= 1'b0;
      admit_low  <= 1'b0;
      line_age   <= '0;
    end else begin
      wvalid_low <= !wvalid;
      bready_low <= bvalid && !bready;
      admit_low  <= wr_req.valid && !req_ready;
      for (int l = 0; l < LINES; l++) begin
        if (req_fire && (lq_head.buf_idx == LINE_IDX_W'(l))) begin
          line_age[l] <= '0;
        end else if (admitted[l] && (line_age[l] != '1)) begin
          line_age[l] <= line_age[l] + 3'd1;
        end else if (!admitted[l]) begin
          line_age[l] <= '0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (wvalid_low) assume (wvalid);
      if (bready_low) assume (bready);
      if (admit_low) assume (req_ready);
      for (int l = 0; l < LINES; l++) begin
        if (admitted[l] && partial[l] && !merged[l] && (line_age[l] == 3'(MERGE_LAT - 1))) begin
          assume ((merge_valid && (merge_line == LINE_IDX_W'(l))) ||
                  (cancel_valid && (cancel_line == LINE_IDX_W'(l))) ||
                  (drop_valid && (drop_line == LINE_IDX_W'(l))));
        end
        if (admitted[l] && (line_age[l] == 3'(RELEASE_LAT - 1))) begin
          assume ((release_valid && (release_line == LINE_IDX_W'(l))) ||
                  (cancel_valid && (cancel_line == LINE_IDX_W'(l))) ||
                  (drop_valid && (drop_line == LINE_IDX_W'(l))));
        end
      end
    end
  end

  // ==========================================================================
  // Work left before the witness B
  // ==========================================================================
  // The witness and the writes accepted before it are counted in steps:
  // three for each W beat owed (the beat, and the handshake and settling of
  // a line it may close), one for each closed line not yet handshaken and
  // one for each line not yet settled, and two for a B not yet loaded and
  // one for a B held in the B register.
  localparam int unsigned WORK_W = 8;
  localparam int unsigned WRITE_WORK = 3 * 4 + 2;
  localparam int unsigned WORK_MAX = OUTSTANDING * WRITE_WORK;
  localparam int unsigned WAIT_MAX = 12;
  localparam int unsigned STALL_MAX = WAIT_MAX - 1;
  localparam int unsigned STALL_W = 5;
  localparam int unsigned AGE_W = 10;
  localparam int unsigned RESPONSE_BOUND = 1 + WORK_MAX * (STALL_MAX + 1) + STALL_MAX;

  logic [    TXNS-1:0] w_older;
  logic [    TXNS-1:0] relevant;
  logic                b_relevant;
  logic                beats_relevant;
  logic [  WORK_W-1:0] work;
  logic [  WORK_W-1:0] work_prev;
  logic [  WORK_W-1:0] work_top;
  logic [  WORK_W-1:0] work_top_now;
  logic [ STALL_W-1:0] stall;
  logic [ STALL_W-1:0] stall_now;
  logic [   AGE_W-1:0] w_age;
  logic                w_first;
  logic                work_fell;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_age <= '0;
    end else if (w_pick) begin
      w_age <= AGE_W'(1);
    end else if (w_live && (w_age != '1)) begin
      w_age <= w_age + AGE_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (w_pick) begin
      for (int t = 0; t < TXNS; t++) begin
        w_older[t] <= u_port.u_bresp.txn_valid[t] &&
                      !(u_port.u_bresp.b_load && (u_port.u_bresp.b_txn == TXN_W'(t)));
      end
    end else if (u_port.u_bresp.b_load) begin
      w_older[u_port.u_bresp.b_txn] <= 1'b0;
    end
    if (w_pick) begin
      b_relevant <= 1'b0;
    end else if (u_port.u_bresp.b_load) begin
      b_relevant <= relevant[u_port.u_bresp.b_txn];
    end
  end

  always_comb begin
    for (int t = 0; t < TXNS; t++) begin
      relevant[t] = w_live && (w_older[t] || ((TXN_W'(t) == w_txn) && !w_loaded));
    end
    beats_relevant = cur_active && relevant[u_port.u_wr.w_burst.txn];
    for (int i = 0; i < TXNS; i++) begin
      if (aw_live[i] && relevant[u_port.u_wr.bq_mem[i].txn]) beats_relevant = 1'b1;
    end
  end

  always_comb begin
    work = '0;
    for (int i = 0; i < TXNS; i++) begin
      if (aw_live[i] && relevant[u_port.u_wr.bq_mem[i].txn]) begin
        work = work + WORK_W'(3) * (WORK_W'(aw_mem[i].len) + WORK_W'(1));
      end
    end
    if (cur_active && relevant[u_port.u_wr.w_burst.txn]) work = work + WORK_W'(3) * WORK_W'(cur_left);
    for (int i = 0; i < LQ; i++) begin
      if (lq_live[i] && relevant[u_port.u_wr.lq_mem[i].txn]) work = work + WORK_W'(1);
    end
    for (int t = 0; t < TXNS; t++) begin
      if (relevant[t] && u_port.u_bresp.txn_valid[t]) begin
        work = work + WORK_W'(2) + WORK_W'(u_port.u_bresp.txn_pending[t]);
      end
    end
    if (u_port.u_bresp.bvalid && b_relevant) work = work + WORK_W'(1);
  end

  // Cycles since the count last fell
  assign w_first      = w_live && (w_age == AGE_W'(1));
  assign work_fell    = w_live && !w_first && (work < work_prev);
  assign stall_now    = (w_first || work_fell) ? '0 : stall;
  assign work_top_now = w_first ? work : work_top;

  always_ff @(posedge clk) begin
    work_prev <= work;
    work_top  <= work_top_now;
    stall     <= (stall_now == '1) ? stall_now : stall_now + STALL_W'(1);
  end

  // Cycles until the count next falls, the least over the steps that the
  // fair environment forces
  logic               wready_state;
  logic               ready_relevant;
  logic [  TXN_W-1:0] b_distance;
  logic [STALL_W-1:0] wait_bound;

  function automatic logic [STALL_W-1:0] least(logic [STALL_W-1:0] a, logic [STALL_W-1:0] b);
    least = (a < b) ? a : b;
  endfunction

  always_comb begin
    wready_state = u_port.u_wr.w_active &&
                   (!u_port.u_wr.w_need_line || u_port.u_bresp.line_free_any) &&
                   (u_port.u_wr.w_burst.illegal || !u_port.u_wr.w_line_end || u_port.u_wr.lq_space);
    ready_relevant = (u_port.u_bresp.b_ready_mask & relevant) != '0;
    b_distance = '1;
    for (int t = 0; t < TXNS; t++) begin
      if (u_port.u_bresp.b_ready_mask[t] && relevant[t] &&
          (TXN_W'(TXN_W'(t) - u_port.u_bresp.rr_ptr) < b_distance)) begin
        b_distance = TXN_W'(TXN_W'(t) - u_port.u_bresp.rr_ptr);
      end
    end

    wait_bound = '1;

    // B register and B load, where the round-robin pointer may load the B
    // of each other ready write ahead of a counted one
    if (u_port.u_bresp.bvalid && b_relevant) begin
      wait_bound = least(wait_bound, STALL_W'(2) - STALL_W'(bready_low));
    end
    if (ready_relevant) begin
      wait_bound = least(wait_bound, (u_port.u_bresp.bvalid ? STALL_W'(2) - STALL_W'(bready_low)
                                                            : STALL_W'(1)) +
                                     STALL_W'(2) * STALL_W'(b_distance));
    end

    // Line handshake and settling
    if ((lq_count != '0) && relevant[u_port.u_wr.lq_mem[lq_rd_ptr].txn]) begin
      wait_bound = least(wait_bound, STALL_W'(2) - STALL_W'(admit_low));
    end
    for (int k = 0; k < WINDOW; k++) begin
      if (win_valid[k] && relevant[u_port.u_bresp.line_txn[win_line[k]]] &&
          !u_port.u_bresp.line_done[win_line[k]]) begin
        wait_bound = least(wait_bound, STALL_W'(WINDOW - k));
      end
    end

    // W beats, which may wait for a buffer line to leave the drop window
    if (beats_relevant && cur_active && wready_state) begin
      wait_bound = least(wait_bound, STALL_W'(2) - STALL_W'(wvalid_low));
    end
    if (beats_relevant && cur_active && u_port.u_wr.w_need_line && !u_port.u_bresp.line_free_any) begin
      for (int k = 0; k < WINDOW; k++) begin
        if (win_valid[k]) wait_bound = least(wait_bound, STALL_W'(WINDOW + 3 - k));
      end
      for (int l = 0; l < LINES; l++) begin
        if (u_port.u_bresp.line_alloc[l] && !u_port.u_bresp.line_window[l] &&
            u_port.u_bresp.line_done[l] && u_port.u_bresp.line_consumed[l]) begin
          wait_bound = least(wait_bound, STALL_W'(3));
        end
      end
    end
    if (beats_relevant && !cur_active) begin
      wait_bound = least(wait_bound, STALL_W'(WAIT_MAX));
    end
  end

  always_comb begin
    if (rst_n && w_live) begin
      a_live_fall: assert (w_first || (work <= work_prev));
      a_live_top: assert ((work <= work_top_now) && (work_top_now <= WORK_W'(WORK_MAX)));
      a_live_stall: assert (stall_now <= STALL_W'(STALL_MAX));
      a_live_wait: assert (6'(stall_now) + 6'(wait_bound) <= 6'(WAIT_MAX));
      a_live_age: assert (16'(w_age) <= 16'd1 + 16'(work_top_now - work) * 16'(STALL_MAX + 1) +
                                        16'(stall_now));
      a_live_started: assert (w_age != '0);
      // The witness B comes within RESPONSE_BOUND cycles of its AW handshake
      a_w_bound: assert (w_age <= AGE_W'(RESPONSE_BOUND));
    end
  end

  always_comb begin
    if (rst_n) begin
      c_live_b: cover (w_b);
      c_live_b_behind: cover (w_b && (w_age > AGE_W'(12)));
    end
  end

  // The writes accepted before the witness come ahead of it in W order, in
  // the line queue and in the B order of each ID
  always_comb begin
    if (rst_n) begin
      a_live_cur: assert (!(cur_active && !relevant[u_port.u_wr.w_burst.txn]) || !beats_relevant);
      a_live_b: assert (!(w_live && w_loaded) || b_relevant);
    end
  end

  for (genvar t = 0; t < TXNS; t++) begin : g_live_txn
    logic has_burst;

    always_comb begin
      has_burst = cur_active && (u_port.u_wr.w_burst.txn == TXN_W'(t));
      for (int i = 0; i < TXNS; i++) begin
        if (aw_live[i] && (u_port.u_wr.bq_mem[i].txn == TXN_W'(t))) has_burst = 1'b1;
      end
    end

    // Each closed line took at least one beat of its burst
    logic [3:0] queued_lines;
    logic       burst_queued;

    always_comb begin
      queued_lines = '0;
      for (int i = 0; i < LQ; i++) begin
        if (lq_live[i] && (u_port.u_wr.lq_mem[i].txn == TXN_W'(t))) queued_lines = queued_lines + 4'd1;
      end
      burst_queued = 1'b0;
      for (int i = 0; i < TXNS; i++) begin
        if (aw_live[i] && (u_port.u_wr.bq_mem[i].txn == TXN_W'(t))) burst_queued = 1'b1;
      end
    end

    always_comb begin
      if (rst_n && u_port.u_bresp.txn_valid[t] && !u_port.u_bresp.txn_wdone[t]) begin
        a_live_burst: assert (has_burst);
      end
      if (rst_n && u_port.u_bresp.txn_valid[t]) begin
        a_live_pending: assert ((9'(queued_lines) <= u_port.u_bresp.txn_pending[t]) &&
                                (u_port.u_bresp.txn_pending[t] <= 9'd4) &&
                                (!burst_queued || (u_port.u_bresp.txn_pending[t] == '0)) &&
                                (!(cur_active && (u_port.u_wr.w_burst.txn == TXN_W'(t))) ||
                                 (u_port.u_bresp.txn_pending[t] + 9'(cur_left) <=
                                  9'(cur.len) + 9'd1)));
      end
      if (rst_n && w_live) begin
        a_live_older: assert (!w_older[t] || (u_port.u_bresp.txn_valid[t] &&
                                              !((TXN_W'(t) == w_txn) && !w_loaded)));
      end
      if (rst_n && beats_relevant && u_port.u_bresp.txn_valid[t] && !relevant[t]) begin
        a_live_idle: assert ((u_port.u_bresp.txn_pending[t] == '0) && !u_port.u_bresp.txn_wdone[t]);
      end
    end

    for (genvar u = 0; u < TXNS; u++) begin : g_other
      if (u != t) begin : g_pair
        always_comb begin
          if (rst_n && u_port.u_bresp.txn_valid[t] && u_port.u_bresp.txn_valid[u] &&
              (u_port.u_bresp.txn_id[t] == u_port.u_bresp.txn_id[u]) && (rank[u] < rank[t])) begin
            a_live_pred: assert (!relevant[t] || relevant[u]);
          end
        end
      end
    end
  end

  for (genvar i = 0; i < TXNS; i++) begin : g_live_bq
    for (genvar j = 0; j < TXNS; j++) begin : g_other
      if (j != i) begin : g_pair
        always_comb begin
          if (rst_n && aw_live[i] && aw_live[j] &&
              (TXN_W'(TXN_W'(i) - aw_rd_ptr) < TXN_W'(TXN_W'(j) - aw_rd_ptr))) begin
            a_live_bq: assert (relevant[u_port.u_wr.bq_mem[i].txn] ||
                               !relevant[u_port.u_wr.bq_mem[j].txn]);
          end
        end
      end
    end
  end

  for (genvar i = 0; i < LQ; i++) begin : g_live_lq
    always_comb begin
      if (rst_n && lq_live[i] && beats_relevant) begin
        a_live_lq_first: assert (relevant[u_port.u_wr.lq_mem[i].txn]);
      end
      if (rst_n && lq_live[i]) begin
        a_live_lq_txn: assert (u_port.u_wr.lq_mem[i].txn ==
                               u_port.u_bresp.line_txn[u_port.u_wr.lq_mem[i].buf_idx]);
      end
    end

    for (genvar j = 0; j < LQ; j++) begin : g_other
      if (j != i) begin : g_pair
        always_comb begin
          if (rst_n && lq_live[i] && lq_live[j] &&
              (LQ_W'(LQ_W'(i) - lq_rd_ptr) < LQ_W'(LQ_W'(j) - lq_rd_ptr))) begin
            a_live_lq: assert (relevant[u_port.u_wr.lq_mem[i].txn] ||
                               !relevant[u_port.u_wr.lq_mem[j].txn]);
          end
        end
      end
    end
  end

  // Each buffer line is open, queued, in the drop window or leaving, and a
  // line in the window is settled and released by the time it leaves
  for (genvar l = 0; l < LINES; l++) begin : g_live_line
    logic is_open;

    assign is_open = cur_open && (cur_buf == LINE_IDX_W'(l));

    always_comb begin
      if (rst_n) begin
        a_live_line: assert (!u_port.u_bresp.line_alloc[l] || is_open || queued[l] || in_window[l] ||
                             (u_port.u_bresp.line_done[l] && u_port.u_bresp.line_consumed[l]));
        a_live_admitted: assert (!admitted[l] || in_window[l]);
        a_live_merge_due: assert (!(admitted[l] && partial[l] && !merged[l]) ||
                                  (line_age[l] <= 3'(MERGE_LAT - 1)));
        a_live_release_due: assert (!admitted[l] || (line_age[l] <= 3'(RELEASE_LAT - 1)));
        a_live_owner: assert (!(u_port.u_bresp.line_alloc[l] && !u_port.u_bresp.line_done[l] &&
                                !is_open) || u_port.u_bresp.txn_valid[u_port.u_bresp.line_txn[l]]);
      end
    end
  end

  for (genvar k = 0; k < WINDOW; k++) begin : g_live_win
    always_comb begin
      if (rst_n && win_valid[k]) begin
        a_live_win_age: assert (!admitted[win_line[k]] || (line_age[win_line[k]] == 3'(k)));
        a_live_win_held: assert (admitted[win_line[k]] ||
                                 (u_port.u_bresp.line_consumed[win_line[k]] &&
                                  (u_port.u_bresp.line_full[win_line[k]] ||
                                   u_port.u_bresp.line_done[win_line[k]] ||
                                   u_port.u_bresp.line_dropped[win_line[k]])));
        if (k >= MERGE_LAT) begin
          a_live_win_settled: assert (u_port.u_bresp.line_full[win_line[k]] ||
                                      u_port.u_bresp.line_done[win_line[k]] ||
                                      u_port.u_bresp.line_dropped[win_line[k]]);
        end
        if (k >= RELEASE_LAT) begin
          a_live_win_released: assert (u_port.u_bresp.line_consumed[win_line[k]]);
        end
      end
    end
  end
`endif


endmodule
