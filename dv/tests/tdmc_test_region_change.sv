// ============================================================================
// tdmc_test_region_change.sv : region mode changes with traffic in the other regions
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_region_change extends tdmc_scenario;

  localparam longint REGION_BYTES = 'h1_0000;
  localparam longint FIRST_REGION = 'h40_0000;
  localparam int     CHANGED      = 3;
  localparam int     CHANGES      = 6;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  static function longint region_base(int n);
    return FIRST_REGION + longint'(n) * REGION_BYTES;
  endfunction

  virtual function void configure();
    cfg.set_dbi(1'b1, 1'b1);
    for (int n = 0; n < 4; n++) cfg.set_region(n, region_base(n), region_base(n) + REGION_BYTES - 1, n == 1, n % 3);
    backpressure(90, 5);
  endfunction

  virtual task body();
    int in_flight = 0;

    // Data in the region that will change, under its first attributes
    random_traffic(60, 4'h8, region_base(CHANGED), 32, 40);
    drain();

    // Traffic in the three other regions, with the fourth reprogrammed while
    // it runs. The changed region is idle, because data written under one
    // mode does not read back under another.
    for (int change = 0; change < CHANGES; change++) begin
      for (int n = 0; n < 3; n++) random_traffic(40, 4'h7, region_base(n), 48, 50);
      env.wait_cycles(100);
      if (env.axi[0].outstanding() + env.axi[1].outstanding() + env.axi[2].outstanding() != 0) in_flight++;
      cfg.region_mode[CHANGED] = (cfg.region_mode[CHANGED] + 1) % 3;
      if (change % 2 == 1) cfg.region_anti[CHANGED] = !cfg.region_anti[CHANGED];
      fw.program_region(CHANGED);
      $display("region %0d now mode %0d, %s cells, with %0d transactions outstanding", CHANGED,
               cfg.region_mode[CHANGED], cfg.region_anti[CHANGED] ? "anti" : "true", outstanding());
    end
    check(in_flight == CHANGES,
          $sformatf("only %0d of %0d region changes met traffic in the other regions", in_flight, CHANGES));

    // Firmware rewrites the changed region before it uses it again
    for (int line = 0; line < 32; line++) void'(write(3, region_base(CHANGED) + longint'(line) * 64, 1));
    drain();
    random_traffic(60, 4'h8, region_base(CHANGED), 32, 50);
    for (int n = 0; n < 3; n++) random_traffic(40, 4'h7, region_base(n), 48, 50);
    drain();
  endtask

endclass
