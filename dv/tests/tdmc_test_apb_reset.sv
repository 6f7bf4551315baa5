// ============================================================================
// tdmc_test_apb_reset.sv : APB reset alone in mid-access, with AXI traffic running
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_apb_reset extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  task wait_mr_idle();
    bit [31:0] status;
    for (int n = 0; n < 200; n++) begin
      read_reg(REG_STATUS, status);
      if (!status[STATUS_MR_BUSY]) return;
      env.wait_cycles(32);
    end
    fail("STATUS.MR_BUSY stuck");
  endtask

  virtual function void configure();
    env.apb.report_as_error = 1'b1;
  endfunction

  virtual task body();
    bit [31:0] value;
    bit        slverr;

    random_traffic(400, 4'hF, 'h60_0000, 128, 50);
    for (int offset = 0; offset < 6; offset++) begin
      longint mrs_before = env.dram.count(0, DRAM_MRS);
      longint mrs_after;
      bit [31:0] command = {1'b1, 9'd0, 2'b01, 1'b0, 3'd5, 2'd0, cfg.mr_value(5)};

      // MR write abandoned by an APB reset: performed at most once
      fork
        env.apb.write(12'(REG_MR_CMD), command, slverr);
        begin
          env.wait_pclk(offset + 1);
          env.apb_reset(2);
        end
      join

      // First access after the reset completes normally
      env.apb.read(12'(REG_ID), value, slverr);
      check(!slverr && value == ID_VALUE, $sformatf("first APB access after APB reset: slverr %0d ID 0x%0h",
                                                    slverr, value));
      wait_mr_idle();
      mrs_after = env.dram.count(0, DRAM_MRS);
      check(mrs_after - mrs_before <= 1, $sformatf("MR write performed %0d times after an APB reset", mrs_after - mrs_before));
    end
    drain();
  endtask

endclass
