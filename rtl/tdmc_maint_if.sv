// ============================================================================
// tdmc_maint_if.sv : maintenance requests into the scheduler
// ============================================================================
interface tdmc_maint_if;
  import tdmc_pkg::*;

  // Source to scheduler
  logic     [MAX_RANKS-1:0] block;
  logic     [MAX_RANKS-1:0] close;
  logic                     hold;
  logic                     req;
  mnt_cmd_t                 cmd;

  // Scheduler to source
  logic                     gnt;
  logic     [MAX_RANKS-1:0] pending;
  logic     [MAX_RANKS-1:0] top_pending;
  logic     [MAX_RANKS-1:0] closed;

  modport source(
      output block,
      output close,
      output hold,
      output req,
      output cmd,
      input gnt,
      input pending,
      input top_pending,
      input closed
  );

  modport sched(
      input block,
      input close,
      input hold,
      input req,
      input cmd,
      output gnt,
      output pending,
      output top_pending,
      output closed
  );
endinterface
