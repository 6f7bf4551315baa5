// ============================================================================
// tdmc_port_rd.sv : AR intake, burst split and read slot allocation
// ============================================================================
module tdmc_port_rd
  import tdmc_pkg::*;
#(
    parameter  int unsigned TXN_W      = 4,
    parameter  int unsigned LINES      = PORT_LINES,
    localparam int unsigned LINE_IDX_W = $clog2(LINES)
) (
    input logic clk,
    input logic rst_n,
    input logic gate,

    // AR channel
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [ AXI_LEN_W-1:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic                  arlock,
    input  logic [           3:0] arqos,
    input  logic                  arvalid,
    output logic                  arready,

    // Transaction registration toward the reorder buffer
    output logic             ar_accept,
    output logic [TXN_W-1:0] ar_txn,
    output logic             ar_illegal,
    output logic             ar_excl,
    input  logic             txn_done,
    input  logic [TXN_W-1:0] txn_done_idx,

    // Read buffer slots
    output logic                  slot_alloc,
    output logic [     TXN_W-1:0] slot_alloc_txn,
    output logic [LINE_IDX_W-1:0] slot_alloc_idx,
    input  logic                  slot_release,
    input  logic [LINE_IDX_W-1:0] slot_release_idx,

    // Line requests
    output logic      req_valid,
    output line_req_t req,
    input  logic      req_ready,

    // Exclusive reservation
    output logic                   rsv_set,
    output logic [   AXI_ID_W-1:0] rsv_id,
    output logic [LINE_ADDR_W-2:0] rsv_block
);

  localparam int unsigned TXNS = 1 << TXN_W;
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_WRAP = 2'b10;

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

  function automatic logic [LINE_IDX_W-1:0] first_slot(logic [LINES-1:0] mask);
    first_slot = '0;
    for (int i = LINES - 1; i >= 0; i--) begin
      if (mask[i]) first_slot = LINE_IDX_W'(i);
    end
  endfunction

  function automatic logic [TXN_W-1:0] first_txn(logic [TXNS-1:0] mask);
    first_txn = '0;
    for (int i = TXNS - 1; i >= 0; i--) begin
      if (mask[i]) first_txn = TXN_W'(i);
    end
  endfunction

  // ==========================================================================
  // AR intake
  // ==========================================================================
  logic [TXNS-1:0] txn_free;
  logic            ar_fire;
  logic [     8:0] ar_lines;
  logic [     2:0] ar_wrap_lines;

  tdmc_port_burst u_burst (
      .addr      (araddr[11:0]),
      .len       (arlen),
      .size      (arsize),
      .burst     (arburst),
      .lock      (arlock),
      .illegal   (ar_illegal),
      .excl      (ar_excl),
      .lines     (ar_lines),
      .wrap_lines(ar_wrap_lines)
  );

  assign arready   = gate && (txn_free != '0);
  assign ar_fire   = arvalid && arready;
  assign ar_accept = ar_fire;
  assign ar_txn    = first_txn(txn_free);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      txn_free <= '1;
    end else begin
      if (txn_done) txn_free[txn_done_idx] <= 1'b1;
      if (ar_fire) txn_free[ar_txn] <= 1'b0;
    end
  end

  // ==========================================================================
  // Split queue, legal bursts in AR order
  // ==========================================================================
  split_t             queue_mem    [TXNS];
  logic   [TXN_W-1:0] queue_wr_ptr;
  logic   [TXN_W-1:0] queue_rd_ptr;
  logic   [  TXN_W:0] queue_count;
  logic               queue_push;
  logic               queue_pop;
  split_t             queue_head;

  assign queue_push = ar_fire && !ar_illegal;
  assign queue_head = queue_mem[queue_rd_ptr];

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_mem[queue_wr_ptr] <= '{
          txn: ar_txn,
          line: araddr[AXI_ADDR_W-1:LINE_OFS_W],
          lines: ar_lines,
          wrap_lines: ar_wrap_lines,
          burst: arburst,
          id: arid,
          qos: arqos,
          excl: ar_excl
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_wr_ptr <= '0;
      queue_rd_ptr <= '0;
      queue_count  <= '0;
    end else begin
      if (queue_push) queue_wr_ptr <= queue_wr_ptr + 1'b1;
      if (queue_pop) queue_rd_ptr <= queue_rd_ptr + 1'b1;
      queue_count <= queue_count + (TXN_W + 1)'(queue_push) - (TXN_W + 1)'(queue_pop);
    end
  end

  // ==========================================================================
  // Line split
  // ==========================================================================
  logic                     split_active;
  split_t                   split;
  logic                     split_first;
  logic   [      LINES-1:0] slot_free;
  logic                     out_open;
  logic                     split_emit;
  logic                     split_last;
  logic   [LINE_ADDR_W-1:0] split_next_line;
  logic   [            5:0] line_inc;
  logic   [            5:0] wrap_mask;

  assign out_open   = !req_valid || req_ready;
  assign split_emit = split_active && out_open && (slot_free != '0);
  assign split_last = split.lines == 9'd1;
  assign queue_pop  = (queue_count != '0) && (!split_active || (split_emit && split_last));

  always_comb begin
    line_inc        = split.line[5:0] + 6'd1;
    wrap_mask       = 6'(split.wrap_lines);
    split_next_line = split.line;
    if (split.burst == BURST_WRAP) begin
      split_next_line[5:0] = (split.line[5:0] & ~wrap_mask) | (line_inc & wrap_mask);
    end else if (split.burst != BURST_FIXED) begin
      split_next_line[5:0] = line_inc;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_active <= 1'b0;
      split        <= '0;
      split_first  <= 1'b0;
    end else if (queue_pop) begin
      split_active <= 1'b1;
      split        <= queue_head;
      split_first  <= 1'b1;
    end else if (split_emit) begin
      split_active <= !split_last;
      split.line   <= split_next_line;
      split.lines  <= split.lines - 9'd1;
      split_first  <= 1'b0;
    end
  end

  // ==========================================================================
  // Slot allocation
  // ==========================================================================
  assign slot_alloc     = split_emit;
  assign slot_alloc_txn = split.txn;
  assign slot_alloc_idx = first_slot(slot_free);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_free <= '1;
    end else begin
      if (slot_release) slot_free[slot_release_idx] <= 1'b1;
      if (slot_alloc) slot_free[slot_alloc_idx] <= 1'b0;
    end
  end

  // ==========================================================================
  // Request register
  // ==========================================================================
  logic req_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req       <= '0;
      req_first <= 1'b0;
    end else if (split_emit) begin
      req_valid     <= 1'b1;
      req.op        <= OP_READ;
      req.line_addr <= split.line;
      req.buf_idx   <= BUF_W'(slot_alloc_idx);
      req.axi_id    <= split.id;
      req.qos       <= split.qos;
      req.excl      <= split.excl;
      req.lock      <= 1'b0;
      req_first     <= split_first;
    end else if (req_ready) begin
      req_valid <= 1'b0;
    end
  end

  assign rsv_set   = req_valid && req_ready && req_first && req.excl;
  assign rsv_id    = req.axi_id;
  assign rsv_block = req.line_addr[LINE_ADDR_W-1:1];

endmodule
