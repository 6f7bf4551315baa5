// ============================================================================
// tdmc_port_formal.sv : port front end read order and data proof harness
// ============================================================================
module tdmc_port_formal
  import tdmc_pkg::*;
#(
    parameter  int unsigned OUTSTANDING = PORT_OUTSTANDING,
    parameter  int unsigned LINES       = PORT_LINES,
    localparam int unsigned LINE_IDX_W  = $clog2(LINES)
) (
    input logic clk,

    // AXI read master
    input logic [           0:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [ AXI_LEN_W-1:0] arlen,
    input logic [           2:0] arsize,
    input logic                  arvalid,
    input logic                  rready,

    // Admission and read path
    input logic                  req_ready,
    input logic                  drop_valid,
    input logic [LINE_IDX_W-1:0] drop_slot,
    input axi_resp_e             drop_code,
    input logic                  fill_valid,
    input logic [LINE_IDX_W-1:0] fill_slot,
    input rd_status_e            fill_status,
    input logic [    LINE_W-1:0] fill_data,

    // Witness: picked at an AR handshake, with one of its beats and a
    // 64-bit word of that beat
    input logic       pick,
    input logic [1:0] pick_beat,
    input logic [1:0] pick_word
);

  localparam int unsigned IDS = 2;
  localparam int unsigned CNT_W = 8;
  localparam int unsigned LINE_HALF = LINE_W / 2;
  localparam int unsigned AGE_W = 13;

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

  assign rd_req.ready           = req_ready && rst_n;
  assign rd_req.resp_valid      = drop_valid && rst_n;
  assign rd_req.resp_write      = 1'b0;
  assign rd_req.resp_buf_idx    = drop_slot;
  assign rd_req.resp_code       = drop_code;
  assign rd_req.snoop_valid     = 1'b0;
  assign rd_req.snoop_line_addr = '0;
  assign wr_req.ready           = 1'b0;
  assign wr_req.resp_valid      = 1'b0;
  assign wr_req.resp_write      = 1'b0;
  assign wr_req.resp_buf_idx    = '0;
  assign wr_req.resp_code       = RESP_OKAY;
  assign wr_req.snoop_valid     = 1'b0;
  assign wr_req.snoop_line_addr = '0;

  assign wdata.rd_en        = 1'b0;
  assign wdata.rd_line      = '0;
  assign wdata.rd_line_addr = '0;
  assign wdata.merge_en     = 1'b0;
  assign wdata.merge_line   = '0;
  assign wdata.merge_data   = '0;
  assign wdata.release_en   = 1'b0;
  assign wdata.release_line = '0;
  assign wdata.cancel_en    = 1'b0;
  assign wdata.cancel_line  = '0;

  always_comb begin
    rd_result.valid             = fill_valid && rst_n;
    rd_result.info              = '0;
    rd_result.info.tag.op       = OP_READ;
    rd_result.info.tag.src      = '0;
    rd_result.info.tag.buf_idx  = fill_slot;
    rd_result.info.status       = fill_status;
    rd_result.data              = fill_data;
    rd_result.ecc               = '0;
  end

  tdmc_port #(
      .PORT_INDEX (0),
      .OUTSTANDING(OUTSTANDING),
      .LINES      (LINES)
  ) u_port (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr           (cfg_bus),
      .enable        (1'b1),
      .s_axi_awid    ('0),
      .s_axi_awaddr  ('0),
      .s_axi_awlen   ('0),
      .s_axi_awsize  ('0),
      .s_axi_awburst ('0),
      .s_axi_awlock  (1'b0),
      .s_axi_awcache ('0),
      .s_axi_awprot  ('0),
      .s_axi_awqos   ('0),
      .s_axi_awregion('0),
      .s_axi_awvalid (1'b0),
      .s_axi_awready (awready),
      .s_axi_wdata   ('0),
      .s_axi_wstrb   ('0),
      .s_axi_wlast   (1'b0),
      .s_axi_wvalid  (1'b0),
      .s_axi_wready  (wready),
      .s_axi_bid     (bid),
      .s_axi_bresp   (bresp),
      .s_axi_bvalid  (bvalid),
      .s_axi_bready  (1'b1),
      .s_axi_arid    (AXI_ID_W'(arid)),
      .s_axi_araddr  (araddr),
      .s_axi_arlen   (arlen),
      .s_axi_arsize  (arsize),
      .s_axi_arburst (2'b01),
      .s_axi_arlock  (1'b0),
      .s_axi_arcache ('0),
      .s_axi_arprot  ('0),
      .s_axi_arqos   ('0),
      .s_axi_arregion('0),
      .s_axi_arvalid (arvalid && rst_n),
      .s_axi_arready (arready),
      .s_axi_rid     (rid),
      .s_axi_rdata   (rdata),
      .s_axi_rresp   (rresp),
      .s_axi_rlast   (rlast),
      .s_axi_rvalid  (rvalid),
      .s_axi_rready  (rready),
      .rd_req        (rd_req),
      .wr_req        (wr_req),
      .wdata         (wdata),
      .rd_result     (rd_result)
  );

  // ==========================================================================
  // Burst geometry, computed from the AXI rules
  // ==========================================================================
  function automatic logic [5:0] ar_line_of(logic [11:0] addr, logic [11:0] start,
                                            logic [2:0] size, logic [1:0] beat);
    logic [11:0] beat_addr;
    beat_addr  = (beat == 2'd0) ? addr : start + (12'(beat) << size);
    ar_line_of = beat_addr[11:6];
  endfunction

  function automatic logic ar_half_of(logic [11:0] addr, logic [11:0] start, logic [2:0] size,
                                      logic [1:0] beat);
    logic [11:0] beat_addr;
    beat_addr  = (beat == 2'd0) ? addr : start + (12'(beat) << size);
    ar_half_of = beat_addr[5];
  endfunction

  logic [12:0] ar_start;
  logic [12:0] ar_end;
  logic [ 8:0] ar_beats;
  logic        ar_legal;
  logic [ 6:0] ar_lines;
  logic [12:0] ar_witness_addr;
  logic [ 6:0] ar_witness_line;

  always_comb begin
    ar_start        = {1'b0, araddr[11:0] & ~12'((13'd1 << arsize) - 13'd1)};
    ar_beats        = 9'(arlen) + 9'd1;
    ar_end          = ar_start + (13'(ar_beats) << arsize) - 13'd1;
    ar_legal        = (arsize <= 3'd5) && !ar_end[12];
    ar_lines        = 7'(ar_end[11:6]) - 7'(araddr[11:6]) + 7'd1;
    ar_witness_addr = (pick_beat == 2'd0) ? {1'b0, araddr[11:0]}
                                          : ar_start + (13'(pick_beat) << arsize);
    ar_witness_line = 7'(ar_witness_addr[11:6]) - 7'(araddr[11:6]);
  end

  // ==========================================================================
  // AXI master rules
  // ==========================================================================
  logic                  ar_fire;
  logic                  r_fire;
  logic                  ar_wait;
  logic [           0:0] arid_q;
  logic [AXI_ADDR_W-1:0] araddr_q;
  logic [ AXI_LEN_W-1:0] arlen_q;
  logic [           2:0] arsize_q;

  assign ar_fire = rst_n && arvalid && arready;
  assign r_fire  = rst_n && rvalid && rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_wait <= 1'b0;
    end else begin
      ar_wait <= arvalid && !arready;
    end
    arid_q   <= arid;
    araddr_q <= araddr;
    arlen_q  <= arlen;
    arsize_q <= arsize;
  end

  always_comb begin
    if (rst_n) begin
      assume (arlen <= 8'd3);
      assume (araddr[AXI_ADDR_W-1:13] == '0);
      assume (arsize <= 3'd5);
      if (ar_wait) begin
        assume (arvalid && (arid == arid_q) && (araddr == araddr_q) && (arlen == arlen_q) &&
                (arsize == arsize_q));
      end
    end
  end

  // ==========================================================================
  // Admission and read path rules
  // ==========================================================================
  // Each line request handshake owes its slot exactly one fill or drop.
  logic [LINES-1:0] owed;
  logic                  req_fire;

  assign req_fire = rst_n && rd_req.valid && rd_req.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      for (int s = 0; s < LINES; s++) begin
        if (fill_valid && (fill_slot == LINE_IDX_W'(s))) owed[s] <= 1'b0;
        if (drop_valid && (drop_slot == LINE_IDX_W'(s))) owed[s] <= 1'b0;
        if (req_fire && (rd_req.req.buf_idx == LINE_IDX_W'(s))) owed[s] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (fill_valid) assume (owed[fill_slot]);
      if (drop_valid) assume (owed[drop_slot] && ((drop_code == RESP_SLVERR) || (drop_code == RESP_DECERR)));
      assume (!(fill_valid && drop_valid && (fill_slot == drop_slot)));
    end
  end

`ifdef PORT_FAIR
  // ==========================================================================
  // Fair environment
  // ==========================================================================
  // RREADY and admission's ready are never low in two cycles in a row, and
  // each line request handshake is answered within ANSWER_LAT cycles.
  localparam int unsigned ANSWER_LAT = 3;

  logic                  rready_low;
  logic                  admit_low;
  logic [LINES-1:0][1:0] owed_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rready_low <= 1'b0;
      admit_low  <= 1'b0;
      owed_age   <= '0;
    end else begin
      rready_low <= rvalid && !rready;
      admit_low  <= rd_req.valid && !req_ready;
      for (int s = 0; s < LINES; s++) begin
        owed_age[s] <= owed[s] ? owed_age[s] + 2'd1 : 2'd0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (rready_low) assume (rready);
      if (admit_low) assume (req_ready);
      for (int s = 0; s < LINES; s++) begin
        if (owed[s] && (owed_age[s] == 2'(ANSWER_LAT - 1))) begin
          assume ((fill_valid && (fill_slot == LINE_IDX_W'(s))) ||
                  (drop_valid && (drop_slot == LINE_IDX_W'(s))));
        end
      end
    end
  end
`endif

  // ==========================================================================
  // Counts of the read stream and of the R beats of each ID
  // ==========================================================================
  logic [CNT_W-1:0]           lines_owed;
  logic [IDS-1:0][CNT_W-1:0]  beats_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lines_owed <= '0;
      beats_owed <= '0;
    end else begin
      lines_owed <= lines_owed + ((ar_fire && ar_legal) ? CNT_W'(ar_lines) : '0)
                  - CNT_W'(req_fire);
      for (int i = 0; i < IDS; i++) begin
        beats_owed[i] <= beats_owed[i] + ((ar_fire && (arid == 1'(i))) ? CNT_W'(ar_beats) : '0)
                       - CNT_W'(r_fire && (rid == AXI_ID_W'(i)));
      end
    end
  end

  // ==========================================================================
  // Witness transaction
  // ==========================================================================
  logic                  w_live;
  logic                  w_done;
  logic [           0:0] w_id;
  logic                  w_legal;
  logic [LINE_ADDR_W-1:0] w_first_line;
  logic [           6:0] w_lines;
  logic [ AXI_LEN_W-1:0] w_len;
  logic [CNT_W-1:0]      w_lines_ahead;
  logic [CNT_W-1:0]      w_beats_ahead;
  logic [           6:0] w_lines_seen;
  logic [ AXI_LEN_W-1:0] w_beats_seen;
  logic [           1:0] w_beat;
  logic [           1:0] w_word;
  logic [           6:0] w_line;
  logic                  w_half;
  logic                  w_slot_known;
  logic [LINE_IDX_W-1:0] w_slot;
  logic                  w_data_known;
  logic [BEAT_DATA_W-1:0] w_data;
  logic [           1:0] w_resp;
  logic                  w_pick;
  logic                  w_line_req;
  logic                  w_beat_out;

  assign w_pick     = ar_fire && pick && !w_live && !w_done && (9'(pick_beat) <= 9'(arlen));
  assign w_line_req = w_live && req_fire && (w_lines_ahead == '0) && (w_lines_seen < w_lines);
  assign w_beat_out = w_live && r_fire && (rid == AXI_ID_W'(w_id)) && (w_beats_ahead == '0);

  // Cycles since the witness AR handshake
  logic [AGE_W-1:0] w_age;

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
    if (!rst_n) begin
      w_live <= 1'b0;
      w_done <= 1'b0;
    end else if (w_pick) begin
      w_live <= 1'b1;
    end else if (w_beat_out && (w_beats_seen == w_len)) begin
      w_live <= 1'b0;
      w_done <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (w_pick) begin
      w_id          <= arid;
      w_legal       <= ar_legal;
      w_first_line  <= araddr[AXI_ADDR_W-1:LINE_OFS_W];
      w_lines       <= ar_legal ? ar_lines : 7'd0;
      w_len         <= arlen;
      w_lines_ahead <= lines_owed - CNT_W'(req_fire);
      w_beats_ahead <= beats_owed[arid] - CNT_W'(r_fire && (rid == AXI_ID_W'(arid)));
      w_lines_seen  <= '0;
      w_beats_seen  <= '0;
      w_beat        <= pick_beat;
      w_word        <= pick_word;
      w_line        <= ar_witness_line;
      w_half        <= ar_witness_addr[5];
      w_slot_known  <= 1'b0;
      w_data_known  <= 1'b0;
    end else if (w_live) begin
      if (req_fire && (w_lines_ahead != '0)) w_lines_ahead <= w_lines_ahead - CNT_W'(1);
      if (r_fire && (rid == AXI_ID_W'(w_id)) && (w_beats_ahead != '0)) begin
        w_beats_ahead <= w_beats_ahead - CNT_W'(1);
      end
      if (w_line_req) begin
        w_lines_seen <= w_lines_seen + 7'd1;
        if (w_lines_seen == w_line) begin
          w_slot_known <= 1'b1;
          w_slot       <= rd_req.req.buf_idx;
        end
      end
      if (w_beat_out) w_beats_seen <= w_beats_seen + AXI_LEN_W'(1);
      if (w_slot_known && !w_data_known && fill_valid && (fill_slot == w_slot)) begin
        w_data_known <= 1'b1;
        w_data       <= fill_data[LINE_HALF*w_half+BEAT_DATA_W*w_word+:BEAT_DATA_W];
        w_resp       <= ((fill_status == RD_UNCORR) || (fill_status == RD_CONTRA))
                      ? RESP_SLVERR : RESP_OKAY;
      end
      if (w_slot_known && !w_data_known && drop_valid && (drop_slot == w_slot)) begin
        w_data_known <= 1'b1;
        w_resp       <= drop_code;
      end
    end
  end

`ifdef PORT_RD_INV
  // ==========================================================================
  // Invariants of the read line stream
  // ==========================================================================
  localparam int unsigned TXNS = OUTSTANDING;
  localparam int unsigned TXN_W = $clog2(OUTSTANDING);
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic [ TXNS-1:0]            in_queue;
  logic [ TXNS-1:0][CNT_W-1:0] lines_before;
  logic [CNT_W-1:0]            queued_lines;
  logic [CNT_W-1:0]            split_lines;
  logic [IDS-1:0][CNT_W-1:0]   beats_held;
  logic [TXN_W-1:0]            w_qpos;
  logic [TXN_W-1:0]            w_txn;
  logic                        w_popped;
  logic                        w_split_done;

  // Phase of the witness in the split queue and the split register
  always_ff @(posedge clk) begin
    if (w_pick) begin
      w_qpos       <= u_port.u_rd.queue_wr_ptr;
      w_txn        <= u_port.ar_txn;
      w_popped     <= 1'b0;
      w_split_done <= 1'b0;
    end else if (w_live) begin
      if (u_port.u_rd.queue_pop && (u_port.u_rd.queue_rd_ptr == w_qpos)) w_popped <= 1'b1;
      if (w_popped && u_port.u_rd.split_emit && u_port.u_rd.split_last) w_split_done <= 1'b1;
    end
  end

  always_comb begin
    queued_lines = '0;
    for (int i = 0; i < TXNS; i++) begin
      in_queue[i] = {1'b0, TXN_W'(TXN_W'(i) - u_port.u_rd.queue_rd_ptr)} < u_port.u_rd.queue_count;
      if (in_queue[i]) queued_lines = queued_lines + CNT_W'(u_port.u_rd.queue_mem[i].lines);
    end
    for (int i = 0; i < TXNS; i++) begin
      lines_before[i] = '0;
      for (int j = 0; j < TXNS; j++) begin
        if (in_queue[j] && (TXN_W'(TXN_W'(j) - u_port.u_rd.queue_rd_ptr) <
                            TXN_W'(TXN_W'(i) - u_port.u_rd.queue_rd_ptr))) begin
          lines_before[i] = lines_before[i] + CNT_W'(u_port.u_rd.queue_mem[j].lines);
        end
      end
    end
    split_lines = (u_port.u_rd.split_active ? CNT_W'(u_port.u_rd.split.lines) : '0)
                + CNT_W'(u_port.u_rd.req_valid);
  end

  // Place of each open read in the R order of its ID, kept by the port's
  // transaction index
  logic [TXNS-1:0][TXN_W:0]  rank;
  logic [ IDS-1:0][TXN_W:0]  open_reads;
  logic                      rob_done;
  logic [  TXN_W-1:0]        rob_done_txn;

  assign rob_done     = u_port.u_rob.txn_done;
  assign rob_done_txn = u_port.u_rob.txn_done_idx;

  always_comb begin
    for (int i = 0; i < IDS; i++) begin
      open_reads[i] = '0;
      for (int t = 0; t < TXNS; t++) begin
        if (u_port.u_rob.txn_valid[t] && (u_port.u_rob.txn_id[t] == AXI_ID_W'(i))) begin
          open_reads[i] = open_reads[i] + (TXN_W + 1)'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < TXNS; t++) begin
      if (rob_done && (u_port.u_rob.txn_id[t] == u_port.u_rob.txn_id[rob_done_txn]) &&
          (rank[t] != '0)) begin
        rank[t] <= rank[t] - 1'b1;
      end
    end
    if (ar_fire) begin
      rank[u_port.ar_txn] <= open_reads[arid] -
          (TXN_W + 1)'(rob_done && (u_port.u_rob.txn_id[rob_done_txn] == AXI_ID_W'(arid)));
    end
  end

  // Transaction of the pending line request
  logic [TXN_W-1:0] req_txn;

  always_ff @(posedge clk) begin
    if (u_port.u_rd.split_emit) req_txn <= u_port.u_rd.split.txn;
  end

  // Read slots each open read holds in its slot list, from its current slot
  logic [TXNS-1:0][1:0]                  held_slots;
  logic [TXNS-1:0][2:0][LINE_IDX_W-1:0] chain_slot;
  logic [LINES-1:0][TXNS-1:0]            slot_owner;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_slots <= '0;
    end else begin
      for (int t = 0; t < TXNS; t++) begin
        held_slots[t] <= held_slots[t]
            + 2'(u_port.u_rd.slot_alloc && (u_port.u_rd.slot_alloc_txn == TXN_W'(t)))
            - 2'(u_port.u_rob.line_consume && (u_port.u_rob.seq_txn == TXN_W'(t)));
      end
    end
  end

  always_comb begin
    slot_owner = '0;
    for (int t = 0; t < TXNS; t++) begin
      chain_slot[t][0] = u_port.u_rob.txn_cur_slot[t];
      chain_slot[t][1] = u_port.u_rob.slot_next[chain_slot[t][0]];
      chain_slot[t][2] = u_port.u_rob.slot_next[chain_slot[t][1]];
      for (int k = 0; k < 3; k++) begin
        for (int l = 0; l < LINES; l++) begin
          if ((2'(k) < held_slots[t]) && (chain_slot[t][k] == LINE_IDX_W'(l))) begin
            slot_owner[l][t] = 1'b1;
          end
        end
      end
    end
  end

  // Lines each open read still has to consume, counted and as its address
  // and beats left give them
  logic [TXNS-1:0][2:0] lines_left;
  logic [TXNS-1:0][2:0] lines_span;
  logic [TXNS-1:0][2:0] lines_unsplit;

  always_ff @(posedge clk) begin
    for (int t = 0; t < TXNS; t++) begin
      if (u_port.u_rob.line_consume && (u_port.u_rob.seq_txn == TXN_W'(t))) begin
        lines_left[t] <= lines_left[t] - 3'd1;
      end
    end
    if (ar_fire) lines_left[u_port.ar_txn] <= ar_legal ? 3'(ar_lines) : 3'd0;
  end

  always_comb begin
    for (int t = 0; t < TXNS; t++) begin
      logic [11:0] addr;
      logic [ 8:0] left;
      logic [ 2:0] size;
      logic [12:0] last;
      if (u_port.u_rob.seq_active && (u_port.u_rob.seq_txn == TXN_W'(t))) begin
        addr = u_port.u_rob.seq_addr;
        left = u_port.u_rob.seq_left;
      end else begin
        addr = u_port.u_rob.txn_addr[t];
        left = u_port.u_rob.txn_left[t];
      end
      size = u_port.u_rob.txn_size[t];
      last = 13'(addr & ~12'((13'd1 << size) - 13'd1)) + (13'(left) << size) - 13'd1;
      lines_span[t] = 3'(7'(last[12:6]) - 7'(addr[11:6]) + 7'd1);
      lines_unsplit[t] = '0;
      for (int i = 0; i < TXNS; i++) begin
        if (in_queue[i] && (u_port.u_rd.queue_mem[i].txn == TXN_W'(t))) begin
          lines_unsplit[t] = 3'(u_port.u_rd.queue_mem[i].lines);
        end
      end
      if (u_port.u_rd.split_active && (u_port.u_rd.split.txn == TXN_W'(t))) begin
        lines_unsplit[t] = 3'(u_port.u_rd.split.lines);
      end
    end
  end

  // Witness beats in the R output queue, marked by physical entry, and the
  // beats of its ID ahead of it as the reorder buffer holds them
  logic [1:0]       out_witness;
  logic             w_issued;
  logic [1:0]       out_valid;
  logic [1:0]       out_pos;
  logic [1:0]       w_out_beats;
  logic [CNT_W-1:0] w_ahead_held;
  logic [8:0]       w_left_held;

  always_ff @(posedge clk) begin
    if (w_pick) begin
      out_witness <= '0;
    end else if (u_port.u_rob.out_push) begin
      out_witness[u_port.u_rob.out_tail] <= w_live && !w_issued &&
                                            (u_port.u_rob.seq_txn == w_txn);
    end
    if (w_pick) begin
      w_issued <= 1'b0;
    end else if (w_live && u_port.u_rob.txn_done && (u_port.u_rob.txn_done_idx == w_txn)) begin
      w_issued <= 1'b1;
    end
  end

  always_comb begin
    w_out_beats  = '0;
    w_ahead_held = '0;
    for (int p = 0; p < 2; p++) begin
      out_pos[p]   = u_port.u_rob.out_head + 1'(p);
      out_valid[p] = 2'(p) < u_port.u_rob.out_count;
    end
    for (int p = 0; p < 2; p++) begin
      if (out_valid[p] && out_witness[out_pos[p]]) w_out_beats = w_out_beats + 2'd1;
      if (out_valid[p] && !out_witness[out_pos[p]] &&
          (u_port.u_rob.out_id[out_pos[p]] == AXI_ID_W'(w_id)) &&
          (!w_issued || ((p == 0) && out_valid[1] && out_witness[out_pos[1]]))) begin
        w_ahead_held = w_ahead_held + CNT_W'(1);
      end
    end
    for (int t = 0; t < TXNS; t++) begin
      if (!w_issued && u_port.u_rob.txn_valid[t] && (TXN_W'(t) != w_txn) &&
          (u_port.u_rob.txn_id[t] == AXI_ID_W'(w_id)) && (rank[t] < rank[w_txn])) begin
        w_ahead_held = w_ahead_held + ((u_port.u_rob.seq_active &&
                                        (u_port.u_rob.seq_txn == TXN_W'(t)))
                                     ? CNT_W'(u_port.u_rob.seq_left)
                                     : CNT_W'(u_port.u_rob.txn_left[t]));
      end
    end
    w_left_held = (u_port.u_rob.seq_active && (u_port.u_rob.seq_txn == w_txn))
                ? u_port.u_rob.seq_left : u_port.u_rob.txn_left[w_txn];
  end

  // Beats each ID still owes R, as the reorder buffer holds them
  always_comb begin
    for (int i = 0; i < IDS; i++) begin
      beats_held[i] = '0;
      for (int t = 0; t < TXNS; t++) begin
        if (u_port.u_rob.txn_valid[t] && (u_port.u_rob.txn_id[t] == AXI_ID_W'(i))) begin
          beats_held[i] = beats_held[i] + ((u_port.u_rob.seq_active &&
                                            (u_port.u_rob.seq_txn == TXN_W'(t)))
                                         ? CNT_W'(u_port.u_rob.seq_left)
                                         : CNT_W'(u_port.u_rob.txn_left[t]));
        end
      end
      for (int k = 0; k < 2; k++) begin
        if ((2'(k) < u_port.u_rob.out_count) &&
            (u_port.u_rob.out_id[u_port.u_rob.out_head+1'(k)] == AXI_ID_W'(i))) begin
          beats_held[i] = beats_held[i] + CNT_W'(1);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Split queue
      a_inv_q_count: assert (u_port.u_rd.queue_count <= (TXN_W + 1)'(TXNS));
      a_inv_q_ptr: assert (u_port.u_rd.queue_wr_ptr ==
                           u_port.u_rd.queue_rd_ptr + TXN_W'(u_port.u_rd.queue_count));
      a_inv_lines_owed: assert (lines_owed == queued_lines + split_lines);

      // Split and request registers
      a_inv_split: assert (!u_port.u_rd.split_active ||
                           ((u_port.u_rd.split.lines != '0) &&
                            (u_port.u_rd.split.lines <= 9'd3) &&
                            (7'(u_port.u_rd.split.line[5:0]) +
                             7'(u_port.u_rd.split.lines) <= 7'd64) &&
                            (u_port.u_rd.split.burst == BURST_INCR) &&
                            (u_port.u_rd.split.id < AXI_ID_W'(IDS)) &&
                            !u_port.u_rd.txn_free[u_port.u_rd.split.txn]));
      a_inv_req: assert (!u_port.u_rd.req_valid ||
                         ((u_port.u_rd.req.buf_idx < BUF_W'(LINES)) &&
                          !u_port.u_rd.slot_free[u_port.u_rd.req.buf_idx[LINE_IDX_W-1:0]] &&
                          !owed[u_port.u_rd.req.buf_idx[LINE_IDX_W-1:0]] &&
                          !u_port.u_rob.slot_ready[u_port.u_rd.req.buf_idx[LINE_IDX_W-1:0]] &&
                          (u_port.u_rd.req.op == OP_READ)));

      // Reorder buffer
      a_inv_txn_free: assert (u_port.u_rd.txn_free == ~u_port.u_rob.txn_valid);
      a_inv_out: assert ((u_port.u_rob.out_count <= 2'd2) &&
                         (u_port.u_rob.out_tail == u_port.u_rob.out_head +
                          1'(u_port.u_rob.out_count)));
      a_inv_out_id: assert (((u_port.u_rob.out_count == '0) ||
                             (u_port.u_rob.out_id[u_port.u_rob.out_head] < AXI_ID_W'(IDS))) &&
                            ((u_port.u_rob.out_count < 2'd2) ||
                             (u_port.u_rob.out_id[~u_port.u_rob.out_head] < AXI_ID_W'(IDS))));
      a_inv_seq: assert (!u_port.u_rob.seq_active ||
                         (u_port.u_rob.txn_valid[u_port.u_rob.seq_txn] &&
                          (rank[u_port.u_rob.seq_txn] == '0) &&
                          (u_port.u_rob.seq_left != '0) &&
                          (u_port.u_rob.seq_left <= 9'd4) &&
                          (u_port.u_rob.seq_id == u_port.u_rob.txn_id[u_port.u_rob.seq_txn])));
      a_inv_seq_slot: assert (!(u_port.u_rob.seq_active && !u_port.u_rob.seq_illegal) ||
                              (!owed[u_port.u_rob.seq_slot] &&
                               u_port.u_rob.slot_ready[u_port.u_rob.seq_slot] &&
                               u_port.u_rob.txn_cur_valid[u_port.u_rob.seq_txn] &&
                               (u_port.u_rob.seq_slot ==
                                u_port.u_rob.txn_cur_slot[u_port.u_rob.seq_txn])));
      a_inv_beats_0: assert (beats_owed[0] == beats_held[0]);
      a_inv_beats_1: assert (beats_owed[1] == beats_held[1]);

      // Witness lines
      a_inv_w_queued: assert (!(w_live && w_legal && !w_popped) ||
                              (in_queue[w_qpos] && (w_lines_seen == '0) &&
                               (u_port.u_rd.queue_mem[w_qpos].txn == w_txn) &&
                               (u_port.u_rd.queue_mem[w_qpos].line == w_first_line) &&
                               (u_port.u_rd.queue_mem[w_qpos].lines == 9'(w_lines)) &&
                               (u_port.u_rd.queue_mem[w_qpos].id == AXI_ID_W'(w_id)) &&
                               (w_lines_ahead == lines_before[w_qpos] + split_lines)));
      a_inv_w_split: assert (!(w_live && w_legal && w_popped && !w_split_done) ||
                             (u_port.u_rd.split_active &&
                              (u_port.u_rd.split.txn == w_txn) &&
                              (u_port.u_rd.split.id == AXI_ID_W'(w_id)) &&
                              (u_port.u_rd.split.line == w_first_line +
                               LINE_ADDR_W'(9'(w_lines) - u_port.u_rd.split.lines)) &&
                              (w_lines_ahead <= CNT_W'(1))));
      a_inv_w_split_behind: assert (!(w_live && w_legal && w_popped && !w_split_done &&
                                      (w_lines_ahead != '0)) ||
                                    (u_port.u_rd.req_valid && (w_lines_seen == '0) &&
                                     (u_port.u_rd.split.lines == 9'(w_lines))));
      a_inv_w_split_seen: assert (!(w_live && w_legal && w_popped && !w_split_done &&
                                    (w_lines_ahead == '0)) ||
                                  (9'(w_lines_seen) + u_port.u_rd.split.lines +
                                   9'(u_port.u_rd.req_valid) == 9'(w_lines)));
      a_inv_w_split_done: assert (!(w_live && w_legal && w_split_done) ||
                                  ((w_lines_ahead == '0) &&
                                   (w_issued || !(u_port.u_rd.split_active &&
                                                  (u_port.u_rd.split.txn == w_txn))) &&
                                   ((w_lines_seen == w_lines) ||
                                    ((w_lines_seen + 7'd1 == w_lines) &&
                                     u_port.u_rd.req_valid))));
      a_inv_w_req: assert (!(w_live && w_legal && (w_lines_ahead == '0) &&
                             (w_lines_seen < w_lines) && u_port.u_rd.req_valid) ||
                           ((u_port.u_rd.req.line_addr ==
                             w_first_line + LINE_ADDR_W'(w_lines_seen)) &&
                            (u_port.u_rd.req.axi_id == AXI_ID_W'(w_id))));
      // Witness beats
      a_inv_w_txn: assert (!(w_live && !w_issued) ||
                           (u_port.u_rob.txn_valid[w_txn] &&
                            (u_port.u_rob.txn_id[w_txn] == AXI_ID_W'(w_id)) &&
                            (u_port.u_rob.txn_len[w_txn] == w_len) &&
                            (u_port.u_rob.txn_illegal[w_txn] == !w_legal) &&
                            (9'(w_beats_seen) + 9'(w_out_beats) + w_left_held ==
                             9'(w_len) + 9'd1)));
      a_inv_w_issued: assert (!(w_live && w_issued) ||
                              ((w_out_beats != '0) &&
                               (9'(w_beats_seen) + 9'(w_out_beats) == 9'(w_len) + 9'd1)));
      a_inv_w_ahead: assert (!w_live || (w_beats_ahead == w_ahead_held));
      a_inv_w_idle: assert (w_live || (w_out_beats == '0));
      a_inv_w_started: assert (!(w_live && !w_issued &&
                                 ((w_out_beats != '0) || (w_beats_seen != '0))) ||
                               (rank[w_txn] == '0));
      a_inv_w_out_first: assert (!(w_live && out_valid[1] && out_witness[out_pos[0]] &&
                                   !out_witness[out_pos[1]] &&
                                   (u_port.u_rob.out_id[out_pos[1]] == AXI_ID_W'(w_id))) ||
                                 w_issued);
      a_inv_w_lines: assert (!w_live ||
                             ((w_len <= 8'd3) && (w_first_line[LINE_ADDR_W-1:7] == '0) &&
                              (w_legal ? ((w_lines != '0) && (w_lines <= 7'd3) &&
                                          (7'(w_first_line[5:0]) + w_lines <= 7'd64))
                                       : (w_lines == '0))));
    end
  end

  for (genvar i = 0; i < TXNS; i++) begin : g_queue
    always_comb begin
      if (rst_n && in_queue[i]) begin
        a_inv_q_entry: assert ((u_port.u_rd.queue_mem[i].lines != '0) &&
                               (u_port.u_rd.queue_mem[i].lines <= 9'd3) &&
                               (7'(u_port.u_rd.queue_mem[i].line[5:0]) +
                                7'(u_port.u_rd.queue_mem[i].lines) <= 7'd64) &&
                               (u_port.u_rd.queue_mem[i].burst == BURST_INCR) &&
                               (u_port.u_rd.queue_mem[i].id < AXI_ID_W'(IDS)) &&
                               !u_port.u_rd.txn_free[u_port.u_rd.queue_mem[i].txn] &&
                               !(u_port.u_rd.split_active &&
                                 (u_port.u_rd.split.txn == u_port.u_rd.queue_mem[i].txn)) &&
                               (held_slots[u_port.u_rd.queue_mem[i].txn] == '0) &&
                               (lines_left[u_port.u_rd.queue_mem[i].txn] ==
                                3'(u_port.u_rd.queue_mem[i].lines)) &&
                               !(w_live && w_legal && w_popped && !w_issued &&
                                 (u_port.u_rd.queue_mem[i].txn == w_txn)));
      end
    end

    for (genvar j = i + 1; j < TXNS; j++) begin : g_other
      always_comb begin
        if (rst_n && in_queue[i] && in_queue[j]) begin
          a_inv_q_distinct: assert (u_port.u_rd.queue_mem[i].txn != u_port.u_rd.queue_mem[j].txn);
        end
      end
    end
  end

  for (genvar t = 0; t < TXNS; t++) begin : g_txn
    always_comb begin
      if (rst_n && !u_port.u_rob.txn_valid[t]) begin
        a_inv_txn_idle: assert ((held_slots[t] == '0) && !u_port.u_rob.txn_cur_valid[t]);
      end
      if (rst_n && u_port.u_rob.txn_valid[t]) begin
        a_inv_txn: assert ((u_port.u_rob.txn_id[t] < AXI_ID_W'(IDS)) && !u_port.u_rob.txn_excl[t] &&
                           (u_port.u_rob.txn_left[t] != '0) &&
                           (u_port.u_rob.txn_left[t] <= 9'd4));
        a_inv_lines_left: assert ((u_port.u_rob.txn_size[t] <= 3'd5) &&
                                  (u_port.u_rob.txn_burst[t] == BURST_INCR) &&
                                  (u_port.u_rob.txn_illegal[t]
                                   ? ((lines_left[t] == '0) && (held_slots[t] == '0) &&
                                      (lines_unsplit[t] == '0))
                                   : ((lines_left[t] == lines_span[t]) &&
                                      (lines_left[t] == 3'(held_slots[t]) + lines_unsplit[t]))));
        a_inv_seq_txn: assert (!(u_port.u_rob.seq_active &&
                                 (u_port.u_rob.seq_txn == TXN_W'(t))) ||
                               (!u_port.u_rob.seq_excl &&
                                (u_port.u_rob.seq_size == u_port.u_rob.txn_size[t]) &&
                                (u_port.u_rob.seq_burst == u_port.u_rob.txn_burst[t]) &&
                                (u_port.u_rob.seq_len == u_port.u_rob.txn_len[t]) &&
                                (u_port.u_rob.seq_illegal == u_port.u_rob.txn_illegal[t])));
        a_inv_chain_distinct: assert ((held_slots[t] < 2'd2) ||
                                      ((chain_slot[t][0] != chain_slot[t][1]) &&
                                       ((held_slots[t] < 2'd3) ||
                                        ((chain_slot[t][0] != chain_slot[t][2]) &&
                                         (chain_slot[t][1] != chain_slot[t][2])))));
        a_inv_held: assert (
                            (u_port.u_rob.txn_cur_valid[t] == (held_slots[t] != '0)) &&
                            ((held_slots[t] == '0) ||
                             (chain_slot[t][held_slots[t]-2'd1] ==
                              u_port.u_rob.txn_last_slot[t])));
        a_inv_rank: assert ((rank[t] < open_reads[u_port.u_rob.txn_id[t][0]]) &&
                            (u_port.u_rob.txn_has_pred[t] == (rank[t] != '0)) &&
                            (u_port.u_rob.txn_tail[t] ==
                             (rank[t] + 1'b1 == open_reads[u_port.u_rob.txn_id[t][0]])) &&
                            (u_port.u_rob.txn_succ_valid[t] == !u_port.u_rob.txn_tail[t]));
        if (u_port.u_rob.txn_succ_valid[t]) begin
          a_inv_succ: assert (u_port.u_rob.txn_valid[u_port.u_rob.txn_succ[t]] &&
                              (u_port.u_rob.txn_id[u_port.u_rob.txn_succ[t]] ==
                               u_port.u_rob.txn_id[t]) &&
                              (rank[u_port.u_rob.txn_succ[t]] == rank[t] + 1'b1));
        end
      end
    end

    for (genvar u = t + 1; u < TXNS; u++) begin : g_other
      always_comb begin
        if (rst_n && u_port.u_rob.txn_valid[t] && u_port.u_rob.txn_valid[u] &&
            (u_port.u_rob.txn_id[t] == u_port.u_rob.txn_id[u])) begin
          a_inv_rank_distinct: assert (rank[t] != rank[u]);
        end
      end
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_out
    logic [AXI_LEN_W-1:0] index;

    assign index = w_beats_seen + AXI_LEN_W'((p == 1) && out_witness[out_pos[0]]);

    always_comb begin
      if (rst_n && w_live && out_valid[p] && out_witness[out_pos[p]]) begin
        a_inv_w_out: assert ((u_port.u_rob.out_id[out_pos[p]] == AXI_ID_W'(w_id)) &&
                             (u_port.u_rob.out_last[out_pos[p]] == (index == w_len)) &&
                             (w_legal || (u_port.u_rob.out_resp[out_pos[p]] == RESP_SLVERR)));
      end
    end
  end

`ifndef PORT_ORDER_ONLY
  // ==========================================================================
  // Invariants of the witness data
  // ==========================================================================
  logic [           11:0] w_addr;
  logic [           11:0] w_start;
  logic [            2:0] w_size;
  logic [AXI_LEN_W-1:0]   w_index;
  logic [           11:0] w_index_addr;
  logic [            2:0] w_consumed;
  logic                   w_line_held;
  logic [ LINE_IDX_W-1:0] w_list_slot;
  logic [BEAT_DATA_W-1:0] w_ram_word;
  logic [BEAT_DATA_W-1:0] w_seq_word;

  always_ff @(posedge clk) begin
    if (w_pick) begin
      w_addr  <= araddr[11:0];
      w_start <= ar_start[11:0];
      w_size  <= arsize;
    end
  end

  // Next beat of the witness and its address, from the AXI rules
  always_comb begin
    w_index      = AXI_LEN_W'(9'(w_len) + 9'd1 - w_left_held);
    w_index_addr = (w_index == '0) ? w_addr : w_start + (12'(w_index) << w_size);
    w_consumed   = 3'(w_lines) - lines_left[w_txn];
    w_line_held  = w_live && w_legal && !w_issued && w_slot_known &&
                   (w_consumed <= 3'(w_line));
    w_list_slot  = chain_slot[w_txn][2'(3'(w_line) - w_consumed)];
    w_ram_word   = w_half ? u_port.u_rob.u_odd.g_array.mem[w_slot][BEAT_DATA_W*w_word+:BEAT_DATA_W]
                          : u_port.u_rob.u_even.g_array.mem[w_slot][BEAT_DATA_W*w_word+:BEAT_DATA_W];
    if (u_port.u_rob.line_bypass) begin
      w_seq_word = u_port.u_rob.bypass_data[LINE_HALF*w_half+BEAT_DATA_W*w_word+:BEAT_DATA_W];
    end else if (w_half) begin
      w_seq_word = u_port.u_rob.odd_rdata[BEAT_DATA_W*w_word+:BEAT_DATA_W];
    end else begin
      w_seq_word = u_port.u_rob.even_rdata[BEAT_DATA_W*w_word+:BEAT_DATA_W];
    end
  end

  always_comb begin
    if (rst_n) begin
      a_inv_w_geometry: assert (!w_live ||
                                ((w_first_line[5:0] == w_addr[11:6]) &&
                                 (w_start == (w_addr & ~12'((13'd1 << w_size) - 13'd1))) &&
                                 (w_size <= 3'd5)));
      a_inv_w_consumed: assert (!(w_live && w_legal && !w_issued) ||
                                ((3'(w_lines) >= lines_left[w_txn]) &&
                                 (w_consumed <= 3'(w_lines_seen))));
      a_inv_req_txn: assert (!u_port.u_rd.req_valid ||
                             (u_port.u_rob.txn_valid[req_txn] &&
                              u_port.u_rob.txn_cur_valid[req_txn] &&
                              (u_port.u_rob.txn_last_slot[req_txn] ==
                               u_port.u_rd.req.buf_idx[LINE_IDX_W-1:0]) &&
                              (!(w_live && w_legal && (w_lines_ahead == '0) &&
                                 (w_lines_seen < w_lines)) || (req_txn == w_txn))));
      a_inv_w_seen: assert (!(w_live && w_legal && !w_issued) ||
                            (3'(w_lines_seen) + 3'(u_port.u_rd.req_valid && (w_lines_ahead == '0) &&
                                                   (w_lines_seen < w_lines)) ==
                             w_consumed + 3'(held_slots[w_txn])));
      a_inv_w_known: assert (!(w_live && w_legal) ||
                             ((w_slot_known == (w_lines_seen > w_line)) &&
                              (w_data_known -> w_slot_known)));
      a_inv_w_addr: assert (!(w_live && w_legal && !w_issued) ||
                            ((w_size == u_port.u_rob.txn_size[w_txn]) &&
                             (w_index_addr ==
                              ((u_port.u_rob.seq_active && (u_port.u_rob.seq_txn == w_txn))
                               ? u_port.u_rob.seq_addr : u_port.u_rob.txn_addr[w_txn])) &&
                             (3'(w_index_addr[11:6] - w_first_line[5:0]) == w_consumed)));
      a_inv_w_beat: assert (!w_live || ((w_line == 7'(7'(ar_line_of(w_addr, w_start, w_size,
                                                                   w_beat)) -
                                                    7'(w_first_line[5:0]))) &&
                                        (w_half == ar_half_of(w_addr, w_start, w_size, w_beat))));
      a_inv_w_held: assert (!w_line_held ||
                            ((w_list_slot == w_slot) &&
                             (w_data_known
                              ? (!owed[w_slot] && u_port.u_rob.slot_ready[w_slot] &&
                                 (u_port.u_rob.slot_resp[w_slot] == w_resp) &&
                                 ((w_resp != RESP_OKAY) || (w_ram_word == w_data)))
                              : owed[w_slot])));
      a_inv_w_seq: assert (!(w_line_held && (w_consumed == 3'(w_line)) &&
                             u_port.u_rob.seq_active && (u_port.u_rob.seq_txn == w_txn)) ||
                           (w_data_known && (u_port.u_rob.seq_slot_resp == w_resp) &&
                            ((w_resp != RESP_OKAY) || (w_seq_word == w_data))));
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_out_data
    always_comb begin
      if (rst_n && w_live && w_legal && out_valid[p] && out_witness[out_pos[p]] &&
          (g_out[p].index == w_beat)) begin
        a_inv_w_out_data: assert (w_data_known &&
                                  (u_port.u_rob.out_resp[out_pos[p]] == w_resp) &&
                                  ((w_resp != RESP_OKAY) ||
                                   (u_port.u_rob.out_data[out_pos[p]][BEAT_DATA_W*w_word+:
                                                                      BEAT_DATA_W] == w_data)));
      end
    end
  end
`endif

  for (genvar l = 0; l < LINES; l++) begin : g_slot
    always_comb begin
      if (rst_n) begin
        a_inv_slot_owner: assert ($countones(slot_owner[l]) ==
                                  (u_port.u_rd.slot_free[l] ? 0 : 1));
        a_inv_owed_free: assert (!owed[l] || (!u_port.u_rd.slot_free[l] &&
                                              !u_port.u_rob.slot_ready[l]));
      end
    end
  end
`ifdef PORT_LIVE
  // ==========================================================================
  // Work left before the witness ends
  // ==========================================================================
  // The witness and the reads accepted before it are counted in steps: the
  // pop of a queued burst, the emit, handshake and answer of each line, and
  // the issue and R handshake of each beat. Reads accepted later are left
  // out, so the count never rises, and the cycles they take from the
  // witness are bounded by STALL_MAX.
  localparam int unsigned WORK_W = 8;
  localparam int unsigned BURST_WORK = 1 + 3 * 3 + 2 * 4;
  localparam int unsigned WORK_MAX = OUTSTANDING * BURST_WORK;
  localparam int unsigned LINE_WAIT = 3 * 4 + 3;
  localparam int unsigned PICK_WAIT = (TXNS > 2) ? LINE_WAIT : 0;
  localparam int unsigned WAIT_MAX = LINE_WAIT + PICK_WAIT * (TXNS - 1);
  localparam int unsigned STALL_MAX = WAIT_MAX - 1;
  localparam int unsigned STALL_W = 7;
  localparam int unsigned RESPONSE_BOUND = 1 + WORK_MAX * (STALL_MAX + 1) + STALL_MAX;

  logic [   TXNS-1:0] w_older;
  logic [   TXNS-1:0] relevant;
  logic [        1:0] out_relevant;
  logic [  LINES-1:0] slot_relevant;
  logic               unsplit_relevant;
  logic [ WORK_W-1:0] work;
  logic [ WORK_W-1:0] work_prev;
  logic [ WORK_W-1:0] work_top;
  logic [ WORK_W-1:0] work_top_now;
  logic [STALL_W-1:0] stall;
  logic [STALL_W-1:0] stall_now;
  logic               w_first;
  logic               work_fell;

  always_ff @(posedge clk) begin
    if (w_pick) begin
      for (int t = 0; t < TXNS; t++) begin
        w_older[t] <= u_port.u_rob.txn_valid[t] && !(rob_done && (rob_done_txn == TXN_W'(t)));
      end
    end else if (rob_done) begin
      w_older[rob_done_txn] <= 1'b0;
    end
    if (w_pick) begin
      out_relevant <= '0;
    end else if (u_port.u_rob.out_push) begin
      out_relevant[u_port.u_rob.out_tail] <= relevant[u_port.u_rob.seq_txn];
    end
  end

  always_comb begin
    for (int t = 0; t < TXNS; t++) begin
      relevant[t] = w_live && (w_older[t] || ((TXN_W'(t) == w_txn) && !w_issued));
    end
    unsplit_relevant = u_port.u_rd.split_active && relevant[u_port.u_rd.split.txn];
    for (int i = 0; i < TXNS; i++) begin
      if (in_queue[i] && relevant[u_port.u_rd.queue_mem[i].txn]) unsplit_relevant = 1'b1;
    end
    for (int l = 0; l < LINES; l++) slot_relevant[l] = (slot_owner[l] & relevant) != '0;
  end

  always_comb begin
    work = '0;
    for (int i = 0; i < TXNS; i++) begin
      if (in_queue[i] && relevant[u_port.u_rd.queue_mem[i].txn]) begin
        work = work + WORK_W'(1) + WORK_W'(3) * WORK_W'(u_port.u_rd.queue_mem[i].lines);
      end
    end
    if (u_port.u_rd.split_active && relevant[u_port.u_rd.split.txn]) begin
      work = work + WORK_W'(3) * WORK_W'(u_port.u_rd.split.lines);
    end
    if (u_port.u_rd.req_valid && relevant[req_txn]) work = work + WORK_W'(2);
    for (int l = 0; l < LINES; l++) begin
      if (owed[l] && slot_relevant[l]) work = work + WORK_W'(1);
    end
    for (int t = 0; t < TXNS; t++) begin
      if (relevant[t] && u_port.u_rob.txn_valid[t]) begin
        work = work + WORK_W'(2) * ((u_port.u_rob.seq_active && (u_port.u_rob.seq_txn == TXN_W'(t)))
                                    ? WORK_W'(u_port.u_rob.seq_left)
                                    : WORK_W'(u_port.u_rob.txn_left[t]));
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (out_valid[p] && out_relevant[out_pos[p]]) work = work + WORK_W'(1);
    end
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
  logic               out_full;
  logic [STALL_W-1:0] issue_wait;
  logic [STALL_W-1:0] wait_bound;
  logic               eligible_relevant;

  function automatic logic [STALL_W-1:0] least(logic [STALL_W-1:0] a, logic [STALL_W-1:0] b);
    least = (a < b) ? a : b;
  endfunction

  // With more than two reads the round-robin pointer may pass over other
  // eligible reads before it reaches a counted one, one line each
  logic [TXN_W-1:0] pick_distance;

  always_comb begin
    out_full   = u_port.u_rob.out_count == 2'd2;
    issue_wait = !out_full ? STALL_W'(1) : (rready_low ? STALL_W'(2) : STALL_W'(3));
    eligible_relevant = 1'b0;
    pick_distance = '1;
    for (int t = 0; t < TXNS; t++) begin
      if (relevant[t] && u_port.u_rob.txn_valid[t] && !u_port.u_rob.txn_has_pred[t] &&
          (u_port.u_rob.txn_illegal[t] ||
           (u_port.u_rob.txn_cur_valid[t] &&
            u_port.u_rob.slot_ready[u_port.u_rob.txn_cur_slot[t]])) &&
          !(u_port.u_rob.seq_active && (u_port.u_rob.seq_txn == TXN_W'(t)))) begin
        eligible_relevant = 1'b1;
        if (TXN_W'(TXN_W'(t) - u_port.u_rob.rr_ptr) < pick_distance) begin
          pick_distance = TXN_W'(TXN_W'(t) - u_port.u_rob.rr_ptr);
        end
      end
    end

    wait_bound = '1;

    // R queue
    if (out_valid[0] && out_relevant[out_pos[0]]) begin
      wait_bound = least(wait_bound, STALL_W'(2) - STALL_W'(rready_low));
    end else if (out_valid[1] && out_relevant[out_pos[1]]) begin
      wait_bound = least(wait_bound, STALL_W'(4) - STALL_W'(rready_low));
    end

    // Beat sequencer
    if (u_port.u_rob.seq_active && relevant[u_port.u_rob.seq_txn]) begin
      wait_bound = least(wait_bound, issue_wait);
    end
    if (eligible_relevant && !u_port.u_rob.seq_active) begin
      wait_bound = least(wait_bound, STALL_W'(4) + STALL_W'(PICK_WAIT) * STALL_W'(pick_distance));
    end
    if (eligible_relevant && u_port.u_rob.seq_active && !relevant[u_port.u_rob.seq_txn]) begin
      wait_bound = least(wait_bound, STALL_W'(3) * STALL_W'(u_port.u_rob.seq_left) + issue_wait +
                                     STALL_W'(PICK_WAIT) * STALL_W'(pick_distance));
    end

    // Line answers and requests
    for (int l = 0; l < LINES; l++) begin
      if (owed[l] && slot_relevant[l]) begin
        wait_bound = least(wait_bound, STALL_W'(3) - STALL_W'(owed_age[l]));
      end
    end
    if (u_port.u_rd.req_valid && relevant[req_txn]) begin
      wait_bound = least(wait_bound, STALL_W'(2) - STALL_W'(admit_low));
    end

    // Split register and queue
    if (u_port.u_rd.split_active && relevant[u_port.u_rd.split.txn] && !u_port.u_rd.req_valid &&
        (u_port.u_rd.slot_free != '0)) begin
      wait_bound = least(wait_bound, STALL_W'(1));
    end
    if (!u_port.u_rd.split_active && (u_port.u_rd.queue_count != '0) &&
        relevant[u_port.u_rd.queue_mem[u_port.u_rd.queue_rd_ptr].txn]) begin
      wait_bound = least(wait_bound, STALL_W'(1));
    end
  end

  always_comb begin
    if (rst_n && w_live) begin
      a_live_fall: assert (w_first || (work <= work_prev));
      a_live_top: assert ((work <= work_top_now) && (work_top_now <= WORK_W'(WORK_MAX)));
      a_live_stall: assert (stall_now <= STALL_W'(STALL_MAX));
      a_live_wait: assert (8'(stall_now) + 8'(wait_bound) <= 8'(WAIT_MAX));
      a_live_started: assert (w_age != '0);
      a_live_out: assert (!(out_valid[0] && out_witness[out_pos[0]]) || out_relevant[out_pos[0]]);
      a_live_out_1: assert (!(out_valid[1] && out_witness[out_pos[1]]) || out_relevant[out_pos[1]]);
      a_live_age: assert (16'(w_age) <= 16'd1 + 16'(work_top_now - work) * 16'(WAIT_MAX) +
                                        16'(stall_now));
    end
  end

  // The reads accepted before the witness come ahead of it in the line
  // stream and in the R order of each ID, and only they hold read slots
  // while one of their lines waits to be split.
  always_comb begin
    if (rst_n) begin
      a_live_req: assert (!u_port.u_rd.req_valid ||
                          (u_port.u_rob.txn_valid[req_txn] &&
                           slot_owner[u_port.u_rd.req.buf_idx[LINE_IDX_W-1:0]][req_txn]));
      a_live_stream: assert (!(u_port.u_rd.req_valid && !relevant[req_txn]) || !unsplit_relevant);
      a_live_split: assert (!(u_port.u_rd.split_active && !relevant[u_port.u_rd.split.txn]) ||
                            !unsplit_relevant);
      a_live_split_id: assert (!u_port.u_rd.split_active ||
                               (u_port.u_rd.split.id == u_port.u_rob.txn_id[u_port.u_rd.split.txn]));
    end
  end

  for (genvar t = 0; t < TXNS; t++) begin : g_live_txn
    always_comb begin
      if (rst_n && w_live) begin
        a_live_older: assert (!w_older[t] || (u_port.u_rob.txn_valid[t] &&
                                              !((TXN_W'(t) == w_txn) && !w_issued)));
        a_live_slots: assert (!unsplit_relevant || relevant[t] || (held_slots[t] == '0));
      end
    end

    for (genvar u = 0; u < TXNS; u++) begin : g_other
      if (u != t) begin : g_pair
        always_comb begin
          if (rst_n && u_port.u_rob.txn_valid[t] && u_port.u_rob.txn_valid[u] &&
              (u_port.u_rob.txn_id[t] == u_port.u_rob.txn_id[u]) && (rank[u] < rank[t])) begin
            a_live_pred: assert (!relevant[t] || relevant[u]);
            a_live_split_order: assert ((lines_unsplit[u] == '0) || (held_slots[t] == '0));
          end
        end
      end
    end
  end

  for (genvar i = 0; i < TXNS; i++) begin : g_live_queue
    always_comb begin
      if (rst_n && in_queue[i]) begin
        a_live_queue_id: assert (u_port.u_rd.queue_mem[i].id ==
                                 u_port.u_rob.txn_id[u_port.u_rd.queue_mem[i].txn]);
      end
      if (rst_n && in_queue[i] && u_port.u_rd.split_active &&
          (u_port.u_rd.split.id == u_port.u_rd.queue_mem[i].id)) begin
        a_live_split_rank: assert (rank[u_port.u_rd.split.txn] < rank[u_port.u_rd.queue_mem[i].txn]);
      end
    end

    for (genvar j = 0; j < TXNS; j++) begin : g_other
      if (j != i) begin : g_pair
        always_comb begin
          if (rst_n && in_queue[i] && in_queue[j] &&
              (TXN_W'(TXN_W'(i) - u_port.u_rd.queue_rd_ptr) <
               TXN_W'(TXN_W'(j) - u_port.u_rd.queue_rd_ptr))) begin
            a_live_queue: assert (relevant[u_port.u_rd.queue_mem[i].txn] ||
                                  !relevant[u_port.u_rd.queue_mem[j].txn]);
            a_live_queue_rank: assert ((u_port.u_rd.queue_mem[i].id != u_port.u_rd.queue_mem[j].id) ||
                                       (rank[u_port.u_rd.queue_mem[i].txn] <
                                        rank[u_port.u_rd.queue_mem[j].txn]));
          end
        end
      end
    end
  end

  for (genvar l = 0; l < LINES; l++) begin : g_live_slot
    always_comb begin
      if (rst_n) begin
        a_live_answer: assert (!owed[l] || (owed_age[l] <= 2'(ANSWER_LAT - 1)));
        a_live_held: assert (u_port.u_rd.slot_free[l] || owed[l] || u_port.u_rob.slot_ready[l] ||
                             (u_port.u_rd.req_valid &&
                              (u_port.u_rd.req.buf_idx == BUF_W'(l))));
      end
    end
  end
`endif
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      // No line, beat or slot beyond what the accepted bursts owe
      a_no_extra_line: assert (!req_fire || (lines_owed != '0));
      a_line_slot_free: assert (!req_fire || !owed[rd_req.req.buf_idx]);
      a_r_owed: assert (!r_fire || ((rid < AXI_ID_W'(IDS)) && (beats_owed[rid[0]] != '0)));

      // The witness lines enter admission in order, each once
      a_w_line: assert (!w_line_req ||
                        ((rd_req.req.line_addr == w_first_line + LINE_ADDR_W'(w_lines_seen)) &&
                         (rd_req.req.axi_id == AXI_ID_W'(w_id)) && (rd_req.req.op == OP_READ)));

      // The witness beats leave at their place in the order of the ID
      a_w_last: assert (!w_beat_out || (rlast == (w_beats_seen == w_len)));
      a_w_illegal: assert (!w_beat_out || w_legal || (rresp == RESP_SLVERR));
`ifdef PORT_LIVE
      // The witness ends within RESPONSE_BOUND cycles of its AR handshake
      a_w_bound: assert (!w_live || (w_age <= AGE_W'(RESPONSE_BOUND)));
`endif
`ifndef PORT_ORDER_ONLY
      a_w_data: assert (!(w_beat_out && (w_beats_seen == AXI_LEN_W'(w_beat)) && w_legal) ||
                        (w_data_known &&
                         (rresp == w_resp) &&
                         ((w_resp != RESP_OKAY) ||
                          (rdata[BEAT_DATA_W*w_word+:BEAT_DATA_W] == w_data))));
`endif
    end
  end

  // ==========================================================================
  // Covers
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      c_w_data: cover (w_beat_out && (w_beats_seen == AXI_LEN_W'(w_beat)) && w_legal &&
                       (w_beats_ahead == '0) && (w_resp == RESP_OKAY) && (w_len != '0));
      c_w_behind: cover (w_beat_out && (w_beats_seen == w_len) && w_legal && (w_lines > 7'd1));
      c_other_id_first: cover (w_live && r_fire && (rid != AXI_ID_W'(w_id)) && (w_beats_seen == '0));
    end
  end

endmodule
