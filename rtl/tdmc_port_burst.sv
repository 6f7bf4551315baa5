// ============================================================================
// tdmc_port_burst.sv : AXI burst legality and line count
// ============================================================================
module tdmc_port_burst
  import tdmc_pkg::*;
(
    input  logic [         11:0] addr,
    input  logic [AXI_LEN_W-1:0] len,
    input  logic [          2:0] size,
    input  logic [          1:0] burst,
    input  logic                 lock,
    output logic                 illegal,
    output logic                 excl,
    output logic [          8:0] lines,
    output logic [          2:0] wrap_lines
);

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam int unsigned MAX_SIZE = 5;

  logic [ 7:0] size_mask;
  logic [15:0] span_mask;
  logic [15:0] total;
  logic [11:0] start_aligned;
  logic [ 7:0] last_line;
  logic [ 6:0] incr_lines;
  logic        crosses_page;
  logic        len_pow2;
  logic        wrap_ok;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // span_mask is total - 1, built as (len << size) | size_mask to avoid an add
  always_comb begin
    size_mask = 8'((9'd1 << size) - 9'd1);
    span_mask = (16'(len) << size) | 16'(size_mask);
    total = span_mask + 16'd1;
    start_aligned = addr[11:0] & ~12'(size_mask);
    last_line = 8'((14'(start_aligned) + span_mask[13:0]) >> 6);
    crosses_page = last_line[7:6] != 2'b00;
    incr_lines = 7'(last_line[5:0]) - 7'(addr[11:6]) + 7'd1;
    len_pow2 = (len == 8'd0) || (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
    wrap_ok = len_pow2 && (len != 8'd0) && ((addr[7:0] & size_mask) == 8'd0);
  end

  // ==========================================================================
  // Legality
  // ==========================================================================
  always_comb begin
    illegal = (size > 3'(MAX_SIZE));
    unique case (burst)
      BURST_FIXED: ;
      BURST_INCR:  illegal = illegal || crosses_page;
      BURST_WRAP:  illegal = illegal || !wrap_ok;
      default:     illegal = 1'b1;
    endcase

    excl = lock && !illegal && len_pow2 && (total <= 16'd128)
        && ((addr[6:0] & span_mask[6:0]) == 7'd0);
  end

  // ==========================================================================
  // Line accesses
  // ==========================================================================
  always_comb begin
    wrap_lines = 3'd0;
    unique case (burst)
      BURST_INCR: lines = 9'(incr_lines);
      BURST_WRAP: begin
        if (total <= 16'd64) begin
          lines = 9'd1;
        end else begin
          lines      = 9'(total[9:6]) + 9'(addr[5:0] != 6'd0);
          wrap_lines = 3'(total[9:6] - 4'd1);
        end
      end
      default:    lines = 9'(len) + 9'd1;
    endcase
  end

endmodule
