// ============================================================================
// tdmc_test_dr08_bridge_reset.sv : each reset alone in mid-APB-access and the first access after it
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_dr08_bridge_reset extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  task setup_time(output realtime at);
    @(posedge env.apb.vif.psel);
    at = $realtime;
  endtask

  task reset_time(output realtime at);
    @(negedge env.ctrl.rst_n);
    at = $realtime;
  endtask

  virtual task body();
    bit [31:0] value;
    bit        slverr;
    bit        done;
    bit [31:0] original;

    // APB reset in the middle of a register write: the write lands at most once
    read_reg(REG_SCRUB_INTERVAL, original);
    for (int offset = 0; offset < 5; offset++) begin
      bit [31:0] written = 32'h100 + 32'(offset);
      fork
        env.apb.write(12'(REG_SCRUB_INTERVAL), written, slverr);
        begin
          env.wait_pclk(offset + 1);
          env.apb_reset(2);
        end
      join
      env.apb.read(12'(REG_SCRUB_INTERVAL), value, slverr);
      check(!slverr, "first access after APB reset ended with PSLVERR");
      check(value == written || value == original,
            $sformatf("SCRUB_INTERVAL 0x%0h after an abandoned write of 0x%0h over 0x%0h", value, written,
                      original));
      original = value;
    end

    // Core reset in the middle of a register write. An access open at the
    // reset may end either way, but one that began after the core sampled
    // rst_n low has no acknowledge to race, so it must end with PSLVERR.
    for (int offset = 0; offset < 4; offset++) begin
      tdmc_apb_status_e status;
      realtime          started;
      realtime          ended;
      realtime          reset_at;
      fork
        begin
          env.apb.access(1'b1, 12'(REG_SCRUB_INTERVAL), 32'h2222, '1, value, status);
          ended = $realtime;
        end
        setup_time(started);
        reset_time(reset_at);
        begin
          env.wait_pclk(offset + 1);
          env.core_reset(40);
          model.core_reset();
        end
      join
      $display("core reset at offset %0d: write started %0t, reset %0t, ended %0t with %s", offset,
               started, reset_at, ended, status.name());
      check(status inside {APB_OK, APB_SLVERR},
            $sformatf("APB write at a core reset (offset %0d) ended %s", offset, status.name()));
      if (started > reset_at)
        check(status == APB_SLVERR,
              $sformatf("APB write started during a core reset (offset %0d) ended %s", offset, status.name()));
      else if (ended < reset_at)
        check(status == APB_OK,
              $sformatf("APB write done before a core reset (offset %0d) ended %s", offset, status.name()));
      env.apb.read(12'(REG_SCRUB_INTERVAL), value, slverr);
      check(!slverr, "first access after core reset ended with PSLVERR");
      check(value == 32'd4096, $sformatf("SCRUB_INTERVAL 0x%0h after a core reset, reset value 0x1000", value));
    end

    fw.program_all();
    fw.run_init(400000, done);
    check(done, "initialization after core reset did not complete");
    void'(write(0, 'h1000, 1));
    void'(read(1, 'h1000, 1));
    drain();
  endtask

endclass
