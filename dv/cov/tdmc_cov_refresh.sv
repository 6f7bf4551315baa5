// ============================================================================
// tdmc_cov_refresh.sv : refresh postpone and pull-in cover points
// ============================================================================
module tdmc_cov_refresh
  import tdmc_pkg::*;
#(
    parameter int unsigned DEBT_W = 6
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic        [       3:0] postpone_limit,
    input logic        [       3:0] pullin_limit,
    input logic signed [DEBT_W-1:0] debt_q,
    input logic                     issue_req,
    input mnt_op_e                  issue_op,
    input logic                     gnt
);

  // ==========================================================================
  // Owed count at each REF grant
  // ==========================================================================
  // A positive count is refreshes owed, so one owed is on time and the
  // postpone limit is the forced window. Zero or less is a pull-in, and the
  // pull-in that reaches PULLIN_MAX ahead is at the limit.
  typedef enum int {
    POSTPONED_NONE,
    POSTPONED_MID,
    POSTPONED_LIMIT,
    PULLED_IN_FIRST,
    PULLED_IN_MID,
    PULLED_IN_LIMIT
  } refresh_case_e;

  refresh_case_e refresh_case;

  covergroup refresh_cg;
    cp_case: coverpoint refresh_case {
      bins postponed_none = {POSTPONED_NONE};
      bins postponed_mid = {POSTPONED_MID};
      bins postponed_limit = {POSTPONED_LIMIT};
      bins pulled_in_first = {PULLED_IN_FIRST};
      bins pulled_in_mid = {PULLED_IN_MID};
      bins pulled_in_limit = {PULLED_IN_LIMIT};
    }
  endgroup

  refresh_cg refresh = new;

  always @(posedge clk) begin
    int owed;
    int ahead;
    if (rst_n && issue_req && gnt && issue_op == MNT_REF) begin
      owed  = int'(debt_q);
      ahead = 1 - owed;
      if (owed >= 1) begin
        if (owed >= int'(postpone_limit) && owed > 1) refresh_case = POSTPONED_LIMIT;
        else if (owed == 1) refresh_case = POSTPONED_NONE;
        else refresh_case = POSTPONED_MID;
      end else begin
        if (ahead >= int'(pullin_limit) && ahead > 1) refresh_case = PULLED_IN_LIMIT;
        else if (ahead == 1) refresh_case = PULLED_IN_FIRST;
        else refresh_case = PULLED_IN_MID;
      end
      refresh.sample();
    end
  end
endmodule
