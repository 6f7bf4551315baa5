// ============================================================================
// tdmc_test_dr23_full_write_buffers.sv : reads against four full write buffers
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_dr23_full_write_buffers extends tdmc_scenario;

  localparam longint WINDOW         = 40000;
  localparam int     WRITES_QUEUED  = 16;
  localparam int     READERS        = 2;

  tdmc_slot_monitor slots;
  longint           cap;
  longint           unloaded;
  longint           worst;
  longint           worst_limit;
  int               reads_done;
  int               reads_late;

  function new(tdmc_tb_env env);
    super.new(env);
    slots = new(env);
  endfunction

  virtual function void configure();
    cfg.set_recommended_qos();
    cfg.set_dbi(1'b1, 1'b1);
    cfg.set_ddr4_3200(1'b0);
    cfg.ref_en = 1'b0;
  endfunction

  virtual task body();
    cap = age_cap();

    // Path outside the queue, measured on an idle controller with refresh off
    unloaded_latency(0, addr_at(0, 1, 2, 300, 5), unloaded);
    $display("unloaded read latency %0d cycles, age cap %0d cycles", unloaded, cap);
    enable_refresh();

    slots.reset();
    stop_traffic = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        write_stream(port);
      join_none
      for (int n = 0; n < READERS; n++) begin
        automatic int reader = n;
        fork
          read_loop(port, reader);
        join_none
      end
    end
    env.wait_cycles(2000);
    slots.start_window(WINDOW);
    slots.finish_window();
    check(slots.report("dr23_full_write_buffers"), "lost CAS slots do not add up to the window");
    stop_traffic = 1'b1;
    drain();
    $display("reads against full write buffers: %0d done, %0d over their limit, worst %0d cycles against %0d",
             reads_done, reads_late, worst, worst_limit);
    check(reads_done >= PORTS * READERS, $sformatf("only %0d reads completed", reads_done));
  endtask

  // Each port keeps 16 write bursts of 2 KB queued, alternating ranks, so its
  // write buffer stays full. The bursts of a port sweep its own rows of every
  // bank, as in the streaming test.
  task write_stream(int port);
    tdmc_axi_txn pending[$];
    longint      next = 0;
    while (!stop_traffic) begin
      while (pending.size() != 0 && (pending[0].done || pending[0].aborted)) void'(pending.pop_front());
      if (pending.size() < WRITES_QUEUED) begin
        longint addr = (longint'(next % 2) << 34) + (longint'(port) << 24) + ((next / 2) % 4096) * 2048;
        pending.push_back(write(port, addr, 63, 5, AXI_INCR, int'(next % 4)));
        next++;
      end else env.wait_cycles(1);
    end
  endtask

  // One read of a random line at a time. Its limit is the age cap, the
  // unloaded path and the refreshes and ZQCS that fell in its wait.
  task read_loop(int port, int reader);
    while (!stop_traffic) begin
      longint      addr = addr_at(int'(rng.below(2)), int'(rng.below(4)), int'(rng.below(4)),
                                  int'(rng.below(1 << 16)), int'(rng.below(128)));
      longint      refs = maintenance(DRAM_REF);
      longint      zqcs = maintenance(DRAM_ZQCS);
      longint      limit;
      longint      latency;
      tdmc_axi_txn txn = read(port, addr, 1, 5, AXI_INCR, 8 + reader);
      wait_txn(txn, 4 * cap);
      if (!txn.done) return;
      limit   = cap + unloaded + maintenance_cycles(maintenance(DRAM_REF) - refs, maintenance(DRAM_ZQCS) - zqcs);
      latency = txn.t_first_resp - txn.t_addr_valid;
      reads_done++;
      if (latency - limit > worst - worst_limit || reads_done == 1) begin
        worst       = latency;
        worst_limit = limit;
      end
      if (latency > limit) begin
        reads_late++;
        if (reads_late <= 8)
          fail($sformatf("port %0d read of 0x%09h took %0d cycles, limit %0d", port, addr, latency, limit));
      end
      env.wait_cycles(int'(rng.range(0, 64)));
    end
  endtask

  function longint maintenance(tdmc_dram_cmd_e kind);
    return env.dram.count(0, kind) + env.dram.count(1, kind);
  endfunction

endclass
