// ============================================================================
// tdmc_queue_if.sv : admission to scheduler entry insert and retire
// ============================================================================
interface tdmc_queue_if;
  import tdmc_pkg::*;

  // Insert, at most one a cycle, into a free entry chosen by the hazard unit
  logic                              insert_valid;
  logic   [ENTRY_W-1:0]              insert_idx;
  entry_t                            insert_entry;

  // Final events. [0] is the final CAS of an entry, [1] an entry that ends
  // without one (cancelled RMW, scrub needing no write-back). Both free the
  // entry and release every entry chained behind it in the same cycle.
  logic   [        1:0]              retire_valid;
  logic   [        1:0][ENTRY_W-1:0] retire_idx;

  modport admit(
      output insert_valid,
      output insert_idx,
      output insert_entry,
      input retire_valid,
      input retire_idx
  );

  modport sched(
      input insert_valid,
      input insert_idx,
      input insert_entry,
      output retire_valid,
      output retire_idx
  );

  modport monitor(
      input insert_valid,
      input insert_idx,
      input insert_entry,
      input retire_valid,
      input retire_idx
  );
endinterface
