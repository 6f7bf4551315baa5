// ============================================================================
// tdmc_chain_formal.sv : address map and same-line chain proof harness
// ============================================================================
module tdmc_chain_formal
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = 8
) (
    input logic clk,

    // Admission grants
    input logic                 grant_valid,
    input line_req_t            grant_req,
    input logic [  SRC_W-1:0]   grant_src,
    input logic [CLASS_W-1:0]   grant_cls,

    // Scheduler final events
    input logic [1:0]              retire_valid,
    input logic [1:0][ENTRY_W-1:0] retire_idx,

    // Choices fixed after reset
    input logic [LINE_ADDR_W-1:0] witness_line_in,
    input logic                   offline_in,
    input cell_pol_e              pol_in,
    input code_mode_e             mode_in,
    input region_cfg_t            region_in
);

  localparam int unsigned CAP_BITS = 28;
  localparam logic [MAP_SEL_W-1:0] SEL_NONE = 5'd31;

  // ==========================================================================
  // Reset and fixed choices
  // ==========================================================================
  logic started = 1'b0;
  logic rst_n;
  logic settled;

  always_ff @(posedge clk) started <= 1'b1;

  // The capacity mask is loaded in the first cycle after reset, long before
  // initialization lets a port request
  always_ff @(posedge clk) settled <= rst_n;

  assign rst_n = started;

  logic [LINE_ADDR_W-1:0] witness_line_q;
  logic                   offline_q;
  cell_pol_e              pol_q;
  code_mode_e             mode_q;
  logic [LINE_ADDR_W-1:0] witness_line;
  logic                   offline;
  cell_pol_e              pol;
  code_mode_e             mode;
  region_cfg_t            region_q;
  region_cfg_t            region;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      region_q       <= region_in;
      witness_line_q <= witness_line_in;
      offline_q      <= offline_in;
      pol_q          <= pol_in;
      mode_q         <= mode_in;
    end
  end

  assign witness_line = rst_n ? witness_line_q : witness_line_in;
  assign offline      = rst_n ? offline_q : offline_in;
  assign pol          = rst_n ? pol_q : pol_in;
  assign mode         = rst_n ? mode_q : mode_in;
  assign region       = rst_n ? region_q : region_in;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  tdmc_cfg_if cfg_bus ();

  always_comb begin
    cfg_bus.cfg                       = '0;
    cfg_bus.cfg.geom.row_w            = 5'd17;
    cfg_bus.cfg.geom.col_w            = 4'd10;
    cfg_bus.cfg.geom.map_rank         = SEL_NONE;
    cfg_bus.cfg.geom.map_bg           = {BG_W{SEL_NONE}};
    cfg_bus.cfg.geom.map_ba           = {BA_W{SEL_NONE}};
    cfg_bus.cfg.geom.map_row          = {ROW_W{SEL_NONE}};
    cfg_bus.cfg.geom.map_col          = {LCOL_W{SEL_NONE}};
    cfg_bus.cfg.geom.map_ba[0]        = 5'd0;
    cfg_bus.cfg.geom.map_col[0]       = 5'd1;
    cfg_bus.cfg.geom.map_row[0]       = 5'd2;
    cfg_bus.cfg.def_pol               = pol;
    cfg_bus.cfg.def_mode              = mode;
    cfg_bus.cfg.region[0]             = region;
    cfg_bus.cfg.misc.rank_offline[0]  = offline;
    cfg_bus.cmd                       = '0;
  end

  // ==========================================================================
  // Unit
  // ==========================================================================
  tdmc_admit_if grant ();
  tdmc_queue_if queue ();

  assign grant.valid        = grant_valid && rst_n;
  assign grant.req          = grant_req;
  assign grant.src          = grant_src;
  assign grant.cls          = grant_cls;
  assign queue.retire_valid = rst_n ? retire_valid : '0;
  assign queue.retire_idx   = retire_idx;

  tdmc_addr_map #(
      .ENTRIES(ENTRIES)
  ) u_map (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (cfg_bus),
      .grant(grant),
      .queue(queue)
  );

  // ==========================================================================
  // Shadow of the queue
  // ==========================================================================
  // Entries as the scheduler holds them, each with the line flag and the
  // predecessor it was inserted with
  logic [ENTRIES-1:0]              busy;
  logic [ENTRIES-1:0]              on_witness;
  logic [ENTRIES-1:0]              has_pred;
  logic [ENTRIES-1:0][ENTRY_W-1:0] pred_of;
  logic [ENTRIES-1:0]              retiring;
  logic                            tail_valid;
  logic [ENTRY_W-1:0]              tail_idx;
  logic                            ins_witness;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      retiring[e] = (queue.retire_valid[0] && (queue.retire_idx[0] == ENTRY_W'(e))) ||
                    (queue.retire_valid[1] && (queue.retire_idx[1] == ENTRY_W'(e)));
    end
    ins_witness = queue.insert_entry.line_addr == witness_line;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy       <= '0;
      tail_valid <= 1'b0;
    end else begin
      busy <= busy & ~retiring;
      if (tail_valid && retiring[tail_idx]) tail_valid <= 1'b0;
      if (queue.insert_valid) begin
        busy[queue.insert_idx] <= 1'b1;
        if (ins_witness) tail_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue.insert_valid) begin
      on_witness[queue.insert_idx] <= ins_witness;
      has_pred[queue.insert_idx]   <= queue.insert_entry.pred_valid;
      pred_of[queue.insert_idx]    <= queue.insert_entry.pred;
      if (ins_witness) tail_idx <= queue.insert_idx;
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Admission grants only with a free entry, counting the grants still in
  // the pipeline. The scheduler retires a valid entry once, never two in one
  // slot, and never ahead of its predecessor.
  logic [      1:0] grant_age_valid;
  logic [$clog2(ENTRIES+1)-1:0] busy_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_age_valid <= '0;
    end else begin
      grant_age_valid <= {grant_age_valid[0], grant.valid};
    end
  end

  always_comb begin
    busy_count = '0;
    for (int e = 0; e < ENTRIES; e++) busy_count = busy_count + $bits(busy_count)'(busy[e]);
  end

  always_comb begin
    if (rst_n) begin
      assume (!grant_valid || settled);

      // Eight lines inside the capacity and eight beyond it, which is
      // enough for every entry to hit or miss every other
      assume ((grant_req.line_addr & ~LINE_ADDR_W'(32'h1000_0007)) == '0);
      assume ((witness_line & ~LINE_ADDR_W'(32'h1000_0007)) == '0);
      assume (!grant_valid || (32'(busy_count) + 32'(grant_age_valid[0]) + 32'(grant_age_valid[1])
                               < ENTRIES));
      assume (!(retire_valid[0] && retire_valid[1] && (retire_idx[0] == retire_idx[1])));
      for (int i = 0; i < 2; i++) begin
        if (retire_valid[i]) begin
          assume (retire_idx[i] < ENTRY_W'(ENTRIES));
          assume (busy[retire_idx[i]]);
          assume (!has_pred[retire_idx[i]] || !busy[pred_of[retire_idx[i]]]);
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  typedef struct packed {
    line_req_t            req;
    logic [SRC_W-1:0]     src;
    logic [CLASS_W-1:0]   cls;
    logic                 drop;
  } granted_t;

  granted_t granted_now;
  granted_t granted_1;
  granted_t granted_2;

  assign granted_now.req  = grant_req;
  assign granted_now.src  = grant_src;
  assign granted_now.cls  = grant_cls;
  assign granted_now.drop = ((grant_req.line_addr >> CAP_BITS) != '0)
                         || (offline && (grant_src != SRC_W'(SRC_PROF)));

  always_ff @(posedge clk) begin
    granted_1 <= granted_now;
    granted_2 <= granted_1;
  end

  // Region 0 is the only region that can be enabled. Profiler lines are
  // raw, and mode 3 in a region is read as SEC/DED.
  logic       in_region;
  cell_pol_e  line_pol;
  code_mode_e line_mode;

  always_comb begin
    in_region = region.enable &&
                (queue.insert_entry.line_addr[LINE_ADDR_W-1:6] >= region.base) &&
                (queue.insert_entry.line_addr[LINE_ADDR_W-1:6] <= region.limit);
    line_pol  = in_region ? region.pol : pol;
    line_mode = in_region ? region.mode : mode;
    if ((queue.insert_entry.op == OP_FILL) || (queue.insert_entry.op == OP_COMPARE)) begin
      line_mode = CODE_RAW;
    end else if (line_mode == CODE_RAW) begin
      line_mode = CODE_SECDED;
    end
  end

  always_comb begin
    if (rst_n) begin
      // Every grant leaves exactly once, as a drop or as an insert
      a_drop_once: assert (grant.drop_valid == (grant_age_valid[0] && granted_1.drop));
      a_insert_once: assert (queue.insert_valid == (grant_age_valid[1] && !granted_2.drop));
      a_drop_payload: assert (!grant.drop_valid ||
                              ((grant.drop_src == granted_1.src) &&
                               (grant.drop_buf_idx == granted_1.req.buf_idx) &&
                               ((grant.drop_code == RESP_SLVERR) ||
                                (grant.drop_code == RESP_DECERR))));
      a_insert_payload: assert (!queue.insert_valid ||
                                ((queue.insert_entry.op == granted_2.req.op) &&
                                 (queue.insert_entry.src == granted_2.src) &&
                                 (queue.insert_entry.buf_idx == granted_2.req.buf_idx) &&
                                 (queue.insert_entry.line_addr == granted_2.req.line_addr) &&
                                 (queue.insert_entry.cls == granted_2.cls)));

      // With the attributes of its line under the fixed region configuration
      a_insert_attr: assert (!queue.insert_valid ||
                             ((queue.insert_entry.attr.pol == line_pol) &&
                              (queue.insert_entry.attr.mode == line_mode)));

      // Into a free entry
      a_insert_free: assert (!queue.insert_valid ||
                             ((queue.insert_idx < ENTRY_W'(ENTRIES)) && !busy[queue.insert_idx]));

      // Chained behind exactly the newest queued entry of its line
      a_chain_pred: assert (!(queue.insert_valid && ins_witness) ||
                            ((queue.insert_entry.pred_valid == (tail_valid && !retiring[tail_idx])) &&
                             (!queue.insert_entry.pred_valid ||
                              (queue.insert_entry.pred == tail_idx))));
      a_chain_line: assert (!(queue.insert_valid && !ins_witness &&
                              queue.insert_entry.pred_valid) ||
                            !(busy[queue.insert_entry.pred] && on_witness[queue.insert_entry.pred]));
    end
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      a_inv_busy: assert (u_map.u_hazard.busy_q == busy);
      a_inv_tail_idx: assert (!tail_valid || ((tail_idx < ENTRY_W'(ENTRIES)) &&
                                             busy[tail_idx] && on_witness[tail_idx]));
      a_inv_last_idx: assert (u_map.u_hazard.last_idx_q < ENTRY_W'(ENTRIES));
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    always_comb begin
      if (rst_n) begin
        a_inv_line: assert (!busy[e] ||
                            ((u_map.u_hazard.line_q[e] == witness_line) == on_witness[e]));
        a_inv_tail: assert (!(busy[e] && on_witness[e]) ||
                            (u_map.u_hazard.tail_q[e] == (tail_valid && (tail_idx == ENTRY_W'(e)))));
        a_inv_free_tail: assert (busy[e] || !u_map.u_hazard.tail_q[e]);
        a_inv_pred_idx: assert (!(busy[e] && has_pred[e]) || (pred_of[e] < ENTRY_W'(ENTRIES)));
      end
    end
  end

  // At most one tail per line, for every line
  for (genvar e = 0; e < ENTRIES; e++) begin : g_tail_pair
    for (genvar f = e + 1; f < ENTRIES; f++) begin : g_other
      always_comb begin
        if (rst_n) begin
          a_inv_one_tail: assert (!(u_map.u_hazard.tail_q[e] && u_map.u_hazard.tail_q[f]) ||
                                  (u_map.u_hazard.line_q[e] != u_map.u_hazard.line_q[f]));
        end
      end
    end
  end

  // ==========================================================================
  // Covers
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      c_chain_link: cover (queue.insert_valid && ins_witness && queue.insert_entry.pred_valid &&
                           u_map.u_hazard.ins_link_q);
      c_chain_table: cover (queue.insert_valid && ins_witness && queue.insert_entry.pred_valid &&
                            !u_map.u_hazard.ins_link_q);
      c_pred_retiring: cover (queue.insert_valid && ins_witness && tail_valid && retiring[tail_idx]);
      c_third_in_chain: cover (queue.insert_valid && ins_witness && queue.insert_entry.pred_valid &&
                               has_pred[queue.insert_entry.pred]);
    end
  end

endmodule
