// ============================================================================
// tdmc_csr_bridge.sv : acknowledge side of the APB bridge
// ============================================================================
module tdmc_csr_bridge
  import tdmc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Request side, from the APB domain
    input logic                    req,
    input logic                    req_write,
    input logic [  APB_ADDR_W-1:0] req_addr,
    input logic [  APB_DATA_W-1:0] req_wdata,
    input logic [APB_DATA_W/8-1:0] req_strb,
    input logic                    apb_rst,
    input logic                    core_rst_seen,

    // Acknowledge side, held stable while ack is high
    output logic                  ack,
    output logic [APB_DATA_W-1:0] ack_rdata,
    output logic                  ack_err,
    output logic                  core_rst,
    output logic                  core_in_reset,
    output logic                  apb_rst_ack,

    // Register file access
    output logic                    acc_valid,
    output logic                    acc_write,
    output logic [  APB_ADDR_W-1:0] acc_addr,
    output logic [  APB_DATA_W-1:0] acc_wdata,
    output logic [APB_DATA_W/8-1:0] acc_strb,
    input  logic                    rsp_valid,
    input  logic [  APB_DATA_W-1:0] rsp_rdata,
    input  logic                    rsp_err
);

  // ==========================================================================
  // APB-domain levels
  // ==========================================================================
  localparam int unsigned LEVELS = 3;

  logic [LEVELS-1:0] levels_sync;
  logic              req_sync;
  logic              apb_rst_sync;
  logic              core_rst_seen_sync;

  tdmc_sync2 #(
      .WIDTH      (LEVELS),
      .RESET_VALUE('0)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({req, apb_rst, core_rst_seen}),
      .q    (levels_sync)
  );

  assign {req_sync, apb_rst_sync, core_rst_seen_sync} = levels_sync;

  // ==========================================================================
  // Request handshake
  // ==========================================================================
  logic busy;
  logic accept;

  assign accept = req_sync && !ack && !busy && !core_rst && !core_rst_seen_sync &&
                  !apb_rst_sync && !apb_rst_ack;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      ack  <= 1'b0;
    end else begin
      if (accept) begin
        busy <= 1'b1;
      end else if (rsp_valid) begin
        busy <= 1'b0;
      end

      if (rsp_valid) begin
        ack <= 1'b1;
      end else if (!req_sync) begin
        ack <= 1'b0;
      end
    end
  end

  // The payload has been stable since before req rose, so it is sampled
  // directly once the synchronized level is seen.
  assign acc_valid = accept;
  assign acc_write = req_write;
  assign acc_addr  = req_addr;
  assign acc_wdata = req_wdata;
  assign acc_strb  = req_strb;

  // Not reset on purpose. The APB side may still be sampling a response
  // whose acknowledge crossed just before a core reset.
  always_ff @(posedge clk) begin
    if (rsp_valid) begin
      ack_rdata <= rsp_rdata;
      ack_err   <= rsp_err;
    end
  end

  // ==========================================================================
  // Reset handshakes
  // ==========================================================================
  // Core reset status: held after rst_n rises until the APB side has dropped
  // its request and acknowledged, so that even a reset shorter than a pclk
  // period ends the access in flight. An APB side in its own reset handshake
  // has no access in flight and takes the place of the acknowledge. That
  // also clears a status decided from an APB side that was never reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_rst      <= 1'b1;
      core_in_reset <= 1'b1;
    end else begin
      core_in_reset <= 1'b0;
      if ((core_rst_seen_sync || apb_rst_sync) && !req_sync) begin
        core_rst <= 1'b0;
      end
    end
  end

  // APB reset: acknowledged once no request is seen and none is in progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_rst_ack <= 1'b0;
    end else if (!apb_rst_sync) begin
      apb_rst_ack <= 1'b0;
    end else if (!req_sync && !ack && !busy) begin
      apb_rst_ack <= 1'b1;
    end
  end

endmodule
