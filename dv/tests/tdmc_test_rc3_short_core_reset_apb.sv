// ============================================================================
// tdmc_test_rc3_short_core_reset_apb.sv : short core reset during an APB access
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_rc3_short_core_reset_apb extends tdmc_scenario;

  // An access begun within about three pclk cycles of the end of a reset
  // shorter than the synchronizer delay may still be ended with PSLVERR. One
  // more cycle is allowed for the phase of pclk against clk.
  localparam int      SHORT_RESET_PCLK = 4;
  localparam realtime PCLK_NS          = 10.0;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.set_pclk_period(PCLK_NS);
    env.apb.timeout_cycles = 2000;
  endfunction

  task setup_time(output realtime at);
    @(posedge env.apb.vif.psel);
    at = $realtime;
  endtask

  task reset_edges(output realtime low_at, output realtime high_at);
    @(negedge env.ctrl.rst_n);
    low_at = $realtime;
    @(posedge env.ctrl.rst_n);
    high_at = $realtime;
  endtask

  virtual task body();
    bit [31:0]        value;
    tdmc_apb_status_e status;
    bit               done;
    realtime          window = SHORT_RESET_PCLK * PCLK_NS;

    for (int delay = 0; delay < 4; delay++) begin
      realtime started;
      realtime ended;
      realtime reset_at;
      realtime released;

      // Read of ID with a two-cycle core reset in flight
      fork
        begin
          env.apb.access(1'b0, 12'(REG_ID), '0, '0, value, status);
          ended = $realtime;
        end
        setup_time(started);
        reset_edges(reset_at, released);
        begin
          env.wait_pclk(2);
          env.wait_cycles(delay);
          env.core_reset(2);
          model.core_reset();
        end
      join
      $display("short core reset at delay %0d: read started %0t, reset %0t to %0t, ended %0t with %s",
               delay, started, reset_at, released, ended, status.name());
      check(status != APB_TIMEOUT, $sformatf("APB access hung after a two-cycle core reset (delay %0d)", delay));
      check(status == APB_SLVERR || status == APB_OK,
            $sformatf("APB access ended %s after a short core reset", status.name()));
      if (status == APB_OK)
        check(value == ID_VALUE, $sformatf("APB read at a short core reset (delay %0d) returned 0x%08h", delay,
                                           value));
      if (started > reset_at)
        check(status == APB_SLVERR, $sformatf("APB read started during a short core reset (delay %0d) ended %s",
                                              delay, status.name()));
      else if (ended < reset_at)
        check(status == APB_OK, $sformatf("APB read done before a short core reset (delay %0d) ended %s", delay,
                                          status.name()));

      // Accesses after the reset. One begun inside the window may end with
      // PSLVERR, and the access after it must then complete normally.
      for (int attempt = 0; attempt < 2; attempt++) begin
        fork
          env.apb.access(1'b0, 12'(REG_ID), '0, '0, value, status);
          setup_time(started);
        join
        if (status == APB_OK) begin
          check(value == ID_VALUE, $sformatf("APB read after a short core reset returned 0x%08h", value));
          break;
        end
        check(attempt == 0 && status == APB_SLVERR && started < released + window,
              $sformatf("APB access %0d after a short core reset, begun %0t after it, ended %s", attempt + 1,
                        started - released, status.name()));
      end
    end

    fw.program_all();
    fw.run_init(400000, done);
    check(done, "initialization after core reset did not complete");
    void'(write(0, 'h2000, 1));
    void'(read(1, 'h2000, 1));
    drain();
  endtask

endclass
