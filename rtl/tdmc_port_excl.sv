// ============================================================================
// tdmc_port_excl.sv : exclusive access monitor
// ============================================================================
module tdmc_port_excl
  import tdmc_pkg::*;
#(
    parameter int unsigned RESERVATIONS = 4
) (
    input logic clk,
    input logic rst_n,

    // Exclusive read granted
    input logic                   set_valid,
    input logic [   AXI_ID_W-1:0] set_id,
    input logic [LINE_ADDR_W-2:0] set_block,

    // Write lines admitted anywhere, one cycle after the grant
    input logic                   snoop_a_valid,
    input logic [LINE_ADDR_W-2:0] snoop_a_block,
    input logic                   snoop_b_valid,
    input logic [LINE_ADDR_W-2:0] snoop_b_block,

    // Exclusive write check
    input  logic [   AXI_ID_W-1:0] check_id,
    input  logic [LINE_ADDR_W-2:0] check_block,
    output logic                   check_ok
);

  localparam int unsigned IDX_W = $clog2(RESERVATIONS);

  logic [RESERVATIONS-1:0]                   rsv_valid;
  logic [RESERVATIONS-1:0][    AXI_ID_W-1:0] rsv_id;
  logic [RESERVATIONS-1:0][ LINE_ADDR_W-2:0] rsv_block;
  logic [RESERVATIONS-1:0][RESERVATIONS-1:0] older;
  logic [       IDX_W-1:0]                   oldest;

  logic [RESERVATIONS-1:0]                   snoop_hit;
  logic [RESERVATIONS-1:0]                   rsv_live;
  logic [RESERVATIONS-1:0]                   id_hit;
  logic [       IDX_W-1:0]                   set_idx;

  // ==========================================================================
  // Lookup
  // ==========================================================================
  // older[i][j] is set when reservation i was taken before reservation j
  always_comb begin
    oldest = '0;
    for (int i = RESERVATIONS - 1; i >= 0; i--) begin
      logic all_younger;
      all_younger = 1'b1;
      for (int j = 0; j < RESERVATIONS; j++) begin
        if (j != i && !older[i][j]) all_younger = 1'b0;
      end
      if (all_younger) oldest = IDX_W'(i);
    end
  end

  // A snoop arrives one cycle after its write was admitted, so every decision
  // of this cycle reads the reservations with the snoop already applied. A
  // reservation taken in this cycle came after that write and is kept.
  always_comb begin
    for (int r = 0; r < RESERVATIONS; r++) begin
      snoop_hit[r] = (snoop_a_valid && (rsv_block[r] == snoop_a_block))
                  || (snoop_b_valid && (rsv_block[r] == snoop_b_block));
      rsv_live[r] = rsv_valid[r] && !snoop_hit[r];
    end
  end

  always_comb begin
    check_ok = 1'b0;
    set_idx  = oldest;
    for (int r = RESERVATIONS - 1; r >= 0; r--) begin
      id_hit[r] = rsv_live[r] && (rsv_id[r] == set_id);
      if (rsv_live[r] && (rsv_id[r] == check_id) && (rsv_block[r] == check_block)) begin
        check_ok = 1'b1;
      end
      if (!rsv_live[r]) begin
        set_idx = IDX_W'(r);
      end
    end

    // An ID holds at most one reservation, which a new exclusive read replaces
    for (int r = RESERVATIONS - 1; r >= 0; r--) begin
      if (id_hit[r]) set_idx = IDX_W'(r);
    end
  end

  // ==========================================================================
  // Update
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsv_valid <= '0;
      for (int i = 0; i < RESERVATIONS; i++) begin
        for (int j = 0; j < RESERVATIONS; j++) begin
          older[i][j] <= i < j;
        end
      end
    end else begin
      for (int r = 0; r < RESERVATIONS; r++) begin
        if (set_valid && (IDX_W'(r) == set_idx)) begin
          rsv_valid[r] <= 1'b1;
          rsv_id[r]    <= set_id;
          rsv_block[r] <= set_block;
        end else if (snoop_hit[r]) begin
          rsv_valid[r] <= 1'b0;
        end
      end
      if (set_valid) begin
        for (int j = 0; j < RESERVATIONS; j++) begin
          if (IDX_W'(j) != set_idx) begin
            older[set_idx][j] <= 1'b0;
            older[j][set_idx] <= 1'b1;
          end
        end
      end
    end
  end

endmodule
