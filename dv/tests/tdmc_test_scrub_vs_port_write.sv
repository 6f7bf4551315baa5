// ============================================================================
// tdmc_test_scrub_vs_port_write.sv : port writes meeting patrol scrubs of flipped lines
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_scrub_vs_port_write extends tdmc_scenario;

  localparam int     LINES    = 96;
  localparam int     INTERVAL = 24;
  localparam longint LEAD     = 400;

  longint first;

  function longint line(int n);
    return first + longint'(n);
  endfunction

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.scrub_en       = 1'b1;
    cfg.scrub_interval = INTERVAL;
  endfunction

  task scrub_pos(output longint line);
    bit [31:0] value;
    read_reg(REG_SCRUB_POS, value);
    line = longint'(value[29:0]);
  endtask

  virtual task body();
    longint position;
    bit     flipped[LINES];
    bit     rewritten[LINES];
    int     written_back = 0;
    int     collisions   = 0;
    longint start;
    longint limit        = (LEAD + longint'(LINES)) * INTERVAL * 4;

    // A window of lines ahead of the scrubber, filled and then given one
    // single-bit flip each where chosen
    scrub_pos(position);
    first = position + LEAD;
    for (int n = 0; n < LINES; n++) void'(write(n % PORTS, line(n) * 64, 1));
    drain();
    for (int n = 0; n < LINES; n++) void'(read((n + 1) % PORTS, line(n) * 64, 1));
    drain();
    scrub_pos(position);
    check(position < first, $sformatf("scrubber at line 0x%0h already past the window at 0x%0h", position, first));
    for (int n = 0; n < LINES; n++) begin
      flipped[n]   = rng.percent(60);
      rewritten[n] = 1'b0;
      if (flipped[n]) inject(line(n) * 64, int'(rng.below(8)), int'(rng.below(72)));
    end

    // Port writes and reads aimed at the lines the scrubber is about to
    // take, with about half of the lines left to the scrubber alone
    start = env.cycle();
    while (position < line(LINES) && env.cycle() - start < limit) begin
      scrub_pos(position);
      for (longint target = position - 1; target <= position + 2; target++) begin
        int n = int'(target - first);
        if (n < 0 || n >= LINES || n % 2 == 1) continue;
        if (rng.percent(50)) begin
          int port = int'(rng.below(PORTS));
          if (rng.percent(30)) void'(partial_write(port, target * 64, int'(rng.below(4))));
          else void'(write(port, target * 64, 1, 5, AXI_INCR, int'(rng.below(4))));
          if (flipped[n]) collisions++;
          rewritten[n] = 1'b1;
        end
        if (rng.percent(30)) void'(read(int'(rng.below(PORTS)), target * 64, 1, 5, AXI_INCR, int'(rng.below(4))));
      end
      if (outstanding() > 48) env.wait_cycles(INTERVAL);
    end
    check(position >= line(LINES), $sformatf("scrubber at line 0x%0h did not pass the window in %0d cycles",
                                               position, limit));
    drain();
    env.wait_cycles(4 * INTERVAL + 2000);

    // Every line read back through the ports
    for (int n = 0; n < LINES; n++) void'(read(n % PORTS, line(n) * 64, 1));
    drain();

    // A flipped line that no port touched holds its clean encoding again
    for (int n = 0; n < LINES; n++) begin
      bit [511:0] data;
      bit [575:0] stored;
      int         status;
      int         index;
      int         mode;
      bit         anti;
      if (!flipped[n] || rewritten[n]) continue;
      if (!model.settled(line(n), data, stored, status)) begin
        fail($sformatf("line 0x%0h not settled after the scrub", line(n)));
        continue;
      end
      cfg.region_of(line(n), index, anti, mode);
      if (model.dram_line(line(n)) == encode_line(mode, anti, data)) written_back++;
      else fail($sformatf("flipped line 0x%0h not written back by the scrubber", line(n)));
    end
    $display("scrub window 0x%0h: %0d port writes on flipped lines, %0d lines written back by the scrubber",
             first, collisions, written_back);
    check(collisions != 0, "no port write met a flipped line near the scrubber");
  endtask

endclass
