// ============================================================================
// tdmc_csr_tb_resets.svh : reset tests of the APB bridge
// ============================================================================

localparam int A_PROBE = 'h300;
localparam int PROBE_RESET = 4096;
localparam int A_LIMIT3 = 'h29C;

// ==========================================================================
// Core reset in mid-access
// ==========================================================================
task automatic test_core_reset_mid_access();
  logic        [31:0] rdata;
  apb_result_e        result;
  int                 widths    [4] = '{1, 2, 3, 8};
  int                 max_delay;
  int                 outcome   [4];
  bit                 after;
  $display("test: core reset in mid-access");

  // Accesses while the core is held in reset
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (8) @(posedge clk);
  begin
    int writes;
    writes = writes_performed;
    apb_read(0, rdata, APB_ERROR);
    apb_write(A_PROBE, 32'd1, 4'hF, APB_ERROR);
    `CHECK(writes_performed == writes, "a write reached the register file in reset")
  end
  @(posedge clk);
  rst_n <= 1'b1;
  settle();
  apb_check(A_PROBE, PROBE_RESET);

  max_delay = 4 * pclk_half / CLK_HALF + 24;
  outcome   = '{0, 0, 0, 0};
  foreach (widths[w]) begin
    for (int delay = 0; delay <= max_delay; delay++) begin
      int          writes;
      int          performed;
      bit          write;
      logic [31:0] value;
      write  = (delay % 3) != 2;
      value  = 32'd5000 + 32'(delay);
      writes = writes_performed;
      fork
        apb_xfer(write, write ? A_PROBE : 0, value, 4'hF, rdata, result);
        begin
          wait (psel);
          repeat (delay) @(posedge clk);
          core_reset(widths[w]);
        end
      join
      settle();
      performed = writes_performed - writes;
      after     = performed == 1 && last_write_time > core_reset_end;
      `CHECK(result != APB_ABORTED, "transfer did not complete across a core reset")
      `CHECK(performed <= 1, $sformatf("write performed %0d times", performed))
      if (write && performed == 0) begin
        `CHECK(result == APB_ERROR,
               $sformatf("write not performed but answered OKAY (delay %0d, width %0d)", delay,
                         widths[w]))
      end
      if (after) begin
        `CHECK(result == APB_OKAY, "write performed after the core reset but answered PSLVERR")
      end
      if (!write && result == APB_OKAY) begin
        `CHECK(rdata == 32'h5444_4D43, "read across a core reset returned wrong data")
      end
      if (result == APB_ERROR) outcome[0]++;
      else if (after) outcome[1]++;
      else if (write) outcome[2]++;
      else outcome[3]++;

      // A write performed before the reset was undone by it, and one that
      // waited for the reset to end was performed once after it
      apb_check(A_PROBE, after ? value : PROBE_RESET);
      if (after) apb_write(A_PROBE, PROBE_RESET);
    end
  end
  $display(
      "  outcomes: %0d PSLVERR, %0d writes performed after the reset, %0d writes OKAY before it, %0d reads OKAY",
      outcome[0], outcome[1], outcome[2], outcome[3]);
endtask

// ==========================================================================
// Core reset shorter than a pclk period
// ==========================================================================
task automatic test_short_core_reset();
  logic        [31:0] rdata;
  apb_result_e        result;
  int                 writes;
  $display("test: two-cycle core reset between pclk edges");
  for (int round = 0; round < 2; round++) begin
    writes = writes_performed;
    fork
      apb_xfer(round == 0, round == 0 ? A_PROBE : 0, 32'd1234, 4'hF, rdata, result);
      begin
        // The request is raised and not yet seen by the core side
        wait (u_csr.req && !u_csr.u_bridge.req_sync);
        @(posedge clk);
        rst_n <= 1'b0;
        repeat (2) @(posedge clk);
        rst_n <= 1'b1;
      end
    join
    `CHECK(result == APB_ERROR, $sformatf(
           "short core reset: result %s, expected APB_ERROR", result.name()))
    `CHECK(writes_performed == writes, "short core reset: abandoned access was performed")
    settle();
    apb_check(A_PROBE, PROBE_RESET);
  end
  apb_write(A_PROBE, 32'd99);
  apb_check(A_PROBE, 32'd99);
  apb_write(A_PROBE, PROBE_RESET);
endtask

// ==========================================================================
// APB reset in mid-access
// ==========================================================================
task automatic test_apb_reset_mid_access();
  logic        [31:0] rdata;
  logic        [31:0] old_value;
  apb_result_e        result;
  int                 max_delay;
  int                 outcome   [3];
  $display("test: APB reset in mid-access");
  apb_read(A_LIMIT3, old_value);
  max_delay = 4 * pclk_half / CLK_HALF + 24;
  outcome   = '{0, 0, 0};
  for (int width = 1; width <= 2; width++) begin
    for (int delay = 0; delay <= max_delay; delay++) begin
      int          writes;
      int          performed;
      logic [31:0] value;
      logic [31:0] next_value;
      value  = 32'($urandom) & 32'h00FF_FFFF;
      writes = writes_performed;
      fork
        apb_xfer(1'b1, A_LIMIT3, value, 4'hF, rdata, result);
        begin
          wait (psel);
          repeat (delay) @(posedge clk);
          apb_reset(width);
        end
      join
      // Straight after the reset. The APB reset handshake resolves a
      // request that was raised before the reset, so the count is final
      // once this read is done.
      apb_read(A_LIMIT3, rdata);
      performed = writes_performed - writes;
      `CHECK(performed <= 1, $sformatf("write performed %0d times", performed))
      if (result == APB_OKAY) begin
        `CHECK(performed == 1, "write answered OKAY but not performed")
      end
      `CHECK(result != APB_ERROR, "APB reset produced PSLVERR")
      if (result == APB_ABORTED) outcome[performed]++;
      else outcome[2]++;
      `CHECK(rdata == (performed == 1 ? value : old_value), $sformatf(
             "after APB reset: read 0x%08x, performed %0d", rdata, performed))
      next_value = value ^ 32'h00A5_5A5A;
      apb_write(A_LIMIT3, next_value);
      apb_check(A_LIMIT3, next_value);
      `CHECK(writes_performed - writes == performed + 1,
             "an abandoned write was replayed after the APB reset")
      old_value = next_value;
    end
  end
  $display(
      "  outcomes: %0d abandoned and not performed, %0d abandoned and performed, %0d completed",
      outcome[0], outcome[1], outcome[2]);
endtask

// ==========================================================================
// Access in the first cycle after a reset
// ==========================================================================
int first_after_core_reset[2];

task automatic test_access_after_reset();
  logic        [31:0] rdata;
  apb_result_e        result;
  int                 writes;
  $display("test: access in the first cycle after each reset");

  // APB reset: the transfer's setup phase is the first cycle out of reset
  for (int round = 0; round < 4; round++) begin
    @(posedge pclk);
    presetn <= 1'b0;
    repeat (1 + round) @(posedge pclk);
    presetn <= 1'b1;
    apb_xfer(1'b1, A_PROBE, 32'd300 + 32'(round), 4'hF, rdata, result, 1'b0);
    `CHECK(result == APB_OKAY, $sformatf("first access after APB reset: %s", result.name()))
    apb_check(A_PROBE, 32'd300 + 32'(round));
  end

  // Core reset: the transfer starts on the first pclk edge after rst_n rises
  first_after_core_reset = '{0, 0};
  for (int round = 0; round < 8; round++) begin
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (2 + 3 * round) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge pclk);
    writes = writes_performed;
    apb_xfer(1'b1, A_PROBE, 32'd400 + 32'(round), 4'hF, rdata, result, 1'b0);
    // A reset that ends before the APB side has seen it looks exactly like
    // a reset in the middle of this access, so PSLVERR without effect is
    // allowed here. An access a few pclk cycles later must complete.
    `CHECK(result != APB_ABORTED, "first access after core reset did not complete")
    if (result == APB_OKAY) begin
      `CHECK(writes_performed == writes + 1, "first access after core reset not performed once")
      apb_check(A_PROBE, 32'd400 + 32'(round));
      first_after_core_reset[0]++;
    end else begin
      `CHECK(writes_performed == writes, "first access after core reset: PSLVERR with effect")
      apb_check(A_PROBE, PROBE_RESET);
      first_after_core_reset[1]++;
    end

    @(posedge clk);
    rst_n <= 1'b0;
    repeat (2 + 3 * round) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge pclk);
    apb_xfer(1'b1, A_PROBE, 32'd450 + 32'(round), 4'hF, rdata, result, 1'b0);
    `CHECK(result == APB_OKAY, $sformatf("access 4 pclk cycles after core reset: %s", result.name()
           ))
    apb_check(A_PROBE, 32'd450 + 32'(round));
    apb_write(A_PROBE, 32'd500);
    apb_check(A_PROBE, 32'd500);
  end

  $display("  first access after core reset: %0d OKAY, %0d PSLVERR", first_after_core_reset[0],
           first_after_core_reset[1]);

  // Both resets together
  fork
    core_reset(3);
    apb_reset(2);
  join
  apb_xfer(1'b1, A_PROBE, 32'd600, 4'hF, rdata, result, 1'b0);
  `CHECK(result == APB_OKAY, $sformatf("first access after both resets: %s", result.name()))
  apb_check(A_PROBE, 32'd600);
  apb_write(A_PROBE, 32'd601);
  apb_check(A_PROBE, 32'd601);
  apb_write(A_PROBE, PROBE_RESET);
endtask

// ==========================================================================
// Core reset inside an APB reset
// ==========================================================================
// The core reset starts and ends while presetn is low, so the APB side never
// sees it. The first access after presetn rises starts after the core reset
// has ended and must complete normally, and so must every later one.
task automatic test_core_reset_inside_apb_reset();
  logic        [31:0] rdata;
  apb_result_e        result;
  int                 writes;
  int                 apb_width;
  time                apb_end;
  logic        [31:0] value;
  $display("test: core reset inside an APB reset");
  for (int core_width = 1; core_width <= 3; core_width += 2) begin
    for (int delay = 0; delay <= 2; delay++) begin
      for (int extra = 0; extra <= 2; extra++) begin
        apb_width = (delay + core_width + 3) * CLK_HALF / pclk_half + 1 + extra;
        value     = 32'd700 + 32'(core_width * 100 + delay * 10 + extra);
        fork
          begin
            apb_reset(apb_width);
            apb_end = $time;
          end
          begin
            wait (!presetn);
            repeat (delay) @(posedge clk);
            core_reset(core_width);
          end
        join
        `CHECK(core_reset_end < apb_end, "core reset did not end inside the APB reset")

        writes = writes_performed;
        apb_xfer(1'b1, A_PROBE, value, 4'hF, rdata, result, 1'b0);
        `CHECK(result == APB_OKAY, $sformatf(
               "first access after a core reset inside an APB reset: %s (widths %0d/%0d, delay %0d)",
               result.name(), core_width, apb_width, delay))
        `CHECK(writes_performed == writes + 1,
               "first access after a core reset inside an APB reset not performed once")
        apb_check(A_PROBE, value);
        apb_write(A_PROBE, value + 32'd1);
        apb_check(A_PROBE, value + 32'd1);
      end
    end
  end
  apb_write(A_PROBE, PROBE_RESET);
endtask
