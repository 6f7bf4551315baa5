// ============================================================================
// tdmc_test_chain_back_to_back.sv : back-to-back same-line grants around a final CAS
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_chain_back_to_back extends tdmc_scenario;

  localparam int ROUNDS = 64;

  tdmc_line_watch watch;

  function new(tdmc_tb_env env);
    super.new(env);
    watch = new(env);
  endfunction

  virtual task body();
    int before_cas = 0;
    int after_cas  = 0;
    int lost       = 0;

    for (int round = 0; round < ROUNDS; round++) begin
      longint      addr = 'h90_0000 + longint'(round) * 64;
      longint      offset;
      tdmc_axi_txn first;
      tdmc_axi_txn write_a;
      tdmc_axi_txn write_b;
      tdmc_axi_txn reader;
      tdmc_axi_txn final_read;

      // Predecessor, then a gap swept from zero past its write CAS
      watch.watch(cfg, addr >> 6);
      first = write(0, addr, 1, 5, AXI_INCR, 0);
      while (!first.addr_done && !first.aborted) env.wait_cycles(1);
      env.wait_cycles(round % 32);

      // A write and a read from two ports in one cycle, and a second write of
      // the first port right behind
      write_a = write(1, addr, 1, 5, AXI_INCR, 1);
      reader  = read(2, addr, 1, 5, AXI_INCR, 0);
      write_b = write(1, addr, 1, 5, AXI_INCR, 2);
      wait_txn(write_a, 5000);
      wait_txn(reader, 5000);
      wait_txn(write_b, 5000);

      if (watch.write_cas.size() == 0) fail($sformatf("round %0d: no write CAS seen for line 0x%0h", round,
                                                      addr >> 6));
      else begin
        offset = write_a.t_addr_done - watch.write_cas[0];
        if (offset < 0) before_cas++;
        else after_cas++;
      end

      // Writes of one port are admitted in AW order, so the line holds the
      // second write of port 1, or the predecessor when it may have been
      // admitted after that write
      wait_txn(first, 5000);
      final_read = read(3, addr, 1, 5, AXI_INCR, 0);
      wait_txn(final_read, 5000);
      if (final_read.done && final_read.resp[0] == OKAY && write_b.done) begin
        bit late_first = first.t_done + 2 * SLACK >= write_b.t_addr_done;
        bit holds_b    = final_read.data[0] == write_b.data[0] && final_read.data[1] == write_b.data[1];
        bit holds_p    = final_read.data[0] == first.data[0] && final_read.data[1] == first.data[1];
        if (!holds_b && !(late_first && holds_p)) begin
          lost++;
          fail($sformatf("round %0d: line 0x%0h does not hold the later of two writes from port 1", round,
                         addr >> 6));
        end
      end
    end

    $display("back-to-back pairs: %0d accepted before the predecessor's write CAS, %0d after, %0d lost writes",
             before_cas, after_cas, lost);
    check(before_cas != 0 && after_cas != 0,
          "the sweep did not place pairs on both sides of the predecessor's write CAS");
    drain();
  endtask

endclass
