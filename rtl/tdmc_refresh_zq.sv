// ============================================================================
// tdmc_refresh_zq.sv : ZQCS interval, deferral and placement of one rank
// ============================================================================
module tdmc_refresh_zq #(
    parameter int unsigned REFI_W = 14,
    parameter int unsigned LEAD_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Configuration
    input logic              zq_en,
    input logic [      15:0] zq_interval,
    input logic [      15:0] zq_limit,
    input logic [      11:0] zq_guard,
    input logic [REFI_W-1:0] refi_cycles,
    input logic [LEAD_W-1:0] lead_cycles,
    input logic              kilo_tick,

    // Refresh state of the rank
    input logic [REFI_W-1:0] refi_count,
    input logic              ref_soon,
    input logic              ref_grant,
    input logic              forced_grant,
    input logic              window_open,
    input logic              top_pending,
    input logic              zq_issued,

    output logic zq_start,
    output logic zq_force_go,
    output logic zq_recent
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int unsigned ZQ_GAP = 256;
  localparam int unsigned ZQ_GAP_W = 9;
  localparam int unsigned GUARD_W = 12;

  // A top-class stream leaves short gaps in the queue while its reads are in
  // flight, so a ZQCS that is not forced waits for this long a quiet spell
  localparam int unsigned TOP_QUIET = 128;
  localparam int unsigned QUIET_W = 8;

  // ==========================================================================
  // Interval and spacing after a forced REF
  // ==========================================================================
  logic [        15:0] zq_count_q;
  logic [ZQ_GAP_W-1:0] zq_gap_q;
  logic [ QUIET_W-1:0] quiet_q;
  logic                top_quiet;
  logic                zq_due;

  assign zq_due    = zq_en && (zq_interval != '0) && (zq_count_q >= zq_interval);
  assign top_quiet = (quiet_q >= QUIET_W'(TOP_QUIET));

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      zq_count_q <= '0;
      zq_gap_q   <= '0;
      quiet_q    <= '0;
    end else begin
      if (zq_issued) begin
        zq_count_q <= '0;
      end else if (kilo_tick && zq_count_q != '1) begin
        zq_count_q <= zq_count_q + 16'd1;
      end

      if (forced_grant) begin
        zq_gap_q <= ZQ_GAP_W'(ZQ_GAP - 1);
      end else if (zq_gap_q != '0) begin
        zq_gap_q <= zq_gap_q - ZQ_GAP_W'(1);
      end

      if (top_pending) begin
        quiet_q <= '0;
      end else if (!top_quiet) begin
        quiet_q <= quiet_q + QUIET_W'(1);
      end
    end
  end

  // ==========================================================================
  // Deferral limit and guard spans
  // ==========================================================================
  logic [       15:0] zq_wait_q;
  logic               zq_moved_q;
  logic [GUARD_W-1:0] since_ref_q;
  logic [GUARD_W-1:0] since_zq_q;
  logic [ REFI_W-1:0] refi_half;
  logic               near_ref;
  logic               zq_forced;

  assign refi_half = refi_cycles >> 1;
  // A forced REF may wait for its last moment, LEAD cycles before the tick
  assign near_ref = (since_ref_q < zq_guard) ||
                    (ref_soon && (refi_count < (REFI_W'(zq_guard) + REFI_W'(lead_cycles))));
  assign zq_forced = zq_due && (zq_wait_q >= zq_limit);

  // A limit that expires near a REF waits for the middle of an interval,
  // so that a top-class read never pays for a ZQCS and a forced REF together
  always_comb begin
    if (zq_moved_q) begin
      zq_force_go = zq_forced && ((refi_count == refi_half) ||
                                  ((refi_count < refi_half) && !near_ref));
    end else begin
      zq_force_go = zq_forced && !near_ref;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      zq_wait_q   <= '0;
      zq_moved_q  <= 1'b0;
      since_ref_q <= '1;
      since_zq_q  <= '1;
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

      if (zq_issued) begin
        since_zq_q <= '0;
      end else if (since_zq_q != '1) begin
        since_zq_q <= since_zq_q + GUARD_W'(1);
      end
    end
  end

  // A forced REF that is not yet at its last moment keeps the guard span
  // after a ZQCS, so that one top-class read never pays for both
  assign zq_recent = (since_zq_q < zq_guard);

  // ==========================================================================
  // Start
  // ==========================================================================
  // A forced ZQCS may run inside a forced-refresh window, because under a
  // constant top-class stream the window stays open for most of every interval
  assign zq_start = zq_due && (zq_gap_q == '0) &&
                    ((top_quiet && !top_pending && !window_open) || zq_force_go);

endmodule
