// ============================================================================
// tdmc_tb_ctrl_if.sv : testbench clocks, resets and watchdog
// ============================================================================
interface tdmc_tb_ctrl_if;

  logic            clk;
  logic            pclk;
  logic            rst_n          = 1'b0;
  logic            presetn        = 1'b0;
  logic            irq;

  // Half period of pclk in ns, read by the clock generator every edge
  realtime         pclk_half      = 5.0;
  longint          watchdog_limit = 2000000;
  longint unsigned cycle;
  longint unsigned pcycle;

  initial begin
    cycle  = 0;
    pcycle = 0;
  end

  always @(posedge clk) cycle <= cycle + 1;
  always @(posedge pclk) pcycle <= pcycle + 1;

  clocking clk_cb @(posedge clk);
    default input #1step output #0;
    input  cycle;
    input  irq;
    output rst_n;
  endclocking

  clocking pclk_cb @(posedge pclk);
    default input #1step output #0;
    input  pcycle;
    output presetn;
  endclocking

endinterface
