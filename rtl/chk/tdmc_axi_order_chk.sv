// ============================================================================
// tdmc_axi_order_chk.sv : AXI completion and per-ID order assertions
// ============================================================================
module tdmc_axi_order_chk
  import tdmc_pkg::*;
  import tdmc_chk_pkg::*;
#(
    parameter int unsigned DEPTH      = 32,
    parameter int unsigned PORT_INDEX = 0,
    parameter int unsigned LINES      = PORT_LINES,
    parameter int unsigned ENTRIES    = NUM_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input cfg_t cfg,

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
  logic        [         63:0]                stall_cycles;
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
  // A gap is a run of cycles with transactions outstanding and no R beat, B
  // or W beat. A response held back by the master's ready, or write data
  // that the master owes and does not send, ends it, and cycles in which the
  // port is closed for initialization are not counted. W beats may come
  // ahead of their AW, so the count of owed beats is signed.
  //
  // The transaction that was oldest when the gap began is outstanding
  // throughout it, and every counted cycle is one in which that
  // transaction's steps count. A gap is therefore at most K + 1 of its steps
  // of at most S + 1 cycles each, with S the step bound of tdmc_chk_pkg and
  // K the step-ending events that can fall inside a gap without an R beat,
  // B or W beat:
  //
  //   Read line requests  LINES   A slot is freed only as its line's last
  //                               beat enters the R queue, and RVALID
  //                               follows in the next cycle
  //   Fills and drops     LINES   One for each slot that the read holds at
  //                               the start or takes in the gap
  //   Write line requests LINES   A line is queued only on a W beat
  //   Line settles        LINES   One for each line that the write holds
  //
  // A read meets the first two and a write the last two, so K is at most
  // 2 x LINES. S is the largest bound in force since the port was last
  // idle, which covers the step running when the gap began, and the gap is
  // checked only while the configuration has bounded every step since then
  // with the quota maximum of neither stream at 0. The step bound is taken
  // for every burst, WRAP, FIXED and exclusive bursts included.
  localparam int unsigned GAP_STEPS = 2 * LINES + 1;

  typedef logic [63:0] gap_t;

  port_qos_cfg_t qos;
  step_bound_t   step;
  logic          idle;
  logic          step_ok;
  logic          checked;
  logic          checked_q;
  wait_t         step_max;
  wait_t         step_max_q;
  gap_t          gap_limit;

  assign qos       = cfg.port_qos[PORT_INDEX];
  assign step      = step_bound(cfg, PORT_INDEX, ENTRIES);
  assign idle      = (rd_total == '0) && (wr_total == '0);
  assign step_ok   = step.bounded && (qos.rd_max != '0) && (qos.wr_max != '0);
  assign step_max  = idle ? step.limit : larger(step_max_q, step.limit);
  assign checked   = idle ? step_ok : (checked_q && step_ok);
  assign gap_limit = gap_t'(GAP_STEPS) * (gap_t'(step_max) + gap_t'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_max_q <= '0;
      checked_q  <= 1'b0;
    end else begin
      step_max_q <= step_max;
      checked_q  <= checked;
    end
  end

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
    end else if (idle || r_fire || b_done || w_fire || (rvalid && !rready) ||
                 (bvalid && !bready) || ((w_owed > 16'sd0) && !wvalid)) begin
      stall_cycles <= '0;
    end else if (enable) begin
      stall_cycles <= stall_cycles + 64'd1;
    end
  end

  // Longest gap of the run, counted across core resets
  gap_t stall_max = 0;
  gap_t stall_bound = 0;

  always_ff @(posedge clk) begin
    if (rst_n && checked && (stall_cycles > stall_max)) begin
      stall_max   <= stall_cycles;
      stall_bound <= gap_limit;
    end
  end

  final begin
    $display("%m: longest gap %0d cycles with transactions outstanding (bound %0d)", stall_max,
             stall_bound);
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
  assert property (checked |-> stall_cycles <= gap_limit)
  else
    $error(
        "no response for %0d cycles with transactions outstanding, bound %0d",
        stall_cycles,
        gap_limit
    );

endmodule
