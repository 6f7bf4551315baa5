// ============================================================================
// tdmc_port_chk.sv : port front end assertions
// ============================================================================
module tdmc_port_chk
  import tdmc_pkg::*;
#(
    parameter  int unsigned OUTSTANDING  = PORT_OUTSTANDING,
    parameter  int unsigned LINES        = PORT_LINES,
    parameter  int unsigned RESERVATIONS = 4,
    localparam int unsigned TXN_W        = $clog2(OUTSTANDING),
    localparam int unsigned LINE_IDX_W   = $clog2(LINES)
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // AXI
    input logic                  arvalid,
    input logic                  arready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [ AXI_LEN_W-1:0] arlen,
    input logic                  awvalid,
    input logic                  awready,
    input logic [  AXI_ID_W-1:0] awid,
    input logic                  wready,
    input logic [  AXI_ID_W-1:0] rid,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rlast,
    input logic                  rvalid,
    input logic                  rready,
    input logic [  AXI_ID_W-1:0] bid,
    input logic [           1:0] bresp,
    input logic                  bvalid,
    input logic                  bready,

    // Line requests
    input logic      rd_valid,
    input logic      rd_ready,
    input line_req_t rd_req,
    input logic      wr_valid,
    input logic      wr_ready,
    input line_req_t wr_req,

    // Exclusive monitor
    input logic                                     wr_excl_ok,
    input logic                                     wr_first,
    input logic                                     snoop_valid,
    input logic [ LINE_ADDR_W-1:0]                  snoop_line_addr,
    input logic                                     set_valid,
    input logic [    AXI_ID_W-1:0]                  set_id,
    input logic [ LINE_ADDR_W-2:0]                  set_block,
    input logic [RESERVATIONS-1:0]                  rsv_valid,
    input logic [RESERVATIONS-1:0][   AXI_ID_W-1:0] rsv_id,
    input logic [RESERVATIONS-1:0][LINE_ADDR_W-2:0] rsv_block,

    // Read buffer
    input logic [     LINES-1:0] slot_free,
    input logic [     LINES-1:0] slot_ready,
    input logic                  slot_alloc,
    input logic [LINE_IDX_W-1:0] slot_alloc_idx,
    input logic                  slot_release,
    input logic [LINE_IDX_W-1:0] slot_release_idx,
    input logic                  fill_valid,
    input logic [LINE_IDX_W-1:0] fill_slot,
    input logic                  rd_drop,
    input logic [LINE_IDX_W-1:0] rd_drop_slot,

    // Write buffer
    input logic [     LINES-1:0] line_alloc,
    input logic [     LINES-1:0] line_window,
    input logic                  line_open,
    input logic [LINE_IDX_W-1:0] line_open_idx,
    input logic                  wr_drop,
    input logic [LINE_IDX_W-1:0] wr_drop_line,
    input logic                  merge_en,
    input logic [LINE_IDX_W-1:0] merge_line,
    input logic                  cancel_en,
    input logic [LINE_IDX_W-1:0] cancel_line,
    input logic                  release_en,
    input logic [LINE_IDX_W-1:0] release_line,
    input logic                  rd_en,
    input logic [LINE_IDX_W-1:0] rd_line,

    // Queue levels
    input logic [TXN_W:0] split_count,
    input logic [TXN_W:0] burst_count,
    input logic [    2:0] line_queue_count,
    input logic [    1:0] out_count,
    input logic           out_push
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // AXI outputs
  // ==========================================================================
  a_ready_gated :
  assert property (!(rst_n && enable) |-> !arready && !awready && !wready)
  else $error("AXI ready high while in reset or disabled");

  a_r_stable :
  assert property (rvalid && !rready |=> rvalid && $stable(
      rid
  ) && $stable(
      rdata
  ) && $stable(
      rresp
  ) && $stable(
      rlast
  ))
  else $error("R changed while stalled");

  a_b_stable :
  assert property (bvalid && !bready |=> bvalid && $stable(bid) && $stable(bresp))
  else $error("B changed while stalled");

  // ==========================================================================
  // Line requests
  // ==========================================================================
  a_rd_req_stable :
  assert property (rd_valid && !rd_ready |=> rd_valid && $stable(rd_req))
  else $error("read line request changed while stalled");

  a_wr_req_stable :
  assert property (wr_valid && !wr_ready |=> wr_valid && $stable(wr_req))
  else $error("write line request changed while stalled");

  // ==========================================================================
  // Exclusive monitor
  // ==========================================================================
  // A snoop lands one cycle after its write was admitted. An exclusive write
  // admitted in that cycle comes after the write and must fail, and a
  // reservation set in that cycle comes after it and must stand.
  logic                   set_valid_q;
  logic [   AXI_ID_W-1:0] set_id_q;
  logic [LINE_ADDR_W-2:0] set_block_q;
  logic                   set_held;

  always_ff @(posedge clk) begin
    set_valid_q <= rst_n && set_valid;
    set_id_q    <= set_id;
    set_block_q <= set_block;
  end

  always_comb begin
    set_held = 1'b0;
    for (int r = 0; r < RESERVATIONS; r++) begin
      if (rsv_valid[r] && rsv_id[r] == set_id_q && rsv_block[r] == set_block_q) set_held = 1'b1;
    end
  end

  a_excl_after_snoop :
  assert property (wr_valid && wr_ready && wr_req.excl && wr_first && snoop_valid &&
                   snoop_line_addr[LINE_ADDR_W-1:1] == wr_req.line_addr[LINE_ADDR_W-1:1] |->
                   !wr_excl_ok)
  else $error("exclusive write passed the write to its block admitted a cycle before");

  a_set_holds :
  assert property (set_valid_q |-> set_held)
  else $error("reservation missing in the cycle after it was set");

  // ==========================================================================
  // Read buffer slots
  // ==========================================================================
  a_slot_alloc_free :
  assert property (slot_alloc |-> slot_free[slot_alloc_idx])
  else $error("read slot allocated twice");

  a_slot_release_busy :
  assert property (slot_release |-> !slot_free[slot_release_idx] && slot_ready[slot_release_idx])
  else $error("read slot released without data");

  a_fill_pending :
  assert property (fill_valid |-> !slot_free[fill_slot] && !slot_ready[fill_slot])
  else $error("read result for a slot not waiting for one");

  a_drop_pending :
  assert property (rd_drop |-> !slot_free[rd_drop_slot] && !slot_ready[rd_drop_slot])
  else $error("read drop for a slot not waiting for one");

  // ==========================================================================
  // Write buffer lines
  // ==========================================================================
  a_line_open_free :
  assert property (line_open |-> !line_alloc[line_open_idx])
  else $error("write buffer line opened twice");

  a_merge_busy :
  assert property (merge_en |-> line_alloc[merge_line])
  else $error("merge into a free write buffer line");

  a_cancel_busy :
  assert property (cancel_en |-> line_alloc[cancel_line])
  else $error("cancel of a free write buffer line");

  a_release_busy :
  assert property (release_en |-> line_alloc[release_line])
  else $error("release of a free write buffer line");

  a_read_busy :
  assert property (rd_en |-> line_alloc[rd_line])
  else $error("write path read of a free write buffer line");

  // A drop after the window would arrive after the line completed
  a_drop_in_window :
  assert property (wr_drop |-> line_alloc[wr_drop_line] && line_window[wr_drop_line])
  else $error("write drop outside the drop window");

  // ==========================================================================
  // Queue levels
  // ==========================================================================
  a_split_count :
  assert property (split_count <= (TXN_W + 1)'(OUTSTANDING))
  else $error("split queue overflow");

  a_burst_count :
  assert property (burst_count <= (TXN_W + 1)'(OUTSTANDING))
  else $error("burst queue overflow");

  a_line_queue_count :
  assert property (line_queue_count <= 3'd4)
  else $error("line queue overflow");

  a_out_push :
  assert property (out_push && (out_count == 2'd2) |-> rvalid && rready)
  else $error("R queue overflow");

  // ==========================================================================
  // Per-ID order of R and B
  // ==========================================================================
  // Each R beat must belong to the oldest open read of its ID and RLAST must
  // close it exactly, so a burst of one ID cannot overtake another.
  int unsigned rd_len [64] [$];
  int unsigned rd_beat[64];
  int unsigned wr_open[64];

  // The scoreboard updates its queues in place, so it uses blocking updates
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 64; i++) begin
        rd_len[i].delete();
        rd_beat[i] = 0;
        wr_open[i] = 0;
      end
    end else begin
      if (rvalid && rready) begin
        if (rd_len[rid].size() == 0) begin
          $error("R beat for ID %0d with no read open", rid);
        end else begin
          if (rlast != (rd_beat[rid] == rd_len[rid][0])) begin
            $error("RLAST wrong on beat %0d of ID %0d", rd_beat[rid], rid);
          end
          if (rd_beat[rid] == rd_len[rid][0]) begin
            void'(rd_len[rid].pop_front());
            rd_beat[rid] = 0;
          end else begin
            rd_beat[rid]++;
          end
        end
      end
      if (arvalid && arready) rd_len[arid].push_back(int'(arlen));

      if (bvalid && bready) begin
        if (wr_open[bid] == 0) $error("B for ID %0d with no write open", bid);
        else wr_open[bid]--;
      end
      if (awvalid && awready) wr_open[awid]++;
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
