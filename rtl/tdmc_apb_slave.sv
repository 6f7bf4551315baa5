// ============================================================================
// tdmc_apb_slave.sv : APB4 slave and request side of the bridge
// ============================================================================
module tdmc_apb_slave
  import tdmc_pkg::*;
(
    input logic pclk,
    input logic presetn,

    // APB4 slave
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic                    psel,
    // The access starts in the setup phase, so PENABLE is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                    penable,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    pwrite,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    // Request side, held stable while req is high
    output logic                    req,
    output logic                    req_write,
    output logic [  APB_ADDR_W-1:0] req_addr,
    output logic [  APB_DATA_W-1:0] req_wdata,
    output logic [APB_DATA_W/8-1:0] req_strb,
    output logic                    apb_rst,
    output logic                    core_rst_seen,

    // Acknowledge side, from the core domain
    input logic                  ack,
    input logic [APB_DATA_W-1:0] ack_rdata,
    input logic                  ack_err,
    input logic                  core_rst,
    input logic                  core_in_reset,
    input logic                  apb_rst_ack
);

  // ==========================================================================
  // Core-domain levels
  // ==========================================================================
  localparam int unsigned LEVELS = 4;

  logic [LEVELS-1:0] levels_sync;
  logic              ack_sync;
  logic              core_rst_sync;
  logic              core_in_reset_sync;
  logic              apb_rst_ack_sync;

  tdmc_sync2 #(
      .WIDTH      (LEVELS),
      .RESET_VALUE('0)
  ) u_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .d    ({ack, core_rst, core_in_reset, apb_rst_ack}),
      .q    (levels_sync)
  );

  assign {ack_sync, core_rst_sync, core_in_reset_sync, apb_rst_ack_sync} = levels_sync;

  // ==========================================================================
  // Access state
  // ==========================================================================
  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_WAIT = 2'd1,
    ST_RESP = 2'd2
  } state_e;

  // An access that finds the core in reset waits this many cycles before it
  // ends with PSLVERR, so that an access starting just after rst_n rises
  // sees the synchronized reset bit fall and completes normally.
  localparam int unsigned RESET_WAIT = 8;
  localparam int unsigned RESET_WAIT_W = $clog2(RESET_WAIT + 1);

  state_e                    state_q;
  logic                      link_ready;
  logic   [RESET_WAIT_W-1:0] reset_wait_q;
  logic                      reset_wait_done;

  assign reset_wait_done = reset_wait_q == RESET_WAIT_W'(RESET_WAIT);

  always_ff @(posedge pclk) begin
    if (!presetn || state_q != ST_IDLE || !psel || !core_in_reset_sync) begin
      reset_wait_q <= '0;
    end else if (!reset_wait_done) begin
      reset_wait_q <= reset_wait_q + 1'b1;
    end
  end

  // A new request needs both handshakes idle and both reset handshakes done
  assign link_ready = !apb_rst && !apb_rst_ack_sync && !ack_sync && !core_rst_sync &&
                      !core_rst_seen && !core_in_reset_sync;

  always_ff @(posedge pclk) begin
    if (!presetn) begin
      state_q <= ST_IDLE;
      req     <= 1'b0;
      pready  <= 1'b0;
      pslverr <= 1'b0;
    end else begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      unique case (state_q)
        ST_IDLE: begin
          if (psel) begin
            if (core_in_reset_sync && reset_wait_done) begin
              state_q <= ST_RESP;
              pready  <= 1'b1;
              pslverr <= 1'b1;
            end else if (link_ready) begin
              state_q <= ST_WAIT;
              req     <= 1'b1;
            end
          end
        end
        ST_WAIT: begin
          // The core reset status wins over an acknowledge seen in the same
          // cycle, because the core registers have been reset behind it.
          if (core_rst_sync) begin
            state_q <= ST_RESP;
            req     <= 1'b0;
            pready  <= 1'b1;
            pslverr <= 1'b1;
          end else if (ack_sync) begin
            state_q <= ST_RESP;
            req     <= 1'b0;
            pready  <= 1'b1;
            pslverr <= ack_err;
          end
        end
        default: state_q <= ST_IDLE;
      endcase

      // The request is dropped whenever PSEL is low. An APB side that has not
      // been reset yet holds arbitrary state, and on an idle bus it then shows
      // the core no request to act on.
      if (!psel) begin
        req <= 1'b0;
      end
    end
  end

  // Read data is loaded only with a normal read response
  always_ff @(posedge pclk) begin
    if (!presetn) begin
      prdata <= '0;
    end else if (state_q == ST_WAIT && !core_rst_sync && ack_sync && !req_write) begin
      prdata <= ack_rdata;
    end else if (state_q == ST_RESP) begin
      prdata <= '0;
    end
  end

  // ==========================================================================
  // Request payload
  // ==========================================================================
  // Not reset on purpose. After an APB reset the core side may still take a
  // request that was raised before it, and must then see the same payload.
  always_ff @(posedge pclk) begin
    if (state_q == ST_IDLE && psel && link_ready && !core_in_reset_sync) begin
      req_write <= pwrite;
      req_addr  <= paddr;
      req_wdata <= pwdata;
      req_strb  <= pstrb;
    end
  end

  // ==========================================================================
  // Reset handshakes
  // ==========================================================================
  // Own reset: held until the core side has seen it and left its request
  // handling, so that a request raised before the reset is never mixed with
  // a new one.
  always_ff @(posedge pclk) begin
    if (!presetn) begin
      apb_rst <= 1'b1;
    end else if (apb_rst_ack_sync) begin
      apb_rst <= 1'b0;
    end
  end

  // Core reset: acknowledged once the pending request has been dropped
  always_ff @(posedge pclk) begin
    if (!presetn) begin
      core_rst_seen <= 1'b0;
    end else if (!core_rst_sync) begin
      core_rst_seen <= 1'b0;
    end else if (!req) begin
      core_rst_seen <= 1'b1;
    end
  end

endmodule
