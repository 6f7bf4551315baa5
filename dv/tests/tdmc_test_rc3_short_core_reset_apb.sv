// ============================================================================
// tdmc_test_rc3_short_core_reset_apb.sv : short core reset during an APB access
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_rc3_short_core_reset_apb extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.set_pclk_period(10.0);
    env.apb.timeout_cycles = 2000;
  endfunction

  virtual task body();
    bit [31:0]        value;
    tdmc_apb_status_e status;
    bit               done;

    for (int delay = 0; delay < 4; delay++) begin
      realtime ended;
      realtime reset_at;
      fork
        begin
          env.apb.access(1'b0, 12'(REG_ID), '0, '0, value, status);
          ended = $realtime;
        end
        begin
          env.wait_pclk(2);
          env.wait_cycles(delay);
          reset_at = $realtime;
          env.core_reset(2);
          model.core_reset();
        end
      join
      check(status != APB_TIMEOUT, $sformatf("APB access hung after a two-cycle core reset (delay %0d)", delay));
      check(status == APB_SLVERR || status == APB_OK,
            $sformatf("APB access ended %s after a short core reset", status.name()));
      if (ended > reset_at + 2.5)
        check(status == APB_SLVERR, $sformatf("APB access open at a two-cycle core reset (delay %0d) ended %s",
                                              delay, status.name()));
      env.apb.access(1'b0, 12'(REG_ID), '0, '0, value, status);
      check(status == APB_OK && value == ID_VALUE, "first APB access after a short core reset failed");
    end
    fw.program_all();
    fw.run_init(400000, done);
    check(done, "initialization after core reset did not complete");
    void'(write(0, 'h2000, 1));
    void'(read(1, 'h2000, 1));
    drain();
  endtask

endclass
