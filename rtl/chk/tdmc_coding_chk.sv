// ============================================================================
// tdmc_coding_chk.sv : stored weak values and decode of every encoded beat
// ============================================================================
module tdmc_coding_chk
  import tdmc_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    wr_dbi_en,
    input code_mode_e                              e1_mode,
    input cell_pol_e                               e1_pol,
    input logic       [BEATS-1:0][BEAT_DATA_W-1:0] e1_data,
    input logic       [BEATS-1:0][            7:0] e1_raw_ecc,
    input logic                                    e2_valid,
    input logic       [BEATS-1:0][     BEAT_W-1:0] e2_bus,
    input logic       [BEATS-1:0][      LANES-1:0] e2_dbi_n
);

  // ==========================================================================
  // Source beats aligned with the encoded ones
  // ==========================================================================
  code_mode_e                              mode;
  cell_pol_e                               pol;
  logic       [BEATS-1:0][BEAT_DATA_W-1:0] data;
  logic       [BEATS-1:0][            7:0] raw_ecc;

  always_ff @(posedge clk) begin
    mode    <= e1_mode;
    pol     <= e1_pol;
    data    <= e1_data;
    raw_ecc <= e1_raw_ecc;
  end

  // ==========================================================================
  // Cells, stored weak values and read decode per beat
  // ==========================================================================
  logic [BEATS-1:0] minority_ok;
  logic [BEATS-1:0] half_kept_ok;
  logic [BEATS-1:0] raw_ok;
  logic [BEATS-1:0] identity_dbi_ok;
  logic [BEATS-1:0] identity_plain_ok;

  for (genvar beat = 0; beat < BEATS; beat++) begin : g_beat
    logic [BEAT_W-1:0]      cells;
    logic [       7:0][3:0] weak_byte;
    logic [       6:0]      weak_beat;

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        cells[8*lane+:8] = e2_bus[beat][8*lane+:8] ^ {8{wr_dbi_en & ~e2_dbi_n[beat][lane]}};
      end

      for (int lane = 0; lane < 8; lane++) begin
        weak_byte[lane] = 4'($countones(cells[8*lane+:8]));
        if (pol == POL_ANTI) begin
          weak_byte[lane] = 4'd8 - weak_byte[lane];
        end
      end
      weak_beat = 7'($countones(cells[BEAT_DATA_W-1:0]));
      if (pol == POL_ANTI) begin
        weak_beat = 7'(BEAT_DATA_W) - weak_beat;
      end

      minority_ok[beat]  = 1'b1;
      half_kept_ok[beat] = 1'b1;
      if (mode == CODE_BYTEINV) begin
        for (int lane = 0; lane < 8; lane++) begin
          if (weak_byte[lane] > 4'd4) begin
            minority_ok[beat] = 1'b0;
          end
          if (($countones(
                  data[beat][8*lane+:8]
              ) == 4) && (cells[8*lane+:8] != data[beat][8*lane+:8])) begin
            half_kept_ok[beat] = 1'b0;
          end
        end
      end
      if (mode == CODE_WORDINV) begin
        minority_ok[beat] = (weak_beat <= 7'(BEAT_DATA_W / 2));
        half_kept_ok[beat] = ($countones(data[beat]) != BEAT_DATA_W / 2) ||
            (cells[BEAT_DATA_W-1:0] == data[beat]);
      end

      raw_ok[beat] = (mode != CODE_RAW) || (cells == {raw_ecc[beat], data[beat]});
    end

    // Read DBI on, as the device drives it, and off
    for (genvar rd_dbi = 0; rd_dbi < 2; rd_dbi++) begin : g_read
      logic       [     BEAT_W-1:0] rd_bus;
      logic       [      LANES-1:0] rd_dbi_n;
      logic       [     BEAT_W-1:0] stored;
      logic       [            7:0] hsiao_syndrome;
      logic       [            6:0] sec_syndrome;
      logic       [            7:0] contra;
      logic       [BEAT_DATA_W-1:0] dec_data;
      rd_status_e                   dec_status;
      logic       [            7:0] dec_syndrome;

      always_comb begin
        for (int lane = 0; lane < LANES; lane++) begin
          rd_dbi_n[lane]    = !((rd_dbi == 1) && ($countones(cells[8*lane+:8]) < 4));
          rd_bus[8*lane+:8] = cells[8*lane+:8] ^ {8{!rd_dbi_n[lane]}};
        end
      end

      tdmc_dec_syndrome u_syndrome (
          .mode          (mode),
          .pol           (pol),
          .dbi_en        (1'(rd_dbi)),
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

      logic identity;
      assign identity = (dec_data == data[beat]) && (dec_status == RD_OK) && (dec_syndrome == 8'd0);

      if (rd_dbi == 1) begin : g_on
        assign identity_dbi_ok[beat] = identity;
      end else begin : g_off
        assign identity_plain_ok[beat] = identity;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_stored_minority :
  assert property (@(posedge clk) disable iff (!rst_n) e2_valid |-> (minority_ok == '1))
  else $error("a stored coding unit holds more weak values than half");

  a_half_stored_as_is :
  assert property (@(posedge clk) disable iff (!rst_n) e2_valid |-> (half_kept_ok == '1))
  else $error("a coding unit with exactly half weak values was inverted");

  a_raw_stored :
  assert property (@(posedge clk) disable iff (!rst_n) e2_valid |-> (raw_ok == '1))
  else $error("raw beat not stored as written");

  a_decode_read_dbi :
  assert property (@(posedge clk) disable iff (!rst_n) e2_valid |-> (identity_dbi_ok == '1))
  else $error("decode with read DBI on differs from the written beat");

  a_decode_no_read_dbi :
  assert property (@(posedge clk) disable iff (!rst_n) e2_valid |-> (identity_plain_ok == '1))
  else $error("decode with read DBI off differs from the written beat");

endmodule
