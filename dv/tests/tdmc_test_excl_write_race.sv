// ============================================================================
// tdmc_test_excl_write_race.sv : exclusive write racing another port's write
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_excl_write_race extends tdmc_scenario;

  localparam int TRIALS  = 64;
  localparam int OFFSETS = 16;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  // A new row for every trial
  static function longint trial_addr(int trial);
    return addr_at(0, trial % 4, 0, 300 + trial, 5);
  endfunction

  virtual task body();
    int held   = 0;
    int failed = 0;

    for (int t = 0; t < TRIALS; t++) begin
      longint      addr   = trial_addr(t);
      int          offset = t % OFFSETS - OFFSETS / 2;
      tdmc_axi_txn excl_read;
      tdmc_axi_txn excl_write;
      tdmc_axi_txn other;
      tdmc_axi_txn final_read;
      bit [511:0]  excl_data;
      bit [511:0]  other_data;
      bit [511:0]  seen;

      excl_read = exclusive(env.axi[0].new_read(36'(addr), 1, 5, AXI_INCR, 2));
      env.axi[0].issue(excl_read);
      check_resp(excl_read, 2'b01, $sformatf("trial %0d: exclusive read", t));

      // The other port's write is issued from 8 cycles before to 7 cycles
      // after the exclusive write, so the two reach admission in either
      // order, and near offset 0 in consecutive cycles
      excl_write = exclusive(env.axi[0].new_write(36'(addr), 1, 5, AXI_INCR, 2));
      fill_random(excl_write);
      if (offset < 0) begin
        other = write(1 + t % 3, addr, 1, 5, AXI_INCR, 4);
        env.wait_cycles(-offset);
        env.axi[0].issue(excl_write);
      end else begin
        env.axi[0].issue(excl_write);
        env.wait_cycles(offset);
        other = write(1 + t % 3, addr, 1, 5, AXI_INCR, 4);
      end
      wait_txn(excl_write);
      wait_txn(other);
      excl_data  = {excl_write.data[1], excl_write.data[0]};
      other_data = {other.data[1], other.data[0]};

      // The write admitted later owns the line. An exclusive write that
      // succeeds was admitted before the other write, and one that fails is
      // discarded, so the line holds the other write's data either way.
      final_read = read(1 + (t + 1) % 3, addr, 1);
      wait_txn(final_read);
      seen = {final_read.data[1], final_read.data[0]};
      check(seen == other_data, $sformatf(
            "trial %0d (offset %0d): line holds %s data after an exclusive write answered %0d", t,
            offset, seen == excl_data ? "the exclusive write's" : "neither write's",
            excl_write.resp[0]));
      if (excl_write.resp[0] == 2'b01) held++;
      else if (excl_write.resp[0] == 2'b00) failed++;
      else fail($sformatf("trial %0d: exclusive write answered %0d", t, excl_write.resp[0]));
    end
    drain();

    $display("exclusive write race: %0d trials, %0d held, %0d failed", TRIALS, held, failed);
    check(held != 0, "no exclusive write was admitted before the other write");
    check(failed != 0, "no exclusive write was admitted after the other write");
  endtask

endclass
