// ============================================================================
// tdmc_admit_quota.sv : queue entry quotas per requester stream
// ============================================================================
module tdmc_admit_quota
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES,
    parameter int unsigned STREAMS = 2 * NUM_PORTS + 2
) (
    input logic clk,
    input logic rst_n,

    input logic [STREAMS-1:0][5:0] quota_res,
    input logic [STREAMS-1:0][5:0] quota_max,

    // Take is one-hot and already qualified by the grant
    input logic [STREAMS-1:0]              take,
    input logic                            drop_valid,
    input logic [STREAMS-1:0]              drop,
    input logic [        1:0]              free_valid,
    input logic [        1:0][STREAMS-1:0] free,

    output logic [STREAMS-1:0] quota_ok
);

  // Wide enough for every stream at the largest reservation
  localparam int unsigned SUM_W = $clog2(STREAMS * 64);

  // ==========================================================================
  // Use counts
  // ==========================================================================
  logic [STREAMS-1:0][5:0] used_q;
  logic [STREAMS-1:0][5:0] used_kept;
  logic [STREAMS-1:0][5:0] used_taken;
  logic [STREAMS-1:0][5:0] used_next;

  // The take arrives at the end of the arbitration path, so both sums are
  // formed ahead of it and the take only selects one
  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      logic [1:0] returned;
      returned = 2'(drop_valid && drop[s]) + 2'(free_valid[0] && free[0][s])
               + 2'(free_valid[1] && free[1][s]);
      used_kept[s] = used_q[s] - 6'(returned);
      used_taken[s] = used_q[s] + 6'd1 - 6'(returned);
      used_next[s] = take[s] ? used_taken[s] : used_kept[s];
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
  // Entries in use plus unused reservations is the sum of the larger of use
  // and reservation per stream, so both sums are plain adder trees compared
  // with constants.
  logic [STREAMS-1:0] max_one;
  logic [STREAMS-1:0] max_two;
  logic [STREAMS-1:0] res_one;
  logic [STREAMS-1:0] res_two;
  logic               free_one;
  logic               free_two;
  logic               excess_one;
  logic               excess_two;
  logic [  SUM_W-1:0] total_used;
  logic [  SUM_W-1:0] total_held;

  always_comb begin
    total_used = '0;
    total_held = '0;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      total_used = total_used + SUM_W'(used_q[s]);
      total_held = total_held + SUM_W'((used_q[s] > quota_res[s]) ? used_q[s] : quota_res[s]);
      max_one[s] = 7'(used_q[s]) + 7'd1 <= 7'(quota_max[s]);
      max_two[s] = 7'(used_q[s]) + 7'd2 <= 7'(quota_max[s]);
      res_one[s] = 7'(used_q[s]) + 7'd1 <= 7'(quota_res[s]);
      res_two[s] = 7'(used_q[s]) + 7'd2 <= 7'(quota_res[s]);
    end
    free_one   = total_used <= SUM_W'(ENTRIES - 1);
    free_two   = total_used <= SUM_W'(ENTRIES - 2);
    excess_one = total_held <= SUM_W'(ENTRIES - 1);
    excess_two = total_held <= SUM_W'(ENTRIES - 2);
  end

  typedef struct packed {
    logic [STREAMS-1:0] max_one;
    logic [STREAMS-1:0] max_two;
    logic [STREAMS-1:0] res_one;
    logic [STREAMS-1:0] res_two;
    logic               free_one;
    logic               free_two;
    logic               excess_one;
    logic               excess_two;
  } headroom_t;

  headroom_t               room_q;
  logic                    take_valid;
  logic                    take_reserved;
  logic                    last_valid_q;
  logic      [STREAMS-1:0] last_take_q;
  logic                    last_reserved_q;

  assign take_valid = |take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room_q          <= '0;
      last_valid_q    <= 1'b0;
      last_take_q     <= '0;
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
      last_take_q       <= take;
      last_reserved_q   <= take_reserved;
    end
  end

  // ==========================================================================
  // Grant permission
  // ==========================================================================
  // A stream below its reservation may take any free entry. Every other take
  // must leave the unused reservations of all streams free. Taking a reserved
  // entry lowers the free count and the unused reservations together, so
  // only an unreserved take reduces the excess.
  logic [STREAMS-1:0] below_max;
  logic [STREAMS-1:0] below_res;
  logic               has_free;
  logic               has_excess;

  always_comb begin
    has_free   = last_valid_q ? room_q.free_two : room_q.free_one;
    has_excess = (last_valid_q && !last_reserved_q) ? room_q.excess_two : room_q.excess_one;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      below_max[s] = last_take_q[s] ? room_q.max_two[s] : room_q.max_one[s];
      below_res[s] = last_take_q[s] ? room_q.res_two[s] : room_q.res_one[s];
      quota_ok[s]  = below_max[s] & has_free & (below_res[s] | has_excess);
    end
  end

  assign take_reserved = |(take & below_res);

endmodule
