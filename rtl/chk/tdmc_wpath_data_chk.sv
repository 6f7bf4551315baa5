// ============================================================================
// tdmc_wpath_data_chk.sv : write data alignment, buffer and merge assertions
// ============================================================================
module tdmc_wpath_data_chk
  import tdmc_pkg::*;
#(
    // Cycles of write CAS history, beyond the longest write latency
    parameter int unsigned HISTORY = 24
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                [                           5:0] tphy_wrlat,
    input logic                [                           3:0] tphy_wrdata,
    input logic                                                 wr_dbi_en,
    input cas_cmd_t                                             cas,
    input logic                [                   NUM_SRC-1:0] fetch_en,
    input logic                [       NUM_SRC-1:0][BUF_W-1:0] fetch_line,
    input logic                [       NUM_SRC-1:0][LINE_W-1:0] fetch_data,
    input logic                [NUM_SRC-1:0][ECC_LINE_W-1:0] fetch_ecc,
    input logic                [                   NUM_SRC-1:0] release_en,
    input logic                [       NUM_SRC-1:0][BUF_W-1:0] release_line,
    input logic                [                 NUM_PORTS-1:0] merge_en,
    input logic                [     NUM_PORTS-1:0][BUF_W-1:0] merge_line,
    input logic                [    NUM_PORTS-1:0][LINE_W-1:0] merge_data,
    input logic                [                 NUM_PORTS-1:0] cancel_en,
    input logic                [     NUM_PORTS-1:0][BUF_W-1:0] cancel_line,
    input logic                                                 result_valid,
    input rd_info_t                                             result_info,
    input logic                [                    LINE_W-1:0] result_data,
    input logic                [                DFI_PHASES-1:0] wr_en,
    input logic                [     DFI_PHASES*DFI_DATA_W-1:0] wr_data,
    input logic                [     DFI_PHASES*DFI_MASK_W-1:0] wr_mask
);

  function automatic code_mode_e coding(req_op_e op, code_mode_e mode);
    if (op == OP_FILL || op == OP_COMPARE) return CODE_RAW;
    return (mode == CODE_RAW) ? CODE_SECDED : mode;
  endfunction

  // ==========================================================================
  // Write CAS history and fetched lines
  // ==========================================================================
  logic     [HISTORY:0]                  hist_valid;
  cas_tag_t [HISTORY:0]                  hist_tag;
  logic     [HISTORY:0][    LINE_W-1:0] hist_data;
  logic     [HISTORY:0][ECC_LINE_W-1:0] hist_ecc;
  logic     [      7:0]                  en_lead;
  logic     [      7:0]                  data_lead;
  int unsigned                           fetch_age;
  int unsigned                           release_age;

  assign en_lead     = 8'd2 + 8'(tphy_wrlat);
  assign data_lead   = en_lead + 8'(tphy_wrdata);
  assign fetch_age   = (data_lead[7:2] > 6'd3) ? int'(data_lead[7:2]) - 3 : 0;
  assign release_age = fetch_age + 1;

  assign hist_valid[0] = cas.valid && cas.write;
  assign hist_tag[0]   = cas.tag;
  assign hist_data[0]  = '0;
  assign hist_ecc[0]   = '0;

  // The buffer answers a fetch one cycle later, which is the release age
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hist_valid[HISTORY:1] <= '0;
    end else begin
      hist_valid[HISTORY:1] <= hist_valid[HISTORY-1:0];
    end
    for (int k = 1; k <= HISTORY; k++) begin
      hist_tag[k] <= hist_tag[k-1];
      if (k - 1 == release_age) begin
        hist_data[k] <= fetch_data[hist_tag[k-1].src];
        hist_ecc[k]  <= fetch_ecc[hist_tag[k-1].src];
      end else begin
        hist_data[k] <= hist_data[k-1];
        hist_ecc[k]  <= hist_ecc[k-1];
      end
    end
  end

  function automatic int unsigned burst_age(logic [7:0] lead, int unsigned phase);
    return (phase >= int'(lead[1:0])) ? int'(lead[7:2]) : int'(lead[7:2]) + 1;
  endfunction

  // ==========================================================================
  // Expected enables, fetches and releases
  // ==========================================================================
  logic [DFI_PHASES-1:0] exp_en;
  logic [   NUM_SRC-1:0] exp_fetch;
  logic [   NUM_SRC-1:0] exp_release;
  logic                  fetch_line_ok;
  logic                  release_line_ok;

  always_comb begin
    for (int phase = 0; phase < DFI_PHASES; phase++) begin
      exp_en[phase] = hist_valid[burst_age(en_lead, phase)];
    end
    fetch_line_ok   = 1'b1;
    release_line_ok = 1'b1;
    for (int src = 0; src < NUM_SRC; src++) begin
      exp_fetch[src]   = hist_valid[fetch_age] && (hist_tag[fetch_age].src == SRC_W'(src));
      exp_release[src] = hist_valid[release_age] && (hist_tag[release_age].src == SRC_W'(src));
      if (fetch_en[src] && (fetch_line[src] != hist_tag[fetch_age].buf_idx)) begin
        fetch_line_ok = 1'b0;
      end
      if (release_en[src] && (release_line[src] != hist_tag[release_age].buf_idx)) begin
        release_line_ok = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Cells landed on the bus against the fetched line
  // ==========================================================================
  logic [DFI_PHASES-1:0][1:0] cells_ok;

  for (genvar phase = 0; phase < DFI_PHASES; phase++) begin : g_phase
    for (genvar half = 0; half < 2; half++) begin : g_half
      int unsigned                   age;
      int unsigned                   beat;
      cas_tag_t                      tag;
      logic        [BEAT_DATA_W-1:0] data;
      logic        [            7:0] raw_ecc;
      logic        [     BEAT_W-1:0] bus;
      logic        [      LANES-1:0] dbi_n;
      logic        [     BEAT_W-1:0] cells;
      logic        [     BEAT_W-1:0] expected;

      always_comb begin
        age     = burst_age(data_lead, phase);
        beat    = 2 * int'(2'(2'(phase) - data_lead[1:0])) + half;
        tag     = hist_tag[age];
        data    = hist_data[age][BEAT_DATA_W*beat+:BEAT_DATA_W];
        raw_ecc = hist_ecc[age][8*beat+:8];
        bus     = wr_data[DFI_DATA_W*phase+BEAT_W*half+:BEAT_W];
        dbi_n   = wr_mask[DFI_MASK_W*phase+LANES*half+:LANES];
        for (int lane = 0; lane < LANES; lane++) begin
          cells[8*lane+:8] = bus[8*lane+:8] ^ {8{wr_dbi_en & ~dbi_n[lane]}};
        end
      end

      tdmc_beat_encode_ref u_encode (
          .mode   (coding(tag.op, tag.attr.mode)),
          .pol    (tag.attr.pol),
          .data   (data),
          .raw_ecc(raw_ecc),
          .cells  (expected)
      );

      assign cells_ok[phase][half] = !hist_valid[age] || (cells == expected);
    end
  end

  // ==========================================================================
  // Merge and cancel of partial writes
  // ==========================================================================
  logic                 rmw_ok;
  logic                 rmw_bad;
  logic [NUM_PORTS-1:0] exp_merge;
  logic [NUM_PORTS-1:0] exp_cancel;
  logic                 merge_payload_ok;

  assign rmw_ok  = result_valid && (result_info.tag.op == OP_PWRITE)
                && ((result_info.status == RD_OK) || (result_info.status == RD_CORRECTED));
  assign rmw_bad = result_valid && (result_info.tag.op == OP_PWRITE)
                && ((result_info.status == RD_UNCORR) || (result_info.status == RD_CONTRA));

  always_comb begin
    merge_payload_ok = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      exp_merge[p]  = rmw_ok && (result_info.tag.src == SRC_W'(p));
      exp_cancel[p] = rmw_bad && (result_info.tag.src == SRC_W'(p));
      if (merge_en[p] && ((merge_line[p] != result_info.tag.buf_idx) ||
                          (merge_data[p] != result_data))) begin
        merge_payload_ok = 1'b0;
      end
      if (cancel_en[p] && (cancel_line[p] != result_info.tag.buf_idx)) begin
        merge_payload_ok = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_wr_en_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en == exp_en)
  else $error("write data enable off its CAS by the DFI write latency");

  a_fetch_once :
  assert property (@(posedge clk) disable iff (!rst_n) (fetch_en == exp_fetch) && fetch_line_ok)
  else $error("write buffer fetch missing, repeated or of the wrong line");

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (release_en == exp_release) && release_line_ok)
  else $error("write buffer release missing, repeated or of the wrong line");

  a_wr_cells :
  assert property (@(posedge clk) disable iff (!rst_n) &cells_ok)
  else $error("written cells are not the encoding of the fetched line");

  a_merge_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      (merge_en == exp_merge) && (cancel_en == exp_cancel) && merge_payload_ok)
  else $error("partial write merge or cancel does not follow its read result");

endmodule
