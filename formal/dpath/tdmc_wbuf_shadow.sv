// ============================================================================
// tdmc_wbuf_shadow.sv : shadow of one word of the port write buffer
// ============================================================================
module tdmc_wbuf_shadow
  import tdmc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Witness line and 64-bit word of the buffer
    input logic [BUF_W-1:0] witness_buf,
    input logic [      2:0] witness_beat,

    // Buffer writes
    input logic                  beat_write,
    input logic [     BUF_W-1:0] beat_line,
    input logic                  beat_half,
    input logic [AXI_DATA_W-1:0] beat_data,
    input logic [AXI_STRB_W-1:0] beat_strb,
    input logic                  strb_write,
    input logic [     BUF_W-1:0] strb_line,
    input logic [LINE_BYTES-1:0] strb_value,
    input logic                  merge_en,
    input logic [     BUF_W-1:0] merge_line,
    input logic [    LINE_W-1:0] merge_data,

    // Shadow, valid on the known bytes and once the strobes are known
    output logic [BEAT_DATA_W-1:0] data,
    output logic [            7:0] strb,
    output logic [            7:0] known,
    output logic                   strb_known,
    output logic                   merged
);

  logic                   beat_hits;
  logic                   merge_hits;
  logic                   strb_hits;
  logic [BEAT_DATA_W-1:0] beat_word;
  logic [            7:0] beat_word_strb;
  logic [BEAT_DATA_W-1:0] merge_word;

  // A merge wins the buffer write port, and the W beat of that cycle is lost
  assign beat_hits      = beat_write && !merge_en && (beat_line == witness_buf)
                       && (beat_half == witness_beat[2]);
  assign merge_hits     = merge_en && (merge_line == witness_buf);
  assign strb_hits      = strb_write && (strb_line == witness_buf);
  assign beat_word      = beat_data[BEAT_DATA_W*witness_beat[1:0]+:BEAT_DATA_W];
  assign beat_word_strb = beat_strb[8*witness_beat[1:0]+:8];
  assign merge_word     = merge_data[BEAT_DATA_W*witness_beat+:BEAT_DATA_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known      <= '0;
      strb_known <= 1'b0;
      merged     <= 1'b0;
    end else begin
      // A merge under unknown strobes leaves every byte unknown
      if (merge_hits) begin
        known <= strb_known ? (known | ~strb) : '0;
      end else if (beat_hits) begin
        known <= known | beat_word_strb;
      end
      if (merge_hits || strb_hits) strb_known <= 1'b1;
      if (merge_hits) merged <= 1'b1;
      else if (strb_hits) merged <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < 8; b++) begin
      if (merge_hits && !strb[b]) begin
        data[8*b+:8] <= merge_word[8*b+:8];
      end else if (beat_hits && beat_word_strb[b]) begin
        data[8*b+:8] <= beat_word[8*b+:8];
      end
    end
    if (merge_hits) begin
      strb <= '1;
    end else if (strb_hits) begin
      strb <= strb_value[8*witness_beat+:8];
    end
  end

endmodule
