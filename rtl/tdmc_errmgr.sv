// ============================================================================
// tdmc_errmgr.sv : error log, region counters and interrupt
// ============================================================================
module tdmc_errmgr
  import tdmc_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
           tdmc_cfg_if.unit                         csr,
           tdmc_rd_result_if.sink                   rd_result,
    input  logic                                    init_done_pulse,
    input  logic                                    scrub_pass_done,
    input  logic                                    prof_done,
    input  logic                                    prof_invalid,
    input  logic                                    phymstr_active,
    input  logic                  [LINE_ADDR_W-1:0] scrub_pos,
    input  logic                  [           15:0] scrub_passes,
    output err_status_t                             err_status,
    output logic                  [            7:0] int_status,
    output logic                                    irq
);

  localparam int unsigned CNT_W = 16;
  localparam int unsigned CNT_MAX = (1 << CNT_W) - 1;

  // ==========================================================================
  // Result capture
  // ==========================================================================
  // Profiler compare reads carry raw data and are never logged or counted
  logic     event_valid;
  rd_info_t event_info;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
    end else begin
      event_valid <= rd_result.valid && rd_result.info.status != RD_OK &&
                     rd_result.info.tag.op != OP_COMPARE;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_result.valid) begin
      event_info <= rd_result.info;
    end
  end

  logic event_corr;
  logic event_bad;

  assign event_corr = event_valid && event_info.status == RD_CORRECTED;
  assign event_bad  = event_valid && event_info.status != RD_CORRECTED;

  // ==========================================================================
  // Error log
  // ==========================================================================
  // A clear and a new error in the same cycle leave the new error logged
  err_log_t log_q;
  err_log_t log_base;

  assign log_base = csr.cmd.err_clear ? '0 : log_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_q <= '0;
    end else if (event_valid && !log_base.valid) begin
      log_q.valid     <= 1'b1;
      log_q.overflow  <= 1'b0;
      log_q.status    <= event_info.status;
      log_q.op        <= event_info.tag.op;
      log_q.src       <= event_info.tag.src;
      log_q.region    <= event_info.tag.attr.index;
      log_q.beat      <= event_info.err_beat;
      log_q.syndrome  <= event_info.syndrome;
      log_q.line_addr <= event_info.tag.line_addr;
    end else if (event_valid) begin
      log_q.overflow <= 1'b1;
    end else begin
      log_q <= log_base;
    end
  end

  // ==========================================================================
  // Region counters
  // ==========================================================================
  logic [NUM_REGION_CNT-1:0][CNT_W-1:0] cnt_corr_q;
  logic [NUM_REGION_CNT-1:0][CNT_W-1:0] cnt_uncorr_q;

  for (genvar region = 0; region < NUM_REGION_CNT; region++) begin : g_cnt
    logic             hit;
    logic [CNT_W-1:0] corr_q;
    logic [CNT_W-1:0] uncorr_q;
    logic [CNT_W-1:0] corr_base;
    logic [CNT_W-1:0] uncorr_base;

    assign hit         = event_info.tag.attr.index == REGION_W'(region);
    assign corr_base   = csr.cmd.cnt_clear ? '0 : corr_q;
    assign uncorr_base = csr.cmd.cnt_clear ? '0 : uncorr_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        corr_q   <= '0;
        uncorr_q <= '0;
      end else begin
        corr_q <= corr_base;
        if (event_corr && hit && corr_base != CNT_W'(CNT_MAX)) begin
          corr_q <= corr_base + 1'b1;
        end
        uncorr_q <= uncorr_base;
        if (event_bad && hit && uncorr_base != CNT_W'(CNT_MAX)) begin
          uncorr_q <= uncorr_base + 1'b1;
        end
      end
    end

    assign cnt_corr_q[region]   = corr_q;
    assign cnt_uncorr_q[region] = uncorr_q;
  end

  // ==========================================================================
  // Interrupt status
  // ==========================================================================
  // A source that fires in the cycle of its clear stays set
  logic       phymstr_active_q;
  logic [7:0] int_set;
  logic [7:0] int_q;

  always_comb begin
    int_set                = '0;
    int_set[INT_CORR]      = event_corr;
    int_set[INT_UNCORR]    = event_bad && event_info.status == RD_UNCORR;
    int_set[INT_CONTRA]    = event_bad && event_info.status == RD_CONTRA;
    int_set[INT_PROF_DONE] = prof_done;
    int_set[INT_INIT_DONE] = init_done_pulse;
    int_set[INT_SCRUB]     = scrub_pass_done;
    int_set[INT_PHYMSTR]   = phymstr_active && !phymstr_active_q;
    int_set[INT_PROF_INVALID] = prof_invalid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phymstr_active_q <= 1'b0;
      int_q            <= '0;
      irq              <= 1'b0;
    end else begin
      phymstr_active_q <= phymstr_active;
      int_q            <= (int_q & ~csr.cmd.int_clear) | int_set;
      irq              <= |(int_q & csr.cfg.misc.int_en);
    end
  end

  assign int_status = int_q;

  // ==========================================================================
  // Status
  // ==========================================================================
  always_comb begin
    err_status              = '0;
    err_status.log          = log_q;
    err_status.cnt_corr     = cnt_corr_q;
    err_status.cnt_uncorr   = cnt_uncorr_q;
    err_status.scrub_pos    = scrub_pos;
    err_status.scrub_passes = scrub_passes;
  end

endmodule
