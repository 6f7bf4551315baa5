// ============================================================================
// tdmc_test_secded_errors.sv : corrected and uncorrectable injected errors in SEC/DED
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_secded_errors extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  longint lines[4] = '{'h40_0000, 'h40_1000, 'h40_2000, 'h40_3000};

  task check_log(int status, int port, longint addr, line_result_t expected);
    bit [31:0] log;
    bit [31:0] line;
    bit [31:0] syndrome;
    read_reg(REG_ERR_LOG, log);
    read_reg(REG_ERR_ADDR, line);
    read_reg(REG_ERR_SYND, syndrome);
    check(log[0], "ERR_LOG.VALID not set");
    check(int'(log[5:4]) == status, $sformatf("ERR_LOG.STATUS %0d, expected %0d", log[5:4], status));
    check(int'(log[14:12]) == port, $sformatf("ERR_LOG.SRC %0d, expected port %0d", log[14:12], port));
    check(int'(log[20:16]) == 16, $sformatf("ERR_LOG.REGION %0d, expected 16", log[20:16]));
    check(int'(log[26:24]) == expected.beat, $sformatf("ERR_LOG.BEAT %0d, expected %0d", log[26:24],
                                                        expected.beat));
    check(longint'(line[29:0]) == (addr >> 6), $sformatf("ERR_ADDR 0x%0h, expected 0x%0h", line[29:0],
                                                         addr >> 6));
    check(syndrome[7:0] == expected.syndrome, $sformatf("ERR_SYND 0x%02h, expected 0x%02h",
                                                        syndrome[7:0], expected.syndrome));
  endtask

  virtual function void configure();
    cfg.int_enable = 8'h7f;
  endfunction

  virtual task body();
    longint       clean_line = 'h40_0000;
    longint       single     = 'h40_1000;
    longint       double_err = 'h40_2000;
    longint       check_bit  = 'h40_3000;
    tdmc_axi_txn  txn;
    line_result_t expected;
    bit [31:0]    value;

    foreach (lines[i]) void'(write(i % PORTS, lines[i], 1));
    drain();

    // A write's B leaves at admission, so read each line back before flipping
    // bits behind the controller, to be sure its data is in the DRAM
    foreach (lines[i]) void'(read(i % PORTS, lines[i], 1));
    drain();
    write_reg(REG_INT_STATUS, 32'h7f);

    // Single data-bit flip: OKAY, corrected data, logged as corrected
    inject(single, 2, 13);
    expected = model.predict(single >> 6);
    check(expected.status == ST_CORRECTED, "model predicts a corrected line for one flip");
    txn = read(1, single, 1, 5, AXI_INCR, 5);
    check_resp(txn, 2'b00, "single flip");
    check_log(ST_CORRECTED, 1, single, expected);
    read_reg(REG_INT_STATUS, value);
    check(value[0], $sformatf("INT_STATUS.CORR not set after a corrected read (0x%0h)", value));
    write_reg(REG_ERR_LOG, 32'h1);

    // Check-bit flip: corrected
    inject(check_bit, 5, 64 + 3);
    expected = model.predict(check_bit >> 6);
    txn = read(2, check_bit, 1);
    check_resp(txn, 2'b00, "check-bit flip");
    check_log(ST_CORRECTED, 2, check_bit, expected);
    write_reg(REG_ERR_LOG, 32'h1);

    // Double flip: SLVERR on both beats, logged as uncorrectable, interrupt
    inject(double_err, 6, 40);
    inject(double_err, 6, 41);
    expected = model.predict(double_err >> 6);
    check(expected.status == ST_UNCORR, "model predicts an uncorrectable line for two flips");
    txn = read(3, double_err, 1);
    check_resp(txn, 2'b10, "double flip");
    check_log(ST_UNCORR, 3, double_err, expected);
    read_reg(REG_INT_STATUS, value);
    check(value[1], $sformatf("INT_STATUS.UNCORR not set after an uncorrectable read (0x%0h)", value));
    check(env.irq(), "irq low with INT_STATUS.UNCORR set and enabled");
    write_reg(REG_INT_STATUS, 32'h7f);
    env.wait_cycles(20);
    check(!env.irq(), "irq still high after INT_STATUS was cleared");

    // Counters of the default attributes
    read_reg(REG_ERR_CNT + 4 * 16, value);
    check(value[15:0] == 2 && value[31:16] == 1,
          $sformatf("ERR_CNT[16] reads corrected %0d uncorrectable %0d, expected 2 and 1",
                    value[15:0], value[31:16]));

    // The clean line still reads clean
    void'(read(0, clean_line, 1));
    drain();
  endtask

endclass
