// ============================================================================
// tdmc_cmd_if.sv : command issue from the scheduler
// ============================================================================
interface tdmc_cmd_if;
  import tdmc_pkg::*;

  // Registered in the scheduler. Every consumer accepts every cycle.
  act_cmd_t act;
  pre_cmd_t pre;
  cas_cmd_t cas;
  mnt_cmd_t mnt;

  modport sched(output act, output pre, output cas, output mnt);
  modport sink(input act, input pre, input cas, input mnt);
endinterface
