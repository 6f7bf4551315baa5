// ============================================================================
// tdmc_wpath.sv : write data fetch, encode, DBI and RMW merge
// ============================================================================
module tdmc_wpath
  import tdmc_pkg::*;
#(
    parameter int unsigned DELAY_DEPTH = 32
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
           tdmc_cfg_if.unit                                   csr,
           tdmc_cmd_if.sink                                   cmd,
           tdmc_wdata_if.wpath                                port_wdata [NUM_PORTS],
           tdmc_wdata_if.wpath                                scrub_wdata,
           tdmc_wdata_if.wpath                                prof_wdata,
           tdmc_rd_result_if.sink                             rd_result,
    output logic                  [           DFI_PHASES-1:0] wr_en,
    output logic                  [DFI_PHASES*DFI_DATA_W-1:0] wr_data,
    output logic                  [DFI_PHASES*DFI_MASK_W-1:0] wr_mask,
    output logic                  [ DFI_PHASES*MAX_RANKS-1:0] wr_cs_n
);

  // Cycles from the buffer read to the encoded line on wr_data
  localparam int unsigned FETCH_LEAD = 3;
  localparam int unsigned DELAY_W = $clog2(DELAY_DEPTH);
  localparam int unsigned TAP_EN = 0;
  localparam int unsigned TAP_FETCH = 1;

  typedef struct packed {
    logic [RANK_W-1:0]      rank;
    req_op_e                op;
    logic [SRC_W-1:0]       src;
    logic [BUF_W-1:0]       buf_idx;
    cell_pol_e              pol;
    code_mode_e             mode;
    logic [LINE_ADDR_W-1:0] line_addr;
  } wr_cas_t;

  function automatic code_mode_e coding(req_op_e op, code_mode_e mode);
    if (op == OP_FILL || op == OP_COMPARE) begin
      return CODE_RAW;
    end
    return (mode == CODE_RAW) ? CODE_SECDED : mode;
  endfunction

  // ==========================================================================
  // Write latency from the DFI registers
  // ==========================================================================
  // The CAS reaches the pins in phase 2 of the cycle after cmd, and wr_*
  // reach them one cycle after they are driven, so a lead of 2 + N nCK from
  // this cycle lands N nCK after the CAS.
  logic [        7:0] en_lead;
  logic [        7:0] data_lead;
  logic [DELAY_W-1:0] en_delay;
  logic [DELAY_W-1:0] fetch_delay;
  logic [        1:0] en_phase;
  logic [        1:0] data_phase;

  assign en_lead   = 8'd2 + 8'(csr.cfg.dfi.tphy_wrlat);
  assign data_lead = en_lead + 8'(csr.cfg.dfi.tphy_wrdata);

  // These follow the registers every cycle, reset included, so a CAS in the
  // first cycle after reset already sees the programmed latency.
  always_ff @(posedge clk) begin
    en_delay <= DELAY_W'(en_lead[7:2]);
    fetch_delay <= (data_lead[7:2] > 6'(FETCH_LEAD)) ? DELAY_W'(data_lead[7:2] - 6'(FETCH_LEAD)) : '0;
    en_phase <= en_lead[1:0];
    data_phase <= data_lead[1:0];
  end

  // ==========================================================================
  // Write CAS delay ring
  // ==========================================================================
  wr_cas_t                    cas_in;
  logic    [1:0]              tap_valid;
  wr_cas_t [1:0]              tap_cas;
  logic    [1:0][DELAY_W-1:0] tap_delay;

  assign cas_in.rank          = cmd.cas.rank;
  assign cas_in.op            = cmd.cas.tag.op;
  assign cas_in.src           = cmd.cas.tag.src;
  assign cas_in.buf_idx       = cmd.cas.tag.buf_idx;
  assign cas_in.pol           = cmd.cas.tag.attr.pol;
  assign cas_in.mode          = cmd.cas.tag.attr.mode;
  assign cas_in.line_addr     = cmd.cas.tag.line_addr;
  assign tap_delay[TAP_EN]    = en_delay;
  assign tap_delay[TAP_FETCH] = fetch_delay;

  tdmc_cas_delay #(
      .WIDTH($bits(wr_cas_t)),
      .DEPTH(DELAY_DEPTH),
      .TAPS (2)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd.cas.valid && cmd.cas.write),
      .in_data  (cas_in),
      .delay    (tap_delay),
      .out_valid(tap_valid),
      .out_data (tap_cas)
  );

  // ==========================================================================
  // Write data enable and rank
  // ==========================================================================
  logic                                 en_valid_prev;
  logic [    RANK_W-1:0]                en_rank_prev;
  logic [DFI_PHASES-1:0][          0:0] en_cur;
  logic [DFI_PHASES-1:0][          0:0] en_prev;
  logic [DFI_PHASES-1:0][          0:0] en_out;
  logic [DFI_PHASES-1:0][MAX_RANKS-1:0] cs_cur;
  logic [DFI_PHASES-1:0][MAX_RANKS-1:0] cs_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      en_valid_prev <= 1'b0;
      en_rank_prev  <= '0;
    end else begin
      en_valid_prev <= tap_valid[TAP_EN];
      en_rank_prev  <= tap_cas[TAP_EN].rank;
    end
  end

  always_comb begin
    for (int phase = 0; phase < DFI_PHASES; phase++) begin
      en_cur[phase]  = tap_valid[TAP_EN];
      en_prev[phase] = en_valid_prev;
      cs_cur[phase]  = tap_valid[TAP_EN] ? ~(MAX_RANKS'(1) << tap_cas[TAP_EN].rank) : '1;
      cs_prev[phase] = en_valid_prev ? ~(MAX_RANKS'(1) << en_rank_prev) : '1;
    end
  end

  tdmc_phase_align #(
      .WIDTH(1)
  ) u_align_en (
      .current (en_cur),
      .previous(en_prev),
      .offset  (en_phase),
      .phases  (en_out)
  );

  tdmc_phase_align #(
      .WIDTH(MAX_RANKS)
  ) u_align_cs (
      .current (cs_cur),
      .previous(cs_prev),
      .offset  (en_phase),
      .phases  (wr_cs_n)
  );

  assign wr_en = en_out;

  // ==========================================================================
  // Buffer fetch
  // ==========================================================================
  // The rank of the fetch tap is unused, wr_cs_n takes it from the enable tap
  logic    fetch_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wr_cas_t fetch_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fetch_valid = tap_valid[TAP_FETCH];
  assign fetch_tag   = tap_cas[TAP_FETCH];

  logic       [NUM_SRC-1:0][    LINE_W-1:0] src_data;
  logic       [NUM_SRC-1:0][ECC_LINE_W-1:0] src_ecc;
  logic                                     f1_valid;
  logic       [NUM_SRC-1:0]                 f1_src_hot;
  logic       [  SRC_W-1:0]                 f1_src;
  logic       [  BUF_W-1:0]                 f1_buf_idx;
  code_mode_e                               f1_mode;
  cell_pol_e                                f1_pol;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port_wdata[p].rd_en        = fetch_valid && (fetch_tag.src == SRC_W'(p));
    assign port_wdata[p].rd_line      = fetch_tag.buf_idx;
    assign port_wdata[p].rd_line_addr = fetch_tag.line_addr;
    assign port_wdata[p].release_en   = f1_valid && (f1_src == SRC_W'(p));
    assign port_wdata[p].release_line = f1_buf_idx;
    assign src_data[p]                = port_wdata[p].rd_data;
    assign src_ecc[p]                 = port_wdata[p].rd_ecc;
  end

  assign scrub_wdata.rd_en        = fetch_valid && (fetch_tag.src == SRC_W'(SRC_SCRUB));
  assign scrub_wdata.rd_line      = fetch_tag.buf_idx;
  assign scrub_wdata.rd_line_addr = fetch_tag.line_addr;
  assign scrub_wdata.release_en   = f1_valid && (f1_src == SRC_W'(SRC_SCRUB));
  assign scrub_wdata.release_line = f1_buf_idx;
  assign src_data[SRC_SCRUB]      = scrub_wdata.rd_data;
  assign src_ecc[SRC_SCRUB]       = scrub_wdata.rd_ecc;

  assign prof_wdata.rd_en         = fetch_valid && (fetch_tag.src == SRC_W'(SRC_PROF));
  assign prof_wdata.rd_line       = fetch_tag.buf_idx;
  assign prof_wdata.rd_line_addr  = fetch_tag.line_addr;
  assign prof_wdata.release_en    = f1_valid && (f1_src == SRC_W'(SRC_PROF));
  assign prof_wdata.release_line  = f1_buf_idx;
  assign src_data[SRC_PROF]       = prof_wdata.rd_data;
  assign src_ecc[SRC_PROF]        = prof_wdata.rd_ecc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f1_valid <= 1'b0;
    end else begin
      f1_valid <= fetch_valid;
    end
  end

  always_ff @(posedge clk) begin
    f1_src <= fetch_tag.src;
    for (int src = 0; src < NUM_SRC; src++) begin
      f1_src_hot[src] <= (fetch_tag.src == SRC_W'(src));
    end
    f1_buf_idx <= fetch_tag.buf_idx;
    f1_mode    <= coding(fetch_tag.op, fetch_tag.mode);
    f1_pol     <= fetch_tag.pol;
  end

  // ==========================================================================
  // Encode stage 1, flags and check bits
  // ==========================================================================
  logic [    LINE_W-1:0] line_data;
  logic [ECC_LINE_W-1:0] line_ecc;

  // AND-OR select on a registered one-hot source keeps the mux shallow ahead
  // of the 64-bit popcount
  always_comb begin
    line_data = '0;
    line_ecc  = '0;
    for (int src = 0; src < NUM_SRC; src++) begin
      line_data |= src_data[src] & {LINE_W{f1_src_hot[src]}};
      line_ecc |= src_ecc[src] & {ECC_LINE_W{f1_src_hot[src]}};
    end
  end

  logic                                    e1_valid;
  code_mode_e                              e1_mode;
  cell_pol_e                               e1_pol;
  logic       [BEATS-1:0][BEAT_DATA_W-1:0] e1_data;
  logic       [BEATS-1:0][            7:0] e1_raw_ecc;
  logic       [BEATS-1:0][            7:0] e1_hsiao;
  logic       [BEATS-1:0][            7:0] e1_byte_flag;
  logic       [BEATS-1:0]                  e1_word_flag;
  logic       [BEATS-1:0][            6:0] e1_sec;

  for (genvar beat = 0; beat < BEATS; beat++) begin : g_check
    logic [7:0] hsiao_check;
    logic [7:0] byte_flag;
    logic       word_flag;
    logic [6:0] sec_check;

    tdmc_enc_check u_check (
        .data       (line_data[BEAT_DATA_W*beat+:BEAT_DATA_W]),
        .pol        (f1_pol),
        .hsiao_check(hsiao_check),
        .byte_flag  (byte_flag),
        .word_flag  (word_flag),
        .sec_check  (sec_check)
    );

    always_ff @(posedge clk) begin
      e1_data[beat]      <= line_data[BEAT_DATA_W*beat+:BEAT_DATA_W];
      e1_raw_ecc[beat]   <= line_ecc[8*beat+:8];
      e1_hsiao[beat]     <= hsiao_check;
      e1_byte_flag[beat] <= byte_flag;
      e1_word_flag[beat] <= word_flag;
      e1_sec[beat]       <= sec_check;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e1_valid <= 1'b0;
    end else begin
      e1_valid <= f1_valid;
    end
  end

  always_ff @(posedge clk) begin
    e1_mode <= f1_mode;
    e1_pol  <= f1_pol;
  end

  // ==========================================================================
  // Encode stage 2, stored beats and write DBI
  // ==========================================================================
  logic                         e2_valid;
  logic [BEATS-1:0][BEAT_W-1:0] e2_bus;
  logic [BEATS-1:0][ LANES-1:0] e2_dbi_n;

  for (genvar beat = 0; beat < BEATS; beat++) begin : g_apply
    logic [BEAT_W-1:0] bus;
    logic [ LANES-1:0] dbi_n;

    tdmc_enc_apply u_apply (
        .mode       (e1_mode),
        .pol        (e1_pol),
        .dbi_en     (csr.cfg.misc.wr_dbi_en),
        .data       (e1_data[beat]),
        .raw_ecc    (e1_raw_ecc[beat]),
        .hsiao_check(e1_hsiao[beat]),
        .byte_flag  (e1_byte_flag[beat]),
        .word_flag  (e1_word_flag[beat]),
        .sec_check  (e1_sec[beat]),
        .bus        (bus),
        .dbi_n      (dbi_n)
    );

    always_ff @(posedge clk) begin
      e2_bus[beat]   <= bus;
      e2_dbi_n[beat] <= dbi_n;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e2_valid <= 1'b0;
    end else begin
      e2_valid <= e1_valid;
    end
  end

  // ==========================================================================
  // Write data placement
  // ==========================================================================
  // The burst may start mid-cycle, so the line of the cycle before is kept
  // to finish its last phases.
  logic                                  e3_valid;
  logic [     BEATS-1:0][    BEAT_W-1:0] e3_bus;
  logic [     BEATS-1:0][     LANES-1:0] e3_dbi_n;
  logic [DFI_PHASES-1:0][DFI_DATA_W-1:0] data_cur;
  logic [DFI_PHASES-1:0][DFI_DATA_W-1:0] data_prev;
  logic [DFI_PHASES-1:0][DFI_MASK_W-1:0] mask_cur;
  logic [DFI_PHASES-1:0][DFI_MASK_W-1:0] mask_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e3_valid <= 1'b0;
    end else begin
      e3_valid <= e2_valid;
    end
  end

  always_ff @(posedge clk) begin
    e3_bus   <= e2_bus;
    e3_dbi_n <= e2_dbi_n;
  end

  always_comb begin
    for (int phase = 0; phase < DFI_PHASES; phase++) begin
      data_cur[phase]  = e2_valid ? {e2_bus[2*phase+1], e2_bus[2*phase]} : '0;
      data_prev[phase] = e3_valid ? {e3_bus[2*phase+1], e3_bus[2*phase]} : '0;
      mask_cur[phase]  = e2_valid ? {e2_dbi_n[2*phase+1], e2_dbi_n[2*phase]} : '1;
      mask_prev[phase] = e3_valid ? {e3_dbi_n[2*phase+1], e3_dbi_n[2*phase]} : '1;
    end
  end

  tdmc_phase_align #(
      .WIDTH(DFI_DATA_W)
  ) u_align_data (
      .current (data_cur),
      .previous(data_prev),
      .offset  (data_phase),
      .phases  (wr_data)
  );

  tdmc_phase_align #(
      .WIDTH(DFI_MASK_W)
  ) u_align_mask (
      .current (mask_cur),
      .previous(mask_prev),
      .offset  (data_phase),
      .phases  (wr_mask)
  );

  // ==========================================================================
  // RMW merge and cancel
  // ==========================================================================
  logic merge_ok;
  logic cancel;

  assign merge_ok = rd_result.valid && (rd_result.info.tag.op == OP_PWRITE)
      && ((rd_result.info.status == RD_OK) || (rd_result.info.status == RD_CORRECTED));
  assign cancel   = rd_result.valid && (rd_result.info.tag.op == OP_PWRITE)
      && ((rd_result.info.status == RD_UNCORR) || (rd_result.info.status == RD_CONTRA));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_merge
    assign port_wdata[p].merge_en    = merge_ok && (rd_result.info.tag.src == SRC_W'(p));
    assign port_wdata[p].merge_line  = rd_result.info.tag.buf_idx;
    assign port_wdata[p].merge_data  = rd_result.data;
    assign port_wdata[p].cancel_en   = cancel && (rd_result.info.tag.src == SRC_W'(p));
    assign port_wdata[p].cancel_line = rd_result.info.tag.buf_idx;
  end

  assign scrub_wdata.merge_en    = 1'b0;
  assign scrub_wdata.merge_line  = '0;
  assign scrub_wdata.merge_data  = '0;
  assign scrub_wdata.cancel_en   = 1'b0;
  assign scrub_wdata.cancel_line = '0;
  assign prof_wdata.merge_en     = 1'b0;
  assign prof_wdata.merge_line   = '0;
  assign prof_wdata.merge_data   = '0;
  assign prof_wdata.cancel_en    = 1'b0;
  assign prof_wdata.cancel_line  = '0;

endmodule
