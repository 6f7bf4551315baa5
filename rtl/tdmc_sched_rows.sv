// ============================================================================
// tdmc_sched_rows.sv : row runs and idle time of the open rows
// ============================================================================
module tdmc_sched_rows
  import tdmc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic [7:0] row_idle,
    input logic [7:0] row_run,
    input logic [7:0] page_idle,

    // Batch and bank state
    input logic [RANK_W-1:0]    cur_rank,
    input logic [NUM_BANKS-1:0] bank_open,

    // Commands on the issue interface this cycle
    input logic                   act_valid,
    input logic [FLAT_BANK_W-1:0] act_bank,
    input logic                   cas_valid,
    input logic [FLAT_BANK_W-1:0] cas_bank,

    // Per bank
    output logic [NUM_BANKS-1:0] kept,
    output logic [NUM_BANKS-1:0] kept_after,
    output logic [NUM_BANKS-1:0] run_over,
    output logic [NUM_BANKS-1:0] idle_over
);

  localparam int unsigned COUNT_W = 8;

  logic [NUM_BANKS-1:0][COUNT_W-1:0] cas_count;
  logic [NUM_BANKS-1:0][COUNT_W-1:0] idle_count;
  logic [NUM_BANKS-1:0]              act_now;
  logic [NUM_BANKS-1:0]              cas_now;

  // ==========================================================================
  // Commands per bank
  // ==========================================================================
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      act_now[b] = act_valid && (act_bank == FLAT_BANK_W'(b));
      cas_now[b] = cas_valid && (cas_bank == FLAT_BANK_W'(b));
    end
  end

  // ==========================================================================
  // CAS since ACT and cycles since the last ACT or CAS
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cas_count  <= '0;
      idle_count <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (act_now[b]) begin
          cas_count[b] <= '0;
        end else if (cas_now[b] && (cas_count[b] != '1)) begin
          cas_count[b] <= cas_count[b] + COUNT_W'(1);
        end

        if (act_now[b] || cas_now[b]) begin
          idle_count[b] <= '0;
        end else if (idle_count[b] != '1) begin
          idle_count[b] <= idle_count[b] + COUNT_W'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Row state with the commands of this cycle folded in
  // ==========================================================================
  // The commands on the interface now are folded in, so that a decision of
  // this cycle sees every CAS that the timing engine already counts. A CAS
  // now can only raise the count by one, which the compares below use in
  // place of an add.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic current;
      logic ran_one;
      logic ran_two;
      logic limit_now;
      logic limit_after;
      logic recent;

      current = (RANK_W'(b >> BANK_W) == cur_rank);

      ran_one = (cas_count[b] >= COUNT_W'(1)) || cas_now[b];
      ran_two = (cas_count[b] >= COUNT_W'(2)) || (cas_now[b] && (cas_count[b] == COUNT_W'(1)));
      limit_now   = (row_run != '0) && ((cas_count[b] >= row_run) ||
                                        (cas_now[b] && (cas_count[b] == row_run - COUNT_W'(1))));
      limit_after = (row_run != '0) && ((cas_count[b] >= row_run - COUNT_W'(1)) ||
                                        (cas_now[b] && (cas_count[b] == row_run - COUNT_W'(2))));
      recent = cas_now[b] || (idle_count[b] < row_idle);

      run_over[b] = bank_open[b] && !act_now[b] && limit_now;
      kept[b]       = bank_open[b] && !act_now[b] && current && (row_idle != '0) && ran_two &&
          recent && !limit_now;
      kept_after[b] = (row_idle != '0) && ran_one && !limit_after;
      idle_over[b] = bank_open[b] && !act_now[b] && !cas_now[b] && (idle_count[b] >= page_idle);
    end
  end

endmodule
