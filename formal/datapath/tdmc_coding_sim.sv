// ============================================================================
// tdmc_coding_sim.sv : random drive of the coding proof harness
// ============================================================================
module tdmc_coding_sim;
  import tdmc_pkg::*;

  localparam int unsigned VECTORS = 200000;

  logic                         clk = 1'b0;
  logic       [BEAT_DATA_W-1:0] data;
  logic       [            7:0] raw_ecc;
  code_mode_e                   mode;
  cell_pol_e                    pol;
  logic                         wr_dbi_en;
  logic                         rd_dbi_en;
  logic       [      LANES-1:0] idle_dbi_n;

  tdmc_coding_formal u_harness (
      .clk       (clk),
      .data      (data),
      .raw_ecc   (raw_ecc),
      .mode      (mode),
      .pol       (pol),
      .wr_dbi_en (wr_dbi_en),
      .rd_dbi_en (rd_dbi_en),
      .idle_dbi_n(idle_dbi_n)
  );

  // Bytes near the inversion threshold are drawn as often as random ones
  function automatic logic [7:0] near_half_byte();
    logic [7:0] b = '0;
    int unsigned ones = $urandom_range(5, 3);
    while ($countones(b) < ones) b[$urandom_range(7, 0)] = 1'b1;
    return b;
  endfunction

  initial begin
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    for (int unsigned i = 0; i < VECTORS; i++) begin
      data = {$urandom, $urandom};
      if (i % 2 == 1) begin
        for (int lane = 0; lane < 8; lane++) data[8*lane+:8] = near_half_byte();
      end
      raw_ecc    = 8'($urandom);
      mode       = code_mode_e'($urandom_range(3, 0));
      pol        = cell_pol_e'($urandom_range(1, 0));
      wr_dbi_en  = 1'($urandom);
      rd_dbi_en  = 1'($urandom);
      idle_dbi_n = 9'($urandom);
      #1 clk = 1'b1;
      #1 clk = 1'b0;
    end
    $display("PASS %0d vectors", VECTORS);
    $finish;
  end

endmodule
