// ============================================================================
// tdmc_csr_chk.sv : APB protocol and bridge handshake assertions
// ============================================================================
module tdmc_csr_chk
  import tdmc_pkg::*;
#(
    parameter int unsigned MAX_WAIT = 256
) (
    // APB domain
    input logic                    pclk,
    input logic                    presetn,
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic [  APB_DATA_W-1:0] prdata,
    input logic                    pready,
    input logic                    pslverr,
    input logic                    req,
    input logic                    req_write,
    input logic [  APB_ADDR_W-1:0] req_addr,
    input logic [  APB_DATA_W-1:0] req_wdata,
    input logic [APB_DATA_W/8-1:0] req_strb,
    input logic                    apb_rst,
    input logic                    core_rst_seen,
    input logic                    ack_sync,
    input logic                    core_rst_sync,

    // Core domain
    input logic                  clk,
    input logic                  rst_n,
    input logic                  req_sync,
    input logic                  apb_rst_sync,
    input logic                  core_rst_seen_sync,
    input logic                  ack,
    input logic [APB_DATA_W-1:0] ack_rdata,
    input logic                  ack_err,
    input logic                  core_rst,
    input logic                  acc_valid,
    input logic                  rsp_valid
);

  // ==========================================================================
  // APB master rules
  // ==========================================================================
  property p_enable_in_transfer;
    @(posedge pclk) disable iff (!presetn) penable |-> psel;
  endproperty
  a_enable_in_transfer :
  assert property (p_enable_in_transfer);

  property p_setup_before_access;
    @(posedge pclk) disable iff (!presetn) $rose(
        penable
    ) |-> $past(
        psel && !penable
    );
  endproperty
  a_setup_before_access :
  assert property (p_setup_before_access);

  property p_master_holds;
    @(posedge pclk) disable iff (!presetn) psel && !pready |=> psel && penable && $stable(
        paddr
    ) && $stable(
        pwrite
    ) && $stable(
        pwdata
    ) && $stable(
        pstrb
    );
  endproperty
  a_master_holds :
  assert property (p_master_holds);

  // ==========================================================================
  // APB slave rules
  // ==========================================================================
  property p_ready_in_access;
    @(posedge pclk) disable iff (!presetn) pready |-> psel && penable;
  endproperty
  a_ready_in_access :
  assert property (p_ready_in_access);

  property p_error_with_ready;
    @(posedge pclk) disable iff (!presetn) pslverr |-> pready;
  endproperty
  a_error_with_ready :
  assert property (p_error_with_ready);

  property p_rdata_stable;
    @(posedge pclk) disable iff (!presetn) psel && penable && !pready |=> pready || $stable(
        prdata
    );
  endproperty
  a_rdata_stable :
  assert property (p_rdata_stable);

  // A transfer never waits forever, whatever either reset does
  localparam int unsigned WAIT_W = $clog2(MAX_WAIT + 1);

  logic [WAIT_W-1:0] wait_count;

  always_ff @(posedge pclk) begin
    if (!presetn || !psel || pready) begin
      wait_count <= '0;
    end else if (wait_count != WAIT_W'(MAX_WAIT)) begin
      wait_count <= wait_count + 1'b1;
    end
  end

  property p_wait_bound;
    @(posedge pclk) disable iff (!presetn) wait_count != WAIT_W'(MAX_WAIT);
  endproperty
  a_wait_bound :
  assert property (p_wait_bound);

  // ==========================================================================
  // Request level
  // ==========================================================================
  property p_req_rise;
    @(posedge pclk) disable iff (!presetn) $rose(
        req
    ) |-> $past(
        !ack_sync && !apb_rst && !core_rst_sync && !core_rst_seen && psel
    );
  endproperty
  a_req_rise :
  assert property (p_req_rise);

  property p_req_fall;
    @(posedge pclk) disable iff (!presetn) $fell(
        req
    ) |-> $past(
        ack_sync || core_rst_sync || !presetn || !psel
    );
  endproperty
  a_req_fall :
  assert property (p_req_fall);

  property p_req_payload_stable;
    @(posedge pclk) disable iff (!presetn) req && $past(
        req
    ) |-> $stable(
        req_write
    ) && $stable(
        req_addr
    ) && $stable(
        req_wdata
    ) && $stable(
        req_strb
    );
  endproperty
  a_req_payload_stable :
  assert property (p_req_payload_stable);

  // One request for each APB transfer, and one transfer in flight
  logic req_in_transfer;

  always_ff @(posedge pclk) begin
    if (!presetn || pready) begin
      req_in_transfer <= 1'b0;
    end else if (req) begin
      req_in_transfer <= 1'b1;
    end
  end

  property p_one_request;
    @(posedge pclk) disable iff (!presetn) $rose(
        req
    ) |-> !req_in_transfer;
  endproperty
  a_one_request :
  assert property (p_one_request);

  // ==========================================================================
  // Acknowledge level
  // ==========================================================================
  logic taken;

  always_ff @(posedge clk) begin
    if (!rst_n || !req_sync) begin
      taken <= 1'b0;
    end else if (acc_valid) begin
      taken <= 1'b1;
    end
  end

  property p_one_access_per_request;
    @(posedge clk) disable iff (!rst_n) acc_valid |-> !taken;
  endproperty
  a_one_access_per_request :
  assert property (p_one_access_per_request);

  property p_no_access_in_reset_handshake;
    @(posedge clk) disable iff (!rst_n)
      acc_valid |-> req_sync && !core_rst && !apb_rst_sync && !core_rst_seen_sync;
  endproperty
  a_no_access_in_reset_handshake :
  assert property (p_no_access_in_reset_handshake);

  property p_response_follows;
    @(posedge clk) disable iff (!rst_n) acc_valid |=> rsp_valid;
  endproperty
  a_response_follows :
  assert property (p_response_follows);

  property p_ack_rise;
    @(posedge clk) disable iff (!rst_n) $rose(
        ack
    ) |-> $past(
        rsp_valid
    );
  endproperty
  a_ack_rise :
  assert property (p_ack_rise);

  property p_ack_held;
    @(posedge clk) disable iff (!rst_n) ack && req_sync |=> ack;
  endproperty
  a_ack_held :
  assert property (p_ack_held);

  property p_ack_payload_stable;
    @(posedge clk) disable iff (!rst_n) ack && $past(
        ack
    ) |-> $stable(
        ack_rdata
    ) && $stable(
        ack_err
    );
  endproperty
  a_ack_payload_stable :
  assert property (p_ack_payload_stable);

  // The core reset status stays up until the APB side has answered it or is
  // in its own reset handshake
  property p_core_rst_held;
    @(posedge clk) disable iff (!rst_n) $fell(
        core_rst
    ) |-> $past(
        (core_rst_seen_sync || apb_rst_sync) && !req_sync
    );
  endproperty
  a_core_rst_held :
  assert property (p_core_rst_held);

endmodule
