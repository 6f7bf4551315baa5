// ============================================================================
// tdmc_enc_apply.sv : encode stage 2, stored beat and write DBI
// ============================================================================
module tdmc_enc_apply
  import tdmc_pkg::*;
(
    input  code_mode_e                   mode,
    input  cell_pol_e                    pol,
    input  logic                         dbi_en,
    input  logic       [BEAT_DATA_W-1:0] data,
    input  logic       [            7:0] raw_ecc,
    input  logic       [            7:0] hsiao_check,
    input  logic       [            7:0] byte_flag,
    input  logic                         word_flag,
    input  logic       [            6:0] sec_check,
    output logic       [     BEAT_W-1:0] bus,
    output logic       [      LANES-1:0] dbi_n
);

  logic [     BEAT_W-1:0] stored;
  logic [BEAT_DATA_W-1:0] byte_mask;
  logic [      LANES-1:0] region_lane;

  for (genvar lane = 0; lane < 8; lane++) begin : g_mask
    assign byte_mask[8*lane+:8] = {8{byte_flag[lane]}};
  end

  // Stored beat per mode
  always_comb begin
    case (mode)
      CODE_BYTEINV: stored = {byte_flag, data ^ byte_mask};
      CODE_WORDINV: stored = {sec_check, word_flag, data ^ {BEAT_DATA_W{word_flag}}};
      CODE_RAW:     stored = {raw_ecc, data};
      default:      stored = {hsiao_check, data};
    endcase
  end

  // Data lanes of the inversion modes take dbi_n from the region
  assign region_lane = ((mode == CODE_BYTEINV) || (mode == CODE_WORDINV)) ? 9'h0ff : 9'h000;

  tdmc_dbi_wr u_dbi (
      .stored     (stored),
      .region_lane(region_lane),
      .pol        (pol),
      .dbi_en     (dbi_en),
      .bus        (bus),
      .dbi_n      (dbi_n)
  );

endmodule
