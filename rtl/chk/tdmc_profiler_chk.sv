// ============================================================================
// tdmc_profiler_chk.sv : profiler request and hold assertions
// ============================================================================
module tdmc_profiler_chk
  import tdmc_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      req_valid,
    input logic                      req_ready,
    input line_req_t                 req_payload,
    input logic      [MAX_RANKS-1:0] hold,
    input logic      [          2:0] phase,
    input logic                      rd_en,
    input logic                      compare_hit
);

  localparam logic [2:0] PHASE_FILL = 3'd2;
  localparam logic [2:0] PHASE_HOLD = 3'd3;
  localparam logic [2:0] PHASE_COMPARE = 3'd4;

  property p_req_held;
    @(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid && $stable(
        req_payload
    );
  endproperty
  a_req_held :
  assert property (p_req_held);

  property p_req_form;
    @(posedge clk) disable iff (!rst_n)
      req_valid |-> (req_payload.op == OP_FILL || req_payload.op == OP_COMPARE) &&
                    !req_payload.excl && !req_payload.lock;
  endproperty
  a_req_form :
  assert property (p_req_form);

  property p_fill_in_fill_phase;
    @(posedge clk) disable iff (!rst_n)
      req_valid && req_payload.op == OP_FILL |-> phase == PHASE_FILL;
  endproperty
  a_fill_in_fill_phase :
  assert property (p_fill_in_fill_phase);

  property p_compare_in_compare_phase;
    @(posedge clk) disable iff (!rst_n)
      req_valid && req_payload.op == OP_COMPARE |-> phase == PHASE_COMPARE;
  endproperty
  a_compare_in_compare_phase :
  assert property (p_compare_in_compare_phase);

  // The hold covers one rank, only in the hold phase, with no request out
  property p_hold_phase;
    @(posedge clk) disable iff (!rst_n) (hold != '0) == (phase == PHASE_HOLD);
  endproperty
  a_hold_phase :
  assert property (p_hold_phase);

  property p_hold_one_rank;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        hold
    );
  endproperty
  a_hold_one_rank :
  assert property (p_hold_one_rank);

  property p_no_request_in_hold;
    @(posedge clk) disable iff (!rst_n) phase == PHASE_HOLD |-> !req_valid;
  endproperty
  a_no_request_in_hold :
  assert property (p_no_request_in_hold);

  // Fill fetches and compare results never overlap, so the two pattern
  // generators never see different phases' lines in one cycle
  property p_fetch_not_in_compare;
    @(posedge clk) disable iff (!rst_n) rd_en |-> !compare_hit;
  endproperty
  a_fetch_not_in_compare :
  assert property (p_fetch_not_in_compare);

endmodule
