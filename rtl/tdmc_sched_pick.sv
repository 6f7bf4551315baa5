// ============================================================================
// tdmc_sched_pick.sv : second selection stage and command registers
// ============================================================================
module tdmc_sched_pick
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES,
    parameter int unsigned KEY_W   = CLASS_W + 1,
    parameter int unsigned GROUP_W = 3
) (
    input logic clk,
    input logic rst_n,

    // First stage results
    input logic [ENTRIES-1:0]              s1_cas,
    input logic [ENTRIES-1:0]              s1_act,
    input logic [ENTRIES-1:0]              s1_pre,
    input logic [ENTRIES-1:0]              s1_write,
    input logic [ENTRIES-1:0][  KEY_W-1:0] s1_key,
    input logic [ENTRIES-1:0][GROUP_W-1:0] s1_group,
    input logic [ENTRIES-1:0]              s1_ap,
    input logic [ENTRIES-1:0]              s1_final,
    input logic [ENTRIES-1:0]              s1_close_read,

    // Banks the adaptive policy closes for idleness
    input logic [NUM_BANKS-1:0] s1_close,

    // Entry payload
    input entry_t [ENTRIES-1:0]              entry,
    input logic   [ENTRIES-1:0][ENTRIES-1:0] older,

    // Owners that lose their bank this cycle
    input logic [ENTRIES-1:0] lose,

    // Timing engine masks
    input logic [NUM_BANKS-1:0] act_ok,
    input logic [NUM_BANKS-1:0] pre_ok,
    input logic [NUM_BANKS-1:0] rd_ok,
    input logic [NUM_BANKS-1:0] wr_ok,

    // Mode and maintenance
    input logic                     mode_write,
    input logic     [   RANK_W-1:0] cur_rank,
    input logic                     batch_end,
    input logic                     end_write,
    input logic     [   RANK_W-1:0] end_rank,
    input logic     [MAX_RANKS-1:0] rank_block,
    input logic     [MAX_RANKS-1:0] rank_close,
    input logic                     prea_sel,
    input logic     [   RANK_W-1:0] prea_rank,
    input logic                     mnt_sel,
    input mnt_cmd_t                 mnt_sel_cmd,

    output logic     [ENTRIES-1:0] cas_picked,
    output logic     [ENTRIES-1:0] act_picked,
    output act_cmd_t               act_q,
    output pre_cmd_t               pre_q,
    output cas_cmd_t               cas_q,
    output mnt_cmd_t               mnt_q,
    output logic                   retire_valid
);

  logic     [ENTRIES-1:0]                  picked_prev;
  logic     [ENTRIES-1:0][FLAT_BANK_W-1:0] bank;
  logic     [ENTRIES-1:0]                  cas_cand;
  logic     [ENTRIES-1:0]                  act_cand;
  logic     [ENTRIES-1:0]                  pre_cand;
  logic     [ENTRIES-1:0]                  cas_bonus;
  logic     [ENTRIES-1:0]                  cas_best;
  logic     [ENTRIES-1:0]                  cas_batch;
  logic     [ENTRIES-1:0]                  cas_win;
  logic     [ENTRIES-1:0]                  act_win;
  logic     [ENTRIES-1:0]                  pre_win;
  logic     [ RANK_W-1:0]                  last_rank;
  logic     [   BG_W-1:0]                  last_bg;
  logic                                    last_write;
  logic                                    pick_write;
  logic     [ RANK_W-1:0]                  pick_rank;

  act_cmd_t                                act_d;
  pre_cmd_t                                pre_d;
  cas_cmd_t                                cas_d;
  logic                                    cas_final;
  logic                                    act_go;
  logic                                    pre_go;
  logic                                    cas_go;
  pre_cmd_t                                idle_d;
  logic                                    idle_go;

  function automatic logic beats(logic [KEY_W-1:0] key_a, logic [KEY_W-1:0] key_b, logic bonus_a,
                                 logic bonus_b, logic a_older);
    if (key_a != key_b) begin
      return key_a > key_b;
    end
    if (bonus_a != bonus_b) begin
      return bonus_a;
    end
    return a_older;
  endfunction

  // ==========================================================================
  // Candidates against the current masks
  // ==========================================================================
  // CAS candidates of every rank and direction take part, each pair picking
  // its own winner. The batch is applied to the winners at the end, so the
  // first CAS of a new batch goes in the cycle the old batch ends.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic urgent;
      bank[i] = flat_bank(entry[i].addr.rank, entry[i].addr.bg, entry[i].addr.ba);
      urgent = s1_key[i][KEY_W-1];
      cas_cand[i]  = s1_cas[i] && !picked_prev[i] &&
          (!rank_block[entry[i].addr.rank] ||
           (s1_close_read[i] && rank_close[entry[i].addr.rank] && !pre_ok[bank[i]])) &&
          (s1_write[i] ? wr_ok[bank[i]] : rd_ok[bank[i]]);
      act_cand[i]  = s1_act[i] && !picked_prev[i] && !rank_block[entry[i].addr.rank] &&
          act_ok[bank[i]];
      pre_cand[i]  = s1_pre[i] && !picked_prev[i] && !rank_block[entry[i].addr.rank] &&
          pre_ok[bank[i]];
      cas_bonus[i] = !urgent && (entry[i].addr.rank == last_rank) && (s1_write[i] == last_write) &&
          (entry[i].addr.bg != last_bg);
    end
  end

  // ==========================================================================
  // Priority through the age matrix
  // ==========================================================================
  assign pick_write = batch_end ? end_write : mode_write;
  assign pick_rank  = batch_end ? end_rank : cur_rank;

  logic [ENTRIES-1:0][ENTRIES-1:0] cas_beats;
  logic [ENTRIES-1:0][ENTRIES-1:0] row_beats;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_win
    for (genvar j = 0; j < ENTRIES; j++) begin : g_pair
      if (i == j) begin : g_self
        assign cas_beats[i][j] = 1'b1;
        assign row_beats[i][j] = 1'b1;
      end else begin : g_other
        logic same_pair;
        assign same_pair = (entry[i].addr.rank == entry[j].addr.rank) &&
            (s1_write[i] == s1_write[j]);
        assign cas_beats[i][j] = !same_pair || beats(
            s1_key[i], s1_key[j], cas_bonus[i], cas_bonus[j], older[i][j]
        );
        assign row_beats[i][j] = (s1_group[i] != s1_group[j]) ? (s1_group[i] < s1_group[j]) :
            older[i][j];
      end
    end

    assign cas_best[i]  = cas_cand[i] && (&(~cas_cand | cas_beats[i]));
    assign cas_batch[i] = (s1_write[i] == pick_write) && (entry[i].addr.rank == pick_rank);
    assign cas_win[i]   = cas_best[i] && cas_batch[i];
    assign act_win[i]   = act_cand[i] && (&(~act_cand | row_beats[i]));
    assign pre_win[i]   = pre_cand[i] && (&(~pre_cand | row_beats[i]));
  end

  // ==========================================================================
  // Payload of the winners
  // ==========================================================================
  act_cmd_t [ENTRIES-1:0] act_each;
  pre_cmd_t [ENTRIES-1:0] pre_each;
  cas_cmd_t [ENTRIES-1:0] cas_each;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      act_each[i]               = '0;
      act_each[i].valid         = 1'b1;
      act_each[i].rank          = entry[i].addr.rank;
      act_each[i].bg            = entry[i].addr.bg;
      act_each[i].ba            = entry[i].addr.ba;
      act_each[i].row           = entry[i].addr.row;

      pre_each[i]               = '0;
      pre_each[i].valid         = 1'b1;
      pre_each[i].rank          = entry[i].addr.rank;
      pre_each[i].bg            = entry[i].addr.bg;
      pre_each[i].ba            = entry[i].addr.ba;

      cas_each[i]               = '0;
      cas_each[i].valid         = 1'b1;
      cas_each[i].write         = s1_write[i];
      cas_each[i].ap            = s1_ap[i];
      cas_each[i].rank          = entry[i].addr.rank;
      cas_each[i].bg            = entry[i].addr.bg;
      cas_each[i].ba            = entry[i].addr.ba;
      cas_each[i].col           = entry[i].addr.col;
      cas_each[i].tag.op        = entry[i].op;
      cas_each[i].tag.src       = entry[i].src;
      cas_each[i].tag.buf_idx   = entry[i].buf_idx;
      cas_each[i].tag.entry     = ENTRY_W'(i);
      cas_each[i].tag.attr      = entry[i].attr;
      cas_each[i].tag.line_addr = entry[i].line_addr;
    end
  end

  // The winners are one-hot, so the payload is an AND-OR of the entries
  always_comb begin
    act_d     = '0;
    pre_d     = '0;
    cas_d     = '0;
    cas_final = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      act_d     = act_d | (act_each[i] & {$bits(act_cmd_t) {act_win[i]}});
      pre_d     = pre_d | (pre_each[i] & {$bits(pre_cmd_t) {pre_win[i]}});
      cas_d     = cas_d | (cas_each[i] & {$bits(cas_cmd_t) {cas_win[i]}});
      cas_final = cas_final | (s1_final[i] && cas_win[i]);
    end
  end

  // ==========================================================================
  // Idle close
  // ==========================================================================
  // The lowest legal bank is taken. The close uses the PRE slot only when no
  // owner has a PRE picked, because an owner's PRE also opens the way for a
  // row.
  always_comb begin
    logic [NUM_BANKS-1:0] close_cand;
    logic [   RANK_W-1:0] bank_rank;
    for (int b = 0; b < NUM_BANKS; b++) begin
      // Unsigned, so that rank 1 is never indexed as -1
      bank_rank     = RANK_W'(b >> BANK_W);
      close_cand[b] = s1_close[b] && pre_ok[b] && !rank_block[bank_rank];
    end

    idle_d = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (close_cand[b]) begin
        idle_d.valid = 1'b1;
        {idle_d.rank, idle_d.bg, idle_d.ba} = FLAT_BANK_W'(b);
      end
    end
  end

  // ==========================================================================
  // Picks of one cycle against each other
  // ==========================================================================
  // Maintenance and PREA win their rank for the cycle. A PRE is dropped when
  // it names the bank of this cycle's ACT or CAS. An ACT or PRE of an owner
  // that loses its bank in this cycle is dropped as well, so that no row
  // opens or closes for an entry that no longer owns the bank.
  always_comb begin
    logic act_clash;
    logic cas_clash;
    logic act_lost;
    logic pre_lost;
    logic [NUM_BANKS-1:0] bank_taken;
    act_lost = |(act_win & lose);
    pre_lost = |(pre_win & lose);
    act_clash = (mnt_sel && mnt_sel_cmd.rank_mask[act_d.rank]) ||
        (prea_sel && (prea_rank == act_d.rank));
    cas_clash = (mnt_sel && mnt_sel_cmd.rank_mask[cas_d.rank]) ||
        (prea_sel && (prea_rank == cas_d.rank));

    act_go = act_d.valid && !act_clash && !act_lost;
    cas_go = cas_d.valid && !cas_clash;

    // Banks of this cycle's ACT and CAS, which no PRE may name
    bank_taken = '0;
    if (act_d.valid) begin
      bank_taken[{act_d.rank, act_d.bg, act_d.ba}] = 1'b1;
    end
    if (cas_d.valid) begin
      bank_taken[{cas_d.rank, cas_d.bg, cas_d.ba}] = 1'b1;
    end

    pre_go = pre_d.valid && !pre_lost && !prea_sel &&
        !(mnt_sel && mnt_sel_cmd.rank_mask[pre_d.rank]) &&
        !bank_taken[{pre_d.rank, pre_d.bg, pre_d.ba}];
    idle_go = idle_d.valid && !pre_d.valid && !prea_sel &&
        !(mnt_sel && mnt_sel_cmd.rank_mask[idle_d.rank]) &&
        !bank_taken[{idle_d.rank, idle_d.bg, idle_d.ba}];
  end

  assign cas_picked = cas_go ? cas_win : '0;
  assign act_picked = act_go ? act_win : '0;

  // ==========================================================================
  // Command registers
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_q        <= '0;
      pre_q        <= '0;
      cas_q        <= '0;
      mnt_q        <= '0;
      picked_prev  <= '0;
      retire_valid <= 1'b0;
      last_rank    <= '0;
      last_bg      <= '0;
      last_write   <= 1'b0;
    end else begin
      act_q       <= act_d;
      act_q.valid <= act_go;

      if (prea_sel) begin
        pre_q       <= '0;
        pre_q.valid <= 1'b1;
        pre_q.all   <= 1'b1;
        pre_q.rank  <= prea_rank;
      end else if (pre_d.valid) begin
        pre_q       <= pre_d;
        pre_q.valid <= pre_go;
      end else begin
        pre_q       <= idle_d;
        pre_q.valid <= idle_go;
      end

      cas_q        <= cas_d;
      cas_q.valid  <= cas_go;
      mnt_q        <= mnt_sel_cmd;

      picked_prev  <= (act_go ? act_win : '0) | (pre_go ? pre_win : '0) | (cas_go ? cas_win : '0);

      retire_valid <= cas_go && cas_final;

      if (cas_go) begin
        last_rank  <= cas_d.rank;
        last_bg    <= cas_d.bg;
        last_write <= cas_d.write;
      end
    end
  end

endmodule
