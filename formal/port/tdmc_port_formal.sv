// ============================================================================
// tdmc_port_formal.sv : port front end read order and data proof harness
// ============================================================================
module tdmc_port_formal
  import tdmc_pkg::*;
(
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
    input logic [     BUF_W-1:0] drop_slot,
    input axi_resp_e             drop_code,
    input logic                  fill_valid,
    input logic [     BUF_W-1:0] fill_slot,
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
      .PORT_INDEX(0)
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
  logic [PORT_LINES-1:0] owed;
  logic                  req_fire;

  assign req_fire = rst_n && rd_req.valid && rd_req.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      for (int s = 0; s < PORT_LINES; s++) begin
        if (fill_valid && (fill_slot == BUF_W'(s))) owed[s] <= 1'b0;
        if (drop_valid && (drop_slot == BUF_W'(s))) owed[s] <= 1'b0;
        if (req_fire && (rd_req.req.buf_idx == BUF_W'(s))) owed[s] <= 1'b1;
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
  logic [     BUF_W-1:0] w_slot;
  logic                  w_data_known;
  logic [BEAT_DATA_W-1:0] w_data;
  logic [           1:0] w_resp;
  logic                  w_pick;
  logic                  w_line_req;
  logic                  w_beat_out;

  assign w_pick     = ar_fire && pick && !w_live && !w_done && (9'(pick_beat) <= 9'(arlen));
  assign w_line_req = w_live && req_fire && (w_lines_ahead == '0) && (w_lines_seen < w_lines);
  assign w_beat_out = w_live && r_fire && (rid == AXI_ID_W'(w_id)) && (w_beats_ahead == '0);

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
