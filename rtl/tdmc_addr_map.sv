// ============================================================================
// tdmc_addr_map.sv : address map, region lookup and hazard pipeline
// ============================================================================
module tdmc_addr_map
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES
) (
    input logic               clk,
    input logic               rst_n,
          tdmc_cfg_if.unit    csr,
          tdmc_admit_if.map   grant,
          tdmc_queue_if.admit queue
);

  // ==========================================================================
  // Capacity mask
  // ==========================================================================
  // Geometry changes only while the controller is stopped, so the mask of
  // address bits above the configured capacity is kept in a register.
  localparam int unsigned CAP_W = 7;

  logic [      CAP_W-1:0] cap_bits;
  logic [LINE_ADDR_W-1:0] cap_mask_q;

  assign cap_bits = CAP_W'(csr.cfg.geom.two_ranks) + 7'd4 + CAP_W'(csr.cfg.geom.row_w)
                  + CAP_W'(csr.cfg.geom.col_w) - 7'd3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_mask_q <= '0;
    end else begin
      for (int unsigned k = 0; k < LINE_ADDR_W; k++) begin
        cap_mask_q[k] <= CAP_W'(k) >= cap_bits;
      end
    end
  end

  // ==========================================================================
  // A1 map, capacity and offline checks
  // ==========================================================================
  dram_addr_t dram;
  logic       beyond_capacity;
  logic       rank_offline;
  logic       is_profiler;

  tdmc_map_decode u_decode (
      .line_addr(grant.req.line_addr),
      .geom     (csr.cfg.geom),
      .dram     (dram)
  );

  assign is_profiler     = grant.src == SRC_W'(SRC_PROF);
  assign beyond_capacity = |(grant.req.line_addr & cap_mask_q);
  assign rank_offline    = csr.cfg.misc.rank_offline[dram.rank] & ~is_profiler;

  typedef struct packed {
    req_op_e                op;
    logic [SRC_W-1:0]       src;
    logic [BUF_W-1:0]       buf_idx;
    dram_addr_t             addr;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [CLASS_W-1:0]     cls;
    logic                   drop;
    axi_resp_e              drop_code;
  } stage_t;

  logic   a2_valid_q;
  stage_t a2_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a2_valid_q <= 1'b0;
    end else begin
      a2_valid_q <= grant.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (grant.valid) begin
      a2_q.op        <= grant.req.op;
      a2_q.src       <= grant.src;
      a2_q.buf_idx   <= grant.req.buf_idx;
      a2_q.addr      <= dram;
      a2_q.line_addr <= grant.req.line_addr;
      a2_q.cls       <= grant.cls;
      a2_q.drop      <= beyond_capacity | rank_offline;
      a2_q.drop_code <= beyond_capacity ? RESP_DECERR : RESP_SLVERR;
    end
  end

  // ==========================================================================
  // A1 and A2 region lookup
  // ==========================================================================
  region_attr_t region_attr;

  tdmc_region_lut u_region (
      .clk     (clk),
      .page    (grant.req.line_addr[LINE_ADDR_W-1-:PAGE_ADDR_W]),
      .region  (csr.cfg.region),
      .def_pol (csr.cfg.def_pol),
      .def_mode(csr.cfg.def_mode),
      .attr    (region_attr)
  );

  // ==========================================================================
  // A2 drops and entry assembly
  // ==========================================================================
  logic   a2_profiler_op;
  entry_t a2_entry;

  assign a2_profiler_op = a2_q.op == OP_FILL || a2_q.op == OP_COMPARE;

  // Profiler lines are stored raw. Mode 3 programmed in a region is not a
  // coding mode and is read as SEC/DED.
  always_comb begin
    a2_entry           = '0;
    a2_entry.op        = a2_q.op;
    a2_entry.src       = a2_q.src;
    a2_entry.buf_idx   = a2_q.buf_idx;
    a2_entry.addr      = a2_q.addr;
    a2_entry.line_addr = a2_q.line_addr;
    a2_entry.attr      = region_attr;
    a2_entry.cls       = a2_q.cls;
    if (a2_profiler_op) begin
      a2_entry.attr.mode = CODE_RAW;
    end else if (region_attr.mode == CODE_RAW) begin
      a2_entry.attr.mode = CODE_SECDED;
    end
  end

  assign grant.drop_valid   = a2_valid_q & a2_q.drop;
  assign grant.drop_src     = a2_q.src;
  assign grant.drop_write   = a2_q.op == OP_WRITE || a2_q.op == OP_PWRITE || a2_q.op == OP_FILL;
  assign grant.drop_buf_idx = a2_q.buf_idx;
  assign grant.drop_code    = a2_q.drop_code;

  // ==========================================================================
  // A2 hazard compare and A3 insert
  // ==========================================================================
  tdmc_hazard #(
      .ENTRIES(ENTRIES)
  ) u_hazard (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (a2_valid_q & ~a2_q.drop),
      .req_entry   (a2_entry),
      .retire_valid(queue.retire_valid),
      .retire_idx  (queue.retire_idx),
      .insert_valid(queue.insert_valid),
      .insert_idx  (queue.insert_idx),
      .insert_entry(queue.insert_entry),
      .free_valid  (grant.free_valid),
      .free_src    (grant.free_src),
      .free_write  (grant.free_write)
  );

endmodule
