// ============================================================================
// tdmc_sched_entry_chk.sv : queue entry escalation assertions
// ============================================================================
module tdmc_sched_entry_chk
  import tdmc_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               insert_en,
    input logic               valid,
    input logic               rank_blocked,
    input logic [CLASS_W-1:0] own_cls,
    input logic               own_urgent
);

  // ==========================================================================
  // No escalation during maintenance
  // ==========================================================================
  a_class_held_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && rank_blocked && !insert_en |=> $stable(
      own_cls
  ) && $stable(
      own_urgent
  ))
  else $error("entry class or urgency rose while its rank was blocked");

endmodule
