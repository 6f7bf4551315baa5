// ============================================================================
// tdmc_port_wbuf.sv : write data buffer with strobes and RMW merge
// ============================================================================
module tdmc_port_wbuf
  import tdmc_pkg::*;
#(
    parameter  int unsigned LINES      = PORT_LINES,
    localparam int unsigned LINE_IDX_W = $clog2(LINES)
) (
    input logic clk,
    input logic rst_n,

    // AXI W beats
    input logic                  beat_write,
    input logic [LINE_IDX_W-1:0] beat_line,
    input logic                  beat_half,
    input logic [AXI_DATA_W-1:0] beat_data,
    input logic [AXI_STRB_W-1:0] beat_strb,

    // Line strobes, written when a line closes
    input logic                  strb_write,
    input logic [LINE_IDX_W-1:0] strb_line,
    input logic [LINE_BYTES-1:0] strb_value,

    // Write path
    input  logic                  rd_en,
    input  logic [LINE_IDX_W-1:0] rd_line,
    output logic [    LINE_W-1:0] rd_data,
    output logic [LINE_BYTES-1:0] rd_strb,
    input  logic                  merge_en,
    input  logic [LINE_IDX_W-1:0] merge_line,
    input  logic [    LINE_W-1:0] merge_data
);

  localparam int unsigned HALF_W = LINE_W / 2;
  localparam int unsigned HALF_BYTES = LINE_BYTES / 2;

  // ==========================================================================
  // Strobes
  // ==========================================================================
  logic [     LINES-1:0][LINE_BYTES-1:0] line_strb;
  logic [LINE_BYTES-1:0]                 merge_mask;

  assign merge_mask = ~line_strb[merge_line];

  // A merged line is complete, so its strobes read back as all ones
  always_ff @(posedge clk) begin
    if (strb_write) line_strb[strb_line] <= strb_value;
    if (merge_en) line_strb[merge_line] <= '1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_strb <= '0;
    end else if (rd_en) begin
      rd_strb <= line_strb[rd_line];
    end
  end

  // ==========================================================================
  // Data halves
  // ==========================================================================
  logic                  even_we;
  logic                  odd_we;
  logic [LINE_IDX_W-1:0] wr_line;
  logic [    HALF_W-1:0] even_wdata;
  logic [    HALF_W-1:0] odd_wdata;
  logic [HALF_BYTES-1:0] even_wmask;
  logic [HALF_BYTES-1:0] odd_wmask;

  always_comb begin
    if (merge_en) begin
      even_we    = 1'b1;
      odd_we     = 1'b1;
      wr_line    = merge_line;
      even_wdata = merge_data[HALF_W-1:0];
      odd_wdata  = merge_data[LINE_W-1:HALF_W];
      even_wmask = merge_mask[HALF_BYTES-1:0];
      odd_wmask  = merge_mask[LINE_BYTES-1:HALF_BYTES];
    end else begin
      even_we    = beat_write && !beat_half;
      odd_we     = beat_write && beat_half;
      wr_line    = beat_line;
      even_wdata = beat_data;
      odd_wdata  = beat_data;
      even_wmask = beat_strb;
      odd_wmask  = beat_strb;
    end
  end

  tdmc_ram_1r1w #(
      .DEPTH(LINES),
      .WIDTH(HALF_W)
  ) u_even (
      .clk  (clk),
      .we   (even_we),
      .waddr(wr_line),
      .wdata(even_wdata),
      .wmask(even_wmask),
      .re   (rd_en),
      .raddr(rd_line),
      .rdata(rd_data[HALF_W-1:0])
  );

  tdmc_ram_1r1w #(
      .DEPTH(LINES),
      .WIDTH(HALF_W)
  ) u_odd (
      .clk  (clk),
      .we   (odd_we),
      .waddr(wr_line),
      .wdata(odd_wdata),
      .wmask(odd_wmask),
      .re   (rd_en),
      .raddr(rd_line),
      .rdata(rd_data[LINE_W-1:HALF_W])
  );

endmodule
