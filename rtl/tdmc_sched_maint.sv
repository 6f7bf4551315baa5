// ============================================================================
// tdmc_sched_maint.sv : maintenance arbitration and rank block/close
// ============================================================================
module tdmc_sched_maint
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES,
    parameter int unsigned RANKS   = MAX_RANKS
) (
    input logic               clk,
    input logic               rst_n,
          tdmc_maint_if.sched maint_init,
          tdmc_maint_if.sched maint_ref,

    // Timing engine
    input logic [NUM_BANKS-1:0]       bank_open,
    input logic [MAX_RANKS-1:0]       prea_ok,
    input logic [MAX_RANKS-1:0][15:0] mnt_ok,
    input logic                       act_now,
    input logic [   RANK_W-1:0]       act_rank,

    // Queue state
    input logic [ENTRIES-1:0]             entry_valid,
    input logic [ENTRIES-1:0][RANK_W-1:0] entry_rank,
    input logic [ENTRIES-1:0]             entry_top,

    output logic     [MAX_RANKS-1:0] rank_block,
    output logic                     prea_sel,
    output logic     [   RANK_W-1:0] prea_rank,
    output logic                     mnt_sel,
    output mnt_cmd_t                 mnt_sel_cmd,
    output logic     [MAX_RANKS-1:0] rank_pending
);

  localparam logic [MAX_RANKS-1:0] RANK_MASK = MAX_RANKS'((1 << RANKS) - 1);

  logic                              init_granted;
  logic                              ref_granted;
  logic                              init_go;
  logic                              ref_go;
  logic                              ref_held;
  logic                              pde_dropped;
  logic                              hold;
  logic [MAX_RANKS-1:0]              close_rank;
  logic [MAX_RANKS-1:0]              rank_open;
  logic [MAX_RANKS-1:0]              pending;
  logic [MAX_RANKS-1:0]              top_pending;
  logic [MAX_RANKS-1:0]              pending_d;
  logic [MAX_RANKS-1:0]              top_pending_d;
  logic [MAX_RANKS-1:0]              closed;
  logic [MAX_RANKS-1:0][ENTRIES-1:0] in_rank;

  function automatic logic cmd_ok(logic [MAX_RANKS-1:0] rank_mask, mnt_op_e op,
                                  logic [MAX_RANKS-1:0][15:0] ok);
    logic result;
    result = ((rank_mask & RANK_MASK) != '0);
    for (int r = 0; r < RANKS; r++) begin
      if (rank_mask[r] && !ok[r][op]) begin
        result = 1'b0;
      end
    end
    return result;
  endfunction

  // ==========================================================================
  // Block and close
  // ==========================================================================
  // A hold stops every maintenance command and PREA, as during a DFI update
  assign hold       = maint_init.hold || maint_ref.hold;
  assign close_rank = (maint_init.close | maint_ref.close) & RANK_MASK;
  assign rank_block = (maint_init.block | maint_ref.block | close_rank) & RANK_MASK;

  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      rank_open[r] = |bank_open[r*BANKS_PER_RANK+:BANKS_PER_RANK];
    end

    prea_sel  = 1'b0;
    prea_rank = '0;
    for (int r = RANKS - 1; r >= 0; r--) begin
      if (close_rank[r] && rank_open[r] && prea_ok[r] && !hold) begin
        prea_sel  = 1'b1;
        prea_rank = RANK_W'(r);
      end
    end
  end

  // ==========================================================================
  // Maintenance command, initialization first
  // ==========================================================================
  // Grant is high in the cycle the command is on the interface, and both
  // sources drop req in that cycle. A refresh request withdrawn in its pick
  // cycle still receives the grant one cycle later. A refresh command waits
  // while initialization holds one of its ranks closed, because the PHY or
  // an MR write owns that rank until close drops. Power-down and
  // self-refresh exits still go, so that an MR write can wake its rank.
  assign ref_held = |(maint_init.close & maint_ref.cmd.rank_mask & RANK_MASK) &&
                    (maint_ref.cmd.op != MNT_PDX) && (maint_ref.cmd.op != MNT_SRX);

  // A rank gives up its power-down entry as soon as it sees pending work,
  // but the request stays on the interface for another cycle and the grant
  // lags the pick by one. The rank follows such a late grant, only to wake
  // again at once, so a PDE is never picked for a rank with pending work.
  assign pde_dropped = (maint_ref.cmd.op == MNT_PDE) &&
                       |(maint_ref.pending & maint_ref.cmd.rank_mask & RANK_MASK);

  assign init_go = maint_init.req && !init_granted && !hold && cmd_ok(
      maint_init.cmd.rank_mask, maint_init.cmd.op, mnt_ok
  );
  assign ref_go = maint_ref.req && !ref_granted && !ref_held && !pde_dropped && !hold && !init_go &&
      cmd_ok(
      maint_ref.cmd.rank_mask, maint_ref.cmd.op, mnt_ok
  );

  always_comb begin
    mnt_sel               = init_go || ref_go;
    mnt_sel_cmd           = init_go ? maint_init.cmd : maint_ref.cmd;
    mnt_sel_cmd.valid     = mnt_sel;
    mnt_sel_cmd.rank_mask = mnt_sel_cmd.rank_mask & RANK_MASK;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_granted <= 1'b0;
      ref_granted  <= 1'b0;
    end else begin
      init_granted <= init_go;
      ref_granted  <= ref_go;
    end
  end

  assign maint_init.gnt = init_granted;
  assign maint_ref.gnt  = ref_granted;

  // ==========================================================================
  // Rank status
  // ==========================================================================
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        in_rank[r][i] = entry_valid[i] && (entry_rank[i] == RANK_W'(r));
      end
      pending_d[r]     = |in_rank[r];
      top_pending_d[r] = |(in_rank[r] & entry_top);
    end

    for (int r = 0; r < MAX_RANKS; r++) begin
      closed[r] = !rank_open[r] && !(act_now && (act_rank == RANK_W'(r)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending     <= '0;
      top_pending <= '0;
    end else begin
      pending     <= pending_d;
      top_pending <= top_pending_d;
    end
  end

  assign maint_init.closed      = closed;
  assign maint_ref.closed       = closed;
  assign maint_init.pending     = pending;
  // A rank that initialization closes counts as wanted, so it leaves or
  // stays out of power-down and self-refresh
  assign maint_ref.pending      = pending | (maint_init.close & RANK_MASK);
  assign maint_init.top_pending = top_pending;
  assign maint_ref.top_pending  = top_pending;
  assign rank_pending           = pending;

endmodule
