// ============================================================================
// fakeregfile_32x46.sv : ASAP7 fakeregfile_32x46 simulation model
// ============================================================================
module fakeregfile_32x46 (
    output logic [45:0] rdata_out,
    input  logic [ 4:0] raddr_in,
    input  logic        ren_in,
    input  logic [45:0] wdata_in,
    input  logic [ 4:0] waddr_in,
    input  logic        wen_in,
    input  logic [45:0] wmask_in,
    input  logic        rclk,
    input  logic        wclk
);

  tdmc_fakeregfile_model #(
      .BITS      (46),
      .WORD_DEPTH(32),
      .ADDR_WIDTH(5)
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
