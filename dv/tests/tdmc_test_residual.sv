// ============================================================================
// tdmc_test_residual.sv : residual error rates per coding mode and data set
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// Cells follow the region polarity, every lane of a word alike
class tdmc_residual_polarity extends tdmc_cell_polarity;

  tdmc_fw_config cfg;

  function new(tdmc_fw_config cfg);
    super.new();
    this.cfg = cfg;
  endfunction

  virtual function logic [71:0] anti_mask(int rank, int bg, int ba, int row, int col);
    int index;
    int mode;
    bit anti;
    cfg.region_of(tdmc_scenario::line_at(rank, bg, ba, row, col / 8), index, anti, mode);
    return anti ? '1 : '0;
  endfunction

endclass

class tdmc_test_residual extends tdmc_scenario;

  localparam int     MODES       = 3;
  localparam int     DATA_SETS   = 4;
  localparam longint FIRST_BASE  = 'h100_0000;
  localparam longint REGION_SIZE = 'h10_0000;

  // Share of 0-to-1 among all retention errors of true cells, 0.005 %, from
  // the reference document on DRAM retention errors and DBI coding, section 4
  // (DRAM error model). Anti cells mirror it.
  localparam real STRONG_RATIO = 5.0e-5;

  localparam string MODE_NAME[MODES]     = '{"SEC/DED", "byte-inv", "64b-inv+SEC"};
  localparam string DATA_NAME[DATA_SETS] = '{"int8", "int16", "int32", "random"};

  // Standard deviation of each sample set in LSB
  localparam real SIGMA[3] = '{8.0, 256.0, 65536.0};

  int  lines_per_set = 256;
  real weak_rate     = 2.0e-3;

  string table_rows[$];

  function new(tdmc_tb_env env);
    tdmc_residual_polarity cells;
    super.new(env);
    void'($value$plusargs("RESIDUAL_LINES=%d", lines_per_set));
    void'($value$plusargs("RESIDUAL_RATE=%f", weak_rate));
    cells = new(cfg);
    env.dram.polarity = cells;
  endfunction

  static function int region_index(int mode, bit anti);
    return mode * 2 + int'(anti);
  endfunction

  static function longint region_base(int mode, bit anti);
    return FIRST_BASE + longint'(region_index(mode, anti)) * REGION_SIZE;
  endfunction

  virtual function void configure();
    cfg.set_dbi(1'b1, 1'b1);
    for (int mode = 0; mode < MODES; mode++) begin
      for (int anti = 0; anti < 2; anti++) begin
        longint base = region_base(mode, 1'(anti));
        cfg.set_region(region_index(mode, 1'(anti)), base, base + REGION_SIZE - 1, 1'(anti), mode);
      end
    end
    backpressure(90, 5);
  endfunction

  // ==========================================================================
  // Data sets
  // ==========================================================================
  // Near-normal samples from the sum of four uniforms, saturated to the type
  function longint sample(int set);
    real    sum   = rng.unit() + rng.unit() + rng.unit() + rng.unit() - 2.0;
    longint value = longint'($rtoi(sum * 1.7320508 * SIGMA[set] + (sum < 0.0 ? -0.5 : 0.5)));
    longint limit = longint'(1) << (8 * (1 << set) - 1);
    if (value > limit - 1) value = limit - 1;
    if (value < -limit) value = -limit;
    return value;
  endfunction

  function bit [511:0] line_data(int set);
    bit [511:0] data;
    case (set)
      0: for (int k = 0; k < 64; k++) data[k*8+:8] = 8'(sample(set));
      1: for (int k = 0; k < 32; k++) data[k*16+:16] = 16'(sample(set));
      2: for (int k = 0; k < 16; k++) data[k*32+:32] = 32'(sample(set));
      default: for (int k = 0; k < 16; k++) data[k*32+:32] = rng.next32();
    endcase
    return data;
  endfunction

  // ==========================================================================
  // One mode, polarity and data set
  // ==========================================================================
  task measure(int mode, bit anti, int set);
    int           region = region_index(mode, anti);
    longint       first  = (region_base(mode, anti) >> 6) + longint'(set * lines_per_set);
    bit [511:0]   written[$];
    tdmc_axi_txn  reads[$];
    int           expect_status[$];
    longint       charged   = 0;
    longint       flips     = 0;
    longint       down      = env.dram.flips_1to0;
    longint       up        = env.dram.flips_0to1;
    int           corrected = 0;
    int           detected  = 0;
    int           silent    = 0;
    int           predicted_corr  = 0;
    int           predicted_bad   = 0;
    longint       start;
    bit [31:0]    counters;
    int           pending;
    real          lines;
    string        row;

    // Write the set
    for (int n = 0; n < lines_per_set; n++) begin
      bit [511:0]  data = line_data(set);
      tdmc_axi_txn txn  = env.axi[n % PORTS].new_write(36'((first + longint'(n)) << 6), 1, 5, AXI_INCR, n % 4);
      txn.data[0] = data[255:0];
      txn.data[1] = data[511:256];
      env.axi[n % PORTS].issue(txn);
      written.push_back(data);
    end
    drain();

    // Full-line writes answer at admission, so wait until every line is in
    // the cells before they leak
    start = env.cycle();
    do begin
      pending = 0;
      for (int n = 0; n < lines_per_set; n++) if (!model.landed(first + longint'(n))) pending++;
      if (pending != 0) env.wait_cycles(256);
    end while (pending != 0 && env.cycle() - start < 50000);
    check(pending == 0, $sformatf("%0d lines of %s %s %s not in the cells", pending,
                                  MODE_NAME[mode], anti ? "anti" : "true", DATA_NAME[set]));

    // Leak, then read every line once
    for (int n = 0; n < lines_per_set; n++) begin
      int cells;
      int count;
      void'(model.inject_retention(first + longint'(n), weak_rate, STRONG_RATIO, cells, count));
      charged += longint'(cells);
      flips   += longint'(count);
      expect_status.push_back(model.predict(first + longint'(n)).status);
    end
    write_reg(REG_CNT_CLEAR, 32'h1);
    for (int n = 0; n < lines_per_set; n++)
      reads.push_back(read(n % PORTS, (first + longint'(n)) << 6, 1, 5, AXI_INCR, n % 4));
    drain();

    // Tally against the written data and the model's prediction
    foreach (reads[n]) begin
      bit [511:0] data = {reads[n].data[1], reads[n].data[0]};
      if (expect_status[n] == ST_CORRECTED) predicted_corr++;
      if (expect_status[n] >= ST_UNCORR) predicted_bad++;
      if (reads[n].resp[0] == 2'b10 || reads[n].resp[1] == 2'b10) detected++;
      else begin
        if (data != written[n]) silent++;
        if (expect_status[n] == ST_CORRECTED) corrected++;
      end
    end
    read_reg(REG_ERR_CNT + 4 * region, counters);
    check(int'(counters[15:0]) == predicted_corr && int'(counters[31:16]) == predicted_bad,
          $sformatf("ERR_CNT[%0d] reads corrected %0d uncorrectable %0d, model predicts %0d and %0d",
                    region, counters[15:0], counters[31:16], predicted_corr, predicted_bad));
    check(detected == predicted_bad, $sformatf("%0d lines SLVERR, model predicts %0d", detected,
                                               predicted_bad));

    lines = real'(lines_per_set);
    row = $sformatf("RESIDUAL %-12s %-5s %-7s %6.4f %8.4f %8.4f %8.4f %8.4f  (%0d lines, %0d to 0, %0d to 1)",
                    MODE_NAME[mode], anti ? "anti" : "true", DATA_NAME[set],
                    real'(charged) / (lines * 576.0), real'(flips) / lines, real'(corrected) / lines,
                    real'(detected) / lines, real'(silent) / lines, lines_per_set,
                    env.dram.flips_1to0 - down, env.dram.flips_0to1 - up);
    $display("residual: %s %s %s done at cycle %0d", MODE_NAME[mode], anti ? "anti" : "true",
             DATA_NAME[set], env.cycle());
    table_rows.push_back(row);
  endtask

  virtual task body();
    env.set_watchdog(longint'(lines_per_set) * 24 * 60 + 2000000);
    $display("residual: %0d lines a set, weak-cell flip rate %0.2e, strong-cell ratio %0.1e",
             lines_per_set, weak_rate, STRONG_RATIO);
    for (int mode = 0; mode < MODES; mode++)
      for (int anti = 0; anti < 2; anti++)
        for (int set = 0; set < DATA_SETS; set++) measure(mode, 1'(anti), set);

    $display("residual table: mode, cells, data, weak fraction, then per line read the flips, corrected,");
    $display("residual table: uncorrectable and silently corrupted lines");
    foreach (table_rows[n]) $display("%s", table_rows[n]);
    check(table_rows.size() == MODES * 2 * DATA_SETS,
          $sformatf("%0d of %0d report lines", table_rows.size(), MODES * 2 * DATA_SETS));
  endtask

endclass
