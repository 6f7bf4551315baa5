// ============================================================================
// tdmc_test_excl_at_admission.sv : reservation against a write before the read data
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_excl_at_admission extends tdmc_scenario;

  localparam int TRIALS  = 48;
  localparam int OFFSETS = 24;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  // A new row of bank 0 for every trial, so the exclusive read needs an
  // activate and its data comes late
  static function longint trial_addr(int trial);
    return addr_at(0, trial % 4, 0, 200 + trial, 3);
  endfunction

  virtual task body();
    int in_window = 0;
    int held      = 0;
    int broken    = 0;

    for (int t = 0; t < TRIALS; t++) void'(write(t % PORTS, trial_addr(t), 1));
    drain();

    for (int t = 0; t < TRIALS; t++) begin
      longint      addr   = trial_addr(t);
      int          offset = t % OFFSETS - OFFSETS / 2;
      tdmc_axi_txn first_write;
      tdmc_axi_txn other;
      tdmc_axi_txn excl_read;
      tdmc_axi_txn excl_write;
      bit [511:0]  seen;
      bit [511:0]  old_data;
      bit [511:0]  new_data;
      bit          read_first;

      first_write = write(0, addr, 1, 5, AXI_INCR, 2);
      wait_txn(first_write);
      old_data = {first_write.data[1], first_write.data[0]};

      // The other port's write is issued from 12 cycles before to 11 cycles
      // after the exclusive read's handshake, so either can be admitted first
      excl_read = exclusive(env.axi[0].new_read(36'(addr), 1, 5, AXI_INCR, 1));
      if (offset < 0) begin
        other = write(1 + t % 3, addr, 1, 5, AXI_INCR, 3);
        env.wait_cycles(-offset);
        env.axi[0].issue(excl_read);
        while (excl_read.t_addr_done < 0) env.wait_cycles(1);
      end else begin
        env.axi[0].issue(excl_read);
        while (excl_read.t_addr_done < 0) env.wait_cycles(1);
        env.wait_cycles(offset);
        other = write(1 + t % 3, addr, 1, 5, AXI_INCR, 3);
      end
      new_data = {other.data[1], other.data[0]};
      wait_txn(excl_read);
      wait_txn(other);
      check(excl_read.resp[0] == 2'b01, $sformatf("trial %0d: exclusive read response %0d", t,
                                                  excl_read.resp[0]));

      // The read data tells the admission order. A read that saw the old
      // data was admitted before the write, which must break the pair. A
      // read that saw the new data sets its reservation after the write, so
      // the pair must hold.
      seen = {excl_read.data[1], excl_read.data[0]};
      check(seen == old_data || seen == new_data, $sformatf("trial %0d: read data neither write's", t));
      read_first = seen == old_data;
      if (read_first && other.t_w_done < excl_read.t_first_resp) in_window++;

      excl_write = exclusive(env.axi[0].new_write(36'(addr), 1, 5, AXI_INCR, 1));
      fill_random(excl_write);
      env.axi[0].issue(excl_write);
      check_resp(excl_write, read_first ? 2'b00 : 2'b01,
                 $sformatf("trial %0d (offset %0d), read %s the other write", t, offset,
                           read_first ? "before" : "after"));
      if (excl_write.resp[0] == 2'b01) held++;
      else broken++;
    end
    drain();

    $display("exclusive at admission: %0d trials, %0d broken, %0d held, %0d writes in before the read data",
             TRIALS, broken, held, in_window);
    check(broken != 0, "no exclusive read was admitted before the other write");
    check(held != 0, "no exclusive read was admitted after the other write");
    check(in_window != 0, "no write was taken between an exclusive read and its data");
  endtask

endclass
