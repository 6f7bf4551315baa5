// ============================================================================
// tdmc_test_perf_stream.sv : four ports streaming 2 KB bursts, both timing sets
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

// Read and write lines of each port completed inside the lost-slot window
class tdmc_direction_lines extends tdmc_axi_callback;

  tdmc_slot_monitor slots;
  longint           read_lines  [tdmc_pkg::NUM_PORTS];
  longint           write_lines [tdmc_pkg::NUM_PORTS];

  function new(tdmc_slot_monitor window);
    super.new();
    slots = window;
    clear();
  endfunction

  function void clear();
    foreach (read_lines[p]) begin
      read_lines[p]  = 0;
      write_lines[p] = 0;
    end
  endfunction

  virtual function void completed(tdmc_axi_txn txn);
    if (txn.aborted || !slots.window_open || txn.t_done < slots.window_start || txn.t_done >= slots.window_end)
      return;
    if (txn.kind == AXI_READ) read_lines[txn.port] += tdmc_line_counter::lines_of(txn);
    else write_lines[txn.port] += tdmc_line_counter::lines_of(txn);
  endfunction

endclass

class tdmc_test_perf_stream extends tdmc_perf_scenario;

  tdmc_direction_lines directions;
  longint              port_offset   [PORTS];

  function new(tdmc_tb_env env, string label = "perf_stream");
    super.new(env, label, 85);
    foreach (port_offset[p]) port_offset[p] = 0;
    directions = new(slots);
    foreach (env.axi[p]) env.axi[p].callbacks.push_back(directions);
  endfunction

  virtual function void configure();
    cfg.set_recommended_qos();
  endfunction

  // A port whose reads or writes stop over a whole window shows here
  virtual function void window_report(string label);
    for (int p = 0; p < PORTS; p++) begin
      $display("  port %0d lines: %0d read, %0d written", p, directions.read_lines[p], directions.write_lines[p]);
      if (directions.read_lines[p] == 0 || directions.write_lines[p] == 0)
        fail($sformatf("%s: port %0d completed %0d read and %0d write lines over the window", label, p,
                       directions.read_lines[p], directions.write_lines[p]));
    end
    directions.clear();
  endfunction

  // Each port alternates 2 KB reads and writes on its own rank half
  virtual task traffic(int port);
    longint base = ((longint'(port) % 2) << 34) + (longint'(port) << 24) + port_offset[port];
    longint next = 0;
    while (!stop_traffic) begin
      if (env.axi[port].outstanding() < 8) begin
        longint addr = base + (next % 4096) * 2048;
        if (next % 2 == 0) void'(read(port, addr, 63, 5, AXI_INCR, int'(next % 4)));
        else void'(write(port, addr, 63, 5, AXI_INCR, int'(next % 4)));
        next++;
      end else env.wait_cycles(1);
    end
  endtask

endclass
