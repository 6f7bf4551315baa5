// ============================================================================
// tdmc_refresh_rank.sv : refresh, ZQ and power state of one rank
// ============================================================================
module tdmc_refresh_rank
  import tdmc_pkg::*;
#(
    parameter int unsigned REFI_W = 14,
    parameter int unsigned LEAD_W = 12,
    parameter int unsigned IDLE_W = 24,
    parameter int unsigned DEBT_W = 6,
    parameter int unsigned RFC_W  = 9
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
    input logic [ RFC_W-1:0] rfc_wait,
    input logic              kilo_tick,

    // Rank status
    input logic pending,
    input logic top_pending,
    input logic closed,
    input logic traffic,
    input logic hold,
    input logic offline,
    input logic partner_ref,
    input logic top_conflict,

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
    output logic zq_issued,
    output logic upd_defer,
    output logic upd_stop
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int unsigned PULLIN_IDLE = 32;

  // Cycles the PHY may take to drop dfi_ctrlupd_ack once the request drops
  localparam int unsigned UPD_MARGIN = 16;
  localparam logic signed [DEBT_W-1:0] DEBT_MAX = {1'b0, {(DEBT_W - 1) {1'b1}}};
  localparam logic signed [DEBT_W-1:0] DEBT_MIN = {1'b1, {(DEBT_W - 1) {1'b0}}};

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_CLOSE,
    ST_ISSUE,
    ST_PD,
    ST_SR,
    ST_WITHDRAW
  } state_e;

  state_e                   state_q;
  state_e                   state_d;
  mnt_op_e                  op_q;
  mnt_op_e                  op_d;
  logic        [REFI_W-1:0] refi_count_q;
  logic signed [DEBT_W-1:0] debt_q;
  logic        [       3:0] gap_q;
  logic        [IDLE_W-1:0] idle_q;
  logic                     forced_q;
  logic                     forced_d;
  logic                     hold_missed_q;
  logic                     pd_stop_q;
  logic                     pd_stop_d;
  logic                     mstr_entry_q;
  logic                     mstr_entry_d;
  logic                     ref_first_q;
  logic                     ref_yield_q;
  logic                     ref_open_q;
  logic                     join_skip_q;
  logic                     withdraw_last_q;
  logic        [ RFC_W-1:0] rfc_count_q;

  // ==========================================================================
  // Refresh interval and owed count
  // ==========================================================================
  logic signed [DEBT_W-1:0] postpone_s;
  logic signed [DEBT_W-1:0] pullin_s;
  logic                     owed;
  logic                     ref_grant;
  logic                     sr_exit_grant;
  logic                     tick;
  logic                     window_open;
  logic                     last_moment;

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
  // Idle timer
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      idle_q <= '0;
    end else if (pending || traffic) begin
      idle_q <= '0;
    end else if (idle_q != '1) begin
      idle_q <= idle_q + IDLE_W'(1);
    end
  end

  // ==========================================================================
  // tRFC after a REF
  // ==========================================================================
  // A REF, ZQCS or SRE is not requested while the rank's last REF still runs,
  // so that it never holds the arbiter against the other rank's REF
  logic rfc_busy;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      rfc_count_q <= '0;
    end else if (ref_grant) begin
      rfc_count_q <= rfc_wait;
    end else if (rfc_count_q != '0) begin
      rfc_count_q <= rfc_count_q - RFC_W'(1);
    end
  end

  assign rfc_busy = (rfc_count_q != '0) &&
                    ((op_q == MNT_REF) || (op_q == MNT_ZQCS) || (op_q == MNT_SRE));

  // ==========================================================================
  // ZQ calibration
  // ==========================================================================
  logic                     zq_start;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only
  logic                     zq_force_go;
  // verilator lint_on UNUSEDSIGNAL
  logic                     zq_recent;
  logic signed [DEBT_W-1:0] postpone_less;
  logic                     ref_soon;
  logic                     forced_grant;

  assign postpone_less = postpone_s - DEBT_W'(1);

  // The next tick may open the forced-refresh window
  assign ref_soon = ref_en && ((debt_q >= postpone_less) || (gap_q >= postpone_limit - 4'd1));

  // A joined REF that reaches the pins inside its own window counts as forced
  assign forced_grant = ref_grant && (forced_q || window_open);

  tdmc_refresh_zq #(
      .REFI_W(REFI_W),
      .LEAD_W(LEAD_W)
  ) u_zq (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .zq_en       (zq_en),
      .zq_interval (zq_interval),
      .zq_limit    (zq_limit),
      .zq_guard    (zq_guard),
      .refi_cycles (refi_cycles),
      .lead_cycles (lead_cycles),
      .kilo_tick   (kilo_tick),
      .refi_count  (refi_count_q),
      .ref_soon    (ref_soon),
      .ref_grant   (ref_grant),
      .forced_grant(forced_grant),
      .window_open (window_open),
      .top_pending (top_pending),
      .zq_issued   (zq_issued),
      .zq_start    (zq_start),
      .zq_force_go (zq_force_go),
      .zq_recent   (zq_recent)
  );

  // ==========================================================================
  // Refresh ahead of a top-class row change
  // ==========================================================================
  // A top-class read that needs a row change inside the window lets the REF
  // go first, so it pays the precharge once
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      ref_first_q <= 1'b0;
    end else if (!window_open || ref_grant || hold) begin
      ref_first_q <= 1'b0;
    end else if (top_conflict && (state_q == ST_IDLE)) begin
      ref_first_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Controller update bounds
  // ==========================================================================
  // An update starts only with the window closed and gives way at the last
  // moment, less the cycles the PHY takes to drop its acknowledge
  assign upd_defer = enable && window_open && !hold;
  assign upd_stop  = enable && window_open && !hold &&
                     ((REFI_W'(lead_cycles) + REFI_W'(UPD_MARGIN)) >= refi_count_q);

  // ==========================================================================
  // Start conditions
  // ==========================================================================
  logic force_start;
  logic due_start;
  logic join_start;
  logic pullin_start;
  logic sr_want;
  logic pd_want;
  logic ref_wake;
  logic pullin_drop;
  logic pd_drop;
  logic mstr_ref_start;
  logic mstr_sre_start;
  logic credit_short;
  logic signed [DEBT_W-1:0] credit_s;

  assign force_start = window_open && !hold &&
                       (last_moment || (!zq_recent && (!top_pending || ref_first_q)));
  assign due_start = ref_en && !hold && owed && !pending;
  assign join_start = ref_en && !hold && owed && partner_ref && !top_pending && !join_skip_q;
  assign pullin_start = ref_en && !hold && (debt_q > -pullin_s) && !pending &&
                        (idle_q >= IDLE_W'(PULLIN_IDLE));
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
  // Refresh that gives way to a top-class request
  // ==========================================================================
  // A REF started before the last moment with no top-class request waiting
  // is given up if one arrives before its grant, when the rank was closed at
  // the start, or when the REF is due or joined the other rank's window and
  // its own PREA has not yet closed the rank. Otherwise the read pays a tRFC
  // it need not pay. A forced REF on an open rank is kept, because it starts
  // at every gap of a top-class stream and would block the rank at each one.
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      ref_yield_q <= 1'b0;
      ref_open_q  <= 1'b0;
    end else if ((state_q == ST_IDLE) && !mstr_active &&
                 (force_start || due_start || join_start)) begin
      ref_yield_q <= !last_moment && !ref_first_q && (closed || !force_start);
      ref_open_q  <= !closed;
    end else if (last_moment || gnt || (ref_open_q && closed)) begin
      ref_yield_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Rank state
  // ==========================================================================
  // Each state leaves on its own terms. The command to issue, the PHY master
  // entry and the clock-stop choice are decided in the blocks that follow.
  logic start_mstr;
  logic start_own;
  logic give_up;
  logic top_drop;
  logic sre_drop;
  logic wake;

  assign start_mstr = mstr_ref_start || mstr_sre_start;
  assign start_own = force_start || due_start || join_start || zq_start || sr_want ||
                     pullin_start || pd_want;

  // A REF not yet granted is given up when the profiler hold starts, when
  // a pulled-in REF meets traffic or when a top-class request meets a REF
  // that may give way, and a power-down entry when a request comes. An SRE
  // is given up when a tick makes a refresh owed before its grant, so the
  // rank never enters self-refresh owing one.
  assign sre_drop = (op_q == MNT_SRE) && ref_en && !hold && owed;
  assign top_drop = ref_yield_q && (op_q == MNT_REF) && top_pending && !last_moment;
  assign give_up = (hold && (op_q == MNT_REF)) || pullin_drop || pd_drop || sre_drop || top_drop;

  // A joined REF that gave way on an open rank does not join the same window
  // again, so that the rank is not blocked at every gap of a top-class stream
  always_ff @(posedge clk) begin
    if (!rst_n || !enable || !partner_ref) begin
      join_skip_q <= 1'b0;
    end else if (top_drop && ref_open_q) begin
      join_skip_q <= 1'b1;
    end
  end

  // A change of PD_CLK_STOP takes effect by leaving and entering again
  assign wake = pending || ref_wake || zq_start || sr_want || !pd_en || mstr_prep ||
                (pd_clk_stop != pd_stop_q);

  // State after the grant of a command
  function automatic state_e granted_state(mnt_op_e op);
    state_e next;
    unique case (op)
      MNT_PDE: next = ST_PD;
      MNT_SRE: next = ST_SR;
      default: next = ST_IDLE;
    endcase
    return next;
  endfunction

  always_comb begin : next_state
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        // Nothing but the preparation starts while the PHY is master
        if (mstr_active ? start_mstr : start_own) begin
          // Clock stop needs precharge power-down, so the rank is closed first
          if (!mstr_active && !force_start && !due_start && !join_start && !zq_start &&
              !sr_want && !pullin_start && !pd_clk_stop) begin
            state_d = ST_ISSUE;
          end else begin
            state_d = ST_CLOSE;
          end
        end
      end
      ST_CLOSE: begin
        if (give_up) begin
          state_d = ST_IDLE;
        end else if (closed) begin
          state_d = ST_ISSUE;
        end
      end
      ST_ISSUE: begin
        if (give_up && !gnt) begin
          state_d = ST_WITHDRAW;
        end else if (gnt) begin
          state_d = granted_state(op_q);
        end
      end
      // The arbiter may still grant a withdrawn request in the next two
      // cycles, and that command reaches the DRAM, so it is followed here
      // as if it had not been given up
      ST_WITHDRAW: begin
        if (gnt) begin
          state_d = granted_state(op_q);
        end else if (withdraw_last_q) begin
          state_d = ST_IDLE;
        end
      end
      ST_PD: begin
        if (wake) begin
          state_d = ST_ISSUE;
        end
      end
      ST_SR: begin
        // A rank taken into self-refresh for the PHY stays there until the
        // request drops, whatever its own timers or the profiler say
        if (!(mstr_active && mstr_sr) &&
            (pending || !sr_en || hold || offline || mstr_entry_q || mstr_prep)) begin
          state_d = ST_ISSUE;
        end
      end
      default: state_d = ST_IDLE;
    endcase
  end

  // ==========================================================================
  // Command choice
  // ==========================================================================
  always_comb begin : next_op
    op_d      = op_q;
    forced_d  = forced_q;
    pd_stop_d = pd_stop_q;
    if ((state_q == ST_IDLE) && mstr_active) begin
      if (mstr_ref_start) begin
        op_d     = MNT_REF;
        forced_d = 1'b0;
      end else if (mstr_sre_start) begin
        op_d = MNT_SRE;
      end
    end else if (state_q == ST_IDLE) begin
      if (force_start || due_start || join_start) begin
        op_d     = MNT_REF;
        forced_d = force_start && !due_start;
      end else if (zq_start) begin
        op_d = MNT_ZQCS;
      end else if (sr_want) begin
        op_d = MNT_SRE;
      end else if (pullin_start) begin
        op_d     = MNT_REF;
        forced_d = 1'b0;
      end else if (pd_want) begin
        op_d      = MNT_PDE;
        pd_stop_d = pd_clk_stop;
      end
    end else if ((state_q == ST_PD) && wake) begin
      op_d = MNT_PDX;
    end else if ((state_q == ST_SR) && (state_d == ST_ISSUE)) begin
      op_d = MNT_SRX;
    end
  end

  // ==========================================================================
  // PHY master entry
  // ==========================================================================
  // Set when the rank enters self-refresh for the PHY and cleared by its SRX
  always_comb begin : next_mstr_entry
    mstr_entry_d = mstr_entry_q;
    if ((state_q == ST_IDLE) && mstr_active && !mstr_ref_start && mstr_sre_start) begin
      mstr_entry_d = 1'b1;
    end else if ((state_q == ST_ISSUE) && gnt && (op_q == MNT_SRX)) begin
      mstr_entry_d = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      state_q         <= ST_IDLE;
      withdraw_last_q <= 1'b0;
      op_q            <= MNT_NOP;
      forced_q        <= 1'b0;
      pd_stop_q       <= 1'b0;
      mstr_entry_q    <= 1'b0;
    end else begin
      state_q         <= state_d;
      withdraw_last_q <= (state_q == ST_WITHDRAW) && !withdraw_last_q;
      op_q            <= op_d;
      forced_q        <= forced_d;
      pd_stop_q       <= pd_stop_d;
      mstr_entry_q    <= mstr_entry_d;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  logic closing;

  assign closing = (state_q == ST_CLOSE) || (state_q == ST_ISSUE) || (state_q == ST_WITHDRAW);

  always_comb begin : outputs
    // SRX and PDX wait until the clock has run for tCKSRX
    issue_req = (state_q == ST_ISSUE) && !rfc_busy &&
                (clk_ready || ((op_q != MNT_SRX) && (op_q != MNT_PDX)));
    issue_op = op_q;
    block = (state_q != ST_IDLE);
    close = closing && ((op_q == MNT_REF) || (op_q == MNT_ZQCS) || (op_q == MNT_SRE) ||
                        ((op_q == MNT_PDE) && pd_stop_q));
    in_forced_ref = closing && (op_q == MNT_REF) && (forced_q || window_open);
    sref = (state_q == ST_SR) || ((state_q == ST_ISSUE) && (op_q == MNT_SRX));
    pdown = (state_q == ST_PD) || ((state_q == ST_ISSUE) && (op_q == MNT_PDX));
    zq_issued = gnt && (state_q == ST_ISSUE) && (op_q == MNT_ZQCS);
    clk_stop_ok = (state_q == ST_SR) || ((state_q == ST_PD) && pd_stop_q);
    mstr_ready = mstr_sr ? (state_q == ST_SR) : ((state_q == ST_IDLE) && !mstr_ref_start);
  end

endmodule
