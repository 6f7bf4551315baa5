// ============================================================================
// tdmc_profiler.sv : retention profiler engine
// ============================================================================
module tdmc_profiler
  import tdmc_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
           tdmc_cfg_if.unit                           csr,
           tdmc_line_req_if.requester                 req,
           tdmc_wdata_if.buffer                       wdata,
           tdmc_rd_result_if.sink                     rd_result,
    input  logic                      [MAX_RANKS-1:0] rank_pending,
    input  logic                      [MAX_RANKS-1:0] rank_sref,
    output logic                      [MAX_RANKS-1:0] hold,
    output prof_status_t                              status,
    output logic                                      done,
    output logic                                      invalid
);

  // ==========================================================================
  // Pattern
  // ==========================================================================
  // Galois LFSR, x^32 + x^22 + x^2 + x + 1, shifting right. Bit i of a line
  // pattern is the low state bit after i steps from the line's seed. The
  // pattern of one line is a fixed linear map of its seed, so each bit is
  // the parity of the seed under a constant mask.
  localparam int unsigned LFSR_W = 32;
  localparam logic [LFSR_W-1:0] TAPS = 32'h8020_0003;
  localparam int unsigned PATTERN_W = RAW_LINE_W;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_W) + 1;
  localparam int unsigned LINE_COUNT_W = $clog2(PATTERN_W + 1);
  localparam int unsigned QUIET_CYCLES = 16;
  localparam int unsigned DRAIN_CYCLES = 8;

  typedef logic [PATTERN_W-1:0][LFSR_W-1:0] pattern_masks_t;

  function automatic pattern_masks_t pattern_masks();
    pattern_masks_t                          masks;
    logic           [LFSR_W-1:0][LFSR_W-1:0] state;
    logic           [LFSR_W-1:0]             low;
    for (int j = 0; j < LFSR_W; j++) begin
      state[j] = LFSR_W'(1) << j;
    end
    for (int i = 0; i < PATTERN_W; i++) begin
      masks[i] = state[0];
      low      = state[0];
      for (int j = 0; j < LFSR_W - 1; j++) begin
        state[j] = state[j+1] ^ (TAPS[j] ? low : '0);
      end
      state[LFSR_W-1] = TAPS[LFSR_W-1] ? low : '0;
    end
    return masks;
  endfunction

  localparam pattern_masks_t MASKS = pattern_masks();

  function automatic logic [PATTERN_W-1:0] pattern(logic [LFSR_W-1:0] seed,
                                                   logic [LINE_ADDR_W-1:0] line_addr);
    logic [LFSR_W-1:0]    state;
    logic [PATTERN_W-1:0] bits;
    state = seed ^ LFSR_W'(line_addr);
    if (state == '0) state = LFSR_W'(1);
    for (int i = 0; i < PATTERN_W; i++) begin
      bits[i] = ^(state & MASKS[i]);
    end
    return bits;
  endfunction

  // ==========================================================================
  // Phases
  // ==========================================================================
  typedef enum logic [2:0] {
    PH_IDLE    = 3'd0,
    PH_DRAIN   = 3'd1,
    PH_FILL    = 3'd2,
    PH_HOLD    = 3'd3,
    PH_COMPARE = 3'd4,
    PH_DONE    = 3'd5
  } phase_e;

  phase_e              phase_q;
  logic   [RANK_W-1:0] rank_q;
  logic                start_ok;
  logic                walk_done;
  logic                quiet;
  logic                hold_done;
  logic                compare_done;
  logic                handshake;

  // The start is taken only for a rank taken offline and a valid row range
  assign start_ok = csr.cmd.prof_start && csr.cfg.misc.rank_offline[csr.cfg.misc.prof_rank] &&
                    csr.cfg.misc.prof_row_end >= csr.cfg.misc.prof_row_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
      rank_q  <= '0;
      done    <= 1'b0;
    end else begin
      done <= 1'b0;
      unique case (phase_q)
        PH_IDLE, PH_DONE: begin
          if (start_ok) begin
            phase_q <= PH_DRAIN;
            rank_q  <= csr.cfg.misc.prof_rank;
          end
        end
        PH_DRAIN: if (quiet) phase_q <= PH_FILL;
        PH_FILL:  if (walk_done && quiet) phase_q <= PH_HOLD;
        PH_HOLD:  if (hold_done) phase_q <= PH_COMPARE;
        PH_COMPARE: begin
          if (compare_done) begin
            phase_q <= PH_DONE;
            done    <= 1'b1;
          end
        end
        default:  phase_q <= PH_IDLE;
      endcase
    end
  end

  // No queued entry of the rank for a while, which also covers requests
  // still in the admission pipeline. Every accepted request restarts it.
  logic [$clog2(QUIET_CYCLES+1)-1:0] quiet_q;

  always_ff @(posedge clk) begin
    if (!rst_n || rank_pending[rank_q] || handshake ||
        (phase_q != PH_DRAIN && phase_q != PH_FILL)) begin
      quiet_q <= '0;
    end else if (!quiet) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  assign quiet = quiet_q == $bits(quiet_q)'(QUIET_CYCLES);

  // ==========================================================================
  // Line walk
  // ==========================================================================
  // Columns first, then rows, then banks. The line address of each DRAM
  // coordinate is found by running the address map backwards.
  logic                      walk_active;
  logic    [     BANK_W-1:0] bank_q;
  logic    [      ROW_W-1:0] row_q;
  logic    [     LCOL_W-1:0] col_q;
  logic    [     LCOL_W-1:0] col_last;
  logic                      walk_last;
  logic                      walk_start;
  logic                      load;
  logic                      req_valid_q;
  req_op_e                   req_op_q;
  logic    [LINE_ADDR_W-1:0] req_addr_q;
  logic    [LINE_ADDR_W-1:0] walk_addr;

  always_comb begin
    if (csr.cfg.geom.col_w <= 4'd3) begin
      col_last = '0;
    end else if (csr.cfg.geom.col_w < 4'(LCOL_W + 3)) begin
      col_last = ~({LCOL_W{1'b1}} << (csr.cfg.geom.col_w - 4'd3));
    end else begin
      col_last = '1;
    end
  end

  // The width fields of the geometry are not needed to place the bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LINE_ADDR_W-1:0] line_of(geom_cfg_t geom, logic [RANK_W-1:0] rank,
                                                     logic [BANK_W-1:0] bank, logic [ROW_W-1:0] row,
                                                     logic [LCOL_W-1:0] col);
    logic [       BG_W-1:0] bg;
    logic [       BA_W-1:0] ba;
    logic [LINE_ADDR_W-1:0] addr;
    bg = bank[BANK_W-1:BA_W];
    ba = bank[BA_W-1:0];
    if (geom.bank_hash) begin
      bg = bg ^ row[BG_W-1:0];
      ba = ba ^ row[BG_W+BA_W-1:BG_W];
    end
    addr = '0;
    for (int p = 0; p < LINE_ADDR_W; p++) begin
      if (geom.map_rank == MAP_SEL_W'(p)) addr[p] = addr[p] | rank[0];
      for (int k = 0; k < BG_W; k++) begin
        if (geom.map_bg[k] == MAP_SEL_W'(p)) addr[p] = addr[p] | bg[k];
      end
      for (int k = 0; k < BA_W; k++) begin
        if (geom.map_ba[k] == MAP_SEL_W'(p)) addr[p] = addr[p] | ba[k];
      end
      for (int k = 0; k < ROW_W; k++) begin
        if (geom.map_row[k] == MAP_SEL_W'(p)) addr[p] = addr[p] | row[k];
      end
      for (int k = 0; k < LCOL_W; k++) begin
        if (geom.map_col[k] == MAP_SEL_W'(p)) addr[p] = addr[p] | col[k];
      end
    end
    return addr;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign walk_addr  = line_of(csr.cfg.geom, rank_q, bank_q, row_q, col_q);
  assign walk_last  = col_q == col_last && row_q == csr.cfg.misc.prof_row_end && bank_q == '1;
  assign walk_start = (phase_q == PH_DRAIN && quiet) || (phase_q == PH_HOLD && hold_done);
  assign handshake  = req_valid_q && req.ready;
  assign load       = walk_active && (!req_valid_q || handshake);
  assign walk_done  = !walk_active && !req_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
      bank_q      <= '0;
      row_q       <= '0;
      col_q       <= '0;
    end else if (walk_start) begin
      walk_active <= 1'b1;
      bank_q      <= '0;
      row_q       <= csr.cfg.misc.prof_row_start;
      col_q       <= '0;
    end else if (load) begin
      if (walk_last) begin
        walk_active <= 1'b0;
      end
      if (col_q != col_last) begin
        col_q <= col_q + 1'b1;
      end else begin
        col_q <= '0;
        if (row_q != csr.cfg.misc.prof_row_end) begin
          row_q <= row_q + 1'b1;
        end else begin
          row_q  <= csr.cfg.misc.prof_row_start;
          bank_q <= bank_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_op_q    <= OP_FILL;
      req_addr_q  <= '0;
    end else if (load) begin
      req_valid_q <= 1'b1;
      req_op_q    <= (phase_q == PH_FILL) ? OP_FILL : OP_COMPARE;
      req_addr_q  <= walk_addr;
    end else if (handshake) begin
      req_valid_q <= 1'b0;
    end
  end

  always_comb begin
    req.valid         = req_valid_q;
    req.req           = '0;
    req.req.op        = req_op_q;
    req.req.line_addr = req_addr_q;
    req.excl_ok       = 1'b0;
    req.backlog       = '0;
  end

  // ==========================================================================
  // Refresh hold
  // ==========================================================================
  localparam int unsigned PRESCALE_W = 16;
  localparam int unsigned HOLD_W = 24;

  logic [PRESCALE_W-1:0] prescale_q;
  logic [PRESCALE_W-1:0] prescale_last;
  logic [    HOLD_W-1:0] hold_left_q;

  assign prescale_last = ~({PRESCALE_W{1'b1}} << csr.cfg.misc.prof_prescale);
  assign hold_done     = phase_q == PH_HOLD && hold_left_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prescale_q  <= '0;
      hold_left_q <= '0;
    end else if (phase_q != PH_HOLD) begin
      prescale_q  <= '0;
      hold_left_q <= csr.cfg.misc.prof_hold;
    end else if (prescale_q == prescale_last) begin
      prescale_q <= '0;
      if (hold_left_q != '0) begin
        hold_left_q <= hold_left_q - 1'b1;
      end
    end else begin
      prescale_q <= prescale_q + 1'b1;
    end
  end

  // The hold is registered on the phase change rather than decoded from the
  // phase, because it starts a path through the refresh and handshake units
  // into the scheduler's owner choice.
  always_ff @(posedge clk) begin
    if (!rst_n || hold_done) begin
      hold <= '0;
    end else if (phase_q == PH_FILL && walk_done && quiet) begin
      hold[rank_q] <= 1'b1;
    end
  end

  // ==========================================================================
  // Fill data
  // ==========================================================================
  logic [PATTERN_W-1:0] fill_pattern_q;

  always_ff @(posedge clk) begin
    if (wdata.rd_en) begin
      fill_pattern_q <= pattern(csr.cfg.misc.prof_seed, wdata.rd_line_addr);
    end
  end

  assign wdata.rd_data = fill_pattern_q[LINE_W-1:0];
  assign wdata.rd_ecc  = fill_pattern_q[PATTERN_W-1:LINE_W];
  assign wdata.rd_strb = '1;

  // ==========================================================================
  // Compare pipeline
  // ==========================================================================
  // Stage 1 captures the raw line, stage 2 forms the flip vectors, stage 3
  // counts each beat, stage 4 sums the beats and stage 5 accumulates.
  logic                   c1_valid;
  logic [  PATTERN_W-1:0] c1_actual;
  logic [LINE_ADDR_W-1:0] c1_line_addr;
  logic [   REGION_W-1:0] c1_region;

  logic                   compare_hit;
  logic                   drop_hit;

  assign compare_hit = rd_result.valid && rd_result.info.tag.src == SRC_W'(SRC_PROF) &&
                       rd_result.info.tag.op == OP_COMPARE;
  assign drop_hit = req.resp_valid && phase_q == PH_COMPARE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
    end else begin
      c1_valid <= compare_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (compare_hit) begin
      c1_actual    <= {rd_result.ecc, rd_result.data};
      c1_line_addr <= rd_result.info.tag.line_addr;
      c1_region    <= rd_result.info.tag.attr.index;
    end
  end

  logic                 c2_valid;
  logic [PATTERN_W-1:0] c2_fell;
  logic [PATTERN_W-1:0] c2_rose;
  logic [ REGION_W-1:0] c2_region;
  logic [PATTERN_W-1:0] c1_expected;

  assign c1_expected = pattern(csr.cfg.misc.prof_seed, c1_line_addr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c2_valid <= 1'b0;
    end else begin
      c2_valid <= c1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (c1_valid) begin
      c2_fell   <= c1_expected & ~c1_actual;
      c2_rose   <= ~c1_expected & c1_actual;
      c2_region <= c1_region;
    end
  end

  logic                                  c3_valid;
  logic [   BEATS-1:0][BEAT_COUNT_W-1:0] c3_fell;
  logic [   BEATS-1:0][BEAT_COUNT_W-1:0] c3_rose;
  logic [   BEATS-1:0][BEAT_COUNT_W-1:0] beat_fell;
  logic [   BEATS-1:0][BEAT_COUNT_W-1:0] beat_rose;
  logic [REGION_W-1:0]                   c3_region;

  for (genvar beat = 0; beat < BEATS; beat++) begin : g_beat
    tdmc_popcount #(
        .WIDTH  (BEAT_W),
        .COUNT_W(BEAT_COUNT_W)
    ) u_fell (
        .bits (c2_fell[beat*BEAT_W+:BEAT_W]),
        .count(beat_fell[beat])
    );

    tdmc_popcount #(
        .WIDTH  (BEAT_W),
        .COUNT_W(BEAT_COUNT_W)
    ) u_rose (
        .bits (c2_rose[beat*BEAT_W+:BEAT_W]),
        .count(beat_rose[beat])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c3_valid <= 1'b0;
    end else begin
      c3_valid <= c2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (c2_valid) begin
      c3_fell   <= beat_fell;
      c3_rose   <= beat_rose;
      c3_region <= c2_region;
    end
  end

  logic                    c4_valid;
  logic [LINE_COUNT_W-1:0] c4_fell;
  logic [LINE_COUNT_W-1:0] c4_rose;
  logic [    REGION_W-1:0] c4_region;
  logic [LINE_COUNT_W-1:0] line_fell;
  logic [LINE_COUNT_W-1:0] line_rose;

  always_comb begin
    line_fell = '0;
    line_rose = '0;
    for (int beat = 0; beat < BEATS; beat++) begin
      line_fell = line_fell + LINE_COUNT_W'(c3_fell[beat]);
      line_rose = line_rose + LINE_COUNT_W'(c3_rose[beat]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c4_valid <= 1'b0;
    end else begin
      c4_valid <= c3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (c3_valid) begin
      c4_fell   <= line_fell;
      c4_rose   <= line_rose;
      c4_region <= c3_region;
    end
  end

  // ==========================================================================
  // Flip counters
  // ==========================================================================
  logic clear_counts;

  assign clear_counts = phase_q == PH_DRAIN;

  for (genvar region = 0; region < NUM_REGION_CNT; region++) begin : g_count
    logic               hit;
    logic [  COUNT_W:0] fell_sum;
    logic [  COUNT_W:0] rose_sum;
    logic [COUNT_W-1:0] fell_q;
    logic [COUNT_W-1:0] rose_q;

    assign hit      = c4_valid && c4_region == REGION_W'(region);
    assign fell_sum = {1'b0, fell_q} + (COUNT_W + 1)'(c4_fell);
    assign rose_sum = {1'b0, rose_q} + (COUNT_W + 1)'(c4_rose);

    always_ff @(posedge clk) begin
      if (!rst_n || clear_counts) begin
        fell_q <= '0;
        rose_q <= '0;
      end else if (hit) begin
        fell_q <= fell_sum[COUNT_W] ? '1 : fell_sum[COUNT_W-1:0];
        rose_q <= rose_sum[COUNT_W] ? '1 : rose_sum[COUNT_W-1:0];
      end
    end

    assign status.flips_1to0[region] = fell_q;
    assign status.flips_0to1[region] = rose_q;
  end

  // ==========================================================================
  // Compare completion
  // ==========================================================================
  // Lines requested and not yet returned or dropped, then the pipeline drain
  localparam int unsigned LINES_W = BANK_W + ROW_W + LCOL_W + 1;

  logic [               LINES_W-1:0] outstanding_q;
  logic [$clog2(DRAIN_CYCLES+1)-1:0] drain_q;
  logic                              returned;

  assign returned = compare_hit || drop_hit;

  always_ff @(posedge clk) begin
    if (!rst_n || phase_q != PH_COMPARE) begin
      outstanding_q <= '0;
    end else if (handshake && !returned) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (!handshake && returned && outstanding_q != '0) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || phase_q != PH_COMPARE || !walk_done || outstanding_q != '0) begin
      drain_q <= '0;
    end else if (!compare_done) begin
      drain_q <= drain_q + 1'b1;
    end
  end

  assign compare_done = drain_q == $bits(drain_q)'(DRAIN_CYCLES);

  // ==========================================================================
  // Run validity
  // ==========================================================================
  // The device refreshes itself in self-refresh, which only a PHY master
  // request can force on an offline rank. A run that sees it in the hold
  // phase is kept going but marked invalid, with one interrupt.
  logic invalid_q;
  logic invalid_set;

  assign invalid_set = (phase_q == PH_HOLD) && rank_sref[rank_q] && !invalid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      invalid_q <= 1'b0;
      invalid   <= 1'b0;
    end else begin
      invalid <= invalid_set;
      if (phase_q == PH_DRAIN) begin
        invalid_q <= 1'b0;
      end else if (invalid_set) begin
        invalid_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  assign status.busy    = phase_q != PH_IDLE && phase_q != PH_DONE;
  assign status.done    = phase_q == PH_DONE;
  assign status.invalid = invalid_q;
  assign status.phase   = phase_q;

  // ==========================================================================
  // Unused inputs
  // ==========================================================================
  logic unused_inputs;
  assign unused_inputs = ^{
    req.resp_write,
    req.resp_buf_idx,
    req.resp_code,
    req.snoop_valid,
    req.snoop_line_addr,
    wdata.rd_line,
    wdata.merge_en,
    wdata.merge_line,
    wdata.merge_data,
    wdata.release_en,
    wdata.release_line,
    wdata.cancel_en,
    wdata.cancel_line,
    rd_result.info.tag.buf_idx,
    rd_result.info.tag.entry,
    rd_result.info.tag.attr.pol,
    rd_result.info.tag.attr.mode,
    rd_result.info.status,
    rd_result.info.err_beat,
    rd_result.info.syndrome
  };

endmodule
