// ============================================================================
// tdmc_qos_bucket.sv : guaranteed and maximum rate token buckets
// ============================================================================
module tdmc_qos_bucket (

    input logic clk,
    input logic rst_n,

    input logic [8:0] rate_guar,
    input logic [8:0] rate_max,
    input logic [7:0] burst,

    input logic charge_valid,
    input logic charge_double,
    input logic charge_guar,

    // The charge that this cycle's ready requester makes if it is accepted,
    // known early in the cycle, for the flags of the next cycle
    input logic expect_valid,
    input logic expect_double,
    input logic expect_guar,

    // Flags of this cycle, and of the next with this cycle's charge applied
    output logic tokens_guar,
    output logic tokens_guar_next,
    output logic tokens_max_next,
    output logic guar_full_next
);

  // ==========================================================================
  // Bucket arithmetic
  // ==========================================================================
  // Tokens are 1/256 line. Depth tops out at 255 lines and a double charge
  // can take a bucket at most three lines below zero, so 18 signed bits hold
  // every reachable value.
  localparam int unsigned TOKEN_W = 18;
  localparam int unsigned LINE_UNIT = 256;

  typedef logic signed [TOKEN_W-1:0] token_t;

  typedef struct packed {
    logic valid;
    logic double_cost;
    logic guar;
  } charge_t;

  charge_t       charge_q;
  token_t        level_guar_q;
  token_t        level_max_q;
  token_t        sum_guar;
  token_t        sum_max;
  token_t        level_guar_next;
  token_t        level_max_next;
  token_t        cap;
  token_t        spill_guar_q;
  token_t        spill_max_q;
  token_t        spill_guar_next;
  token_t        spill_max_next;
  logic    [2:0] guar_ge_q;
  logic    [2:0] guar_ge_next;
  logic    [2:0] max_ge_next;
  logic          guar_capped;

  function automatic token_t refill(token_t level, token_t spill, logic [8:0] rate, logic charge,
                                    logic double_cost);
    token_t cost;
    token_t carry;
    cost  = '0;
    carry = '0;
    if (charge) begin
      cost  = double_cost ? token_t'(2 * LINE_UNIT) : token_t'(LINE_UNIT);
      carry = spill;
    end
    return level + carry + token_t'(rate) - cost;
  endfunction

  // At least one, two and three lines of tokens
  function automatic logic [2:0] lines_at_least(token_t level);
    logic [TOKEN_W-1:0] bits;
    logic               positive;
    bits     = $unsigned(level);
    positive = ~bits[TOKEN_W-1];
    return {
      positive & (|bits[TOKEN_W-2:10] | (bits[9] & bits[8])),
      positive & (|bits[TOKEN_W-2:9]),
      positive & (|bits[TOKEN_W-2:8])
    };
  endfunction

  assign cap = token_t'({burst, 8'h00});
  assign sum_guar = refill(
      level_guar_q, spill_guar_q, rate_guar, charge_q.valid & charge_q.guar, charge_q.double_cost
  );
  assign sum_max = refill(level_max_q, spill_max_q, rate_max, charge_q.valid, charge_q.double_cost);
  assign level_guar_next = (sum_guar > cap) ? cap : sum_guar;
  assign level_max_next = (sum_max > cap) ? cap : sum_max;

  // A grant charges the bucket one cycle late, after its own cycle has
  // already clipped the refill at the depth. The clipped part is kept and
  // returned with the charge, so a full bucket keeps its refill whenever it
  // is granted in that cycle.
  assign spill_guar_next = (sum_guar > cap) ? sum_guar - cap : '0;
  assign spill_max_next = (sum_max > cap) ? sum_max - cap : '0;
  assign guar_ge_next = lines_at_least(level_guar_next);
  assign max_ge_next = lines_at_least(level_max_next);

  // A bucket at its depth loses the tokens of the next refill
  assign guar_capped = (sum_guar >= cap) && (rate_guar != '0);

  // ==========================================================================
  // State
  // ==========================================================================
  // The charge of a grant is applied one cycle late. The threshold flags have
  // one, two and three lines of headroom and are picked by the pending
  // charge, so the token test stays exact.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      charge_q     <= '0;
      level_guar_q <= '0;
      level_max_q  <= '0;
      spill_guar_q <= '0;
      spill_max_q  <= '0;
      guar_ge_q    <= '0;
    end else begin
      charge_q.valid       <= charge_valid;
      charge_q.double_cost <= charge_double;
      charge_q.guar        <= charge_guar;
      level_guar_q         <= level_guar_next;
      level_max_q          <= level_max_next;
      spill_guar_q         <= spill_guar_next;
      spill_max_q          <= spill_max_next;
      guar_ge_q            <= guar_ge_next;
    end
  end

  // ==========================================================================
  // Token flags
  // ==========================================================================
  // A bucket charged in the last cycle is not reported full until the charge
  // is applied, so a port is not raised twice for the same tokens
  function automatic logic after_charge(logic [2:0] at_least, logic charge, logic double_cost);
    if (!charge) return at_least[0];
    return double_cost ? at_least[2] : at_least[1];
  endfunction

  assign tokens_guar = after_charge(
      guar_ge_q, charge_q.valid & charge_q.guar, charge_q.double_cost
  );

  assign tokens_guar_next = after_charge(guar_ge_next, expect_valid & expect_guar, expect_double);
  assign tokens_max_next = after_charge(max_ge_next, expect_valid, expect_double);
  assign guar_full_next = guar_capped & ~(expect_valid & expect_guar);

endmodule
