// ============================================================================
// tdmc_port.sv : AXI4 port front end
// ============================================================================
module tdmc_port
  import tdmc_pkg::*;
#(
    parameter int unsigned PORT_INDEX  = 0,
    parameter int unsigned DROP_WINDOW = 8,
    parameter int unsigned OUTSTANDING = PORT_OUTSTANDING,
    parameter int unsigned LINES       = PORT_LINES
) (
    input logic            clk,
    input logic            rst_n,
          tdmc_cfg_if.unit csr,
    input logic            enable,

    // AXI4 slave
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [ AXI_LEN_W-1:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awlock,
    // AxCACHE, AxPROT and AxREGION do not change how this memory is accessed,
    // and W beats are counted from AxLEN, so WLAST is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           3:0] s_axi_awcache,
    input  logic [           2:0] s_axi_awprot,
    input  logic [           3:0] s_axi_awqos,
    input  logic [           3:0] s_axi_awregion,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,

    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  s_axi_wlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,

    output logic [AXI_ID_W-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,

    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [ AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arlock,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           3:0] s_axi_arcache,
    input  logic [           2:0] s_axi_arprot,
    input  logic [           3:0] s_axi_arqos,
    input  logic [           3:0] s_axi_arregion,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,

    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,

    // Line requests, buffer and read results
    tdmc_line_req_if.requester rd_req,
    tdmc_line_req_if.requester wr_req,
    tdmc_wdata_if.buffer       wdata,
    tdmc_rd_result_if.sink     rd_result
);

  localparam int unsigned TXN_W = $clog2(OUTSTANDING);
  localparam int unsigned LINE_IDX_W = $clog2(LINES);

  // No transfer is accepted while the core is in reset or not initialized
  logic gate;

  assign gate = rst_n && enable;

  // ==========================================================================
  // Read side
  // ==========================================================================
  logic                   ar_accept;
  logic [      TXN_W-1:0] ar_txn;
  logic                   ar_illegal;
  logic                   ar_excl;
  logic                   rd_txn_done;
  logic [      TXN_W-1:0] rd_txn_done_idx;
  logic                   slot_alloc;
  logic [      TXN_W-1:0] slot_alloc_txn;
  logic [ LINE_IDX_W-1:0] slot_alloc_idx;
  logic                   slot_release;
  logic [ LINE_IDX_W-1:0] slot_release_idx;
  logic                   rsv_set;
  logic [   AXI_ID_W-1:0] rsv_id;
  logic [LINE_ADDR_W-2:0] rsv_block;
  logic                   fill_valid;
  logic                   fill_error;
  logic                   rd_drop;
  logic                   r_valid;

  tdmc_port_rd #(
      .TXN_W(TXN_W),
      .LINES(LINES)
  ) u_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .gate            (gate),
      .arid            (s_axi_arid),
      .araddr          (s_axi_araddr),
      .arlen           (s_axi_arlen),
      .arsize          (s_axi_arsize),
      .arburst         (s_axi_arburst),
      .arlock          (s_axi_arlock),
      .arqos           (s_axi_arqos),
      .arvalid         (s_axi_arvalid),
      .arready         (s_axi_arready),
      .ar_accept       (ar_accept),
      .ar_txn          (ar_txn),
      .ar_illegal      (ar_illegal),
      .ar_excl         (ar_excl),
      .txn_done        (rd_txn_done),
      .txn_done_idx    (rd_txn_done_idx),
      .slot_alloc      (slot_alloc),
      .slot_alloc_txn  (slot_alloc_txn),
      .slot_alloc_idx  (slot_alloc_idx),
      .slot_release    (slot_release),
      .slot_release_idx(slot_release_idx),
      .req_valid       (rd_req.valid),
      .req             (rd_req.req),
      .req_ready       (rd_req.ready),
      .rsv_set         (rsv_set),
      .rsv_id          (rsv_id),
      .rsv_block       (rsv_block)
  );

  assign rd_req.excl_ok = 1'b0;
  assign rd_req.backlog = '0;

  assign fill_valid = rd_result.valid && (rd_result.info.tag.src == SRC_W'(PORT_INDEX))
                   && (rd_result.info.tag.op == OP_READ);
  assign fill_error = (rd_result.info.status == RD_UNCORR) || (rd_result.info.status == RD_CONTRA);
  assign rd_drop = rd_req.resp_valid && !rd_req.resp_write;

  tdmc_port_rob #(
      .TXN_W(TXN_W),
      .LINES(LINES)
  ) u_rob (
      .clk             (clk),
      .rst_n           (rst_n),
      .ar_accept       (ar_accept),
      .ar_txn          (ar_txn),
      .ar_id           (s_axi_arid),
      .ar_addr         (s_axi_araddr[11:0]),
      .ar_len          (s_axi_arlen),
      .ar_size         (s_axi_arsize),
      .ar_burst        (s_axi_arburst),
      .ar_excl         (ar_excl),
      .ar_illegal      (ar_illegal),
      .txn_done        (rd_txn_done),
      .txn_done_idx    (rd_txn_done_idx),
      .slot_alloc      (slot_alloc),
      .slot_alloc_txn  (slot_alloc_txn),
      .slot_alloc_idx  (slot_alloc_idx),
      .slot_release    (slot_release),
      .slot_release_idx(slot_release_idx),
      .fill_valid      (fill_valid),
      .fill_slot       (rd_result.info.tag.buf_idx[LINE_IDX_W-1:0]),
      .fill_error      (fill_error),
      .fill_data       (rd_result.data),
      .drop_valid      (rd_drop),
      .drop_slot       (rd_req.resp_buf_idx[LINE_IDX_W-1:0]),
      .drop_code       (rd_req.resp_code),
      .rid             (s_axi_rid),
      .rdata           (s_axi_rdata),
      .rresp           (s_axi_rresp),
      .rlast           (s_axi_rlast),
      .rvalid          (r_valid),
      .rready          (s_axi_rready)
  );

  assign s_axi_rvalid = r_valid && rst_n;

  // ==========================================================================
  // Write side
  // ==========================================================================
  logic                   aw_accept;
  logic [      TXN_W-1:0] aw_txn;
  logic                   aw_illegal;
  logic                   aw_excl;
  logic                   w_done;
  logic [      TXN_W-1:0] w_done_txn;
  logic                   wr_txn_done;
  logic [      TXN_W-1:0] wr_txn_done_idx;
  logic                   line_free_any;
  logic [ LINE_IDX_W-1:0] line_free_idx;
  logic                   line_open;
  logic [ LINE_IDX_W-1:0] line_open_idx;
  logic                   line_close;
  logic [ LINE_IDX_W-1:0] line_close_idx;
  logic [      TXN_W-1:0] line_close_txn;
  logic                   line_close_req;
  logic                   line_close_full;
  logic [ LINE_BYTES-1:0] line_close_strb;
  logic                   beat_write;
  logic [ LINE_IDX_W-1:0] beat_line;
  logic                   beat_half;
  logic [ AXI_STRB_W-1:0] beat_strb;
  logic                   req_fire;
  logic [ LINE_IDX_W-1:0] req_fire_line;
  logic                   req_fire_excl;
  logic                   req_fire_fail;
  logic [   AXI_ID_W-1:0] check_id;
  logic [LINE_ADDR_W-2:0] check_block;
  logic                   check_ok;
  logic                   wr_drop;
  logic                   b_valid;

  tdmc_port_wr #(
      .TXN_W(TXN_W),
      .LINES(LINES)
  ) u_wr (
      .clk            (clk),
      .rst_n          (rst_n),
      .gate           (gate),
      .awid           (s_axi_awid),
      .awaddr         (s_axi_awaddr),
      .awlen          (s_axi_awlen),
      .awsize         (s_axi_awsize),
      .awburst        (s_axi_awburst),
      .awlock         (s_axi_awlock),
      .awqos          (s_axi_awqos),
      .awvalid        (s_axi_awvalid),
      .awready        (s_axi_awready),
      .wstrb          (s_axi_wstrb),
      .wvalid         (s_axi_wvalid),
      .wready         (s_axi_wready),
      .aw_accept      (aw_accept),
      .aw_txn         (aw_txn),
      .aw_illegal     (aw_illegal),
      .aw_excl        (aw_excl),
      .w_done         (w_done),
      .w_done_txn     (w_done_txn),
      .txn_done       (wr_txn_done),
      .txn_done_idx   (wr_txn_done_idx),
      .line_free_any  (line_free_any),
      .line_free_idx  (line_free_idx),
      .merge_busy     (wdata.merge_en),
      .line_open      (line_open),
      .line_open_idx  (line_open_idx),
      .line_close     (line_close),
      .line_close_idx (line_close_idx),
      .line_close_txn (line_close_txn),
      .line_close_req (line_close_req),
      .line_close_full(line_close_full),
      .line_close_strb(line_close_strb),
      .beat_write     (beat_write),
      .beat_line      (beat_line),
      .beat_half      (beat_half),
      .beat_strb      (beat_strb),
      .req_valid      (wr_req.valid),
      .req            (wr_req.req),
      .req_excl_ok    (wr_req.excl_ok),
      .req_backlog    (wr_req.backlog),
      .req_ready      (wr_req.ready),
      .req_fire       (req_fire),
      .req_fire_line  (req_fire_line),
      .req_fire_excl  (req_fire_excl),
      .req_fire_fail  (req_fire_fail),
      .check_id       (check_id),
      .check_block    (check_block),
      .check_ok       (check_ok)
  );

  tdmc_port_wbuf #(
      .LINES(LINES)
  ) u_wbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_write(beat_write),
      .beat_line (beat_line),
      .beat_half (beat_half),
      .beat_data (s_axi_wdata),
      .beat_strb (beat_strb),
      .strb_write(line_close),
      .strb_line (line_close_idx),
      .strb_value(line_close_strb),
      .rd_en     (wdata.rd_en),
      .rd_line   (wdata.rd_line[LINE_IDX_W-1:0]),
      .rd_data   (wdata.rd_data),
      .rd_strb   (wdata.rd_strb),
      .merge_en  (wdata.merge_en),
      .merge_line(wdata.merge_line[LINE_IDX_W-1:0]),
      .merge_data(wdata.merge_data)
  );

  assign wdata.rd_ecc = '0;
  assign wr_drop      = wr_req.resp_valid && wr_req.resp_write;

  tdmc_port_bresp #(
      .TXN_W      (TXN_W),
      .LINES      (LINES),
      .DROP_WINDOW(DROP_WINDOW)
  ) u_bresp (
      .clk            (clk),
      .rst_n          (rst_n),
      .aw_accept      (aw_accept),
      .aw_txn         (aw_txn),
      .aw_id          (s_axi_awid),
      .aw_illegal     (aw_illegal),
      .aw_excl        (aw_excl),
      .w_done         (w_done),
      .w_done_txn     (w_done_txn),
      .txn_done       (wr_txn_done),
      .txn_done_idx   (wr_txn_done_idx),
      .line_free_any  (line_free_any),
      .line_free_idx  (line_free_idx),
      .line_open      (line_open),
      .line_open_idx  (line_open_idx),
      .line_close     (line_close),
      .line_close_idx (line_close_idx),
      .line_close_txn (line_close_txn),
      .line_close_req (line_close_req),
      .line_close_full(line_close_full),
      .req_fire       (req_fire),
      .req_fire_line  (req_fire_line),
      .req_fire_excl  (req_fire_excl),
      .req_fire_fail  (req_fire_fail),
      .drop_valid     (wr_drop),
      .drop_line      (wr_req.resp_buf_idx[LINE_IDX_W-1:0]),
      .drop_code      (wr_req.resp_code),
      .merge_en       (wdata.merge_en),
      .merge_line     (wdata.merge_line[LINE_IDX_W-1:0]),
      .cancel_en      (wdata.cancel_en),
      .cancel_line    (wdata.cancel_line[LINE_IDX_W-1:0]),
      .release_en     (wdata.release_en),
      .release_line   (wdata.release_line[LINE_IDX_W-1:0]),
      .bid            (s_axi_bid),
      .bresp          (s_axi_bresp),
      .bvalid         (b_valid),
      .bready         (s_axi_bready)
  );

  assign s_axi_bvalid = b_valid && rst_n;

  // ==========================================================================
  // Exclusive monitor
  // ==========================================================================
  tdmc_port_excl u_excl (
      .clk          (clk),
      .rst_n        (rst_n),
      .set_valid    (rsv_set),
      .set_id       (rsv_id),
      .set_block    (rsv_block),
      .snoop_a_valid(wr_req.snoop_valid),
      .snoop_a_block(wr_req.snoop_line_addr[LINE_ADDR_W-1:1]),
      .snoop_b_valid(rd_req.snoop_valid),
      .snoop_b_block(rd_req.snoop_line_addr[LINE_ADDR_W-1:1]),
      .check_id     (check_id),
      .check_block  (check_block),
      .check_ok     (check_ok)
  );

endmodule
