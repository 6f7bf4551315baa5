// ============================================================================
// tdmc_popcount.sv : adder-tree population count
// ============================================================================
module tdmc_popcount #(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic [  WIDTH-1:0] bits,
    output logic [COUNT_W-1:0] count
);

  // Split in halves down to single bits, so the sums form a balanced tree
  if (WIDTH == 1) begin : g_leaf
    assign count = COUNT_W'(bits);
  end else begin : g_split
    localparam int unsigned LOW_W = WIDTH / 2;
    localparam int unsigned HIGH_W = WIDTH - LOW_W;
    localparam int unsigned LOW_COUNT_W = $clog2(LOW_W + 1);
    localparam int unsigned HIGH_COUNT_W = $clog2(HIGH_W + 1);

    logic [ LOW_COUNT_W-1:0] low_count;
    logic [HIGH_COUNT_W-1:0] high_count;

    tdmc_popcount #(
        .WIDTH(LOW_W)
    ) u_low (
        .bits (bits[LOW_W-1:0]),
        .count(low_count)
    );

    tdmc_popcount #(
        .WIDTH(HIGH_W)
    ) u_high (
        .bits (bits[WIDTH-1:LOW_W]),
        .count(high_count)
    );

    assign count = COUNT_W'(low_count) + COUNT_W'(high_count);
  end

endmodule
