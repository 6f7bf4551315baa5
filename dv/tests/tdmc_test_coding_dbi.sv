// ============================================================================
// tdmc_test_coding_dbi.sv : every coding mode and polarity under each DBI pair
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_coding_dbi extends tdmc_scenario;

  localparam int REGION_COUNT = 8;
  localparam longint REGION_SIZE = 'h10_0000;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  // Region n has mode n / 2 and anti-cell polarity for odd n
  virtual function void configure();
    for (int n = 0; n < REGION_COUNT; n++)
      cfg.set_region(n, longint'(n) * REGION_SIZE, (longint'(n) + 1) * REGION_SIZE - 1, n % 2 == 1, n / 2);
  endfunction

  // MR5 A11 and A12 of every rank carry the active write and read DBI enables
  task switch_to(bit write_dbi, bit read_dbi);
    longint cycles;
    string  what = $sformatf("write DBI %0d read DBI %0d", write_dbi, read_dbi);
    fw.switch_dbi(write_dbi, read_dbi, cycles);
    check(cycles >= 0, $sformatf("switch to %s did not finish", what));
    for (int r = 0; r < 2; r++) begin
      bit [13:0] mr5 = 14'(env.dram.get_mr(r, 5));
      check(mr5[11] == write_dbi && mr5[12] == read_dbi,
            $sformatf("%s: rank %0d MR5 0x%04h", what, r, mr5));
    end
  endtask

  // Each region gets its lines written and read back under the DBI pair,
  // and lines written under an earlier pair are read again
  task traffic_in_every_region();
    for (int n = 0; n < REGION_COUNT; n++) random_traffic(40, 4'hF, longint'(n) * REGION_SIZE, 48, 50);
    drain();
  endtask

  virtual task body();
    traffic_in_every_region();
    switch_to(1'b1, 1'b0);
    traffic_in_every_region();
    switch_to(1'b0, 1'b1);
    traffic_in_every_region();
    switch_to(1'b1, 1'b1);
    traffic_in_every_region();
  endtask

endclass
