// ============================================================================
// tdmc_test_coding_corners.sv : coding corners in every mode, polarity and read DBI
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// Every write burst to a region is checked against the write coding of its
// own stored bits, and read bursts are searched for the legitimate DBI_n 1
class tdmc_corner_bus_check extends tdmc_dram_observer;

  tdmc_fw_config cfg;
  int            write_beats;
  int            four_ones_dbi;
  int            errors;

  function new(tdmc_fw_config cfg);
    super.new();
    this.cfg = cfg;
  endfunction

  function bit region_line(tdmc_dram_burst op, output int mode, output bit anti);
    int index;
    if (op.row < 0) return 1'b0;
    cfg.region_of(tdmc_scenario::line_at(op.rank, op.bg, op.ba, op.row, op.col / 8), index, anti,
                  mode);
    return index != 16;
  endfunction

  function void fault(string text);
    errors++;
    if (errors <= 10) $display("[%0t] BUS CHECK: %s", $time, text);
  endfunction

  virtual function void write_burst(tdmc_dram_burst burst);
    int mode;
    bit anti;
    if (!region_line(burst, mode, anti)) return;
    if (burst.dbi_enable != cfg.wr_dbi)
      fault($sformatf("device write DBI %0d with CTRL.WR_DBI_EN %0d", burst.dbi_enable,
                      cfg.wr_dbi));
    for (int b = 0; b < 8; b++) begin
      bus_beat_t    seen;
      bus_beat_t    expected;
      bit [71:0]    stored;
      beat_result_t decoded;
      seen.bus   = burst.beat[b];
      seen.dbi_n = burst.dbi_n[b];
      stored     = device_store(seen, burst.dbi_enable);
      expected   = write_bus(mode, anti, stored, burst.dbi_enable);
      decoded    = read_beat(mode, anti, stored, 1'b0);
      write_beats++;
      if (seen.dbi_n != expected.dbi_n)
        fault($sformatf("mode %0d %s beat %0d write DBI_n 0x%03h, expected 0x%03h", mode,
                        anti ? "anti" : "true", b, seen.dbi_n, expected.dbi_n));
      if (decoded.status != ST_OK || encode_beat(mode, anti, decoded.data) != stored)
        fault($sformatf("mode %0d %s beat %0d stores 0x%018h, not a codeword of the mode", mode,
                        anti ? "anti" : "true", b, stored));
    end
  endfunction

  virtual function void read_burst(tdmc_dram_burst burst);
    int mode;
    bit anti;
    if (!burst.dbi_enable || !region_line(burst, mode, anti)) return;
    if (mode != MODE_BYTEINV || anti) return;
    for (int b = 0; b < 8; b++)
      for (int l = 0; l < 8; l++)
        if (burst.dbi_n[b][l] && ones8(burst.beat[b][l*8+:8]) == 4) four_ones_dbi++;
  endfunction

endclass

class tdmc_test_coding_corners extends tdmc_scenario;

  localparam longint FIRST_BASE  = 'h200_0000;
  localparam longint REGION_SIZE = 'h10_0000;
  localparam longint PHASE_SIZE  = 'h4_0000;
  localparam longint CASE_SIZE   = 'h1000;

  tdmc_corner_bus_check bus_check;
  int                   phase;
  bit [511:0]           written[longint];

  function new(tdmc_tb_env env);
    super.new(env);
    bus_check = new(cfg);
    env.dram.observers.push_back(bus_check);
  endfunction

  static function int region_index(int mode, bit anti);
    return mode * 2 + int'(anti);
  endfunction

  // Address of a case line, apart for each phase, region and case
  function longint case_addr(int mode, bit anti, int case_number, int line = 0);
    return FIRST_BASE + longint'(region_index(mode, anti)) * REGION_SIZE +
        longint'(phase) * PHASE_SIZE + longint'(case_number) * CASE_SIZE + longint'(line) * 64;
  endfunction

  virtual function void configure();
    cfg.set_dbi(1'b1, 1'b1);
    cfg.int_enable = 8'h07;
    for (int mode = 0; mode < 3; mode++) begin
      for (int anti = 0; anti < 2; anti++) begin
        longint base = FIRST_BASE + longint'(region_index(mode, 1'(anti))) * REGION_SIZE;
        cfg.set_region(region_index(mode, 1'(anti)), base, base + REGION_SIZE - 1, 1'(anti), mode);
      end
    end
    backpressure(90, 5);
  endfunction

  // ==========================================================================
  // Data
  // ==========================================================================
  function bit [7:0] byte_with_ones(int ones);
    bit [7:0] value;
    do value = 8'(rng.next32()); while (ones8(value) != ones);
    return value;
  endfunction

  // Every byte holds exactly four ones, so every beat holds 32
  function bit [511:0] four_ones_line();
    bit [511:0] data;
    for (int k = 0; k < 64; k++) data[k*8+:8] = byte_with_ones(4);
    return data;
  endfunction

  function bit [511:0] mixed_line();
    bit [511:0] data;
    for (int k = 0; k < 64; k++) data[k*8+:8] = byte_with_ones(3 + int'(rng.below(3)));
    return data;
  endfunction

  function bit [511:0] random_line();
    bit [511:0] data;
    for (int k = 0; k < 16; k++) data[k*32+:32] = rng.next32();
    return data;
  endfunction

  // ==========================================================================
  // Accesses
  // ==========================================================================
  function tdmc_axi_txn write_line(int port, longint addr, bit [511:0] data);
    tdmc_axi_txn txn = env.axi[port].new_write(36'(addr), 1, 5, AXI_INCR, port);
    txn.data[0] = data[255:0];
    txn.data[1] = data[511:256];
    env.axi[port].issue(txn);
    written[addr >> 6] = data;
    return txn;
  endfunction

  function tdmc_axi_txn write_byte(int port, longint addr, bit [7:0] value);
    tdmc_axi_txn  txn = env.axi[port].new_write(36'(addr), 0, 0, AXI_INCR, port);
    byte unsigned values[$];
    values.push_back(value);
    txn.set_bytes(values);
    env.axi[port].issue(txn);
    return txn;
  endfunction

  // The cells hold the encoding of the settled line
  task wait_landed(longint addr, string what);
    longint start = env.cycle();
    while (!model.landed(addr >> 6) && env.cycle() - start < 20000) env.wait_cycles(64);
    check(model.landed(addr >> 6), $sformatf("%s: line 0x%0h cells do not hold its encoding", what,
                                             addr >> 6));
  endtask

  task clear_errors();
    write_reg(REG_ERR_LOG, 32'h1);
    write_reg(REG_INT_STATUS, 32'hff);
    write_reg(REG_CNT_CLEAR, 32'h1);
  endtask

  task check_log(string what, int status, int port, int region, longint addr,
                 line_result_t expected);
    bit [31:0] log;
    bit [31:0] line;
    bit [31:0] syndrome;
    read_reg(REG_ERR_LOG, log);
    read_reg(REG_ERR_ADDR, line);
    read_reg(REG_ERR_SYND, syndrome);
    check(log[0], $sformatf("%s: ERR_LOG.VALID not set", what));
    check(int'(log[5:4]) == status, $sformatf("%s: ERR_LOG.STATUS %0d, expected %0d", what,
                                              log[5:4], status));
    check(int'(log[14:12]) == port, $sformatf("%s: ERR_LOG.SRC %0d, expected %0d", what,
                                              log[14:12], port));
    check(int'(log[20:16]) == region, $sformatf("%s: ERR_LOG.REGION %0d, expected %0d", what,
                                                log[20:16], region));
    check(int'(log[26:24]) == expected.beat, $sformatf("%s: ERR_LOG.BEAT %0d, expected %0d", what,
                                                       log[26:24], expected.beat));
    check(longint'(line[29:0]) == (addr >> 6), $sformatf("%s: ERR_ADDR 0x%0h, expected 0x%0h",
                                                         what, line[29:0], addr >> 6));
    check(syndrome[7:0] == expected.syndrome, $sformatf("%s: ERR_SYND 0x%02h, expected 0x%02h",
                                                        what, syndrome[7:0], expected.syndrome));
  endtask

  task check_counters(string what, int region, int corrected, int uncorrectable);
    bit [31:0] value;
    read_reg(REG_ERR_CNT + 4 * region, value);
    check(int'(value[15:0]) == corrected && int'(value[31:16]) == uncorrectable,
          $sformatf("%s: ERR_CNT[%0d] corrected %0d uncorrectable %0d, expected %0d and %0d", what,
                    region, value[15:0], value[31:16], corrected, uncorrectable));
  endtask

  task check_interrupt(string what, int source);
    bit [31:0] value;
    read_reg(REG_INT_STATUS, value);
    check(value[source], $sformatf("%s: INT_STATUS bit %0d not set (0x%0h)", what, source, value));
    check(env.irq(), $sformatf("%s: irq low with INT_STATUS bit %0d enabled", what, source));
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================
  // Bytes with exactly four ones are stored as they are and, with read DBI
  // on, come back with DBI_n 1 without a contradiction
  task four_ones();
    bit [31:0] value;
    clear_errors();
    for (int mode = 0; mode < 3; mode++) begin
      for (int anti = 0; anti < 2; anti++) begin
        longint addr = case_addr(mode, 1'(anti), 0);
        void'(write_line(mode, addr, four_ones_line()));
        void'(write_line(mode, addr + 64, mixed_line()));
      end
    end
    drain();
    for (int mode = 0; mode < 3; mode++) begin
      for (int anti = 0; anti < 2; anti++) begin
        longint addr = case_addr(mode, 1'(anti), 0);
        wait_landed(addr, "four ones");
        wait_landed(addr + 64, "three to five ones");
        check_resp(read(3 - mode, addr, 1), 2'b00, "four ones");
        check_resp(read(3 - mode, addr + 64, 1), 2'b00, "three to five ones");
        check_counters("four ones", region_index(mode, 1'(anti)), 0, 0);
      end
    end
    read_reg(REG_INT_STATUS, value);
    check(value[2:0] == 0, $sformatf("four ones: INT_STATUS 0x%0h after clean reads", value));
  endtask

  // Per-byte inversion with read DBI on: a stored byte with four ones gets a
  // flip toward the strong value, so the device drives DBI_n against the region
  task contradiction(bit anti);
    int           region = region_index(MODE_BYTEINV, anti);
    longint       addr   = case_addr(MODE_BYTEINV, anti, 1);
    bit [511:0]   data   = four_ones_line();
    int           beat   = 2 + int'(anti);
    int           lane   = 5 - int'(anti);
    int           bit_index = 0;
    line_result_t expected;
    string        what = $sformatf("contradiction in %s cells", anti ? "anti" : "true");

    void'(write_line(1, addr, data));
    drain();
    wait_landed(addr, what);
    clear_errors();
    while (data[(beat * 8 + lane) * 8 + bit_index] != anti) bit_index++;
    inject(addr, beat, lane * 8 + bit_index);
    expected = model.predict(addr >> 6);
    check(expected.status == ST_CONTRA, $sformatf("%s: model predicts %s", what,
                                                  status_name(expected.status)));
    check_resp(read(2, addr, 1), 2'b10, what);
    check_log(what, ST_CONTRA, 2, region, addr, expected);
    check_counters(what, region, 0, 1);
    check_interrupt(what, 2);

    // A merge into the contradicted line is cancelled and the line stays bad
    write_reg(REG_ERR_LOG, 32'h1);
    check_resp(write_byte(0, addr + 7, 8'h5a), 2'b10, {what, ", partial write"});
    check_resp(read(3, addr, 1), 2'b10, {what, ", read after the cancelled merge"});
  endtask

  // Flips in 64-bit inversion with SEC: the flag, a data bit, a detected
  // double and a miscorrected double
  task word_inversion(bit anti);
    int           region = region_index(MODE_WORDINV, anti);
    string        what   = $sformatf("64-bit inversion %s cells", anti ? "anti" : "true");
    longint       addr[4];
    bit [575:0]   cells;
    line_result_t expected;
    int           first;
    int           second;
    tdmc_axi_txn  txn;

    for (int n = 0; n < 4; n++) begin
      addr[n] = case_addr(MODE_WORDINV, anti, 2, n);
      void'(write_line(n, addr[n], random_line()));
    end
    drain();
    for (int n = 0; n < 4; n++) wait_landed(addr[n], what);

    // Flag bit
    clear_errors();
    inject(addr[0], 1, 64);
    expected = model.predict(addr[0] >> 6);
    check(expected.status == ST_CORRECTED, {what, ": model does not correct a flag flip"});
    check_resp(read(1, addr[0], 1), 2'b00, {what, ", flag flip"});
    check_log({what, ", flag flip"}, ST_CORRECTED, 1, region, addr[0], expected);
    check_counters({what, ", flag flip"}, region, 1, 0);
    check_interrupt({what, ", flag flip"}, 0);

    // Data bit
    clear_errors();
    inject(addr[1], 5, 17);
    expected = model.predict(addr[1] >> 6);
    check(expected.status == ST_CORRECTED, {what, ": model does not correct a data flip"});
    check_resp(read(2, addr[1], 1), 2'b00, {what, ", data flip"});
    check_log({what, ", data flip"}, ST_CORRECTED, 2, region, addr[1], expected);

    // Two data flips whose syndrome matches no column
    cells  = model.dram_line(addr[2] >> 6);
    first  = 3;
    second = first + 1;
    while (decode_wordinv(cells[6*72+:72] ^ (72'h1 << first) ^ (72'h1 << second)).status != ST_UNCORR)
      second++;
    clear_errors();
    inject(addr[2], 6, first);
    inject(addr[2], 6, second);
    expected = model.predict(addr[2] >> 6);
    check(expected.status == ST_UNCORR, {what, ": model does not detect the double"});
    check_resp(read(3, addr[2], 1), 2'b10, {what, ", detected double"});
    check_log({what, ", detected double"}, ST_UNCORR, 3, region, addr[2], expected);
    check_counters({what, ", detected double"}, region, 0, 1);
    check_interrupt({what, ", detected double"}, 1);
    write_reg(REG_ERR_LOG, 32'h1);
    check_resp(write_byte(0, addr[2] + 40, 8'ha5), 2'b10, {what, ", partial write on the double"});
    check_resp(read(1, addr[2], 1), 2'b10, {what, ", read after the cancelled merge"});

    // Two flips the code takes for one: OKAY with the miscorrected data
    cells  = model.dram_line(addr[3] >> 6);
    second = first + 1;
    while (decode_wordinv(cells[0+:72] ^ (72'h1 << first) ^ (72'h1 << second)).status != ST_CORRECTED)
      second++;
    inject(addr[3], 0, first);
    inject(addr[3], 0, second);
    expected = model.predict(addr[3] >> 6);
    check(expected.data != written[addr[3] >> 6], {what, ": the miscorrected double reads right"});
    txn = read(0, addr[3], 1);
    check_resp(txn, 2'b00, {what, ", miscorrected double"});
  endtask

  // SEC/DED double flip, then a merge into it
  task secded_double(bit anti);
    longint addr = case_addr(MODE_SECDED, anti, 2);
    string  what = $sformatf("SEC/DED %s cells double", anti ? "anti" : "true");
    void'(write_line(2, addr, random_line()));
    drain();
    wait_landed(addr, what);
    inject(addr, 4, 9);
    inject(addr, 4, 30);
    check_resp(write_byte(3, addr + 1, 8'h3c), 2'b10, {what, ", partial write"});
    check_resp(read(0, addr, 1), 2'b10, {what, ", read after the cancelled merge"});
  endtask

  // Per-byte inversion with read DBI off infers DBI_n from the region, so a
  // flip is not detected and the merge keeps the flipped byte
  task byte_inversion_undetected(bit anti);
    longint     addr = case_addr(MODE_BYTEINV, anti, 1);
    bit [511:0] data = four_ones_line();
    string      what = $sformatf("per-byte inversion %s cells, read DBI off", anti ? "anti" : "true");
    int         bit_index = 0;
    void'(write_line(1, addr, data));
    drain();
    wait_landed(addr, what);
    while (data[(3 * 8 + 2) * 8 + bit_index] != anti) bit_index++;
    inject(addr, 3, 2 * 8 + bit_index);
    check(model.predict(addr >> 6).status == ST_OK, {what, ": model detects the flip"});
    check_resp(write_byte(0, addr + 9, 8'hc3), 2'b00, {what, ", partial write"});
    check_resp(read(2, addr, 1), 2'b00, {what, ", read after the merge"});
  endtask

  // Single-byte partial writes that move a byte flag and a beat flag, from
  // every port at once, and racing a read. The writes of one round touch
  // different bytes, so the line settles whatever their admission order.
  task single_bytes();
    for (int mode = 0; mode < 3; mode++)
      for (int anti = 0; anti < 2; anti++)
        void'(write_line(mode, case_addr(mode, 1'(anti), 3), four_ones_line()));
    drain();
    for (int mode = 0; mode < 3; mode++) begin
      for (int anti = 0; anti < 2; anti++) begin
        longint addr = case_addr(mode, 1'(anti), 3);
        bit [7:0] weak_byte   = anti != 0 ? 8'h00 : 8'hff;
        bit [7:0] strong_byte = ~weak_byte;
        void'(write_byte(0, addr + 0, weak_byte));
        void'(write_byte(1, addr + 13, strong_byte));
        void'(write_byte(2, addr + 32, 8'h3c));
        void'(write_byte(3, addr + 63, byte_with_ones(7)));
      end
    end
    drain();
    for (int mode = 0; mode < 3; mode++) begin
      for (int anti = 0; anti < 2; anti++) begin
        longint addr = case_addr(mode, 1'(anti), 3);
        string  what = $sformatf("single bytes mode %0d %s cells", mode, anti != 0 ? "anti" : "true");
        check_resp(read(mode, addr, 1), 2'b00, what);
        for (int k = 0; k < 8; k++) void'(write_byte(k % 4, addr + longint'(k) * 9, byte_with_ones(k)));
        void'(read(3, addr, 1));
        void'(read(2, addr + 32, 0));
      end
    end
    drain();
    for (int mode = 0; mode < 3; mode++)
      for (int anti = 0; anti < 2; anti++)
        wait_landed(case_addr(mode, 1'(anti), 3), $sformatf("single bytes mode %0d", mode));
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================
  task reinit(bit read_dbi);
    bit done;
    env.core_reset(20);
    model.core_reset();
    cfg.set_dbi(1'b1, read_dbi);
    fw.program_all();
    fw.run_init(400000, done);
    check(done, "initialization after the core reset did not complete");
  endtask

  task run_phase(bit read_dbi);
    int four_ones_before = bus_check.four_ones_dbi;
    $display("coding corners: read DBI %s", read_dbi ? "on" : "off");
    four_ones();
    if (read_dbi)
      check(bus_check.four_ones_dbi > four_ones_before,
            "no per-byte true-cell byte with four ones came back with DBI_n 1");
    for (int anti = 0; anti < 2; anti++) begin
      if (read_dbi) contradiction(1'(anti));
      else byte_inversion_undetected(1'(anti));
      word_inversion(1'(anti));
      secded_double(1'(anti));
    end
    single_bytes();
    drain();
  endtask

  virtual task body();
    phase = 0;
    run_phase(1'b1);
    env.wait_cycles(4000);
    check(model.check_stored_lines() > 0, "no stored line compared before the core reset");
    phase = 1;
    reinit(1'b0);
    run_phase(1'b0);
    $display("coding corners: %0d write beats checked, %0d four-ones bytes read with DBI_n 1",
             bus_check.write_beats, bus_check.four_ones_dbi);
    check(bus_check.write_beats > 0, "no write burst reached a region");
    check(bus_check.errors == 0, $sformatf("%0d write bursts against the write coding",
                                           bus_check.errors));
  endtask

endclass
