// ============================================================================
// tdmc_wbuf_formal.sv : port write buffer proof harness
// ============================================================================
module tdmc_wbuf_formal
  import tdmc_pkg::*;
(
    input logic clk,

    input logic                  beat_write,
    input logic [     BUF_W-1:0] beat_line,
    input logic                  beat_half,
    input logic [AXI_DATA_W-1:0] beat_data,
    input logic [AXI_STRB_W-1:0] beat_strb,
    input logic                  strb_write,
    input logic [     BUF_W-1:0] strb_line,
    input logic [LINE_BYTES-1:0] strb_value,
    input logic                  rd_en,
    input logic [     BUF_W-1:0] rd_line,
    input logic                  merge_en,
    input logic [     BUF_W-1:0] merge_line,
    input logic [    LINE_W-1:0] merge_data,

    input logic [BUF_W-1:0] witness_buf_in,
    input logic [      2:0] witness_beat_in
);

  // ==========================================================================
  // Reset and witness
  // ==========================================================================
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started;

  logic [BUF_W-1:0] witness_buf;
  logic [      2:0] witness_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      witness_buf  <= witness_buf_in;
      witness_beat <= witness_beat_in;
    end
  end

  // ==========================================================================
  // Buffer and shadow
  // ==========================================================================
  logic [    LINE_W-1:0] rd_data;
  logic [LINE_BYTES-1:0] rd_strb;

  tdmc_port_wbuf u_wbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_write(beat_write),
      .beat_line (beat_line),
      .beat_half (beat_half),
      .beat_data (beat_data),
      .beat_strb (beat_strb),
      .strb_write(strb_write),
      .strb_line (strb_line),
      .strb_value(strb_value),
      .rd_en     (rd_en),
      .rd_line   (rd_line),
      .rd_data   (rd_data),
      .rd_strb   (rd_strb),
      .merge_en  (merge_en),
      .merge_line(merge_line),
      .merge_data(merge_data)
  );

  logic [BEAT_DATA_W-1:0] shadow_data;
  logic [            7:0] shadow_strb;
  logic [            7:0] shadow_known;
  logic                   shadow_strb_known;
  logic                   shadow_merged;

  tdmc_wbuf_shadow u_shadow (
      .clk         (clk),
      .rst_n       (rst_n),
      .witness_buf (witness_buf),
      .witness_beat(witness_beat),
      .beat_write  (beat_write),
      .beat_line   (beat_line),
      .beat_half   (beat_half),
      .beat_data   (beat_data),
      .beat_strb   (beat_strb),
      .strb_write  (strb_write),
      .strb_line   (strb_line),
      .strb_value  (strb_value),
      .merge_en    (merge_en),
      .merge_line  (merge_line),
      .merge_data  (merge_data),
      .data        (shadow_data),
      .strb        (shadow_strb),
      .known       (shadow_known),
      .strb_known  (shadow_strb_known),
      .merged      (shadow_merged)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic                   read_witness;
  logic [BEAT_DATA_W-1:0] read_data;
  logic [            7:0] read_strb;
  logic [            7:0] read_known;
  logic                   read_strb_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_witness <= 1'b0;
    end else begin
      read_witness <= rd_en && (rd_line == witness_buf);
    end
    read_data       <= shadow_data;
    read_strb       <= shadow_strb;
    read_known      <= shadow_known;
    read_strb_known <= shadow_strb_known;
  end

  logic [BEAT_DATA_W-1:0] ram_word;
  logic [            7:0] ram_strb;
  logic [BEAT_DATA_W-1:0] out_word;

  assign ram_word = witness_beat[2]
      ? u_wbuf.u_odd.g_array.mem[witness_buf][BEAT_DATA_W*witness_beat[1:0]+:BEAT_DATA_W]
      : u_wbuf.u_even.g_array.mem[witness_buf][BEAT_DATA_W*witness_beat[1:0]+:BEAT_DATA_W];
  assign ram_strb = u_wbuf.line_strb[witness_buf][8*witness_beat+:8];
  assign out_word = rd_data[BEAT_DATA_W*witness_beat+:BEAT_DATA_W];

  always_comb begin
    if (rst_n) begin
      a_read_strb: assert (!(read_witness && read_strb_known) ||
                           (rd_strb[8*witness_beat+:8] == read_strb));
      a_inv_strb: assert (!shadow_strb_known || (ram_strb == shadow_strb));
    end
  end

  for (genvar b = 0; b < 8; b++) begin : g_byte
    always_comb begin
      if (rst_n) begin
        a_read_data: assert (!(read_witness && read_known[b]) ||
                             (out_word[8*b+:8] == read_data[8*b+:8]));
        a_inv_ram: assert (!shadow_known[b] || (ram_word[8*b+:8] == shadow_data[8*b+:8]));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_read_merged: cover (read_witness && (read_known == 8'hff) && shadow_merged);
    end
  end

endmodule
