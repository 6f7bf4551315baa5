// ============================================================================
// tdmc_ram_1r1w.sv : simple dual-port RAM with byte write mask
// ============================================================================
module tdmc_ram_1r1w #(
    parameter int unsigned DEPTH  = 32,
    parameter int unsigned WIDTH  = 256,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,

    input logic               we,
    input logic [ ADDR_W-1:0] waddr,
    input logic [  WIDTH-1:0] wdata,
    input logic [WIDTH/8-1:0] wmask,

    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned BYTES = WIDTH / 8;

  if (WIDTH % 8 != 0) begin : g_width_check
    $error("tdmc_ram_1r1w: WIDTH must be a multiple of 8");
  end

  // ==========================================================================
  // Bit write enables
  // ==========================================================================
  logic [WIDTH-1:0] bit_mask;

  always_comb begin
    for (int b = 0; b < BYTES; b++) begin
      bit_mask[b*8+:8] = {8{wmask[b]}};
    end
  end

`ifdef TDMC_ASAP7_MACROS
  // Arrays above 4,096 bits go to macros, which the flow requires
  localparam bit USE_MACRO = DEPTH * WIDTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef TDMC_ASAP7_MACROS
    // ========================================================================
    // Macro tiles
    // ========================================================================
    localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : ((DEPTH <= 64) ? 64 : 128);
    localparam int unsigned MACRO_WIDTH = (DEPTH <= 32) ? 46 : 64;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [       PAD_W-1:0]            pad_wdata;
    logic [       PAD_W-1:0]            pad_wmask;
    logic [MACRO_ADDR_W-1:0]            macro_waddr;
    logic [MACRO_ADDR_W-1:0]            macro_raddr;
    logic [       ROW_W-1:0]            wrow;
    logic [       ROW_W-1:0]            rrow;
    logic [       ROW_W-1:0]            rrow_q;
    logic [        ROWS-1:0][PAD_W-1:0] row_rdata;

    assign pad_wdata   = PAD_W'(wdata);
    assign pad_wmask   = PAD_W'(bit_mask);
    assign macro_waddr = MACRO_ADDR_W'(waddr);
    assign macro_raddr = MACRO_ADDR_W'(raddr);

    if (ROWS > 1) begin : g_rows
      assign wrow = waddr[ADDR_W-1:MACRO_ADDR_W];
      assign rrow = raddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rrow_q <= rrow;
      end
    end

    assign rdata = row_rdata[rrow_q][WIDTH-1:0];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we && (wrow == ROW_W'(r));
      assign row_re = re && (rrow == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .raddr_in (macro_raddr),
              .ren_in   (row_re),
              .wdata_in (pad_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .waddr_in (macro_waddr),
              .wen_in   (row_we),
              .wmask_in (pad_wmask[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rclk     (clk),
              .wclk     (clk)
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .raddr_in (macro_raddr),
              .ren_in   (row_re),
              .wdata_in (pad_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .waddr_in (macro_waddr),
              .wen_in   (row_we),
              .wmask_in (pad_wmask[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rclk     (clk),
              .wclk     (clk)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .raddr_in (macro_raddr),
              .ren_in   (row_re),
              .wdata_in (pad_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .waddr_in (macro_waddr),
              .wen_in   (row_we),
              .wmask_in (pad_wmask[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rclk     (clk),
              .wclk     (clk)
          );
        end
      end
    end
`endif
  end else begin : g_array
    // ========================================================================
    // Register array
    // ========================================================================
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= (mem[waddr] & ~bit_mask) | (wdata & bit_mask);
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end

endmodule
