// ============================================================================
// tdmc_region_lut.sv : two-stage region match and attribute select
// ============================================================================
module tdmc_region_lut
  import tdmc_pkg::*;
(
    input  logic                           clk,
    input  logic         [PAGE_ADDR_W-1:0] page,
    input  region_cfg_t  [NUM_REGIONS-1:0] region,
    input  cell_pol_e                      def_pol,
    input  code_mode_e                     def_mode,
    output region_attr_t                   attr
);

  // ==========================================================================
  // Compare stage
  // ==========================================================================
  logic       [NUM_REGIONS-1:0] hit;
  logic       [NUM_REGIONS-1:0] hit_q;
  cell_pol_e                    pol_q      [NUM_REGIONS];
  code_mode_e                   mode_q     [NUM_REGIONS];
  cell_pol_e                    def_pol_q;
  code_mode_e                   def_mode_q;

  always_comb begin
    for (int unsigned r = 0; r < NUM_REGIONS; r++) begin
      hit[r] = region[r].enable && page >= region[r].base && page <= region[r].limit;
    end
  end

  // Attributes are sampled with the match, so one request never mixes two
  // versions of the region table.
  always_ff @(posedge clk) begin
    hit_q      <= hit;
    def_pol_q  <= def_pol;
    def_mode_q <= def_mode;
    for (int unsigned r = 0; r < NUM_REGIONS; r++) begin
      pol_q[r]  <= region[r].pol;
      mode_q[r] <= region[r].mode;
    end
  end

  // ==========================================================================
  // Select stage
  // ==========================================================================
  always_comb begin
    attr.index = REGION_W'(REGION_DEFAULT);
    attr.pol   = def_pol_q;
    attr.mode  = def_mode_q;
    for (int unsigned r = NUM_REGIONS; r > 0; r--) begin
      if (hit_q[r-1]) begin
        attr.index = REGION_W'(r - 1);
        attr.pol   = pol_q[r-1];
        attr.mode  = mode_q[r-1];
      end
    end
  end

endmodule
