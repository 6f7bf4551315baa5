// ============================================================================
// tdmc_axi_order_chk.sv : AXI completion and per-ID order assertions
// ============================================================================
module tdmc_axi_order_chk
  import tdmc_pkg::*;
#(
    parameter int unsigned DEPTH       = 32,
    parameter int unsigned STALL_LIMIT = 16384
) (
    input logic clk,
    input logic rst_n,

    // AXI
    input logic                 arvalid,
    input logic                 arready,
    input logic [ AXI_ID_W-1:0] arid,
    input logic [AXI_LEN_W-1:0] arlen,
    input logic                 awvalid,
    input logic                 awready,
    input logic [ AXI_ID_W-1:0] awid,
    input logic [AXI_LEN_W-1:0] awlen,
    input logic                 wvalid,
    input logic                 wready,
    input logic                 rvalid,
    input logic                 rready,
    input logic [ AXI_ID_W-1:0] rid,
    input logic                 rlast,
    input logic                 bvalid,
    input logic                 bready,
    input logic [ AXI_ID_W-1:0] bid
);

  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Outstanding transactions per ID
  // ==========================================================================
  logic                                       ar_fire;
  logic                                       aw_fire;
  logic                                       w_fire;
  logic                                       r_fire;
  logic                                       r_done;
  logic                                       b_done;
  logic        [      IDS-1:0][  COUNT_W-1:0] rd_count;
  logic        [      IDS-1:0][  COUNT_W-1:0] wr_count;
  logic        [      IDS-1:0][    PTR_W-1:0] rd_head;
  logic        [      IDS-1:0][    PTR_W-1:0] rd_tail;
  logic        [      IDS-1:0][AXI_LEN_W-1:0] rd_beat;
  logic        [AXI_LEN_W-1:0]                rd_len       [IDS][DEPTH];
  logic        [         15:0]                rd_total;
  logic        [         15:0]                wr_total;
  logic        [         31:0]                stall_cycles;
  logic signed [         15:0]                w_owed;

  assign ar_fire = arvalid && arready;
  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign r_fire  = rvalid && rready;
  assign r_done  = r_fire && rlast;
  assign b_done  = bvalid && bready;

  // Burst lengths, read only at the head of a valid ID
  always_ff @(posedge clk) begin
    if (ar_fire) begin
      rd_len[arid][rd_tail[arid]] <= arlen;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_count <= '0;
      wr_count <= '0;
      rd_head  <= '0;
      rd_tail  <= '0;
      rd_beat  <= '0;
      rd_total <= '0;
      wr_total <= '0;
    end else begin
      // Read bursts
      if (ar_fire) begin
        rd_tail[arid] <= rd_tail[arid] + PTR_W'(1);
      end
      if (r_fire) begin
        rd_beat[rid] <= rlast ? '0 : rd_beat[rid] + AXI_LEN_W'(1);
      end
      if (r_done) begin
        rd_head[rid] <= rd_head[rid] + PTR_W'(1);
      end
      if (ar_fire && !(r_done && (rid == arid))) begin
        rd_count[arid] <= rd_count[arid] + COUNT_W'(1);
      end
      if (r_done && !(ar_fire && (rid == arid))) begin
        rd_count[rid] <= rd_count[rid] - COUNT_W'(1);
      end
      rd_total <= rd_total + 16'(ar_fire) - 16'(r_done);

      // Write bursts
      if (aw_fire && !(b_done && (bid == awid))) begin
        wr_count[awid] <= wr_count[awid] + COUNT_W'(1);
      end
      if (b_done && !(aw_fire && (bid == awid))) begin
        wr_count[bid] <= wr_count[bid] - COUNT_W'(1);
      end
      wr_total <= wr_total + 16'(aw_fire) - 16'(b_done);
    end
  end

  // ==========================================================================
  // Progress
  // ==========================================================================
  // A response held back by the master's ready, or write data that the
  // master owes and does not send, does not count as a stall of the
  // controller. W beats may come ahead of their AW, so the count is signed.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_owed <= '0;
    end else begin
      w_owed <= w_owed + (aw_fire ? 16'(awlen) + 16'sd1 : 16'sd0) - (w_fire ? 16'sd1 : 16'sd0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_cycles <= '0;
    end else if (((rd_total == '0) && (wr_total == '0)) || r_fire || b_done || w_fire ||
                 (rvalid && !rready) || (bvalid && !bready) || ((w_owed > 16'sd0) && !wvalid)) begin
      stall_cycles <= '0;
    end else begin
      stall_cycles <= stall_cycles + 32'd1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_rd_track_room :
  assert property (ar_fire |-> rd_count[arid] < COUNT_W'(DEPTH))
  else $error("more than %0d reads of ID %0h outstanding", DEPTH, arid);

  a_wr_track_room :
  assert property (aw_fire |-> wr_count[awid] < COUNT_W'(DEPTH))
  else $error("more than %0d writes of ID %0h outstanding", DEPTH, awid);

  a_r_accepted :
  assert property (rvalid |-> rd_count[rid] != '0)
  else $error("R beat of ID %0h without an outstanding read", rid);

  a_r_order :
  assert property (rvalid |-> rlast == (rd_beat[rid] == rd_len[rid][rd_head[rid]]))
  else $error("R burst of ID %0h ends out of order or at the wrong beat", rid);

  a_b_accepted :
  assert property (bvalid |-> wr_count[bid] != '0)
  else $error("B of ID %0h without an outstanding write", bid);

  a_progress :
  assert property (stall_cycles < STALL_LIMIT)
  else $error("no response for %0d cycles with transactions outstanding", STALL_LIMIT);

endmodule
