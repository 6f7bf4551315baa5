// ============================================================================
// tdmc_rpath_data_chk.sv : read enable, result order, tag and decode assertions
// ============================================================================
module tdmc_rpath_data_chk
  import tdmc_pkg::*;
#(
    // Cycles of read CAS history, beyond the longest read enable latency
    parameter int unsigned HISTORY = 20,
    // Read CASes whose data has not returned, at most
    parameter int unsigned OUTSTANDING = 32
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic     [                           5:0] trddata_en,
    input logic                                      rd_dbi_en,
    input cas_cmd_t                                  cas,
    input logic     [                DFI_PHASES-1:0] rd_en,
    input logic     [     DFI_PHASES*DFI_DATA_W-1:0] rddata,
    input logic     [                DFI_PHASES-1:0] rddata_valid,
    input logic     [     DFI_PHASES*DFI_MASK_W-1:0] rddata_dbi,
    input logic                                      result_valid,
    input rd_info_t                                  result_info,
    input logic     [                    LINE_W-1:0] result_data
);

  function automatic code_mode_e coding(req_op_e op, code_mode_e mode);
    if (op == OP_FILL || op == OP_COMPARE) return CODE_RAW;
    return (mode == CODE_RAW) ? CODE_SECDED : mode;
  endfunction

  // ==========================================================================
  // Read enable against the read CAS history
  // ==========================================================================
  logic [HISTORY:0]       hist_valid;
  logic [      7:0]       en_lead;
  logic [DFI_PHASES-1:0] exp_en;

  assign en_lead       = 8'd2 + 8'(trddata_en);
  assign hist_valid[0] = cas.valid && !cas.write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hist_valid[HISTORY:1] <= '0;
    end else begin
      hist_valid[HISTORY:1] <= hist_valid[HISTORY-1:0];
    end
  end

  always_comb begin
    for (int phase = 0; phase < DFI_PHASES; phase++) begin
      int unsigned age;
      age = (phase >= int'(en_lead[1:0])) ? int'(en_lead[7:2]) : int'(en_lead[7:2]) + 1;
      exp_en[phase] = hist_valid[age];
    end
  end

  // ==========================================================================
  // Read CAS tags waiting for data
  // ==========================================================================
  cas_tag_t tags[$];
  logic     tags_waiting;

  // ==========================================================================
  // Bursts assembled from the valid phases
  // ==========================================================================
  // A burst is four valid phases in order, and its result is due three
  // cycles after the cycle of its fourth phase.
  typedef struct packed {
    logic                         valid;
    logic                         dbi_en;
    cas_tag_t                     tag;
    logic [BEATS-1:0][BEAT_W-1:0] bus;
    logic [BEATS-1:0][ LANES-1:0] dbi_n;
  } burst_t;

  logic [      1:0]             fill;
  logic [      1:0]             fill_next;
  logic                         complete;
  logic [BEATS-1:0][BEAT_W-1:0] part_bus;
  logic [BEATS-1:0][BEAT_W-1:0] part_bus_next;
  logic [BEATS-1:0][ LANES-1:0] part_dbi_n;
  logic [BEATS-1:0][ LANES-1:0] part_dbi_n_next;
  logic [BEATS-1:0][BEAT_W-1:0] line_bus;
  logic [BEATS-1:0][ LANES-1:0] line_dbi_n;
  burst_t [2:0]                 done_pipe;

  // Positions 0 to 3 finish the burst being filled, and 4 to 6 start the
  // next one. Phases that come with no read outstanding are not counted.
  logic [2:0] position;
  logic [1:0] slot;

  always_comb begin
    position        = {1'b0, fill};
    slot            = '0;
    complete        = 1'b0;
    line_bus        = part_bus;
    line_dbi_n      = part_dbi_n;
    part_bus_next   = part_bus;
    part_dbi_n_next = part_dbi_n;
    for (int phase = 0; phase < DFI_PHASES; phase++) begin
      if (rddata_valid[phase] && tags_waiting) begin
        slot = position[1:0];
        if (!position[2]) begin
          line_bus[2*slot]     = rddata[DFI_DATA_W*phase+:BEAT_W];
          line_bus[2*slot+1]   = rddata[DFI_DATA_W*phase+BEAT_W+:BEAT_W];
          line_dbi_n[2*slot]   = rddata_dbi[DFI_MASK_W*phase+:LANES];
          line_dbi_n[2*slot+1] = rddata_dbi[DFI_MASK_W*phase+LANES+:LANES];
        end else begin
          part_bus_next[2*slot]     = rddata[DFI_DATA_W*phase+:BEAT_W];
          part_bus_next[2*slot+1]   = rddata[DFI_DATA_W*phase+BEAT_W+:BEAT_W];
          part_dbi_n_next[2*slot]   = rddata_dbi[DFI_MASK_W*phase+:LANES];
          part_dbi_n_next[2*slot+1] = rddata_dbi[DFI_MASK_W*phase+LANES+:LANES];
        end
        position = position + 3'd1;
      end
    end
    complete = position[2];
    if (!complete) begin
      part_bus_next   = line_bus;
      part_dbi_n_next = line_dbi_n;
    end
    fill_next = position[1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill <= '0;
      tags.delete();
      tags_waiting <= 1'b0;
      done_pipe[0].valid <= 1'b0;
    end else begin
      fill <= fill_next;
      done_pipe[0].valid <= complete && (tags.size() != 0);
      if (complete && (tags.size() != 0)) begin
        done_pipe[0].tag <= tags.pop_front();
      end
      if (cas.valid && !cas.write) tags.push_back(cas.tag);
      tags_waiting <= (tags.size() != 0);
    end
    part_bus           <= part_bus_next;
    part_dbi_n         <= part_dbi_n_next;
    done_pipe[0].bus   <= line_bus;
    done_pipe[0].dbi_n <= line_dbi_n;
  end

  // The read path undoes DBI in the cycle after the burst completes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_pipe[1].valid <= 1'b0;
      done_pipe[2].valid <= 1'b0;
    end else begin
      done_pipe[1].valid <= done_pipe[0].valid;
      done_pipe[2].valid <= done_pipe[1].valid;
    end
    done_pipe[1].tag    <= done_pipe[0].tag;
    done_pipe[1].bus    <= done_pipe[0].bus;
    done_pipe[1].dbi_n  <= done_pipe[0].dbi_n;
    done_pipe[1].dbi_en <= rd_dbi_en;
    done_pipe[2].tag    <= done_pipe[1].tag;
    done_pipe[2].bus    <= done_pipe[1].bus;
    done_pipe[2].dbi_n  <= done_pipe[1].dbi_n;
    done_pipe[2].dbi_en <= done_pipe[1].dbi_en;
  end

  // ==========================================================================
  // Reference decode of the burst due now
  // ==========================================================================
  logic [BEATS-1:0] data_ok;

  for (genvar beat = 0; beat < BEATS; beat++) begin : g_beat
    logic [     BEAT_W-1:0] cells;
    logic [BEAT_DATA_W-1:0] expected;

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        cells[8*lane+:8] = done_pipe[2].bus[beat][8*lane+:8]
                         ^ {8{done_pipe[2].dbi_en & ~done_pipe[2].dbi_n[beat][lane]}};
      end
    end

    tdmc_beat_decode_ref u_decode (
        .mode (coding(done_pipe[2].tag.op, done_pipe[2].tag.attr.mode)),
        .pol  (done_pipe[2].tag.attr.pol),
        .cells(cells),
        .data (expected)
    );

    assign data_ok[beat] = (result_data[BEAT_DATA_W*beat+:BEAT_DATA_W] == expected);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_rd_en_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en == exp_en)
  else $error("read data enable off its CAS by TRDDATA_EN");

  a_result_per_burst :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid == done_pipe[2].valid)
  else $error("read result without its burst, or a burst without its result");

  a_result_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> (result_info.tag == done_pipe[2].tag))
  else $error("read result carries another read's tag");

  a_result_data :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> &data_ok)
  else $error("read result is not the decode of its burst");

  a_tags_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) tags.size() <= OUTSTANDING)
  else $error("more read CASes outstanding than the read path holds");

endmodule
