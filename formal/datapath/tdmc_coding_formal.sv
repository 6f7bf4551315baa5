// ============================================================================
// tdmc_coding_formal.sv : one-beat encode, DRAM and decode proof harness
// ============================================================================
module tdmc_coding_formal
  import tdmc_pkg::*;
#(
    parameter int MODE_SEL   = -1,
    parameter int RD_DBI_SEL = -1
) (
    input logic                         clk,
    input logic       [BEAT_DATA_W-1:0] data,
    input logic       [            7:0] raw_ecc,
    input code_mode_e                   mode,
    input cell_pol_e                    pol,
    input logic                         wr_dbi_en,
    input logic                         rd_dbi_en,
    input logic       [      LANES-1:0] idle_dbi_n
);

  // ==========================================================================
  // Encode
  // ==========================================================================
  logic [       7:0] hsiao_check;
  logic [       7:0] byte_flag;
  logic              word_flag;
  logic [       6:0] sec_check;
  logic [BEAT_W-1:0] wr_bus;
  logic [ LANES-1:0] wr_dbi_n;

  tdmc_enc_check u_check (
      .data       (data),
      .pol        (pol),
      .hsiao_check(hsiao_check),
      .byte_flag  (byte_flag),
      .word_flag  (word_flag),
      .sec_check  (sec_check)
  );

  tdmc_enc_apply u_apply (
      .mode       (mode),
      .pol        (pol),
      .dbi_en     (wr_dbi_en),
      .data       (data),
      .raw_ecc    (raw_ecc),
      .hsiao_check(hsiao_check),
      .byte_flag  (byte_flag),
      .word_flag  (word_flag),
      .sec_check  (sec_check),
      .bus        (wr_bus),
      .dbi_n      (wr_dbi_n)
  );

  // ==========================================================================
  // Device model
  // ==========================================================================
  // With write DBI on the device stores the bus byte inverted when dbi_n is
  // 0. With read DBI on it drives ~S and dbi_n 0 for a byte with more than
  // four zeros. With read DBI off the dbi_n pins carry nothing (idle_dbi_n).
  logic [BEAT_W-1:0] cells;
  logic [BEAT_W-1:0] rd_bus;
  logic [ LANES-1:0] rd_dbi_n;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [7:0] cell_byte;
      logic       invert;

      cell_byte         = wr_bus[8*lane+:8] ^ {8{wr_dbi_en & ~wr_dbi_n[lane]}};
      cells[8*lane+:8]  = cell_byte;
      invert            = rd_dbi_en && ($countones(cell_byte) < 4);
      rd_bus[8*lane+:8] = cell_byte ^ {8{invert}};
      rd_dbi_n[lane]    = rd_dbi_en ? ~invert : idle_dbi_n[lane];
    end
  end

  // ==========================================================================
  // Decode
  // ==========================================================================
  logic       [     BEAT_W-1:0] stored;
  logic       [            7:0] hsiao_syndrome;
  logic       [            6:0] sec_syndrome;
  logic       [            7:0] contra;
  logic       [BEAT_DATA_W-1:0] dec_data;
  rd_status_e                   dec_status;
  logic       [            7:0] dec_syndrome;

  tdmc_dec_syndrome u_syndrome (
      .mode          (mode),
      .pol           (pol),
      .dbi_en        (rd_dbi_en),
      .bus           (rd_bus),
      .dbi_n         (rd_dbi_n),
      .stored        (stored),
      .hsiao_syndrome(hsiao_syndrome),
      .sec_syndrome  (sec_syndrome),
      .contra        (contra)
  );

  tdmc_dec_correct u_correct (
      .mode          (mode),
      .stored        (stored),
      .hsiao_syndrome(hsiao_syndrome),
      .sec_syndrome  (sec_syndrome),
      .contra        (contra),
      .data          (dec_data),
      .status        (dec_status),
      .syndrome      (dec_syndrome)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic identity;
  logic raw_cells;
  logic byte_minority;
  logic beat_minority;
  logic byte_half_kept;
  logic beat_half_kept;
  logic dbi_off;

  always_comb begin
    int unsigned weak_beat;

    identity = (dec_data == data) && (dec_status == RD_OK) && (dec_syndrome == 8'd0);
    raw_cells = (mode != CODE_RAW) || (cells == {raw_ecc, data});
    dbi_off = wr_dbi_en || (wr_dbi_n == '1);

    byte_minority = 1'b1;
    byte_half_kept = 1'b1;
    for (int lane = 0; lane < 8; lane++) begin
      int unsigned ones;
      ones = $countones(cells[8*lane+:8]);
      if (mode == CODE_BYTEINV && ((pol == POL_TRUE) ? ones > 4 : ones < 4)) begin
        byte_minority = 1'b0;
      end
      if (mode == CODE_BYTEINV && $countones(
              data[8*lane+:8]
          ) == 4 && cells[8*lane+:8] != data[8*lane+:8]) begin
        byte_half_kept = 1'b0;
      end
    end

    weak_beat = $countones(cells[BEAT_DATA_W-1:0]);
    if (pol == POL_ANTI) begin
      weak_beat = BEAT_DATA_W - weak_beat;
    end
    beat_minority = (mode != CODE_WORDINV) || (weak_beat <= 32);
    beat_half_kept = (mode != CODE_WORDINV) || ($countones(data) != 32) ||
        (cells[BEAT_DATA_W-1:0] == data);
  end

  // Each proof task holds one coding mode
  if (MODE_SEL >= 0) begin : g_mode
    m_mode :
    assume property (@(posedge clk) mode == code_mode_e'(MODE_SEL));
  end

  // and one read DBI setting
  if (RD_DBI_SEL >= 0) begin : g_rd_dbi
    m_rd_dbi :
    assume property (@(posedge clk) rd_dbi_en == 1'(RD_DBI_SEL));
  end

  a_identity :
  assert property (@(posedge clk) identity);

  a_raw_cells :
  assert property (@(posedge clk) raw_cells);

  a_byte_minority :
  assert property (@(posedge clk) byte_minority);

  a_beat_minority :
  assert property (@(posedge clk) beat_minority);

  a_byte_half_kept :
  assert property (@(posedge clk) byte_half_kept);

  a_beat_half_kept :
  assert property (@(posedge clk) beat_half_kept);

  a_write_dbi_off :
  assert property (@(posedge clk) dbi_off);

endmodule
