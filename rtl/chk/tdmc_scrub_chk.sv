// ============================================================================
// tdmc_scrub_chk.sv : scrubber request and slot assertions
// ============================================================================
module tdmc_scrub_chk
  import tdmc_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        req_valid,
    input logic                        req_ready,
    input line_req_t                   req_payload,
    input logic                        resp_valid,
    input logic      [      BUF_W-1:0] resp_buf_idx,
    input logic                        rd_en,
    input logic      [      BUF_W-1:0] rd_line,
    input logic                        release_en,
    input logic      [      BUF_W-1:0] release_line,
    input logic                        cancel_en,
    input logic      [SCRUB_LINES-1:0] slot_busy,
    input logic      [SCRUB_LINES-1:0] slot_held,
    input logic                        result_hit,
    input logic      [      BUF_W-1:0] result_buf_idx
);

  localparam int unsigned SLOT_W = $clog2(SCRUB_LINES);

  function automatic logic in_state(logic [BUF_W-1:0] index, logic [SCRUB_LINES-1:0] state);
    return 32'(index) < SCRUB_LINES && state[index[SLOT_W-1:0]];
  endfunction

  // ==========================================================================
  // Request rules
  // ==========================================================================
  property p_req_held;
    @(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid && $stable(
        req_payload
    );
  endproperty
  a_req_held :
  assert property (p_req_held);

  property p_req_form;
    @(posedge clk) disable iff (!rst_n)
      req_valid |-> req_payload.op == OP_SCRUB && !req_payload.excl && !req_payload.lock &&
                    req_payload.qos == '0;
  endproperty
  a_req_form :
  assert property (p_req_form);

  // ==========================================================================
  // Slot accounting
  // ==========================================================================
  property p_slot_one_state;
    @(posedge clk) disable iff (!rst_n) (slot_busy & slot_held) == '0;
  endproperty
  a_slot_one_state :
  assert property (p_slot_one_state);

  property p_req_slot_reserved;
    @(posedge clk) disable iff (!rst_n) req_valid |-> in_state(
        req_payload.buf_idx, slot_busy
    );
  endproperty
  a_req_slot_reserved :
  assert property (p_req_slot_reserved);

  property p_result_to_busy_slot;
    @(posedge clk) disable iff (!rst_n) result_hit |-> in_state(
        result_buf_idx, slot_busy
    );
  endproperty
  a_result_to_busy_slot :
  assert property (p_result_to_busy_slot);

  property p_drop_to_busy_slot;
    @(posedge clk) disable iff (!rst_n) resp_valid |-> in_state(
        resp_buf_idx, slot_busy
    );
  endproperty
  a_drop_to_busy_slot :
  assert property (p_drop_to_busy_slot);

  property p_fetch_from_held_slot;
    @(posedge clk) disable iff (!rst_n) rd_en |-> in_state(
        rd_line, slot_held
    );
  endproperty
  a_fetch_from_held_slot :
  assert property (p_fetch_from_held_slot);

  property p_release_held_slot;
    @(posedge clk) disable iff (!rst_n) release_en |-> in_state(
        release_line, slot_held
    );
  endproperty
  a_release_held_slot :
  assert property (p_release_held_slot);

  // The write path never cancels a scrub line; a cancel would free a slot twice
  property p_no_cancel;
    @(posedge clk) disable iff (!rst_n) !cancel_en;
  endproperty
  a_no_cancel :
  assert property (p_no_cancel);

endmodule
