// ============================================================================
// tdmc_refresh_rank.sv : refresh, ZQ and power state of one rank
// ============================================================================
module tdmc_refresh_rank
  import tdmc_pkg::*;
#(
    parameter int unsigned REFI_W = 14,
    parameter int unsigned LEAD_W = 12,
    parameter int unsigned IDLE_W = 24,
    parameter int unsigned DEBT_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Configuration
    input logic              ref_en,
    input logic [REFI_W-1:0] refi_cycles,
    input logic [LEAD_W-1:0] lead_cycles,
    input logic [       3:0] postpone_limit,
    input logic [       3:0] pullin_limit,
    input logic              zq_en,
    input logic [      15:0] zq_interval,
    input logic              pd_en,
    input logic [      11:0] pd_idle,
    input logic              sr_en,
    input logic [      15:0] sr_idle,
    input logic              pd_clk_stop,
    input logic [      15:0] zq_limit,
    input logic [      11:0] zq_guard,
    input logic              kilo_tick,

    // Rank status
    input logic pending,
    input logic top_pending,
    input logic closed,
    input logic traffic,
    input logic hold,
    input logic offline,
    input logic partner_ref,

    // PHY mastership
    input  logic       mstr_active,
    input  logic       mstr_prep,
    input  logic       mstr_sr,
    input  logic [3:0] mstr_credit,
    output logic       mstr_ready,

    // DRAM clock stop
    input  logic clk_ready,
    output logic clk_stop_ok,

    // Command request toward the arbiter
    output logic    issue_req,
    output mnt_op_e issue_op,
    input  logic    gnt,

    output logic block,
    output logic close,
    output logic in_forced_ref,
    output logic sref,
    output logic pdown,
    output logic zq_issued
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int unsigned PULLIN_IDLE = 32;
  localparam int unsigned ZQ_GAP = 256;
  localparam int unsigned ZQ_GAP_W = 9;
  localparam int unsigned GUARD_W = 12;
  localparam logic signed [DEBT_W-1:0] DEBT_MAX = {1'b0, {(DEBT_W - 1) {1'b1}}};
  localparam logic signed [DEBT_W-1:0] DEBT_MIN = {1'b1, {(DEBT_W - 1) {1'b0}}};

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_CLOSE,
    ST_ISSUE,
    ST_PD,
    ST_SR
  } state_e;

  state_e                     state_q;
  state_e                     state_d;
  mnt_op_e                    op_q;
  mnt_op_e                    op_d;
  logic        [  REFI_W-1:0] refi_count_q;
  logic signed [  DEBT_W-1:0] debt_q;
  logic        [         3:0] gap_q;
  logic        [  IDLE_W-1:0] idle_q;
  logic        [        15:0] zq_count_q;
  logic        [ZQ_GAP_W-1:0] zq_gap_q;
  logic                       forced_q;
  logic                       forced_d;
  logic                       hold_missed_q;
  logic                       pd_stop_q;
  logic                       pd_stop_d;
  logic                       mstr_entry_q;
  logic                       mstr_entry_d;

  // ==========================================================================
  // Refresh interval and owed count
  // ==========================================================================
  logic signed [  DEBT_W-1:0] postpone_s;
  logic signed [  DEBT_W-1:0] pullin_s;
  logic                       owed;
  logic                       ref_grant;
  logic                       sr_exit_grant;
  logic                       tick;
  logic                       window_open;
  logic                       last_moment;

  assign postpone_s    = DEBT_W'(signed'({1'b0, postpone_limit}));
  assign pullin_s      = DEBT_W'(signed'({1'b0, pullin_limit}));
  assign owed          = (debt_q > 0);
  assign ref_grant     = gnt && (op_q == MNT_REF);
  assign sr_exit_grant = gnt && (state_q == ST_ISSUE) && (op_q == MNT_SRX);

  assign tick          = enable && ref_en && (refi_count_q == '0) && (state_q != ST_SR) && !hold;
  assign window_open   = ref_en && ((debt_q >= postpone_s) || (gap_q >= postpone_limit));
  assign last_moment   = (REFI_W'(lead_cycles) >= refi_count_q);

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      refi_count_q  <= refi_cycles - REFI_W'(1);
      debt_q        <= '0;
      gap_q         <= '0;
      hold_missed_q <= 1'b0;
    end else begin
      if (refi_count_q == '0 || sr_exit_grant) begin
        refi_count_q <= refi_cycles - REFI_W'(1);
      end else begin
        refi_count_q <= refi_count_q - REFI_W'(1);
      end

      // A REF is owed for every tick and paid by every grant
      if (sr_exit_grant) begin
        debt_q <= '0;
      end else if (!hold && hold_missed_q && debt_q < 1) begin
        debt_q <= DEBT_W'(1);
      end else if (tick && !ref_grant && debt_q != DEBT_MAX) begin
        debt_q <= debt_q + DEBT_W'(1);
      end else if (ref_grant && !tick && debt_q != DEBT_MIN) begin
        debt_q <= debt_q - DEBT_W'(1);
      end

      if (ref_grant || sr_exit_grant || !ref_en) begin
        gap_q <= '0;
      end else if (tick && gap_q != '1) begin
        gap_q <= gap_q + 4'd1;
      end

      // Ticks lost to the profiler hold are paid by one REF on release
      if (hold && enable && ref_en && refi_count_q == '0) begin
        hold_missed_q <= 1'b1;
      end else if (!hold) begin
        hold_missed_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Idle and ZQ timers
  // ==========================================================================
  logic               zq_due;
  logic [       15:0] zq_wait_q;
  logic               zq_moved_q;
  logic [GUARD_W-1:0] since_ref_q;

  assign zq_due = zq_en && (zq_interval != '0) && (zq_count_q >= zq_interval);

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      idle_q     <= '0;
      zq_count_q <= '0;
      zq_gap_q   <= '0;
    end else begin
      if (pending || traffic) begin
        idle_q <= '0;
      end else if (idle_q != '1) begin
        idle_q <= idle_q + IDLE_W'(1);
      end

      if (zq_issued) begin
        zq_count_q <= '0;
      end else if (kilo_tick && zq_count_q != '1) begin
        zq_count_q <= zq_count_q + 16'd1;
      end

      // A joined REF that reaches the pins inside its own window counts as forced
      if (ref_grant && (forced_q || window_open)) begin
        zq_gap_q <= ZQ_GAP_W'(ZQ_GAP - 1);
      end else if (zq_gap_q != '0) begin
        zq_gap_q <= zq_gap_q - ZQ_GAP_W'(1);
      end
    end
  end

  // ==========================================================================
  // ZQCS deferral limit
  // ==========================================================================
  logic        [REFI_W-1:0] refi_half;
  logic signed [DEBT_W-1:0] postpone_less;
  logic                     ref_soon;
  logic                     near_ref;
  logic                     zq_forced;
  logic                     zq_force_go;

  assign refi_half = refi_cycles >> 1;
  assign postpone_less = postpone_s - DEBT_W'(1);

  // The next tick may open the forced-refresh window
  assign ref_soon = ref_en && ((debt_q >= postpone_less) || (gap_q >= postpone_limit - 4'd1));
  assign near_ref = (since_ref_q < zq_guard) || (ref_soon && (refi_count_q < REFI_W'(zq_guard)));
  assign zq_forced = zq_due && (zq_wait_q >= zq_limit);

  // A limit that expires near a REF waits for the middle of an interval,
  // so that a top-class read never pays for a ZQCS and a forced REF together
  always_comb begin
    if (zq_moved_q) begin
      zq_force_go = zq_forced && ((refi_count_q == refi_half) ||
                                  ((refi_count_q < refi_half) && !near_ref));
    end else begin
      zq_force_go = zq_forced && !near_ref;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      zq_wait_q   <= '0;
      zq_moved_q  <= 1'b0;
      since_ref_q <= '1;
    end else begin
      if (!zq_due || zq_issued) begin
        zq_wait_q  <= '0;
        zq_moved_q <= 1'b0;
      end else begin
        if (zq_wait_q != '1) begin
          zq_wait_q <= zq_wait_q + 16'd1;
        end
        if (zq_forced && near_ref) begin
          zq_moved_q <= 1'b1;
        end
      end

      if (ref_grant) begin
        since_ref_q <= '0;
      end else if (since_ref_q != '1) begin
        since_ref_q <= since_ref_q + GUARD_W'(1);
      end
    end
  end

  // ==========================================================================
  // Start conditions
  // ==========================================================================
  logic force_start;
  logic due_start;
  logic join_start;
  logic pullin_start;
  logic zq_start;
  logic sr_want;
  logic pd_want;
  logic ref_wake;
  logic pullin_drop;
  logic pd_drop;
  logic mstr_ref_start;
  logic mstr_sre_start;
  logic credit_short;
  logic signed [DEBT_W-1:0] credit_s;

  assign force_start = window_open && !hold && (!top_pending || last_moment);
  assign due_start = ref_en && !hold && owed && !pending;
  assign join_start = ref_en && !hold && owed && partner_ref && !top_pending;
  assign pullin_start = ref_en && !hold && (debt_q > -pullin_s) && !pending &&
                        (idle_q >= IDLE_W'(PULLIN_IDLE));
  // A forced ZQCS may run inside a forced-refresh window, because under a
  // constant top-class stream the window stays open for most of every interval
  assign zq_start = zq_due && (zq_gap_q == '0) && ((!top_pending && !window_open) || zq_force_go);
  assign sr_want      = sr_en && !hold && !offline && !pending && (debt_q <= 0) && !last_moment &&
                        (idle_q[IDLE_W-1:8] >= sr_idle);
  assign pd_want = pd_en && !pending && (idle_q >= IDLE_W'(pd_idle));
  assign ref_wake = ref_en && !hold && (owed || window_open);

  // A pulled-in REF still waiting for its grant is given up when traffic
  // arrives, because it would otherwise hold the rank for up to two tRFC.
  assign pullin_drop = (op_q == MNT_REF) && pending && !owed && !window_open && !mstr_active;

  // A power-down entry not yet granted is given up when a request arrives
  assign pd_drop = (op_q == MNT_PDE) && pending;

  // A PHY master request is prepared for by paying every owed refresh and,
  // for a rank that stays out of self-refresh, pulling in its credit
  assign credit_s = DEBT_W'(signed'({1'b0, mstr_credit}));
  assign credit_short = (debt_q > -credit_s);
  // A rank that stays out is also refreshed after its latest tick, so the
  // gap across the mastership starts near zero. A rank already eight ahead
  // has had no tick since its last REF, so this never pulls in a ninth.
  assign mstr_ref_start = mstr_prep && ref_en && !hold &&
                          (mstr_sr ? owed : (credit_short || (gap_q != '0)));
  assign mstr_sre_start = mstr_prep && mstr_sr && !mstr_ref_start;

  // ==========================================================================
  // Rank state
  // ==========================================================================
  always_comb begin
    state_d      = state_q;
    op_d         = op_q;
    forced_d     = forced_q;
    pd_stop_d    = pd_stop_q;
    mstr_entry_d = mstr_entry_q;
    unique case (state_q)
      ST_IDLE: begin
        // Nothing but the preparation starts while the PHY is master
        if (mstr_active) begin
          if (mstr_ref_start) begin
            state_d  = ST_CLOSE;
            op_d     = MNT_REF;
            forced_d = 1'b0;
          end else if (mstr_sre_start) begin
            state_d      = ST_CLOSE;
            op_d         = MNT_SRE;
            mstr_entry_d = 1'b1;
          end
        end else if (force_start || due_start || join_start) begin
          state_d  = ST_CLOSE;
          op_d     = MNT_REF;
          forced_d = force_start && !due_start;
        end else if (zq_start) begin
          state_d = ST_CLOSE;
          op_d    = MNT_ZQCS;
        end else if (sr_want) begin
          state_d = ST_CLOSE;
          op_d    = MNT_SRE;
        end else if (pullin_start) begin
          state_d  = ST_CLOSE;
          op_d     = MNT_REF;
          forced_d = 1'b0;
        end else if (pd_want) begin
          // Clock stop needs precharge power-down, so the rank is closed first
          state_d   = pd_clk_stop ? ST_CLOSE : ST_ISSUE;
          op_d      = MNT_PDE;
          pd_stop_d = pd_clk_stop;
        end
      end
      ST_CLOSE: begin
        if ((hold && (op_q == MNT_REF)) || pullin_drop || pd_drop) begin
          state_d = ST_IDLE;
        end else if (closed) begin
          state_d = ST_ISSUE;
        end
      end
      ST_ISSUE: begin
        // A REF not yet granted is given up when the profiler hold starts
        // or when a pulled-in REF meets traffic
        if (((hold && (op_q == MNT_REF)) || pullin_drop || pd_drop) && !gnt) begin
          state_d = ST_IDLE;
        end else if (gnt) begin
          unique case (op_q)
            MNT_PDE: state_d = ST_PD;
            MNT_SRE: state_d = ST_SR;
            default: state_d = ST_IDLE;
          endcase
          if (op_q == MNT_SRX) begin
            mstr_entry_d = 1'b0;
          end
        end
      end
      ST_PD: begin
        // A change of PD_CLK_STOP takes effect by leaving and entering again
        if (pending || ref_wake || zq_start || sr_want || !pd_en || mstr_prep ||
            (pd_clk_stop != pd_stop_q)) begin
          state_d = ST_ISSUE;
          op_d    = MNT_PDX;
        end
      end
      ST_SR: begin
        // A rank taken into self-refresh for the PHY stays there until the
        // request drops, whatever its own timers or the profiler say
        if (mstr_active && mstr_sr) begin
          state_d = ST_SR;
        end else if (pending || !sr_en || hold || offline || mstr_entry_q || mstr_prep) begin
          state_d = ST_ISSUE;
          op_d    = MNT_SRX;
        end
      end
      default: state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      state_q      <= ST_IDLE;
      op_q         <= MNT_NOP;
      forced_q     <= 1'b0;
      pd_stop_q    <= 1'b0;
      mstr_entry_q <= 1'b0;
    end else begin
      state_q      <= state_d;
      op_q         <= op_d;
      forced_q     <= forced_d;
      pd_stop_q    <= pd_stop_d;
      mstr_entry_q <= mstr_entry_d;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // SRX and PDX wait until the clock has run for tCKSRX
  assign issue_req = (state_q == ST_ISSUE) &&
                     (clk_ready || ((op_q != MNT_SRX) && (op_q != MNT_PDX)));
  assign issue_op = op_q;
  assign block = (state_q != ST_IDLE);
  assign close      = ((state_q == ST_CLOSE) || (state_q == ST_ISSUE)) &&
                      ((op_q == MNT_REF) || (op_q == MNT_ZQCS) || (op_q == MNT_SRE) ||
                       ((op_q == MNT_PDE) && pd_stop_q));
  assign in_forced_ref = ((state_q == ST_CLOSE) || (state_q == ST_ISSUE)) && (op_q == MNT_REF) &&
                         forced_q;
  assign sref = (state_q == ST_SR) || ((state_q == ST_ISSUE) && (op_q == MNT_SRX));
  assign pdown = (state_q == ST_PD) || ((state_q == ST_ISSUE) && (op_q == MNT_PDX));
  assign zq_issued = gnt && (state_q == ST_ISSUE) && (op_q == MNT_ZQCS);
  assign clk_stop_ok = (state_q == ST_SR) || ((state_q == ST_PD) && pd_stop_q);
  assign mstr_ready = mstr_sr ? (state_q == ST_SR) : ((state_q == ST_IDLE) && !mstr_ref_start);

endmodule
