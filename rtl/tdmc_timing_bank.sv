// ============================================================================
// tdmc_timing_bank.sv : open-row state and per-bank timing
// ============================================================================
module tdmc_timing_bank
  import tdmc_pkg::*;
#(
    parameter int unsigned BW = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [BW-1:0] w_rcd,
    input logic [BW-1:0] w_ras,
    input logic [BW-1:0] w_rc,
    input logic [BW-1:0] w_rp,
    input logic [BW-1:0] w_rtp,
    input logic [BW-1:0] w_wrpre,

    // Commands on the issue interface this cycle
    input logic             act_now,
    input logic [ROW_W-1:0] act_row,
    input logic             pre_now,
    input logic             cas_now,
    input logic             cas_write,
    input logic             cas_ap,
    input logic             bank_reset,

    output logic             open,
    output logic [ROW_W-1:0] open_row,
    output logic             idle,
    output logic             act_ok,
    output logic             pre_ok,
    output logic             cas_ok,
    output logic             auto_pre
);

  typedef enum logic [1:0] {
    AP_NONE = 2'd0,
    AP_WAIT = 2'd1,
    AP_FIRE = 2'd2
  } ap_state_e;

  ap_state_e          ap_state;
  logic      [BW-1:0] act_wait;
  logic      [BW-1:0] pre_wait;
  logic      [BW-1:0] cas_wait;
  logic      [BW-1:0] act_next;
  logic      [BW-1:0] pre_next;
  logic      [BW-1:0] cas_next;
  logic               act_clear;
  logic               pre_clear;
  logic               cas_clear;
  logic      [BW-1:0] act_load;
  logic      [BW-1:0] pre_load;
  logic               act_event;
  logic               pre_event;

  function automatic logic [BW-1:0] dec(logic [BW-1:0] value);
    return (value == '0) ? '0 : value - BW'(1);
  endfunction

  function automatic logic [BW-1:0] max2(logic [BW-1:0] a, logic [BW-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // ==========================================================================
  // Legality, folding in the commands on the interface now
  // ==========================================================================
  // The implied precharge of an auto-precharge CAS is placed at the first
  // cycle in which an explicit PRE would have been legal, so the following
  // ACT never goes early.
  assign auto_pre = (ap_state == AP_FIRE);

  always_comb begin
    act_ok = !open && (ap_state == AP_NONE) && act_clear;
    // An ACT now opens the row, so no second ACT follows it however short
    // tRC is programmed
    if (act_now) begin
      act_ok = 1'b0;
    end
    if (pre_now) begin
      act_ok = act_ok && (w_rp == '0);
    end

    pre_ok = pre_clear && !pre_now;
    if (act_now) begin
      pre_ok = pre_ok && (w_ras == '0);
    end
    if (cas_now) begin
      pre_ok = pre_ok && ((cas_write ? w_wrpre : w_rtp) == '0);
    end

    cas_ok = open && (ap_state == AP_NONE) && cas_clear && !pre_now && !(cas_now && cas_ap);
    if (act_now) begin
      cas_ok = cas_ok && (w_rcd == '0);
    end

    idle = !open && (ap_state == AP_NONE);
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  assign act_event = act_now || pre_now || auto_pre;
  assign pre_event = act_now || cas_now;

  always_comb begin
    act_load = '0;
    if (act_now) begin
      act_load = w_rc;
    end
    if (pre_now || auto_pre) begin
      act_load = max2(act_load, w_rp);
    end

    pre_load = '0;
    if (act_now) begin
      pre_load = w_ras;
    end
    if (cas_now) begin
      pre_load = max2(pre_load, cas_write ? w_wrpre : w_rtp);
    end
  end

  assign act_next = act_event ? max2(dec(act_wait), dec(act_load)) : dec(act_wait);
  assign pre_next = pre_event ? max2(dec(pre_wait), dec(pre_load)) : dec(pre_wait);
  assign cas_next = act_now ? max2(dec(cas_wait), dec(w_rcd)) : dec(cas_wait);

  // The zero flags are registered with the counters to keep the compare out
  // of the mask path into the scheduler.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_wait  <= '0;
      pre_wait  <= '0;
      cas_wait  <= '0;
      act_clear <= 1'b1;
      pre_clear <= 1'b1;
      cas_clear <= 1'b1;
    end else begin
      act_wait  <= act_next;
      pre_wait  <= pre_next;
      cas_wait  <= cas_next;
      act_clear <= (act_next == '0);
      pre_clear <= (pre_next == '0);
      cas_clear <= (cas_next == '0);
    end
  end

  // ==========================================================================
  // Open row and auto-precharge
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open     <= 1'b0;
      ap_state <= AP_NONE;
    end else if (bank_reset) begin
      open     <= 1'b0;
      ap_state <= AP_NONE;
    end else begin
      if (act_now) begin
        open <= 1'b1;
      end else if (pre_now || (cas_now && cas_ap)) begin
        open <= 1'b0;
      end

      case (ap_state)
        AP_NONE: begin
          if (cas_now && cas_ap) begin
            ap_state <= AP_WAIT;
          end
        end
        AP_WAIT: begin
          if (pre_now) begin
            ap_state <= AP_NONE;
          end else if (pre_clear) begin
            ap_state <= AP_FIRE;
          end
        end
        default: begin
          ap_state <= AP_NONE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (act_now) begin
      open_row <= act_row;
    end
  end

endmodule
