// ============================================================================
// tdmc_port_step.sv : AXI beat address step and line change
// ============================================================================
module tdmc_port_step
  import tdmc_pkg::*;
(
    input  logic [         11:0] addr,
    input  logic [AXI_LEN_W-1:0] len,
    input  logic [          2:0] size,
    input  logic [          1:0] burst,
    output logic [         11:0] next_addr,
    output logic                 new_line
);

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  logic [11:0] size_mask;
  logic [11:0] wrap_mask;
  logic [11:0] incr_addr;

  always_comb begin
    size_mask = 12'((13'd1 << size) - 13'd1);
    wrap_mask = (12'(len) << size) | size_mask;
    incr_addr = (addr & ~size_mask) + (size_mask + 12'd1);

    unique case (burst)
      BURST_FIXED: next_addr = addr;
      BURST_WRAP:  next_addr = (addr & ~wrap_mask) | (incr_addr & wrap_mask);
      default:     next_addr = incr_addr;
    endcase

    new_line = (burst == BURST_FIXED) || (next_addr[11:6] != addr[11:6]);
  end

endmodule
