// ============================================================================
// tdmc_admit_arb.sv : priority round robin over admission candidates
// ============================================================================
module tdmc_admit_arb #(
    parameter int unsigned WIDTH = 5,
    parameter int unsigned KEY_W = 1
) (
    input logic clk,
    input logic rst_n,

    input logic [WIDTH-1:0]            request,
    input logic [WIDTH-1:0][KEY_W-1:0] key,
    input logic                        accept,

    output logic [WIDTH-1:0] grant
);

  // ==========================================================================
  // Highest key
  // ==========================================================================
  logic [WIDTH-1:0] top;

  always_comb begin
    for (int unsigned i = 0; i < WIDTH; i++) begin
      top[i] = request[i];
      for (int unsigned j = 0; j < WIDTH; j++) begin
        if (request[j] && key[j] > key[i]) begin
          top[i] = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Round robin among equals
  // ==========================================================================
  // Each key level keeps its own pointer, a mask of the candidates after its
  // last winner, so grants at one level never skew the turns of another. A
  // masked pick is tried first and the unmasked pick is the wrap-around.
  localparam int unsigned LEVELS = 2 ** KEY_W;

  logic [LEVELS-1:0][WIDTH-1:0] after_last_q;
  logic [ KEY_W-1:0]            top_key;
  logic [ WIDTH-1:0]            masked;
  logic [ WIDTH-1:0]            pick_masked;
  logic [ WIDTH-1:0]            pick_any;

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

  // Every top candidate carries the same key
  always_comb begin
    top_key = '0;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      top_key = top_key | (key[i] & {KEY_W{top[i]}});
    end
  end

  assign masked      = top & after_last_q[top_key];
  assign pick_masked = lowest(masked);
  assign pick_any    = lowest(top);
  assign grant       = (|masked) ? pick_masked : pick_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_last_q <= '1;
    end else if (accept && |grant) begin
      for (int unsigned i = 0; i < WIDTH; i++) begin
        after_last_q[top_key][i] <= 1'b0;
        for (int unsigned j = 0; j < i; j++) begin
          if (grant[j]) begin
            after_last_q[top_key][i] <= 1'b1;
          end
        end
      end
    end
  end

endmodule
