// ============================================================================
// tdmc_scrub.sv : patrol scrubber with two-line buffer
// ============================================================================
module tdmc_scrub
  import tdmc_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
           tdmc_cfg_if.unit                             csr,
    input  logic                                        init_done,
           tdmc_line_req_if.requester                   req,
           tdmc_wdata_if.buffer                         wdata,
           tdmc_rd_result_if.sink                       rd_result,
    output logic                      [LINE_ADDR_W-1:0] scrub_pos,
    output logic                      [           15:0] scrub_passes,
    output logic                                        pass_done
);

  localparam int unsigned SLOT_W = $clog2(SCRUB_LINES);
  localparam int unsigned INTERVAL_W = 20;
  localparam int unsigned CAP_EXP_W = 6;

  // ==========================================================================
  // Configured capacity
  // ==========================================================================
  // Lines below 2^(two_ranks + 4 + row_w + col_w - 3), clamped to the line
  // address width. The mask is registered because the geometry is static.
  logic [  CAP_EXP_W-1:0] cap_exp;
  logic [LINE_ADDR_W-1:0] cap_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_exp  <= '0;
      cap_mask <= '0;
    end else begin
      cap_exp <= CAP_EXP_W'(csr.cfg.geom.two_ranks) + CAP_EXP_W'(BANK_W) +
                 CAP_EXP_W'(csr.cfg.geom.row_w) + CAP_EXP_W'(csr.cfg.geom.col_w) - 6'd3;
      if (cap_exp >= CAP_EXP_W'(LINE_ADDR_W)) begin
        cap_mask <= '1;
      end else begin
        cap_mask <= ~({LINE_ADDR_W{1'b1}} << cap_exp);
      end
    end
  end

  // ==========================================================================
  // Slots
  // ==========================================================================
  // A slot is reserved when the request is raised, filled by a corrected
  // read, and freed by the write-back fetch, by a read that needs no
  // write-back, or by a drop at admission.
  logic [SCRUB_LINES-1:0] slot_busy;
  logic [SCRUB_LINES-1:0] slot_held;
  logic [SCRUB_LINES-1:0] slot_free;
  logic                   have_free;
  logic [     SLOT_W-1:0] free_slot;

  assign slot_free = ~(slot_busy | slot_held);
  assign have_free = |slot_free;

  always_comb begin
    free_slot = '0;
    for (int slot = SCRUB_LINES - 1; slot >= 0; slot--) begin
      if (slot_free[slot]) begin
        free_slot = SLOT_W'(slot);
      end
    end
  end

  logic              result_hit;
  logic [SLOT_W-1:0] result_slot;
  logic              result_keep;

  assign result_hit  = rd_result.valid && rd_result.info.tag.src == SRC_W'(SRC_SCRUB) &&
                       rd_result.info.tag.op == OP_SCRUB;
  assign result_slot = rd_result.info.tag.buf_idx[SLOT_W-1:0];
  assign result_keep = rd_result.info.status == RD_CORRECTED;

  // ==========================================================================
  // Request
  // ==========================================================================
  logic                   enabled;
  logic [ INTERVAL_W-1:0] count_q;
  logic                   due;
  logic                   raise;
  logic                   handshake;
  logic                   req_valid_q;
  logic [     SLOT_W-1:0] req_slot_q;
  logic [LINE_ADDR_W-1:0] pos_q;
  logic                   at_end;

  assign enabled   = csr.cfg.misc.scrub_en && init_done;
  assign due       = {1'b0, count_q} + 1'b1 >= {1'b0, csr.cfg.misc.scrub_interval};
  // A new request may follow in the cycle admission takes the previous one
  assign raise     = enabled && due && have_free && (!req_valid_q || handshake);
  assign handshake = req_valid_q && req.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (!enabled || raise) begin
      count_q <= '0;
    end else if (!due) begin
      count_q <= count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_slot_q  <= '0;
    end else if (raise) begin
      req_valid_q <= 1'b1;
      req_slot_q  <= free_slot;
    end else if (handshake) begin
      req_valid_q <= 1'b0;
    end
  end

  always_comb begin
    req.valid         = req_valid_q;
    req.req           = '0;
    req.req.op        = OP_SCRUB;
    req.req.line_addr = pos_q;
    req.req.buf_idx   = BUF_W'(req_slot_q);
    req.excl_ok       = 1'b0;
    req.backlog       = '0;
  end

  // ==========================================================================
  // Walk
  // ==========================================================================
  // A position outside a capacity that shrank while idle also wraps
  assign at_end = &(pos_q | ~cap_mask) || |(pos_q & ~cap_mask);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pos_q        <= '0;
      scrub_passes <= '0;
      pass_done    <= 1'b0;
    end else begin
      pass_done <= handshake && at_end;
      if (handshake) begin
        if (at_end) begin
          pos_q        <= '0;
          scrub_passes <= scrub_passes + 1'b1;
        end else begin
          pos_q <= pos_q + 1'b1;
        end
      end
    end
  end

  assign scrub_pos = pos_q;

  // ==========================================================================
  // Slot state
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy <= '0;
      slot_held <= '0;
    end else begin
      for (int slot = 0; slot < SCRUB_LINES; slot++) begin
        if (raise && free_slot == SLOT_W'(slot)) begin
          slot_busy[slot] <= 1'b1;
        end else if (result_hit && result_slot == SLOT_W'(slot)) begin
          slot_busy[slot] <= 1'b0;
        end else if (req.resp_valid && req.resp_buf_idx[SLOT_W-1:0] == SLOT_W'(slot)) begin
          slot_busy[slot] <= 1'b0;
        end

        if (result_hit && result_keep && result_slot == SLOT_W'(slot)) begin
          slot_held[slot] <= 1'b1;
        end else if (wdata.release_en && wdata.release_line[SLOT_W-1:0] == SLOT_W'(slot)) begin
          slot_held[slot] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Line buffer
  // ==========================================================================
  tdmc_ram_1r1w #(
      .DEPTH(SCRUB_LINES),
      .WIDTH(LINE_W)
  ) u_line_buffer (
      .clk  (clk),
      .we   (result_hit && result_keep),
      .waddr(result_slot),
      .wdata(rd_result.data),
      .wmask('1),
      .re   (wdata.rd_en),
      .raddr(wdata.rd_line[SLOT_W-1:0]),
      .rdata(wdata.rd_data)
  );

  assign wdata.rd_strb = '1;
  assign wdata.rd_ecc  = '0;

  // ==========================================================================
  // Unused inputs
  // ==========================================================================
  logic unused_inputs;
  assign unused_inputs = ^{
    req.snoop_valid,
    req.snoop_line_addr,
    req.resp_write,
    req.resp_code,
    req.resp_buf_idx[BUF_W-1:SLOT_W],
    wdata.rd_line[BUF_W-1:SLOT_W],
    wdata.rd_line_addr,
    wdata.release_line[BUF_W-1:SLOT_W],
    wdata.merge_en,
    wdata.merge_line,
    wdata.merge_data,
    wdata.cancel_en,
    wdata.cancel_line,
    rd_result.info.tag.buf_idx[BUF_W-1:SLOT_W],
    rd_result.info.tag.entry,
    rd_result.info.tag.attr,
    rd_result.info.tag.line_addr,
    rd_result.info.err_beat,
    rd_result.info.syndrome,
    rd_result.ecc
  };

endmodule
