// ============================================================================
// tdmc_test_rmw_cancel_in_chain.sv : cancelled merge with a read and a full write behind it
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_rmw_cancel_in_chain extends tdmc_scenario;

  localparam int ROUNDS = 6;

  tdmc_line_watch watch;

  function new(tdmc_tb_env env);
    super.new(env);
    watch = new(env);
  endfunction

  virtual task body();
    int queued_behind = 0;

    for (int round = 0; round < ROUNDS; round++) begin
      longint      addr = 'hA0_0000 + longint'(round) * 'h1000;
      tdmc_axi_txn merge;
      tdmc_axi_txn reader;
      tdmc_axi_txn writer;
      tdmc_axi_txn check_read;
      longint      merge_result;

      // Line with a double error in one beat. B leaves at admission, so the
      // line is read back first to be sure the write has reached the DRAM.
      void'(write(0, addr, 1));
      drain();
      void'(read(3, addr, 1));
      drain();
      inject(addr, round % 8, 3);
      inject(addr, round % 8, 40);

      // Partial write, then a read and a full write of the line from other
      // ports while its merge read is outstanding. The write is presented
      // eight cycles after the read's address handshake, so on an idle
      // controller the read is granted first and must see the bad line.
      watch.watch(cfg, addr >> 6);
      merge  = partial_write(0, addr, 1);
      env.wait_cycles(2 + round);
      reader = read(1, addr, 1, 5, AXI_INCR, 2);
      while (!reader.addr_done && !reader.aborted) env.wait_cycles(1);
      env.wait_cycles(8);
      writer = write(2, addr, 1, 5, AXI_INCR, 3);

      wait_txn(merge, 5000);
      wait_txn(reader, 5000);
      wait_txn(writer, 5000);
      check(merge.done && merge.resp[0] == SLVERR,
            $sformatf("round %0d: partial write over an uncorrectable line ended %0d", round, merge.resp[0]));
      check(reader.done && reader.resp[0] == SLVERR && reader.resp[1] == SLVERR,
            $sformatf("round %0d: read queued behind the cancelled merge did not end with SLVERR", round));
      check(writer.done && writer.resp[0] == OKAY,
            $sformatf("round %0d: full write queued behind the cancelled merge ended %0d", round,
                      writer.resp[0]));

      // The merge read result is known one read latency after its CAS
      if (watch.read_cas.size() != 0) begin
        merge_result = watch.read_cas[0] + longint'(ceil4(cfg.timing.rl()));
        if (writer.t_addr_done < merge_result) queued_behind++;
      end else fail($sformatf("round %0d: no merge read CAS seen", round));

      // The full write lands over the bad line
      check_read = read(3, addr, 1, 5, AXI_INCR, 0);
      wait_txn(check_read, 5000);
      check(check_read.done && check_read.resp[0] == OKAY && check_read.data[0] == writer.data[0] &&
            check_read.data[1] == writer.data[1],
            $sformatf("round %0d: line does not hold the full write queued behind the cancelled merge", round));
    end

    $display("full writes accepted before the merge read result: %0d of %0d", queued_behind, ROUNDS);
    check(queued_behind != 0, "no full write reached the queue before its merge read result");
    drain();
  endtask

endclass
