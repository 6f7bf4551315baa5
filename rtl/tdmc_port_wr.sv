// ============================================================================
// tdmc_port_wr.sv : AW intake, W accept and write line stream
// ============================================================================
module tdmc_port_wr
  import tdmc_pkg::*;
#(
    parameter  int unsigned TXN_W      = 4,
    parameter  int unsigned LINES      = PORT_LINES,
    parameter  int unsigned LINE_QUEUE = 4,
    localparam int unsigned LINE_IDX_W = $clog2(LINES)
) (
    input logic clk,
    input logic rst_n,
    input logic gate,

    // AW channel
    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [ AXI_LEN_W-1:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic                  awlock,
    input  logic [           3:0] awqos,
    input  logic                  awvalid,
    output logic                  awready,

    // W channel
    input  logic [AXI_STRB_W-1:0] wstrb,
    input  logic                  wvalid,
    output logic                  wready,

    // Transaction events toward B completion
    output logic             aw_accept,
    output logic [TXN_W-1:0] aw_txn,
    output logic             aw_illegal,
    output logic             aw_excl,
    output logic             w_done,
    output logic [TXN_W-1:0] w_done_txn,
    input  logic             txn_done,
    input  logic [TXN_W-1:0] txn_done_idx,

    // Write buffer lines
    input  logic                  line_free_any,
    input  logic [LINE_IDX_W-1:0] line_free_idx,
    input  logic                  merge_busy,
    output logic                  line_open,
    output logic [LINE_IDX_W-1:0] line_open_idx,
    output logic                  line_close,
    output logic [LINE_IDX_W-1:0] line_close_idx,
    output logic [     TXN_W-1:0] line_close_txn,
    output logic                  line_close_req,
    output logic                  line_close_full,
    output logic [LINE_BYTES-1:0] line_close_strb,
    output logic                  beat_write,
    output logic [LINE_IDX_W-1:0] beat_line,
    output logic                  beat_half,
    output logic [AXI_STRB_W-1:0] beat_strb,

    // Line requests
    output logic                       req_valid,
    output line_req_t                  req,
    output logic                       req_excl_ok,
    output logic      [       BUF_W:0] req_backlog,
    input  logic                       req_ready,
    output logic                       req_fire,
    output logic      [LINE_IDX_W-1:0] req_fire_line,
    output logic                       req_fire_excl,
    output logic                       req_fire_fail,

    // Exclusive check of the head line
    output logic [   AXI_ID_W-1:0] check_id,
    output logic [LINE_ADDR_W-2:0] check_block,
    input  logic                   check_ok
);

  localparam int unsigned TXNS = 1 << TXN_W;
  localparam int unsigned LQ_W = $clog2(LINE_QUEUE);
  localparam int unsigned HALF_W = AXI_STRB_W;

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

  function automatic logic [TXN_W-1:0] first_txn(logic [TXNS-1:0] mask);
    first_txn = '0;
    for (int i = TXNS - 1; i >= 0; i--) begin
      if (mask[i]) first_txn = TXN_W'(i);
    end
  endfunction

  // ==========================================================================
  // AW intake
  // ==========================================================================
  logic [TXNS-1:0] txn_free;
  logic            aw_fire;
  logic [     8:0] aw_lines_unused;
  logic [     2:0] aw_wrap_unused;

  tdmc_port_burst u_burst (
      .addr      (awaddr[11:0]),
      .len       (awlen),
      .size      (awsize),
      .burst     (awburst),
      .lock      (awlock),
      .illegal   (aw_illegal),
      .excl      (aw_excl),
      .lines     (aw_lines_unused),
      .wrap_lines(aw_wrap_unused)
  );

  assign awready   = gate && (txn_free != '0);
  assign aw_fire   = awvalid && awready;
  assign aw_accept = aw_fire;
  assign aw_txn    = first_txn(txn_free);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      txn_free <= '1;
    end else begin
      if (txn_done) txn_free[txn_done_idx] <= 1'b1;
      if (aw_fire) txn_free[aw_txn] <= 1'b0;
    end
  end

  // ==========================================================================
  // Burst queue in AW order
  // ==========================================================================
  burst_t             bq_mem    [TXNS];
  logic   [TXN_W-1:0] bq_wr_ptr;
  logic   [TXN_W-1:0] bq_rd_ptr;
  logic   [  TXN_W:0] bq_count;
  logic               bq_pop;

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      bq_mem[bq_wr_ptr] <= '{
          txn: aw_txn,
          addr: awaddr,
          len: awlen,
          size: awsize,
          burst: awburst,
          id: awid,
          qos: awqos,
          excl: aw_excl,
          illegal: aw_illegal
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bq_wr_ptr <= '0;
      bq_rd_ptr <= '0;
      bq_count  <= '0;
    end else begin
      if (aw_fire) bq_wr_ptr <= bq_wr_ptr + 1'b1;
      if (bq_pop) bq_rd_ptr <= bq_rd_ptr + 1'b1;
      bq_count <= bq_count + (TXN_W + 1)'(aw_fire) - (TXN_W + 1)'(bq_pop);
    end
  end

  // ==========================================================================
  // W beat sequencer
  // ==========================================================================
  logic                    w_active;
  burst_t                  w_burst;
  logic   [          11:0] w_addr;
  logic   [           8:0] w_left;
  logic                    w_pushed;
  logic                    w_open;
  logic   [LINE_IDX_W-1:0] w_buf;
  logic   [LINE_BYTES-1:0] w_strb;

  logic   [          11:0] w_next_addr;
  logic                    w_new_line;
  logic                    w_last;
  logic                    w_line_end;
  logic                    w_need_line;
  logic                    w_fire;
  logic                    lq_space;
  logic   [AXI_STRB_W-1:0] lane_mask;
  logic   [           4:0] size_low;
  logic   [           5:0] size_bytes;
  logic   [           5:0] lane_end;
  logic   [LINE_BYTES-1:0] line_strb;

  tdmc_port_step u_step (
      .addr     (w_addr),
      .len      (w_burst.len),
      .size     (w_burst.size),
      .burst    (w_burst.burst),
      .next_addr(w_next_addr),
      .new_line (w_new_line)
  );

  assign w_last = w_left == 9'd1;
  assign w_line_end = w_last || w_new_line;
  assign w_need_line = !w_burst.illegal && !w_open;

  // Merge writes take both buffer halves, so W waits for that cycle
  assign wready = gate && w_active && !merge_busy
               && (!w_need_line || line_free_any)
               && (w_burst.illegal || !w_line_end || lq_space);
  assign w_fire = wvalid && wready;
  assign bq_pop = (bq_count != '0) && (!w_active || (w_fire && w_last));

  // Lanes of the beat, from its address up to the next size boundary
  always_comb begin
    size_bytes = 6'd1 << w_burst.size;
    size_low   = 5'(size_bytes - 6'd1);
    lane_end   = {1'b0, w_addr[4:0] & ~size_low} + size_bytes;
    for (int i = 0; i < AXI_STRB_W; i++) begin
      lane_mask[i] = (5'(i) >= w_addr[4:0]) && (6'(i) < lane_end);
    end
    beat_strb = wstrb & lane_mask;
    line_strb = w_open ? w_strb : '0;
    if (w_addr[5]) begin
      line_strb[LINE_BYTES-1:HALF_W] = line_strb[LINE_BYTES-1:HALF_W] | beat_strb;
    end else begin
      line_strb[HALF_W-1:0] = line_strb[HALF_W-1:0] | beat_strb;
    end
  end

  assign beat_write      = w_fire && !w_burst.illegal;
  assign beat_line       = w_need_line ? line_free_idx : w_buf;
  assign beat_half       = w_addr[5];
  assign line_open       = beat_write && w_need_line;
  assign line_open_idx   = line_free_idx;
  assign line_close      = beat_write && w_line_end;
  assign line_close_idx  = beat_line;
  assign line_close_txn  = w_burst.txn;
  assign line_close_req  = line_strb != '0;
  assign line_close_full = line_strb == '1;
  assign line_close_strb = line_strb;
  assign w_done          = w_fire && w_last;
  assign w_done_txn      = w_burst.txn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_active <= 1'b0;
      w_burst  <= '0;
      w_addr   <= '0;
      w_left   <= '0;
      w_pushed <= 1'b0;
      w_open   <= 1'b0;
      w_buf    <= '0;
      w_strb   <= '0;
    end else begin
      if (w_fire) begin
        w_addr <= w_next_addr;
        w_left <= w_left - 9'd1;
        if (line_close) begin
          w_open <= 1'b0;
          if (line_close_req) w_pushed <= 1'b1;
        end else if (beat_write) begin
          w_open <= 1'b1;
          w_buf  <= beat_line;
          w_strb <= line_strb;
        end
      end

      if (bq_pop) begin
        w_active <= 1'b1;
        w_burst  <= bq_mem[bq_rd_ptr];
        w_addr   <= bq_mem[bq_rd_ptr].addr[11:0];
        w_left   <= 9'(bq_mem[bq_rd_ptr].len) + 9'd1;
        w_pushed <= 1'b0;
        w_open   <= 1'b0;
      end else if (w_fire && w_last) begin
        w_active <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // W completion per transaction, for exclusive bursts
  // ==========================================================================
  logic [TXNS-1:0] txn_wdone;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      txn_wdone <= '0;
    end else begin
      if (w_done) txn_wdone[w_done_txn] <= 1'b1;
      if (aw_fire) txn_wdone[aw_txn] <= 1'b0;
    end
  end

  // ==========================================================================
  // Line queue
  // ==========================================================================
  wline_t             lq_mem        [LINE_QUEUE];
  logic   [ LQ_W-1:0] lq_wr_ptr;
  logic   [ LQ_W-1:0] lq_rd_ptr;
  logic   [   LQ_W:0] lq_count;
  logic               lq_push;
  wline_t             lq_head;
  logic   [TXN_W-1:0] lq_second_txn;

  assign lq_space = lq_count != (LQ_W + 1)'(LINE_QUEUE);
  assign lq_push = line_close && line_close_req;
  assign lq_head = lq_mem[lq_rd_ptr];
  assign lq_second_txn = lq_mem[lq_rd_ptr+1'b1].txn;

  always_ff @(posedge clk) begin
    if (lq_push) begin
      lq_mem[lq_wr_ptr] <= '{
          txn: w_burst.txn,
          buf_idx: beat_line,
          line: {w_burst.addr[AXI_ADDR_W-1:12], w_addr[11:LINE_OFS_W]},
          full: line_close_full,
          id: w_burst.id,
          qos: w_burst.qos,
          excl: w_burst.excl,
          first: !w_pushed
      };
    end
  end

  // Full lines of the queue, offered to the write-drain watermark
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_backlog <= '0;
    end else begin
      req_backlog <= req_backlog + (BUF_W + 1)'(lq_push && line_close_full) -
          (BUF_W + 1)'(req_fire && lq_head.full);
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
  // Request presentation
  // ==========================================================================
  // An exclusive burst waits for all of its W data, so the lock bit of its
  // first line can see whether a second line follows.
  logic excl_pass;
  logic head_lock;

  assign head_lock = lq_head.excl && (lq_count > (LQ_W + 1)'(1)) && (lq_second_txn == lq_head.txn);

  always_comb begin
    req_valid     = (lq_count != '0) && (!lq_head.excl || txn_wdone[lq_head.txn]);
    req.op        = lq_head.full ? OP_WRITE : OP_PWRITE;
    req.line_addr = lq_head.line;
    req.buf_idx   = BUF_W'(lq_head.buf_idx);
    req.axi_id    = lq_head.id;
    req.qos       = lq_head.qos;
    req.excl      = lq_head.excl;
    req.lock      = head_lock;
  end

  assign check_id      = lq_head.id;
  assign check_block   = lq_head.line[LINE_ADDR_W-1:1];
  assign req_excl_ok   = lq_head.excl && (lq_head.first ? check_ok : excl_pass);
  assign req_fire      = req_valid && req_ready;
  assign req_fire_line = lq_head.buf_idx;
  assign req_fire_excl = lq_head.excl;
  assign req_fire_fail = lq_head.excl && !req_excl_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      excl_pass <= 1'b0;
    end else if (req_fire && lq_head.excl && lq_head.first) begin
      excl_pass <= check_ok;
    end
  end

endmodule
