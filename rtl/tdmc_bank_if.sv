// ============================================================================
// tdmc_bank_if.sv : timing engine bank state and legality masks
// ============================================================================
interface tdmc_bank_if;
  import tdmc_pkg::*;

  // Open-row state, flat bank index {rank, bg, ba}
  logic [NUM_BANKS-1:0]            open;
  logic [NUM_BANKS-1:0][ROW_W-1:0] open_row;

  // A command picked in this cycle, to issue in the next, is legal against
  // every command already on the command issue interface.
  logic [NUM_BANKS-1:0]            act_ok;
  logic [NUM_BANKS-1:0]            pre_ok;
  logic [NUM_BANKS-1:0]            rd_ok;
  logic [NUM_BANKS-1:0]            wr_ok;
  logic [MAX_RANKS-1:0]            prea_ok;
  logic [MAX_RANKS-1:0][     15:0] mnt_ok;

  modport timing(
      output open,
      output open_row,
      output act_ok,
      output pre_ok,
      output rd_ok,
      output wr_ok,
      output prea_ok,
      output mnt_ok
  );

  modport sched(
      input open,
      input open_row,
      input act_ok,
      input pre_ok,
      input rd_ok,
      input wr_ok,
      input prea_ok,
      input mnt_ok
  );
endinterface
