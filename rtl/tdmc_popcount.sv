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

  // The tree is kept in one module, in heap order: node n sums nodes 2n and
  // 2n + 1, and the leaves are the bits padded to a power of two. A
  // recursive split gives the same adders but one module per node, thousands
  // per design, which slows synthesis for nothing.
  localparam int unsigned LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 0;
  localparam int unsigned LEAVES = 1 << LEVELS;
  localparam int unsigned SUM_W = $clog2(WIDTH + 1);

  logic [2*LEAVES-1:1][SUM_W-1:0] node;

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    if (leaf < WIDTH) begin : g_bit
      assign node[LEAVES+leaf] = SUM_W'(bits[leaf]);
    end else begin : g_pad
      assign node[LEAVES+leaf] = '0;
    end
  end

  for (genvar inner = 1; inner < LEAVES; inner++) begin : g_add
    assign node[inner] = node[2*inner] + node[2*inner+1];
  end

  assign count = COUNT_W'(node[1]);

endmodule
