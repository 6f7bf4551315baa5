// ============================================================================
// fakeregfile_64x64.sv : ASAP7 fakeregfile_64x64 simulation model
// ============================================================================
module fakeregfile_64x64 (
    output logic [63:0] rdata_out,
    input  logic [ 5:0] raddr_in,
    input  logic        ren_in,
    input  logic [63:0] wdata_in,
    input  logic [ 5:0] waddr_in,
    input  logic        wen_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        wclk
);

  tdmc_fakeregfile_model #(
      .BITS      (64),
      .WORD_DEPTH(64),
      .ADDR_WIDTH(6)
  ) u_model (
      .rdata_out(rdata_out),
      .raddr_in (raddr_in),
      .ren_in   (ren_in),
      .wdata_in (wdata_in),
      .waddr_in (waddr_in),
      .wen_in   (wen_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .wclk     (wclk)
  );

endmodule
