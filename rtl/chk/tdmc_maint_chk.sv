// ============================================================================
// tdmc_maint_chk.sv : refresh bookkeeping and request assertions
// ============================================================================
module tdmc_maint_chk
  import tdmc_pkg::*;
#(
    parameter int unsigned DEBT_W = 6,
    parameter int unsigned RFC_W  = 9
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     enable,
    input logic                     ref_en,
    input logic        [       3:0] postpone_limit,
    input logic        [       3:0] pullin_limit,
    input logic signed [DEBT_W-1:0] debt,
    input logic        [       3:0] gap,
    input logic                     window_open,
    input logic                     last_moment,
    input logic                     hold,
    input logic                     pending,
    input logic                     top_pending,
    input logic                     block,
    input logic                     close,
    input logic                     issue_req,
    input mnt_op_e                  issue_op,
    input logic                     gnt,
    input logic                     mstr_active,
    input logic                     phyupd_req,
    input logic                     mstr_sr,
    input logic                     zq_force_go,
    input logic                     ref_first,
    input logic                     ref_yield,
    input logic        [ RFC_W-1:0] rfc_wait
);

  logic signed [DEBT_W-1:0] postpone_s;
  logic signed [DEBT_W-1:0] pullin_s;

  assign postpone_s = DEBT_W'(signed'({1'b0, postpone_limit}));
  assign pullin_s   = DEBT_W'(signed'({1'b0, pullin_limit}));

  // A PHY mastership pulls in past PULLIN_MAX and may stretch the gap until
  // the first REF after it
  localparam logic signed [DEBT_W-1:0] MSTR_PULL_MIN = DEBT_W'(-8);

  logic mstr_since_ref;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      mstr_since_ref <= 1'b0;
    end else if (mstr_active) begin
      mstr_since_ref <= 1'b1;
    end else if (gnt && issue_op == MNT_REF) begin
      mstr_since_ref <= 1'b0;
    end
  end

  // ==========================================================================
  // Refresh interval bookkeeping
  // ==========================================================================
  // REF_CTRL may lower POSTPONE_MAX below the refreshes already owed. The
  // owed count and the gap are then judged against what they were at the
  // write, and that bound follows them down as REFs pay them, so that they
  // never rise again until they are back within the new limit.
  logic signed [DEBT_W-1:0] owed_cap_q;
  logic        [       3:0] gap_cap_q;
  logic signed [DEBT_W-1:0] owed_limit;
  logic        [       3:0] gap_limit;

  assign owed_limit = (owed_cap_q > postpone_s) ? owed_cap_q : postpone_s;
  assign gap_limit  = (gap_cap_q > postpone_limit) ? gap_cap_q : postpone_limit;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      owed_cap_q <= '0;
      gap_cap_q  <= '0;
    end else begin
      owed_cap_q <= (debt < owed_limit) ? debt : owed_limit;
      gap_cap_q  <= (gap < gap_limit) ? gap : gap_limit;
    end
  end

  // No REF is placed during a PHY update, so every tick that falls while
  // dfi_phyupd_req is high, seen as a rise of the gap in the next cycle, may
  // add to the owed count and the gap. The allowance lasts until both are
  // back within the limit.
  logic       upd_prev_q;
  logic [3:0] gap_prev_q;
  logic [3:0] upd_ticks_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      upd_prev_q  <= 1'b0;
      gap_prev_q  <= '0;
      upd_ticks_q <= '0;
    end else begin
      upd_prev_q <= phyupd_req;
      gap_prev_q <= gap;
      if ((phyupd_req || upd_prev_q) && (gap > gap_prev_q) && (upd_ticks_q != '1)) begin
        upd_ticks_q <= upd_ticks_q + 4'd1;
      end else if (!phyupd_req && !upd_prev_q && (debt <= owed_limit) && (gap <= gap_limit)) begin
        upd_ticks_q <= '0;
      end
    end
  end

  // A tick seen in this cycle counts at once
  logic [4:0] upd_allow;

  assign upd_allow = {1'b0, upd_ticks_q} +
                     5'(((phyupd_req || upd_prev_q) && (gap > gap_prev_q)) ? 1 : 0);

  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !enable || !ref_en)
    !hold |-> (debt <= owed_limit + DEBT_W'(signed'({1'b0, upd_allow}))))
  else $error("refresh owed count past the postponement limit");

  a_gap_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !enable || !ref_en)
    !hold && !mstr_since_ref |-> ({2'b0, gap} <= {2'b0, gap_limit} + {1'b0, upd_allow}))
  else $error("refresh gap past the postponement limit");

  // REF_CTRL may be rewritten while refreshes are pulled in, so the credit is
  // judged only where a REF adds to it. A REF may take the owed count down
  // to the PULLIN_MAX in force when the rank started it. One started or
  // granted in a forced-refresh window, which the gap since the last REF
  // opens while the rank is still ahead, may go further, and so may one for
  // a PHY mastership, down to MSTR_PULL_MIN.
  localparam logic signed [DEBT_W-1:0] DEBT_MIN = {1'b1, {(DEBT_W - 1) {1'b0}}};

  logic                     ref_grant;
  logic signed [DEBT_W-1:0] ref_floor_q;

  assign ref_grant = gnt && (issue_op == MNT_REF);

  // The rank starts a REF in its last idle cycle
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      ref_floor_q <= '0;
    end else if (!block) begin
      ref_floor_q <= window_open ? DEBT_MIN : -pullin_s;
    end
  end

  a_pullin_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !enable || !ref_en)
    ref_grant && !window_open && !mstr_active && !mstr_since_ref |=> debt >= ref_floor_q)
  else $error("more refreshes pulled in than allowed");

  a_pullin_floor :
  assert property (@(posedge clk) disable iff (!rst_n || !enable || !ref_en)
    ref_grant |=> debt >= MSTR_PULL_MIN)
  else $error("more than eight refreshes pulled in");

  // ==========================================================================
  // Forced window against top-class requests
  // ==========================================================================
  a_block_by_last_moment :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
    window_open && last_moment && !block && !hold && !mstr_active |=> block || !enable || mstr_active)
  else $error("forced refresh block not started at the last moment");

  a_block_deferred :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
    !block && pending && top_pending && !last_moment && !zq_force_go && !ref_first &&
      !mstr_active |=>
      !block || !enable || mstr_active)
  else $error("rank blocked while a top-class request waits");

  // A REF that the deadline needs never gives way
  a_yield_before_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
    last_moment |=> !ref_yield || !enable)
  else $error("REF may still give way after the last moment");

  // ==========================================================================
  // Requests
  // ==========================================================================
  // Besides the hold, only a pulled-in REF that meets traffic, a REF that
  // gives way to a top-class request and an SRE that a tick makes owe a
  // refresh may be given up
  logic pullin_drop;
  logic top_drop;
  logic sre_drop;

  assign pullin_drop = (issue_op == MNT_REF) && pending && (debt <= 0) && !window_open &&
                       !mstr_active;
  assign top_drop = ref_yield && (issue_op == MNT_REF) && top_pending && !last_moment;
  assign sre_drop = (issue_op == MNT_SRE) && ref_en && (debt > 0);

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
    issue_req && !gnt && !hold && !pullin_drop && !top_drop && !sre_drop &&
      !(issue_op == MNT_PDE && pending) |=>
      issue_req && $stable(
      issue_op
  ))
  else $error("maintenance request dropped before its grant");

  // A REF, ZQCS or SRE is requested only once the last REF's tRFC, less two
  // cycles, has passed
  logic [RFC_W:0] since_ref;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      since_ref <= '1;
    end else if (gnt && issue_op == MNT_REF) begin
      since_ref <= '0;
    end else if (since_ref != '1) begin
      since_ref <= since_ref + 1'b1;
    end
  end

  a_req_after_rfc :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
    issue_req && (issue_op == MNT_REF || issue_op == MNT_ZQCS || issue_op == MNT_SRE) |->
      (since_ref >= {1'b0, rfc_wait}))
  else $error("REF, ZQCS or SRE requested within the last REF's tRFC");

  a_req_blocked :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) issue_req |-> block)
  else $error("maintenance request on a rank that is not blocked");

  a_close_for_ref :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
    issue_req && (issue_op == MNT_REF || issue_op == MNT_ZQCS || issue_op == MNT_SRE) |-> close)
  else $error("REF, ZQCS or SRE requested without closing the rank");

  a_sre_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
    issue_req && gnt && (issue_op == MNT_SRE) |-> ((debt <= 0) && !hold) || mstr_sr)
  else $error("self-refresh entry with refreshes owed or on a held rank");

  a_no_ref_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) hold && $past(
      hold, 3
  ) |-> !(gnt && issue_op == MNT_REF))
  else $error("REF granted to a rank held by the profiler");

endmodule
