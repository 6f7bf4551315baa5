// ============================================================================
// tdmc_test_decerr_illegal.sv : DECERR above capacity and SLVERR for illegal bursts
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_decerr_illegal extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    longint above = cfg.capacity_lines() * 64;
    longint bursts;

    void'(write(0, 'h1000, 1));
    drain();
    bursts = env.dram.util_read_bursts + env.dram.util_write_bursts;

    // Beyond capacity
    check_resp(write(1, above, 1), 2'b11, "write above capacity");
    check_resp(read(1, above + 'h40, 3), 2'b11, "read above capacity");
    check_resp(write(2, above + 'h1234_0000, 0, 2), 2'b11, "narrow write above capacity");

    // INCR crossing 4 KB, WRAP of three beats, WRAP not aligned to the size
    check_resp(write(0, 'h2fc0, 3), 2'b10, "INCR write crossing 4 KB");
    check_resp(read(0, 'h2fc0, 3), 2'b10, "INCR read crossing 4 KB");
    check_resp(write(3, 'h3000, 2, 5, AXI_WRAP), 2'b10, "WRAP write of three beats");
    check_resp(read(3, 'h3000, 2, 5, AXI_WRAP), 2'b10, "WRAP read of three beats");
    check_resp(write(2, 'h3010, 1, 5, AXI_WRAP), 2'b10, "WRAP write not aligned");
    check_resp(read(2, 'h3010, 1, 5, AXI_WRAP), 2'b10, "WRAP read not aligned");
    drain();
    check(env.dram.util_read_bursts + env.dram.util_write_bursts == bursts,
          "DRAM accessed for DECERR or illegal bursts");

    // Normal traffic afterwards
    void'(read(0, 'h1000, 1));
    drain();
  endtask

endclass
