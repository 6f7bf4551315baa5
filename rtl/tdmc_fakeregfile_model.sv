// ============================================================================
// tdmc_fakeregfile_model.sv : simulation model of the ASAP7 fakeregfile
// ============================================================================
// The pins follow the macro LEF. wmask_in is a per-bit write enable and
// rdata_out holds its value in cycles without a read.
module tdmc_fakeregfile_model #(
    parameter int unsigned BITS       = 46,
    parameter int unsigned WORD_DEPTH = 32,
    parameter int unsigned ADDR_WIDTH = 5
) (
    output logic [      BITS-1:0] rdata_out,
    input  logic [ADDR_WIDTH-1:0] raddr_in,
    input  logic                  ren_in,
    input  logic [      BITS-1:0] wdata_in,
    input  logic [ADDR_WIDTH-1:0] waddr_in,
    input  logic                  wen_in,
    input  logic [      BITS-1:0] wmask_in,
    input  logic                  rclk,
    input  logic                  wclk
);

  logic [BITS-1:0] mem[WORD_DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
