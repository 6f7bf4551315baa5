// ============================================================================
// tdmc_pnr_sched.sv : scheduler with flat ports
// ============================================================================
module tdmc_pnr_sched
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES,
    parameter int unsigned RANKS   = MAX_RANKS,
    parameter int unsigned BANKS   = BANKS_PER_RANK
) (
    input logic clk,
    input logic rst_n,

    // Register file
    input cfg_t     cfg,
    input csr_cmd_t csr_cmd,

    // Queue insert and retire
    input  logic                              queue_insert_valid,
    input  logic   [ENTRY_W-1:0]              queue_insert_idx,
    input  entry_t                            queue_insert_entry,
    output logic   [        1:0]              queue_retire_valid,
    output logic   [        1:0][ENTRY_W-1:0] queue_retire_idx,

    // Bank state and legality
    input logic [NUM_BANKS-1:0]            bank_open,
    input logic [NUM_BANKS-1:0][ROW_W-1:0] bank_open_row,
    input logic [NUM_BANKS-1:0]            bank_act_ok,
    input logic [NUM_BANKS-1:0]            bank_pre_ok,
    input logic [NUM_BANKS-1:0]            bank_rd_ok,
    input logic [NUM_BANKS-1:0]            bank_wr_ok,
    input logic [MAX_RANKS-1:0]            bank_prea_ok,
    input logic [MAX_RANKS-1:0][     15:0] bank_mnt_ok,

    // Command issue
    output act_cmd_t cmd_act,
    output pre_cmd_t cmd_pre,
    output cas_cmd_t cmd_cas,
    output mnt_cmd_t cmd_mnt,

    // Refresh maintenance
    input  logic     [MAX_RANKS-1:0] maint_ref_block,
    input  logic     [MAX_RANKS-1:0] maint_ref_close,
    input  logic                     maint_ref_hold,
    input  logic                     maint_ref_req,
    input  mnt_cmd_t                 maint_ref_cmd,
    output logic                     maint_ref_gnt,
    output logic     [MAX_RANKS-1:0] maint_ref_pending,
    output logic     [MAX_RANKS-1:0] maint_ref_top_pending,
    output logic     [MAX_RANKS-1:0] maint_ref_closed,

    // Initialization maintenance
    input  logic     [MAX_RANKS-1:0] maint_init_block,
    input  logic     [MAX_RANKS-1:0] maint_init_close,
    input  logic                     maint_init_hold,
    input  logic                     maint_init_req,
    input  mnt_cmd_t                 maint_init_cmd,
    output logic                     maint_init_gnt,
    output logic     [MAX_RANKS-1:0] maint_init_pending,
    output logic     [MAX_RANKS-1:0] maint_init_top_pending,
    output logic     [MAX_RANKS-1:0] maint_init_closed,

    // Read results
    input logic                      rd_result_valid,
    input rd_info_t                  rd_result_info,
    input logic     [    LINE_W-1:0] rd_result_data,
    input logic     [ECC_LINE_W-1:0] rd_result_ecc,

    // Status
    output logic        [MAX_RANKS-1:0] rank_pending,
    output logic                        bus_idle,
    input  logic [NUM_PORTS-1:0][BUF_W:0] wr_held,
    output batch_hint_t                 batch_hint
);

  tdmc_cfg_if csr_bus ();
  tdmc_queue_if queue ();
  tdmc_bank_if bank ();
  tdmc_cmd_if cmd ();
  tdmc_maint_if maint_ref ();
  tdmc_maint_if maint_init ();
  tdmc_rd_result_if rd_result ();

  assign csr_bus.cfg            = cfg;
  assign csr_bus.cmd            = csr_cmd;

  // Queue
  assign queue.insert_valid     = queue_insert_valid;
  assign queue.insert_idx       = queue_insert_idx;
  assign queue.insert_entry     = queue_insert_entry;
  assign queue_retire_valid     = queue.retire_valid;
  assign queue_retire_idx       = queue.retire_idx;

  // Bank state
  assign bank.open              = bank_open;
  assign bank.open_row          = bank_open_row;
  assign bank.act_ok            = bank_act_ok;
  assign bank.pre_ok            = bank_pre_ok;
  assign bank.rd_ok             = bank_rd_ok;
  assign bank.wr_ok             = bank_wr_ok;
  assign bank.prea_ok           = bank_prea_ok;
  assign bank.mnt_ok            = bank_mnt_ok;

  // Command issue
  assign cmd_act                = cmd.act;
  assign cmd_pre                = cmd.pre;
  assign cmd_cas                = cmd.cas;
  assign cmd_mnt                = cmd.mnt;

  // Maintenance
  assign maint_ref.block        = maint_ref_block;
  assign maint_ref.close        = maint_ref_close;
  assign maint_ref.hold         = maint_ref_hold;
  assign maint_ref.req          = maint_ref_req;
  assign maint_ref.cmd          = maint_ref_cmd;
  assign maint_ref_gnt          = maint_ref.gnt;
  assign maint_ref_pending      = maint_ref.pending;
  assign maint_ref_top_pending  = maint_ref.top_pending;
  assign maint_ref_closed       = maint_ref.closed;
  assign maint_init.block       = maint_init_block;
  assign maint_init.close       = maint_init_close;
  assign maint_init.hold        = maint_init_hold;
  assign maint_init.req         = maint_init_req;
  assign maint_init.cmd         = maint_init_cmd;
  assign maint_init_gnt         = maint_init.gnt;
  assign maint_init_pending     = maint_init.pending;
  assign maint_init_top_pending = maint_init.top_pending;
  assign maint_init_closed      = maint_init.closed;

  // Read results
  assign rd_result.valid        = rd_result_valid;
  assign rd_result.info         = rd_result_info;
  assign rd_result.data         = rd_result_data;
  assign rd_result.ecc          = rd_result_ecc;

  tdmc_sched #(
      .ENTRIES(ENTRIES),
      .RANKS  (RANKS),
      .BANKS  (BANKS)
  ) u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .csr         (csr_bus.unit),
      .queue       (queue.sched),
      .bank        (bank.sched),
      .cmd         (cmd.sched),
      .maint_ref   (maint_ref.sched),
      .maint_init  (maint_init.sched),
      .rd_result   (rd_result.sink),
      .rank_pending(rank_pending),
      .bus_idle    (bus_idle),
      .wr_held     (wr_held),
      .batch_hint  (batch_hint)
  );

endmodule
