// ============================================================================
// tdmc_ref_selftest.sv : hand-worked checks of the reference codec
// ============================================================================
// Checks compare values of many widths through one 64-bit function, so
// width extension is intended throughout this file
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tdmc_ref_selftest;
  import tdmc_ref_codec_pkg::*;

  int failures = 0;
  int checks   = 0;

  function automatic void expect_equal(string what, logic [71:0] seen, logic [71:0] expected);
    checks++;
    if (seen != expected) begin
      failures++;
      $display("FAIL %s: seen 0x%0h, expected 0x%0h", what, seen, expected);
    end
  endfunction

  // ==========================================================================
  // Tables
  // ==========================================================================
  task automatic check_tables();
    int row_weight[8];
    for (int r = 0; r < 8; r++) row_weight[r] = 0;
    for (int j = 0; j < 64; j++) begin
      for (int r = 0; r < 8; r++) row_weight[r] += int'(HSIAO[j][r]);
      expect_equal($sformatf("Hsiao column %0d odd weight", j), ones8(HSIAO[j]) % 2, 1);
      for (int k = 0; k < j; k++) expect_equal($sformatf("Hsiao columns %0d and %0d differ", k, j),
                                               HSIAO[j] == HSIAO[k], 0);
    end
    for (int r = 0; r < 8; r++) expect_equal($sformatf("Hsiao row %0d weight", r), row_weight[r], 26);
    for (int i = 0; i < 65; i++) begin
      expect_equal($sformatf("SEC column %0d weight above one", i), ones8({1'b0, SEC[i]}) > 1, 1);
      for (int k = 0; k < i; k++) expect_equal($sformatf("SEC columns %0d and %0d differ", k, i),
                                               SEC[i] == SEC[k], 0);
    end
  endtask

  // ==========================================================================
  // Hand-worked cases
  // ==========================================================================
  task automatic check_hand_cases();
    bit [71:0]    stored;
    bus_beat_t    bus;
    beat_result_t result;

    // Hsiao check bits of single data bits and of all ones (every row is even)
    expect_equal("Hsiao check of bit 0", hsiao_check(64'h1), 8'h07);
    expect_equal("Hsiao check of bit 63", hsiao_check(64'h1 << 63), 8'h8f);
    expect_equal("Hsiao check of all ones", hsiao_check('1), 8'h00);

    // SEC/DED single flip in data bit 5 and in check bit 2
    stored = encode_beat(MODE_SECDED, 1'b0, 64'h0123_4567_89ab_cdef);
    result = decode_secded(stored ^ (72'h1 << 5));
    expect_equal("SEC/DED data flip status", result.status, ST_CORRECTED);
    expect_equal("SEC/DED data flip syndrome", result.syndrome, 8'h83);
    expect_equal("SEC/DED data flip data", result.data, 64'h0123_4567_89ab_cdef);
    result = decode_secded(stored ^ (72'h1 << 66));
    expect_equal("SEC/DED check flip status", result.status, ST_CORRECTED);
    expect_equal("SEC/DED check flip syndrome", result.syndrome, 8'h04);

    // SEC/DED double flip in data bits 0 and 1: syndrome 07 ^ 0b = 0c
    result = decode_secded(stored ^ 72'h3);
    expect_equal("SEC/DED double flip status", result.status, ST_UNCORR);
    expect_equal("SEC/DED double flip syndrome", result.syndrome, 8'h0c);

    // A byte with exactly four ones is stored as it is in both polarities
    stored = encode_beat(MODE_BYTEINV, 1'b0, 64'h0f);
    expect_equal("four ones true-cell flags", stored[71:64], 8'h00);
    expect_equal("four ones true-cell byte", stored[7:0], 8'h0f);
    stored = encode_beat(MODE_BYTEINV, 1'b1, 64'h0f);
    expect_equal("four ones anti-cell flag of byte 0", stored[64], 1'b0);
    expect_equal("four ones anti-cell byte", stored[7:0], 8'h0f);

    // True-cell read of 0f with read DBI: four zeros, so DBI_n 1 and no
    // contradiction although the pin is 1
    bus = device_read(encode_beat(MODE_BYTEINV, 1'b0, 64'h0f), 1'b1);
    expect_equal("four ones read DBI_n", bus.dbi_n[0], 1'b1);
    result = decode_byteinv(bus, 1'b0, 1'b1);
    expect_equal("four ones read status", result.status, ST_OK);
    expect_equal("four ones read data", result.data[7:0], 8'h0f);

    // f8 has five ones: inverted to 07 in a true-cell region
    stored = encode_beat(MODE_BYTEINV, 1'b0, 64'hf8);
    expect_equal("true-cell f8 stored", stored[7:0], 8'h07);
    expect_equal("true-cell f8 flag", stored[64], 1'b1);

    // 07 has five zeros: inverted to f8 in an anti-cell region
    stored = encode_beat(MODE_BYTEINV, 1'b1, 64'h07);
    expect_equal("anti-cell 07 stored", stored[7:0], 8'hf8);
    expect_equal("anti-cell 07 flag", stored[64], 1'b1);

    // True-cell write bus drives DBI_n 0 and the inverse of the stored byte
    bus = write_bus(MODE_BYTEINV, 1'b0, encode_beat(MODE_BYTEINV, 1'b0, 64'hf8), 1'b1);
    expect_equal("true-cell write DBI_n", bus.dbi_n[0], 1'b0);
    expect_equal("true-cell write bus", bus.bus[7:0], 8'hf8);

    // A 0-to-1 flip in a true-cell stored 00 reads back 01 with DBI_n 0, which
    // is legal. A byte stored as 00 that gains five ones reads 1f with DBI_n 1
    // and more than four ones: contradiction.
    stored        = encode_beat(MODE_BYTEINV, 1'b0, 64'h0);
    stored[7:0]   = 8'h1f;
    result        = read_beat(MODE_BYTEINV, 1'b0, stored, 1'b1);
    expect_equal("true-cell contradiction status", result.status, ST_CONTRA);
    expect_equal("true-cell contradiction lanes", result.syndrome, 8'h01);

    // Anti-cell lane whose stored byte has more than four zeros reads DBI_n 0
    stored      = encode_beat(MODE_BYTEINV, 1'b1, 64'h0);
    stored[15:8] = 8'h01;
    result      = read_beat(MODE_BYTEINV, 1'b1, stored, 1'b1);
    expect_equal("anti-cell contradiction status", result.status, ST_CONTRA);
    expect_equal("anti-cell contradiction lanes", result.syndrome, 8'h02);

    // Same flips with read DBI off give wrong data and no detection
    result = read_beat(MODE_BYTEINV, 1'b1, stored, 1'b0);
    expect_equal("anti-cell flip without read DBI status", result.status, ST_OK);

    // 64-bit inversion of all ones in a true-cell region: F 1, S 0, check
    // bits SEC[0] = 03, so the ECC lane is {03, 1} = 07
    stored = encode_beat(MODE_WORDINV, 1'b0, '1);
    expect_equal("word all ones stored", stored[63:0], 64'h0);
    expect_equal("word all ones lane", stored[71:64], 8'h07);

    // Exactly 32 ones is not inverted
    stored = encode_beat(MODE_WORDINV, 1'b0, 64'h0000_0000_ffff_ffff);
    expect_equal("word 32 ones flag", stored[64], 1'b0);

    // Single flip of stored bit 0 (information bit 1, column 05)
    stored = encode_beat(MODE_WORDINV, 1'b0, '1);
    result = decode_wordinv(stored ^ 72'h1);
    expect_equal("word flip status", result.status, ST_CORRECTED);
    expect_equal("word flip syndrome", result.syndrome, 8'h05);
    expect_equal("word flip data", result.data, {64{1'b1}});

    // Flag flip is corrected through column 03
    result = decode_wordinv(stored ^ (72'h1 << 64));
    expect_equal("flag flip status", result.status, ST_CORRECTED);
    expect_equal("flag flip data", result.data, {64{1'b1}});

    // Double flip of stored bits 0 and 1: 05 ^ 09 = 0c is column 11, so data
    // bit 10 is miscorrected, the known weakness of the mode
    result = decode_wordinv(stored ^ 72'h3);
    expect_equal("word double flip status", result.status, ST_CORRECTED);
    expect_equal("word double flip data", result.data, {64{1'b1}} ^ 64'h403);

    // Double flip whose syndrome is no column: bits 0 and 63 (05 ^ 53 = 56)
    result = decode_wordinv(stored ^ (72'h1 | (72'h1 << 63)));
    expect_equal("word uncorrectable status", result.status, ST_UNCORR);
  endtask

  // ==========================================================================
  // Random round trips through the bus in every mode and polarity
  // ==========================================================================
  task automatic check_round_trips();
    for (int n = 0; n < 4000; n++) begin
      bit [63:0] data;
      int        mode   = n % 3;
      bit        anti   = (n / 3) % 2;
      bit        wr_dbi = (n / 6) % 2;
      bit        rd_dbi = (n / 12) % 2;
      bit [71:0] stored;
      beat_result_t result;
      data = {$urandom, $urandom};
      if (n % 5 == 0) data = 64'h0f0f_0f0f_0f0f_0f0f;
      if (n % 7 == 0) data = anti ? 64'h0 : '1;
      stored = device_store(write_bus(mode, anti, encode_beat(mode, anti, data), wr_dbi), wr_dbi);
      expect_equal($sformatf("stored through write bus mode %0d anti %0d dbi %0d", mode, anti, wr_dbi),
                   stored, encode_beat(mode, anti, data));
      result = read_beat(mode, anti, stored, rd_dbi);
      expect_equal($sformatf("round trip mode %0d anti %0d read DBI %0d data", mode, anti, rd_dbi),
                   result.data, data);
      expect_equal($sformatf("round trip mode %0d anti %0d read DBI %0d status", mode, anti, rd_dbi),
                   result.status, ST_OK);
      if (mode == MODE_BYTEINV)
        for (int i = 0; i < 8; i++)
          expect_equal("stored byte holds at most four weak values", weak8(stored[i*8+:8], anti) <= 4, 1);
      if (mode == MODE_WORDINV)
        expect_equal("stored beat holds at most 32 weak values",
                     (anti ? 64 - ones64(stored[63:0]) : ones64(stored[63:0])) <= 32, 1);

      // Every single flip is corrected in the SEC modes
      if (mode != MODE_BYTEINV) begin
        int position = int'($urandom_range(71, 0));
        result = read_beat(mode, anti, stored ^ (72'h1 << position), rd_dbi);
        expect_equal($sformatf("single flip bit %0d mode %0d status", position, mode), result.status,
                     ST_CORRECTED);
        expect_equal($sformatf("single flip bit %0d mode %0d data", position, mode), result.data, data);
      end

      // Every double flip is detected in SEC/DED
      if (mode == MODE_SECDED) begin
        int first  = int'($urandom_range(71, 0));
        int second = (first + 1 + int'($urandom_range(70, 0))) % 72;
        result = read_beat(mode, anti, stored ^ (72'h1 << first) ^ (72'h1 << second), rd_dbi);
        expect_equal($sformatf("double flip bits %0d %0d status", first, second), result.status,
                     ST_UNCORR);
      end
    end
  endtask

  initial begin
    check_tables();
    check_hand_cases();
    check_round_trips();
    $display("%0d checks, %0d failures", checks, failures);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d codec checks", failures);
    $finish;
  end

endmodule
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
