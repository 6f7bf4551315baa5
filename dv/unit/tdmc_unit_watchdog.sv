// ============================================================================
// tdmc_unit_watchdog.sv : clock cycle watchdog for unit testbenches
// ============================================================================
module tdmc_unit_watchdog #(
    parameter longint unsigned LIMIT = 0
) (
    input logic clk
);

  longint unsigned cycles = 0;
  longint unsigned limit  = LIMIT;

  initial begin
    void'($value$plusargs("watchdog_cycles=%d", limit));
  end

  // A hung or runaway test ends here instead of at the wall-clock time-out
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (limit != 0 && cycles >= limit) begin
      $display("TEST FAILED: watchdog after %0d clk cycles", cycles);
      $error("watchdog after %0d clk cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  final $display("watchdog: %0d of %0d clk cycles", cycles, limit);

endmodule

// Bound into the unit testbench named by the build
`ifdef TDMC_WATCHDOG_TB
bind `TDMC_WATCHDOG_TB tdmc_unit_watchdog #(
    .LIMIT(`TDMC_WATCHDOG_CYCLES)
) u_watchdog (
    .clk(clk)
);
`endif
