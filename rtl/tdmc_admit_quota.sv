// ============================================================================
// tdmc_admit_quota.sv : queue entry quotas per requester source
// ============================================================================
module tdmc_admit_quota
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_SRC-1:0][5:0] quota_res,
    input logic [NUM_SRC-1:0][5:0] quota_max,

    input logic                        take_valid,
    input logic [SRC_W-1:0]            take_src,
    input logic                        drop_valid,
    input logic [SRC_W-1:0]            drop_src,
    input logic [      1:0]            free_valid,
    input logic [      1:0][SRC_W-1:0] free_src,

    output logic [NUM_SRC-1:0] quota_ok
);

  localparam int unsigned SUM_W = 8;

  typedef logic signed [SUM_W:0] excess_t;

  // ==========================================================================
  // Use counts
  // ==========================================================================
  logic [NUM_SRC-1:0][5:0] used_q;
  logic [NUM_SRC-1:0][5:0] used_kept;
  logic [NUM_SRC-1:0][5:0] used_taken;
  logic [NUM_SRC-1:0][5:0] used_next;

  // The take arrives at the end of the arbitration path, so both sums are
  // formed ahead of it and the take only selects one
  always_comb begin
    for (int unsigned s = 0; s < NUM_SRC; s++) begin
      logic [1:0] returned;
      returned = 2'(drop_valid && drop_src == SRC_W'(s))
               + 2'(free_valid[0] && free_src[0] == SRC_W'(s))
               + 2'(free_valid[1] && free_src[1] == SRC_W'(s));
      used_kept[s] = used_q[s] - 6'(returned);
      used_taken[s] = used_q[s] + 6'd1 - 6'(returned);
      used_next[s] = (take_valid && take_src == SRC_W'(s)) ? used_taken[s] : used_kept[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q <= '0;
    end else begin
      used_q <= used_next;
    end
  end

  // ==========================================================================
  // Headroom from registered counts
  // ==========================================================================
  // Flags are computed one cycle ahead with one and two entries of headroom.
  // The grant of that cycle, known only at its end, then picks between them,
  // so a grant is never missed and a returned entry shows up a cycle late.
  logic    [NUM_SRC-1:0] max_one;
  logic    [NUM_SRC-1:0] max_two;
  logic    [NUM_SRC-1:0] res_one;
  logic    [NUM_SRC-1:0] res_two;
  logic                  free_one;
  logic                  free_two;
  logic                  excess_one;
  logic                  excess_two;
  logic    [  SUM_W-1:0] total_used;
  logic    [  SUM_W-1:0] unused_res;
  logic    [  SUM_W-1:0] free_count;
  excess_t               excess;

  always_comb begin
    total_used = '0;
    unused_res = '0;
    for (int unsigned s = 0; s < NUM_SRC; s++) begin
      total_used = total_used + SUM_W'(used_q[s]);
      if (used_q[s] < quota_res[s]) begin
        unused_res = unused_res + SUM_W'(quota_res[s] - used_q[s]);
      end
      max_one[s] = 7'(used_q[s]) + 7'd1 <= 7'(quota_max[s]);
      max_two[s] = 7'(used_q[s]) + 7'd2 <= 7'(quota_max[s]);
      res_one[s] = 7'(used_q[s]) + 7'd1 <= 7'(quota_res[s]);
      res_two[s] = 7'(used_q[s]) + 7'd2 <= 7'(quota_res[s]);
    end
    free_count = (total_used >= SUM_W'(ENTRIES)) ? '0 : SUM_W'(ENTRIES) - total_used;
    excess     = excess_t'({1'b0, free_count}) - excess_t'({1'b0, unused_res});
    free_one   = free_count >= 8'd1;
    free_two   = free_count >= 8'd2;
    excess_one = excess >= excess_t'(1);
    excess_two = excess >= excess_t'(2);
  end

  typedef struct packed {
    logic [NUM_SRC-1:0] max_one;
    logic [NUM_SRC-1:0] max_two;
    logic [NUM_SRC-1:0] res_one;
    logic [NUM_SRC-1:0] res_two;
    logic               free_one;
    logic               free_two;
    logic               excess_one;
    logic               excess_two;
  } headroom_t;

  headroom_t             room_q;
  logic                  take_reserved;
  logic                  last_valid_q;
  logic      [SRC_W-1:0] last_src_q;
  logic                  last_reserved_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room_q          <= '0;
      last_valid_q    <= 1'b0;
      last_src_q      <= '0;
      last_reserved_q <= 1'b0;
    end else begin
      room_q.max_one    <= max_one;
      room_q.max_two    <= max_two;
      room_q.res_one    <= res_one;
      room_q.res_two    <= res_two;
      room_q.free_one   <= free_one;
      room_q.free_two   <= free_two;
      room_q.excess_one <= excess_one;
      room_q.excess_two <= excess_two;
      last_valid_q      <= take_valid;
      last_src_q        <= take_src;
      last_reserved_q   <= take_valid & take_reserved;
    end
  end

  // ==========================================================================
  // Grant permission
  // ==========================================================================
  // A port below its reservation may take any free entry. Every other take
  // must leave the unused reservations of all ports free. Taking a reserved
  // entry lowers the free count and the unused reservations together, so
  // only an unreserved take reduces the excess.
  logic [NUM_SRC-1:0] below_max;
  logic [NUM_SRC-1:0] below_res;
  logic               has_free;
  logic               has_excess;

  always_comb begin
    has_free   = last_valid_q ? room_q.free_two : room_q.free_one;
    has_excess = (last_valid_q && !last_reserved_q) ? room_q.excess_two : room_q.excess_one;
    for (int unsigned s = 0; s < NUM_SRC; s++) begin
      logic again;
      again        = last_valid_q && last_src_q == SRC_W'(s);
      below_max[s] = again ? room_q.max_two[s] : room_q.max_one[s];
      below_res[s] = again ? room_q.res_two[s] : room_q.res_one[s];
      quota_ok[s]  = below_max[s] & has_free & (below_res[s] | has_excess);
    end
  end

  always_comb begin
    take_reserved = 1'b0;
    for (int unsigned s = 0; s < NUM_SRC; s++) begin
      if (take_src == SRC_W'(s)) begin
        take_reserved = below_res[s];
      end
    end
  end

endmodule
