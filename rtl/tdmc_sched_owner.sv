// ============================================================================
// tdmc_sched_owner.sv : bank owners for ACT and PRE
// ============================================================================
module tdmc_sched_owner
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES,
    parameter int unsigned GROUP_W = 3
) (
    input logic clk,
    input logic rst_n,

    // Entry state
    input logic [ENTRIES-1:0]                  ready,
    input logic [ENTRIES-1:0]                  waiting,
    input logic [ENTRIES-1:0]                  urgent,
    input logic [ENTRIES-1:0]                  pressing,
    input logic [ENTRIES-1:0]                  in_cur,
    input logic [ENTRIES-1:0]                  in_next,
    input logic [ENTRIES-1:0]                  owed,
    input logic [ENTRIES-1:0]                  row_hit,
    input logic [ENTRIES-1:0]                  act_need,
    input logic [ENTRIES-1:0]                  pre_need,
    input logic [ENTRIES-1:0][FLAT_BANK_W-1:0] entry_bank,
    input logic [ENTRIES-1:0][    ENTRIES-1:0] older,

    // Row runs per bank
    input logic [NUM_BANKS-1:0] bank_kept,
    input logic [NUM_BANKS-1:0] bank_run_over,
    input logic [NUM_BANKS-1:0] bank_run_ending,

    // ACT picked this cycle, one-hot or zero
    input logic [ENTRIES-1:0] act_picked,

    // Read CAS of an urgent or class-3 RMW picked this cycle
    input logic [ENTRIES-1:0] rmw_picked,

    // Per entry
    output logic [ENTRIES-1:0]              owns,
    output logic [ENTRIES-1:0]              lose,
    output logic [ENTRIES-1:0]              act_elig,
    output logic [ENTRIES-1:0]              pre_elig,
    output logic [ENTRIES-1:0]              cas_withheld,
    output logic [ENTRIES-1:0]              other_hit,
    output logic [ENTRIES-1:0]              other_cand,
    output logic [ENTRIES-1:0]              row_held,
    output logic [ENTRIES-1:0][GROUP_W-1:0] group,
    output logic [ENTRIES-1:0]              pressed,
    output logic [ENTRIES-1:0]              member,
    output logic [ENTRIES-1:0]              current,

    // Per bank
    output logic [NUM_BANKS-1:0]              owner_valid,
    output logic [NUM_BANKS-1:0][ENTRY_W-1:0] owner_idx,
    output logic [NUM_BANKS-1:0]              owner_hold
);

  localparam logic [GROUP_W-1:0] GROUP_URGENT = GROUP_W'(0);
  localparam logic [GROUP_W-1:0] GROUP_PRESSING = GROUP_W'(1);
  localparam logic [GROUP_W-1:0] GROUP_CUR_HIT = GROUP_W'(2);
  localparam logic [GROUP_W-1:0] GROUP_CUR = GROUP_W'(3);
  localparam logic [GROUP_W-1:0] GROUP_NEXT = GROUP_W'(4);
  localparam logic [GROUP_W-1:0] GROUP_OWED = GROUP_W'(5);
  localparam logic [GROUP_W-1:0] GROUP_NONE = '1;

  logic [ENTRIES-1:0] run_over;
  logic [ENTRIES-1:0] run_ending;
  logic [ENTRIES-1:0] kept;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      run_over[i]   = bank_run_over[entry_bank[i]];
      run_ending[i] = bank_run_ending[entry_bank[i]];
      kept[i]       = bank_kept[entry_bank[i]];
    end
  end

  // ==========================================================================
  // Stage A: owner group per entry
  // ==========================================================================
  logic [ENTRIES-1:0][GROUP_W-1:0] group_d;

  // Hits of a row past its run rank with the other current-batch entries.
  // The group is taken one CAS ahead of the run limit, because the owner
  // that the hits make way for is registered once more before it holds off
  // their CAS.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic [GROUP_W-1:0] rank_group;
      logic               in_group;
      in_group   = 1'b1;
      rank_group = GROUP_OWED;
      if (urgent[i]) begin
        rank_group = GROUP_URGENT;
      end else if (pressing[i]) begin
        rank_group = GROUP_PRESSING;
      end else if (in_cur[i] && row_hit[i] && !run_ending[i]) begin
        rank_group = GROUP_CUR_HIT;
      end else if (in_cur[i]) begin
        rank_group = GROUP_CUR;
      end else if (in_next[i]) begin
        rank_group = GROUP_NEXT;
      end else if (!owed[i]) begin
        in_group = 1'b0;
      end

      if (!ready[i] || !in_group) begin
        group_d[i] = GROUP_NONE;
      end else begin
        group_d[i] = rank_group;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group   <= {ENTRIES{GROUP_NONE}};
      pressed <= '0;
      member  <= '0;
      current <= '0;
    end else begin
      group   <= group_d;
      pressed <= (ready | waiting) & pressing;
      member  <= ready & (in_cur | in_next);
      current <= ready & in_cur;
    end
  end

  // ==========================================================================
  // Stage B: first-ranked entry per bank and the hold rules
  // ==========================================================================
  logic [ENTRIES-1:0][ENTRIES-1:0] same_bank;
  logic [ENTRIES-1:0][ENTRIES-1:0] not_below;
  logic [ENTRIES-1:0]              holds;
  logic [ENTRIES-1:0]              cand;
  logic [ENTRIES-1:0]              held;
  logic [ENTRIES-1:0]              best;
  logic [ENTRIES-1:0]              held_other;
  logic [ENTRIES-1:0]              held_pressed;
  logic [ENTRIES-1:0]              held_member;
  logic [ENTRIES-1:0]              takes;
  logic [ENTRIES-1:0]              displaced;
  logic [ENTRIES-1:0]              cur_hit_other;
  logic [ENTRIES-1:0]              press_other;
  logic [ENTRIES-1:0]              other_owner;
  logic [ENTRIES-1:0]              own_d;
  logic [ENTRIES-1:0]              hold_d;

  // A held owner drops out here once its CAS has issued, a cycle before its
  // own hold register clears. A pressing RMW keeps the bank after its read
  // CAS while the merge read returns, because its write CAS needs the same
  // row and a row change in that gap costs the class bound about tRAS + tRP
  // + tRCD. Its read CAS takes the hold even when the row was already open
  // and the RMW never issued an ACT.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      cand[i] = ready[i] && (group[i] != GROUP_NONE);
      held[i] = holds[i] && (ready[i] || (waiting[i] && pressed[i]));
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_row
    for (genvar j = 0; j < ENTRIES; j++) begin : g_col
      if (i == j) begin : g_self
        assign same_bank[i][j] = 1'b0;
        assign not_below[i][j] = 1'b1;
      end else begin : g_other
        logic above;
        assign same_bank[i][j] = (entry_bank[i] == entry_bank[j]);
        assign above = (group[i] != group[j]) ? (group[i] < group[j]) : older[i][j];
        assign not_below[i][j] = !cand[j] || !same_bank[i][j] || above;
      end
    end

    assign best[i]          = cand[i] && (&not_below[i]);
    assign held_other[i]    = |(same_bank[i] & held);
    assign held_pressed[i]  = |(same_bank[i] & held & pressed);
    assign held_member[i]   = |(same_bank[i] & held & member);
    assign cur_hit_other[i] = |(same_bank[i] & in_cur & row_hit);
    assign other_hit[i]     = |(same_bank[i] & row_hit);
    assign other_cand[i]    = |(same_bank[i] & cand);
    assign row_held[i]      = |(same_bank[i] & held & row_hit);
    assign other_owner[i]   = |(same_bank[i] & owns & pre_need);
    assign press_other[i]   = |(same_bank[i] & owns & pressing & pre_need);
    assign cas_withheld[i]  = press_other[i] || (run_over[i] && other_owner[i]);
  end

  // Takeover rules
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      takes[i] = best[i] && (!held_other[i] || (pressed[i] && !held_pressed[i]) ||
                             (current[i] && !held_pressed[i] && !held_member[i]));
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_keep
    assign displaced[i] = |(same_bank[i] & takes);
    assign own_d[i]     = takes[i] || (held[i] && !displaced[i]);
    assign hold_d[i]    = own_d[i] && (held[i] || act_picked[i] || rmw_picked[i]);
  end

  assign lose     = owns & ~own_d;
  assign act_elig = own_d & act_need;
  // A row in its protected run, or with current-batch hits before its run
  // is over, closes only for a pressing owner
  assign pre_elig = own_d & pre_need & (pressing | (~(cur_hit_other & ~run_over) & ~kept));

  // ==========================================================================
  // Owner registers
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owns        <= '0;
      holds       <= '0;
      owner_valid <= '0;
      owner_idx   <= '0;
      owner_hold  <= '0;
    end else begin
      owns  <= own_d;
      holds <= hold_d;
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic               any;
        logic               hold_any;
        logic [ENTRY_W-1:0] idx;
        any      = 1'b0;
        hold_any = 1'b0;
        idx      = '0;
        for (int i = 0; i < ENTRIES; i++) begin
          if (entry_bank[i] == FLAT_BANK_W'(b)) begin
            any      = any | own_d[i];
            hold_any = hold_any | hold_d[i];
            idx      = idx | (own_d[i] ? ENTRY_W'(i) : '0);
          end
        end
        owner_valid[b] <= any;
        owner_idx[b]   <= idx;
        owner_hold[b]  <= hold_any;
      end
    end
  end

endmodule
