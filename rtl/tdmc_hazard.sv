// ============================================================================
// tdmc_hazard.sv : same-line chain, tail table and entry allocation
// ============================================================================
module tdmc_hazard
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    // Compare stage request
    input logic   req_valid,
    input entry_t req_entry,

    // Final events from the scheduler
    input logic [1:0]              retire_valid,
    input logic [1:0][ENTRY_W-1:0] retire_idx,

    // Insert stage
    output logic                 insert_valid,
    output logic   [ENTRY_W-1:0] insert_idx,
    output entry_t               insert_entry,

    // Quota return
    output logic [1:0]            free_valid,
    output logic [1:0][SRC_W-1:0] free_src,
    output logic [1:0]            free_write
);

  // ==========================================================================
  // Entry table
  // ==========================================================================
  logic [    ENTRIES-1:0] busy_q;
  logic [    ENTRIES-1:0] tail_q;
  logic [LINE_ADDR_W-1:0] line_q   [ENTRIES];
  logic [      SRC_W-1:0] src_q    [ENTRIES];
  logic [    ENTRIES-1:0] write_q;
  logic [    ENTRIES-1:0] retiring;

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      retiring[e] = (retire_valid[0] && retire_idx[0] == ENTRY_W'(e))
                  | (retire_valid[1] && retire_idx[1] == ENTRY_W'(e));
    end
  end

  // ==========================================================================
  // Compare stage
  // ==========================================================================
  // The request is compared with every tail in the table and with the request
  // in the insert stage, which enters the table at the end of this cycle. A
  // tail retiring in this cycle is no longer a predecessor.
  logic                 ins_valid_q;
  entry_t               ins_entry_q;
  logic   [ENTRIES-1:0] ins_match_q;
  logic                 ins_link_q;
  logic   [ENTRIES-1:0] tail_match;
  logic                 link;
  logic   [ENTRY_W-1:0] last_idx_q;

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      tail_match[e] = busy_q[e] & tail_q[e] & ~retiring[e] & (line_q[e] == req_entry.line_addr);
    end
  end

  assign link = ins_valid_q && ins_entry_q.line_addr == req_entry.line_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ins_valid_q <= 1'b0;
    end else begin
      ins_valid_q <= req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid) begin
      ins_entry_q <= req_entry;
      ins_match_q <= tail_match;
      ins_link_q  <= link;
    end
  end

  // ==========================================================================
  // Insert stage
  // ==========================================================================
  // The request inserted last cycle is the newest tail when the link is set.
  // Otherwise the matched table tail is, unless it retires in this cycle.
  logic [ENTRIES-1:0] match_live;
  logic               pred_valid;
  logic [ENTRY_W-1:0] pred;
  logic [ENTRY_W-1:0] match_idx;
  logic [ENTRY_W-1:0] slot;

  // Entries whose index has bit b set
  function automatic logic [ENTRIES-1:0] index_bit_mask(int unsigned b);
    logic [ENTRIES-1:0] mask;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      mask[e] = ((e >> b) & 32'd1) != 32'd0;
    end
    return mask;
  endfunction

  always_comb begin
    match_live = ins_match_q & ~retiring;
    for (int unsigned b = 0; b < ENTRY_W; b++) begin
      match_idx[b] = |(match_live & index_bit_mask(b));
    end
    if (ins_link_q) begin
      pred_valid = 1'b1;
      pred       = last_idx_q;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (retiring[e] && last_idx_q == ENTRY_W'(e)) begin
          pred_valid = 1'b0;
        end
      end
    end else begin
      pred_valid = |match_live;
      pred       = match_idx;
    end
  end

  // Lowest free index, found per group of eight and then across groups to
  // keep the priority chain short. An entry retiring in this cycle is still
  // busy.
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = (ENTRIES + GROUP - 1) / GROUP;

  logic [GROUPS*GROUP-1:0]              free_padded;
  logic [      GROUPS-1:0]              group_free;
  logic [      GROUPS-1:0][ENTRY_W-1:0] group_slot;

  always_comb begin
    free_padded              = '0;
    free_padded[ENTRIES-1:0] = ~busy_q;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_free[g] = |free_padded[g*GROUP+:GROUP];
      group_slot[g] = ENTRY_W'(g * GROUP);
      for (int unsigned i = GROUP; i > 0; i--) begin
        if (free_padded[g*GROUP+i-1]) begin
          group_slot[g] = ENTRY_W'(g * GROUP + i - 1);
        end
      end
    end
    slot = '0;
    for (int unsigned g = GROUPS; g > 0; g--) begin
      if (group_free[g-1]) begin
        slot = group_slot[g-1];
      end
    end
  end

  always_comb begin
    insert_valid            = ins_valid_q;
    insert_idx              = slot;
    insert_entry            = ins_entry_q;
    insert_entry.pred_valid = pred_valid;
    insert_entry.pred       = pred_valid ? pred : '0;
  end

  // ==========================================================================
  // Table update
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q     <= '0;
      tail_q     <= '0;
      last_idx_q <= '0;
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (retiring[e]) begin
          busy_q[e] <= 1'b0;
          tail_q[e] <= 1'b0;
        end
      end
      if (insert_valid) begin
        last_idx_q <= slot;
        for (int unsigned e = 0; e < ENTRIES; e++) begin
          if (slot == ENTRY_W'(e)) begin
            busy_q[e] <= 1'b1;
            tail_q[e] <= 1'b1;
          end
          if (pred_valid && pred == ENTRY_W'(e)) begin
            tail_q[e] <= 1'b0;
          end
        end
      end
    end
  end

  // Write-stream lines return to their port's write quota
  logic ins_write;

  assign ins_write = ins_entry_q.op == OP_WRITE || ins_entry_q.op == OP_PWRITE ||
      ins_entry_q.op == OP_FILL;

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (insert_valid && slot == ENTRY_W'(e)) begin
        line_q[e]  <= ins_entry_q.line_addr;
        src_q[e]   <= ins_entry_q.src;
        write_q[e] <= ins_write;
      end
    end
  end

  // ==========================================================================
  // Quota return
  // ==========================================================================
  logic [1:0]            free_valid_q;
  logic [1:0][SRC_W-1:0] free_src_q;
  logic [1:0]            free_write_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_valid_q <= '0;
    end else begin
      free_valid_q <= retire_valid;
    end
  end

  // The retired index selects one source, so an AND-OR mux is enough
  logic [1:0][SRC_W-1:0] retired_src;
  logic [1:0]            retired_write;

  always_comb begin
    retired_src   = '0;
    retired_write = '0;
    for (int unsigned i = 0; i < 2; i++) begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        retired_src[i]   = retired_src[i] | (src_q[e] & {SRC_W{retire_idx[i] == ENTRY_W'(e)}});
        retired_write[i] = retired_write[i] | (write_q[e] & (retire_idx[i] == ENTRY_W'(e)));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < 2; i++) begin
      if (retire_valid[i]) begin
        free_src_q[i]   <= retired_src[i];
        free_write_q[i] <= retired_write[i];
      end
    end
  end


  assign free_valid = free_valid_q;
  assign free_src   = free_src_q;
  assign free_write = free_write_q;

endmodule
