// ============================================================================
// tdmc_test_bursts.sv : every burst type and size on every port
// ============================================================================
import tdmc_fw_pkg::*;
import tdmc_ref_codec_pkg::*;
import tdmc_ref_pkg::*;
import tdmc_scenario_pkg::*;

class tdmc_test_bursts extends tdmc_scenario;

  function new(tdmc_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    backpressure(70, 10);
  endfunction

  virtual task body();
    for (int p = 0; p < PORTS; p++) begin
      longint page = (longint'(p) + 1) << 16;
      int     id   = 0;

      // INCR of every size, aligned and unaligned, several lengths
      for (int size = 0; size <= 5; size++) begin
        for (int len = 0; len < 8; len += 3) begin
          longint addr = page + longint'(size) * 4096 + longint'(rng.below(64));
          void'(write(p, addr, len, size, AXI_INCR, id % 8));
          void'(read(p, addr, len, size, AXI_INCR, (id + 1) % 8));
          id += 2;
        end
        void'(write(p, page + longint'(size) * 4096 + 2048, 15, size, AXI_INCR, id % 8));
        void'(read(p, page + longint'(size) * 4096 + 2048, 15, size, AXI_INCR, (id + 1) % 8));
      end

      // WRAP of every legal length, aligned to the size but not the burst
      for (int size = 0; size <= 5; size++) begin
        int lengths[4] = '{1, 3, 7, 15};
        foreach (lengths[k]) begin
          longint addr = page + 'h8000 + longint'(k) * 1024 + longint'(size) * 128 +
              (longint'(rng.below(64)) & ~((longint'(1) << size) - 1));
          void'(write(p, addr, lengths[k], size, AXI_WRAP, 9));
          void'(read(p, addr, lengths[k], size, AXI_WRAP, 10));
        end
      end

      // FIXED bursts, narrow and full width
      for (int size = 0; size <= 5; size++) begin
        longint addr = page + 'hC000 + longint'(size) * 256 +
            (longint'(rng.below(64)) & ~((longint'(1) << size) - 1));
        void'(write(p, addr, 3, size, AXI_FIXED, 11));
        void'(read(p, addr, 3, size, AXI_FIXED, 12));
      end
    end
    drain();
  endtask

endclass
