// ============================================================================
// tdmc_axi_checker.sv : AXI4 protocol checks on the controller outputs
// ============================================================================
module tdmc_axi_checker
  import tdmc_pkg::*;
#(
    parameter int PORT = 0
) (
    tdmc_axi_if bus
);

  localparam int IDS = 1 << AXI_ID_W;

  // ==========================================================================
  // Payload held under backpressure
  // ==========================================================================
  b_stable :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n)
      bus.bvalid && !bus.bready |=> bus.bvalid && $stable(bus.bid) && $stable(bus.bresp))
  else $error("AXI port %0d: B response changed or dropped before BREADY", PORT);

  r_stable :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n)
      bus.rvalid && !bus.rready |=> bus.rvalid && $stable(bus.rid) && $stable(bus.rdata) &&
      $stable(bus.rresp) && $stable(bus.rlast))
  else $error("AXI port %0d: R beat changed or dropped before RREADY", PORT);

  // ==========================================================================
  // Quiet in reset
  // ==========================================================================
  // Outputs are checked from the edge after rst_n was first sampled low, when
  // the port's own registers have taken their reset values
  logic started;
  logic reset_q;

  initial begin
    started = 1'b0;
    reset_q = 1'b0;
  end

  always @(posedge bus.clk) begin
    started <= 1'b1;
    reset_q <= !bus.rst_n;
  end

  reset_quiet :
  assert property (@(posedge bus.clk)
      started && reset_q |-> !bus.bvalid && !bus.rvalid && !bus.awready && !bus.wready &&
      !bus.arready)
  else $error("AXI port %0d: VALID or READY high while the core is in reset", PORT);

  // ==========================================================================
  // Responses against outstanding requests
  // ==========================================================================
  int unsigned read_len   [IDS][$];
  bit          read_excl  [IDS][$];
  int unsigned read_beat  [IDS];
  bit          write_excl [IDS][$];
  int unsigned aw_ids     [$];
  bit          aw_excl    [$];

  always @(posedge bus.clk) begin
    if (!bus.rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        read_len[i].delete();
        read_excl[i].delete();
        write_excl[i].delete();
        read_beat[i] <= 0;
      end
      aw_ids.delete();
      aw_excl.delete();
    end else begin
      if (bus.arvalid && bus.arready) begin
        read_len[bus.arid].push_back(int'(bus.arlen));
        read_excl[bus.arid].push_back(bus.arlock);
      end
      if (bus.awvalid && bus.awready) begin
        aw_ids.push_back(int'(bus.awid));
        aw_excl.push_back(bus.awlock);
      end

      if (bus.wvalid && bus.wready) begin
        w_after_aw :
        assert (aw_ids.size() != 0)
        else $error("AXI port %0d: W beat accepted before its AW", PORT);
        if (bus.wlast && aw_ids.size() != 0) begin
          write_excl[aw_ids[0]].push_back(aw_excl[0]);
          void'(aw_ids.pop_front());
          void'(aw_excl.pop_front());
        end
      end

      if (bus.bvalid && bus.bready) begin
        b_outstanding :
        assert (write_excl[bus.bid].size() != 0)
        else $error("AXI port %0d: B for ID %0d with no completed write outstanding", PORT, bus.bid);
        if (write_excl[bus.bid].size() != 0) begin
          b_exokay :
          assert (bus.bresp != 2'b01 || write_excl[bus.bid][0])
          else $error("AXI port %0d: EXOKAY on a normal write of ID %0d", PORT, bus.bid);
          void'(write_excl[bus.bid].pop_front());
        end
      end

      if (bus.rvalid && bus.rready) begin
        r_outstanding :
        assert (read_len[bus.rid].size() != 0)
        else $error("AXI port %0d: R for ID %0d with no read outstanding", PORT, bus.rid);
        if (read_len[bus.rid].size() != 0) begin
          r_last :
          assert (bus.rlast == (read_beat[bus.rid] == read_len[bus.rid][0]))
          else
            $error("AXI port %0d: RLAST %0d on beat %0d of a %0d-beat read of ID %0d", PORT, bus.rlast,
                   read_beat[bus.rid], read_len[bus.rid][0] + 1, bus.rid);
          r_exokay :
          assert (bus.rresp != 2'b01 || read_excl[bus.rid][0])
          else $error("AXI port %0d: EXOKAY on a normal read of ID %0d", PORT, bus.rid);
          if (bus.rlast || read_beat[bus.rid] == read_len[bus.rid][0]) begin
            void'(read_len[bus.rid].pop_front());
            void'(read_excl[bus.rid].pop_front());
            read_beat[bus.rid] <= 0;
          end else read_beat[bus.rid] <= read_beat[bus.rid] + 1;
        end
      end
    end
  end

endmodule
