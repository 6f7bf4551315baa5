// ============================================================================
// tdmc_rpath.sv : read data capture, decode and classification
// ============================================================================
module tdmc_rpath
  import tdmc_pkg::*;
#(
    parameter int unsigned DELAY_DEPTH = 32,
    parameter int unsigned TAG_DEPTH   = 32
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
           tdmc_cfg_if.unit                                     csr,
           tdmc_cmd_if.sink                                     cmd,
    output logic                    [           DFI_PHASES-1:0] rd_en,
    output logic                    [ DFI_PHASES*MAX_RANKS-1:0] rd_cs_n,
    input  logic                    [DFI_PHASES*DFI_DATA_W-1:0] dfi_rddata,
    input  logic                    [           DFI_PHASES-1:0] dfi_rddata_valid,
    input  logic                    [DFI_PHASES*DFI_MASK_W-1:0] dfi_rddata_dbi,
           tdmc_rd_result_if.source                             rd_result,
    output logic                                                idle
);

  localparam int unsigned DELAY_W = $clog2(DELAY_DEPTH);
  localparam int unsigned TAG_W = $clog2(TAG_DEPTH);

  function automatic code_mode_e coding(req_op_e op, code_mode_e mode);
    if (op == OP_FILL || op == OP_COMPARE) begin
      return CODE_RAW;
    end
    return (mode == CODE_RAW) ? CODE_SECDED : mode;
  endfunction

  // ==========================================================================
  // Read data enable
  // ==========================================================================
  // Same lead as the write path: the CAS is on the pins in phase 2 of the
  // next cycle and rd_en reaches them one cycle after it is driven.
  logic [           7:0]                en_lead;
  logic [   DELAY_W-1:0]                en_delay;
  logic [           1:0]                en_phase;
  logic                                 en_valid;
  logic [    RANK_W-1:0]                en_rank;
  logic                                 en_valid_prev;
  logic [    RANK_W-1:0]                en_rank_prev;
  logic [DFI_PHASES-1:0][          0:0] en_cur;
  logic [DFI_PHASES-1:0][          0:0] en_prev;
  logic [DFI_PHASES-1:0][          0:0] en_out;
  logic [DFI_PHASES-1:0][MAX_RANKS-1:0] cs_cur;
  logic [DFI_PHASES-1:0][MAX_RANKS-1:0] cs_prev;

  assign en_lead = 8'd2 + 8'(csr.cfg.dfi.trddata_en);

  // The latency registers follow the configuration through reset as well
  always_ff @(posedge clk) begin
    en_delay <= DELAY_W'(en_lead[7:2]);
    en_phase <= en_lead[1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      en_valid_prev <= 1'b0;
      en_rank_prev  <= '0;
    end else begin
      en_valid_prev <= en_valid;
      en_rank_prev  <= en_rank;
    end
  end

  tdmc_cas_delay #(
      .WIDTH(RANK_W),
      .DEPTH(DELAY_DEPTH),
      .TAPS (1)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd.cas.valid && !cmd.cas.write),
      .in_data  (cmd.cas.rank),
      .delay    (en_delay),
      .out_valid(en_valid),
      .out_data (en_rank)
  );

  always_comb begin
    for (int phase = 0; phase < DFI_PHASES; phase++) begin
      en_cur[phase]  = en_valid;
      en_prev[phase] = en_valid_prev;
      cs_cur[phase]  = en_valid ? ~(MAX_RANKS'(1) << en_rank) : '1;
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
      .phases  (rd_cs_n)
  );

  assign rd_en = en_out;

  // ==========================================================================
  // Read CAS tags in command order
  // ==========================================================================
  logic                     tag_push;
  logic                     tag_pop;
  logic                     tag_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only
  logic                     tag_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [    TAG_W-1:0] tag_wr_ptr;
  logic     [    TAG_W-1:0] tag_rd_ptr;
  logic     [      TAG_W:0] tag_count;
  cas_tag_t [TAG_DEPTH-1:0] tag_mem;
  cas_tag_t                 tag_head;

  assign tag_push  = cmd.cas.valid && !cmd.cas.write;
  assign tag_empty = (tag_count == '0);
  assign tag_full  = (tag_count == (TAG_W + 1)'(TAG_DEPTH));
  assign tag_head  = tag_mem[tag_rd_ptr];

  // Read DBI is undone in the cycle a tag leaves, so no tag means no read
  // still depends on the DBI enable
  assign idle      = tag_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_wr_ptr <= '0;
      tag_rd_ptr <= '0;
      tag_count  <= '0;
    end else begin
      if (tag_push) begin
        tag_wr_ptr <= tag_wr_ptr + 1'b1;
      end
      if (tag_pop) begin
        tag_rd_ptr <= tag_rd_ptr + 1'b1;
      end
      tag_count <= tag_count + (TAG_W + 1)'(tag_push) - (TAG_W + 1)'(tag_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (tag_push) begin
      tag_mem[tag_wr_ptr] <= cmd.cas.tag;
    end
  end

  // ==========================================================================
  // Capture
  // ==========================================================================
  logic [DFI_PHASES-1:0]                 cap_phase_valid;
  logic                                  cap_valid;
  logic [DFI_PHASES-1:0][DFI_DATA_W-1:0] cap_data;
  logic [DFI_PHASES-1:0][DFI_MASK_W-1:0] cap_dbi;

  // Read data is taken only while a read tag waits. The PHY is not reset with
  // the core, so data of reads issued before a core reset can follow it, and
  // counting it would shift the capture of every later read.
  assign cap_phase_valid = tag_empty ? '0 : dfi_rddata_valid;

  tdmc_rpath_capture u_capture (
      .clk         (clk),
      .rst_n       (rst_n),
      .rddata      (dfi_rddata),
      .rddata_valid(cap_phase_valid),
      .rddata_dbi  (dfi_rddata_dbi),
      .line_valid  (cap_valid),
      .line_data   (cap_data),
      .line_dbi    (cap_dbi)
  );

  // A line with no tag waiting is dropped, the bound checker flags it
  assign tag_pop = cap_valid && !tag_empty;

  // ==========================================================================
  // Decode stage 1, DBI undo and syndromes
  // ==========================================================================
  code_mode_e                         cap_mode;
  logic                               syn_valid;
  cas_tag_t                           syn_tag;
  code_mode_e                         syn_mode;
  logic       [BEATS-1:0][BEAT_W-1:0] syn_stored;
  logic       [BEATS-1:0][       7:0] syn_hsiao;
  logic       [BEATS-1:0][       6:0] syn_sec;
  logic       [BEATS-1:0][       7:0] syn_contra;

  assign cap_mode = coding(tag_head.op, tag_head.attr.mode);

  for (genvar beat = 0; beat < BEATS; beat++) begin : g_syndrome
    logic [BEAT_W-1:0] stored;
    logic [       7:0] hsiao_syndrome;
    logic [       6:0] sec_syndrome;
    logic [       7:0] contra;

    tdmc_dec_syndrome u_syndrome (
        .mode          (cap_mode),
        .pol           (tag_head.attr.pol),
        .dbi_en        (csr.cfg.misc.rd_dbi_en),
        .bus           (cap_data[beat/2][BEAT_W*(beat%2)+:BEAT_W]),
        .dbi_n         (cap_dbi[beat/2][LANES*(beat%2)+:LANES]),
        .stored        (stored),
        .hsiao_syndrome(hsiao_syndrome),
        .sec_syndrome  (sec_syndrome),
        .contra        (contra)
    );

    always_ff @(posedge clk) begin
      syn_stored[beat] <= stored;
      syn_hsiao[beat]  <= hsiao_syndrome;
      syn_sec[beat]    <= sec_syndrome;
      syn_contra[beat] <= contra;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      syn_valid <= 1'b0;
    end else begin
      syn_valid <= tag_pop;
    end
  end

  always_ff @(posedge clk) begin
    syn_tag  <= tag_head;
    syn_mode <= cap_mode;
  end

  // ==========================================================================
  // Decode stage 2, correction and line status
  // ==========================================================================
  logic       [BEATS-1:0][BEAT_DATA_W-1:0] beat_data;
  rd_status_e [BEATS-1:0]                  beat_status;
  logic       [BEATS-1:0][            7:0] beat_syndrome;
  logic       [BEATS-1:0][            7:0] beat_ecc;

  for (genvar beat = 0; beat < BEATS; beat++) begin : g_correct
    tdmc_dec_correct u_correct (
        .mode          (syn_mode),
        .stored        (syn_stored[beat]),
        .hsiao_syndrome(syn_hsiao[beat]),
        .sec_syndrome  (syn_sec[beat]),
        .contra        (syn_contra[beat]),
        .data          (beat_data[beat]),
        .status        (beat_status[beat]),
        .syndrome      (beat_syndrome[beat])
    );

    assign beat_ecc[beat] = syn_stored[beat][BEAT_W-1:BEAT_DATA_W];
  end

  // Worst status over the beats, reported with its first beat
  rd_status_e             line_status;
  logic       [BEATS-1:0] worst_beat;
  logic       [      2:0] err_beat;

  always_comb begin
    logic [BEATS-1:0] is_contra;
    logic [BEATS-1:0] is_uncorr;
    logic [BEATS-1:0] is_corrected;

    for (int beat = 0; beat < BEATS; beat++) begin
      is_contra[beat]    = (beat_status[beat] == RD_CONTRA);
      is_uncorr[beat]    = (beat_status[beat] == RD_UNCORR);
      is_corrected[beat] = (beat_status[beat] == RD_CORRECTED);
    end

    if (|is_contra) begin
      line_status = RD_CONTRA;
    end else if (|is_uncorr) begin
      line_status = RD_UNCORR;
    end else if (|is_corrected) begin
      line_status = RD_CORRECTED;
    end else begin
      line_status = RD_OK;
    end

    for (int beat = 0; beat < BEATS; beat++) begin
      worst_beat[beat] = (beat_status[beat] == line_status);
    end

    err_beat = '0;
    for (int beat = BEATS - 1; beat >= 0; beat--) begin
      if (worst_beat[beat]) begin
        err_beat = 3'(beat);
      end
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================
  logic res_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
    end else begin
      res_valid <= syn_valid;
    end
  end

  always_ff @(posedge clk) begin
    rd_result.info.tag      <= syn_tag;
    rd_result.info.status   <= line_status;
    rd_result.info.err_beat <= err_beat;
    rd_result.info.syndrome <= beat_syndrome[err_beat];
    rd_result.data          <= beat_data;
    rd_result.ecc           <= beat_ecc;
  end

  assign rd_result.valid = res_valid;

endmodule
