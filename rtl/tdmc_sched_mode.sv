// ============================================================================
// tdmc_sched_mode.sv : read/write mode and turnaround batching
// ============================================================================
module tdmc_sched_mode
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic          [          5:0] wm_high,
    input logic          [          5:0] wm_low,
    input logic          [          7:0] min_batch,
    input logic          [          7:0] wr_idle_exit,
    input port_qos_cfg_t [NUM_PORTS-1:0] port_qos,
    input logic          [          5:0] prof_quota,

    input logic [ENTRIES-1:0]            rd_issuable,
    input logic [ENTRIES-1:0]            wr_issuable,
    input logic [ENTRIES-1:0][SRC_W-1:0] src,
    input logic [ENTRIES-1:0]            urgent,
    input logic [ENTRIES-1:0]            top_class,
    input logic [ENTRIES-1:0]            blocks_read,
    input logic                          cas_issued,

    output logic       mode_write,
    output logic       batch_end_valid,
    output batch_end_e batch_end_cause
);

  localparam int unsigned CNT_W = 7;

  logic [NUM_SRC-1:0][CNT_W-1:0] rd_count;
  logic [NUM_SRC-1:0][CNT_W-1:0] wr_count;
  logic [NUM_SRC-1:0][CNT_W-1:0] quota;
  logic [  CNT_W-1:0]            rd_total;
  logic [  CNT_W-1:0]            wr_total;
  logic [        1:0]            wr_urgent;
  logic [        1:0]            wr_blocking;
  logic [        1:0]            rd_pressing;
  logic [        7:0]            batch;
  logic [        7:0]            wr_idle;
  logic                          to_write;
  logic                          to_read;
  logic                          batch_done_pressing;

  // ==========================================================================
  // Issuable entries per source
  // ==========================================================================
  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      if (s < NUM_PORTS) begin
        quota[s] = CNT_W'(port_qos[s].quota_max);
      end else if (s == SRC_PROF) begin
        quota[s] = CNT_W'(prof_quota);
      end else begin
        quota[s] = CNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_count    <= '0;
      wr_count    <= '0;
      wr_urgent   <= '0;
      wr_blocking <= '0;
      rd_pressing <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        logic [CNT_W-1:0] rd_sum;
        logic [CNT_W-1:0] wr_sum;
        rd_sum = '0;
        wr_sum = '0;
        for (int i = 0; i < ENTRIES; i++) begin
          rd_sum = rd_sum + CNT_W'(rd_issuable[i] && (src[i] == SRC_W'(s)));
          wr_sum = wr_sum + CNT_W'(wr_issuable[i] && (src[i] == SRC_W'(s)));
        end
        rd_count[s] <= rd_sum;
        wr_count[s] <= wr_sum;
      end
      wr_urgent   <= {wr_urgent[0], |(wr_issuable & urgent)};
      wr_blocking <= {wr_blocking[0], |(wr_issuable & blocks_read)};
      rd_pressing <= {rd_pressing[0], |(rd_issuable & (urgent | top_class))};
    end
  end

  // ==========================================================================
  // Totals capped per source
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_total <= '0;
      wr_total <= '0;
    end else begin
      logic [CNT_W-1:0] rd_sum;
      logic [CNT_W-1:0] wr_sum;
      rd_sum = '0;
      wr_sum = '0;
      for (int s = 0; s < NUM_SRC; s++) begin
        rd_sum = rd_sum + ((rd_count[s] > quota[s]) ? quota[s] : rd_count[s]);
        wr_sum = wr_sum + ((wr_count[s] > quota[s]) ? quota[s] : wr_count[s]);
      end
      rd_total <= rd_sum;
      wr_total <= wr_sum;
    end
  end

  // ==========================================================================
  // Mode decision
  // ==========================================================================
  // A read that is urgent or of the top class holds off a switch to writes
  // until the read batch has reached min_batch, so two pressing directions
  // alternate in batches instead of starving each other.
  always_comb begin
    logic batch_done;
    logic low_mark;
    batch_done = (batch >= min_batch);
    low_mark = (wr_total <= CNT_W'(wm_low)) && (rd_total != '0) && !wr_urgent[1] && !wr_blocking[1];

    to_write = (wr_total != '0) && ((rd_total == '0) ||
        ((batch_done || !rd_pressing[1]) &&
         ((wr_total >= CNT_W'(wm_high)) || wr_urgent[1] || wr_blocking[1])));
    batch_done_pressing = batch_done && rd_pressing[1];
    to_read = low_mark || ((wr_total == '0) && (wr_idle >= wr_idle_exit)) || batch_done_pressing;
  end

  // Switch cause
  always_comb begin
    batch_end_valid = (!mode_write && to_write) || (mode_write && to_read);
    batch_end_cause = BATCH_END_NONE;
    if (!mode_write) begin
      if (rd_total == '0) begin
        batch_end_cause = BATCH_END_NO_READ;
      end else if (wr_urgent[1]) begin
        batch_end_cause = BATCH_END_WR_URGENT;
      end else if (wr_blocking[1]) begin
        batch_end_cause = BATCH_END_WR_BLOCKING;
      end else begin
        batch_end_cause = BATCH_END_WM_HIGH;
      end
    end else if (to_read) begin
      if (batch_done_pressing) begin
        batch_end_cause = BATCH_END_PRESSING;
      end else if (wr_total == '0) begin
        batch_end_cause = BATCH_END_WR_IDLE;
      end else begin
        batch_end_cause = BATCH_END_WM_LOW;
      end
    end
    if (!batch_end_valid) begin
      batch_end_cause = BATCH_END_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_write <= 1'b0;
      batch      <= '0;
      wr_idle    <= '0;
    end else begin
      if (!mode_write && to_write) begin
        mode_write <= 1'b1;
        batch      <= '0;
      end else if (mode_write && to_read) begin
        mode_write <= 1'b0;
        batch      <= '0;
      end else if (cas_issued && (batch != '1)) begin
        batch <= batch + 8'd1;
      end

      if (!mode_write || (wr_total != '0)) begin
        wr_idle <= '0;
      end else if (wr_idle != '1) begin
        wr_idle <= wr_idle + 8'd1;
      end
    end
  end

endmodule
