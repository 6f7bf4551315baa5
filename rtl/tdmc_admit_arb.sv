// ============================================================================
// tdmc_admit_arb.sv : group priority arbiter with rotation in each group
// ============================================================================
module tdmc_admit_arb #(
    parameter int unsigned WIDTH   = 5,
    parameter int unsigned GROUPS  = 6,
    parameter int unsigned SWAP_AT = 2
) (
    input logic clk,
    input logic rst_n,

    // Group 0 ranks highest. Swap exchanges groups SWAP_AT and SWAP_AT + 1.
    input logic [GROUPS-1:0][WIDTH-1:0] member,
    input logic                         swap,
    input logic                         accept,

    output logic [ WIDTH-1:0] grant,
    output logic [GROUPS-1:0] grant_group
);

  // ==========================================================================
  // Rotation pick per group
  // ==========================================================================
  // Each group keeps its own pointer, a mask of the candidates after its last
  // winner, so grants in one group never skew the turns of another. A masked
  // pick is tried first and the unmasked pick is the wrap-around. Every group
  // is picked in parallel and the group order only selects one pick.
  logic [GROUPS-1:0][WIDTH-1:0] after_last_q;
  logic [GROUPS-1:0][WIDTH-1:0] pick;
  logic [GROUPS-1:0]            any;

  function automatic logic [WIDTH-1:0] lowest(logic [WIDTH-1:0] bits);
    logic [WIDTH-1:0] result;
    logic             found;
    result = '0;
    found  = 1'b0;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      if (bits[i] && !found) begin
        result[i] = 1'b1;
        found     = 1'b1;
      end
    end
    return result;
  endfunction

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      logic [WIDTH-1:0] masked;
      masked  = member[g] & after_last_q[g];
      any[g]  = |member[g];
      pick[g] = (|masked) ? lowest(masked) : lowest(member[g]);
    end
  end

  // ==========================================================================
  // Group order
  // ==========================================================================
  function automatic int unsigned position(int unsigned g, logic swapped);
    if (swapped && g == SWAP_AT) return SWAP_AT + 1;
    if (swapped && g == SWAP_AT + 1) return SWAP_AT;
    return g;
  endfunction

  always_comb begin
    grant = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      logic outranked;
      outranked = 1'b0;
      for (int unsigned h = 0; h < GROUPS; h++) begin
        if (h != g && any[h] && position(h, swap) < position(g, swap)) begin
          outranked = 1'b1;
        end
      end
      grant_group[g] = any[g] & ~outranked;
      grant = grant | (pick[g] & {WIDTH{grant_group[g]}});
    end
  end

  // ==========================================================================
  // Pointers
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_last_q <= '1;
    end else if (accept) begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        if (grant_group[g]) begin
          for (int unsigned i = 0; i < WIDTH; i++) begin
            after_last_q[g][i] <= 1'b0;
            for (int unsigned j = 0; j < i; j++) begin
              if (grant[j]) begin
                after_last_q[g][i] <= 1'b1;
              end
            end
          end
        end
      end
    end
  end

endmodule
