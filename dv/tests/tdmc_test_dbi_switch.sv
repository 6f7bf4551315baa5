// ============================================================================
// tdmc_test_dbi_switch.sv : write and read DBI switched under four-port traffic
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_dbi_switch extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  // A per-byte inversion region and a 64-bit inversion region in each port's
  // window. The per-byte regions are true-cell, because an unwritten line in
  // an anti-cell per-byte region reads as contradicted only while read DBI
  // is on, and the scoreboard predicts a read under the setting at its check.
  virtual function void configure();
    for (int p = 0; p < PORTS; p++) begin
      longint base = port_base(p);
      cfg.set_region(2 * p, base, base + 'h3_FFFF, 1'b0, 1);
      cfg.set_region(2 * p + 1, base + 'h4_0000, base + 'h7_FFFF, 1'(p % 2), 2);
    end
  endfunction

  function longint port_base(int port);
    return (longint'(port) % 2 << 34) + longint'(port) / 2 * 'h10_0000;
  endfunction

  // MR0 and MR5 of every rank after a switch, from the MR table and the
  // rules of the switch sequence
  function void check_mode_registers(string what);
    bit [13:0] table_mr0 = cfg.mr_value(0);
    bit [13:0] table_mr5 = cfg.mr_value(5);
    bit [13:0] want_mr0  = table_mr0;
    bit [4:0]  code      = cfg.cl_code(cfg.timing.cl - fw.dbi_adder());
    want_mr0[12]  = code[4];
    want_mr0[6:4] = code[3:1];
    want_mr0[2]   = code[0];
    want_mr0[8]   = 1'b0;
    for (int r = 0; r < 2; r++) begin
      check(env.dram.get_mr(r, 0) == want_mr0, $sformatf("%s: rank %0d MR0 0x%04h, expected 0x%04h", what, r,
                                                         env.dram.get_mr(r, 0), want_mr0));
      check(env.dram.get_mr(r, 5) == table_mr5, $sformatf("%s: rank %0d MR5 0x%04h, expected 0x%04h", what, r,
                                                           env.dram.get_mr(r, 5), table_mr5));
    end
  endfunction

  task switch_to(bit write_dbi, bit read_dbi);
    longint cycles;
    string  what = $sformatf("switch to write DBI %0d read DBI %0d", write_dbi, read_dbi);
    env.wait_cycles(int'(rng.range(800, 2000)));
    random_traffic(24, 4'hF, 'h20_0000, 256, 50);
    fw.switch_dbi(write_dbi, read_dbi, cycles);
    $display("%s took %0d cycles", what, cycles);
    check(cycles >= 0, $sformatf("%s did not finish", what));
    check_mode_registers(what);
  endtask

  virtual task body();
    stop_traffic = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        keep_busy(port, 10, port_base(port), 8192, 50, 1);
      join_none
    end

    switch_to(1'b1, 1'b0);
    switch_to(1'b0, 1'b0);
    switch_to(1'b0, 1'b1);
    switch_to(1'b0, 1'b0);
    switch_to(1'b1, 1'b1);
    switch_to(1'b0, 1'b0);
    switch_to(1'b1, 1'b1);

    env.wait_cycles(2000);
    stop_traffic = 1'b1;
    drain();
    $display("DBI switch: %0d MRS to rank 0, %0d to rank 1", env.dram.count(0, DRAM_MRS), env.dram.count(1, DRAM_MRS));
  endtask

endclass
