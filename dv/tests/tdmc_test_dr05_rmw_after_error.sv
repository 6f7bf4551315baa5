// ============================================================================
// tdmc_test_dr05_rmw_after_error.sv : partial write to an uncorrectable line is cancelled
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_dr05_rmw_after_error extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    longint bad_line  = 'hF8_0000;
    longint soft_line = 'hF8_1000;

    void'(write(0, bad_line, 1));
    void'(write(0, soft_line, 1));
    drain();

    // A write's B leaves at admission, so read each line back before flipping
    // bits behind the controller, to be sure its data is in the DRAM
    void'(read(1, bad_line, 1));
    void'(read(1, soft_line, 1));
    drain();

    // Uncorrectable: B SLVERR, line unchanged and still uncorrectable
    inject(bad_line, 3, 10);
    inject(bad_line, 3, 20);
    check_resp(partial_write(1, bad_line), 2'b10, "partial write to an uncorrectable line");
    check_resp(read(2, bad_line, 1), 2'b10, "read after the cancelled merge");

    // Correctable: the merge takes the corrected line
    inject(soft_line, 1, 7);
    check_resp(partial_write(1, soft_line), 2'b00, "partial write to a corrected line");
    check_resp(read(2, soft_line, 1), 2'b00, "read after the merge");
    drain();
  endtask

endclass
