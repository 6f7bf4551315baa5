// ============================================================================
// tdmc_cas_delay.sv : CAS delay ring with programmable taps
// ============================================================================
module tdmc_cas_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 32,
    parameter int unsigned TAPS  = 1,
    parameter int unsigned PTR_W = $clog2(DEPTH)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic [WIDTH-1:0]            in_data,
    input  logic [ TAPS-1:0][PTR_W-1:0] delay,
    output logic [ TAPS-1:0]            out_valid,
    output logic [ TAPS-1:0][WIDTH-1:0] out_data
);

  logic [PTR_W-1:0]            head;
  logic [DEPTH-1:0]            slot_valid;
  logic [DEPTH-1:0][WIDTH-1:0] slot_data;

  // ==========================================================================
  // Ring, written every cycle
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head       <= '0;
      slot_valid <= '0;
    end else begin
      head             <= head + 1'b1;
      slot_valid[head] <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    slot_data[head] <= in_data;
  end

  // ==========================================================================
  // Taps, delay 0 bypasses the ring
  // ==========================================================================
  for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
    logic [PTR_W-1:0] index;

    assign index = head - delay[tap];

    always_comb begin
      if (delay[tap] == '0) begin
        out_valid[tap] = in_valid;
        out_data[tap]  = in_data;
      end else begin
        out_valid[tap] = slot_valid[index];
        out_data[tap]  = slot_data[index];
      end
    end
  end

endmodule
