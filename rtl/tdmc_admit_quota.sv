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

    // Take is one-hot and already qualified by the grant. Ready names the
    // stream that may take an entry in this cycle, so take is within it.
    input logic [STREAMS-1:0]              ready,
    input logic [STREAMS-1:0]              take,
    input logic                            drop_valid,
    input logic [STREAMS-1:0]              drop,
    input logic [        1:0]              free_valid,
    input logic [        1:0][STREAMS-1:0] free,

    // A take in the next cycle is within quota
    output logic [STREAMS-1:0] quota_next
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
  // Flags are computed with one and two entries of headroom, and the stream
  // that is ready in this cycle picks between them.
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

  // ==========================================================================
  // Grant permission for the next cycle
  // ==========================================================================
  // The permission is for a take in the next cycle. It counts the entry of a
  // ready stream whether or not the stream takes it, because the take
  // arrives too late in the cycle. A refused handshake and an entry returned
  // in this cycle therefore show up a cycle late. A stream below its reservation may take any free entry. Every other take
  // must leave the unused reservations of all streams free. Taking a reserved
  // entry lowers the free count and the unused reservations together, so
  // only an unreserved take reduces the excess.
  logic               ready_valid;
  logic               ready_reserved;
  logic [STREAMS-1:0] below_max;
  logic [STREAMS-1:0] below_res;
  logic               has_free;
  logic               has_excess;

  assign ready_valid = |ready;

  // A take is reserved when its stream is below its reservation before it
  assign ready_reserved = |(ready & res_one);

  always_comb begin
    has_free   = ready_valid ? free_two : free_one;
    has_excess = (ready_valid && !ready_reserved) ? excess_two : excess_one;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      below_max[s]  = ready[s] ? max_two[s] : max_one[s];
      below_res[s]  = ready[s] ? res_two[s] : res_one[s];
      quota_next[s] = below_max[s] & has_free & (below_res[s] | has_excess);
    end
  end

endmodule
