// ============================================================================
// tdmc_sched_mode.sv : direction phases and rank batches
// ============================================================================
module tdmc_sched_mode
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic          [          5:0]          wm_high,
    input logic          [          5:0]          wm_low,
    input logic          [          7:0]          min_batch,
    input logic          [          7:0]          wr_idle_exit,
    input logic          [          7:0]          rank_batch,
    input logic          [          7:0]          guar_floor,
    input logic          [          7:0]          sched_phase,
    input logic                                   two_ranks,
    input port_qos_cfg_t [NUM_PORTS-1:0]          port_qos,
    input logic          [          5:0]          prof_quota,
    input logic          [NUM_PORTS-1:0][BUF_W:0] wr_held,
    input logic          [          5:0]          cwl,
    input logic          [          7:0]          t_wtr_l,
    input logic          [          7:0]          t_rtw,
    input logic          [          7:0]          t_rtrs,

    // Entry state
    input logic [  ENTRIES-1:0]                  valid,
    input logic [  ENTRIES-1:0][    ENTRIES-1:0] older,
    input logic [  ENTRIES-1:0][FLAT_BANK_W-1:0] bank,
    input logic [  ENTRIES-1:0]                  rd_issuable,
    input logic [  ENTRIES-1:0]                  wr_issuable,
    input logic [  ENTRIES-1:0]                  hit_ready,
    input logic [  ENTRIES-1:0][      SRC_W-1:0] src,
    input logic [  ENTRIES-1:0][     RANK_W-1:0] rank,
    input logic [  ENTRIES-1:0]                  urgent,
    input logic [  ENTRIES-1:0]                  top_class,
    input logic [  ENTRIES-1:0]                  blocks_read,
    input logic [  ENTRIES-1:0]                  cur_legal,
    input logic [MAX_RANKS-1:0]                  rank_block,

    // Issued CAS
    input logic              cas_issued,
    input logic              cas_write,
    input logic [RANK_W-1:0] cas_rank,
    input logic [ SRC_W-1:0] cas_src,

    output logic                       mode_write,
    output logic       [   RANK_W-1:0] cur_rank,
    output logic                       next_write,
    output logic       [   RANK_W-1:0] next_rank,
    output logic                       batch_end_valid,
    output batch_end_e                 batch_end_cause,
    output logic                       end_write,
    output logic       [   RANK_W-1:0] end_rank,
    output logic       [NUM_PORTS-1:0] below_rate
);

  localparam int unsigned CNT_W = 7;
  localparam int unsigned HIGH_W = 9;
  localparam int unsigned DEFICIT_W = 13;
  localparam logic [DEFICIT_W-1:0] LINE = DEFICIT_W'(256);
  localparam logic [DEFICIT_W-1:0] DEFICIT_CAP = DEFICIT_W'(4096);
  localparam int unsigned SETTLE_W = 7;
  localparam int unsigned PAIR_W = RANK_W + 1;
  localparam int unsigned PAIRS = 2 * MAX_RANKS;

  // ==========================================================================
  // Configured ranks
  // ==========================================================================
  // The rank registers are read through this mask, because GEOM.TWO_RANKS
  // can fall while they still name rank 1 and an unconfigured rank must
  // never be current or announced.
  logic [RANK_W-1:0] cur_rank_q;
  logic [RANK_W-1:0] next_rank_q;
  logic [RANK_W-1:0] last_wr_rank_q;
  logic [RANK_W-1:0] last_wr_rank;
  logic [RANK_W-1:0] rank_mask;

  assign rank_mask    = two_ranks ? '1 : '0;
  assign cur_rank     = cur_rank_q & rank_mask;
  assign next_rank    = next_rank_q & rank_mask;
  assign last_wr_rank = last_wr_rank_q & rank_mask;

  // Index of a rank and direction pair
  function automatic logic [PAIR_W-1:0] pair(logic [RANK_W-1:0] r, logic write);
    return {r, write};
  endfunction

  // ==========================================================================
  // Entries behind their own port
  // ==========================================================================
  // An entry with an older entry of its own source in its bank waits on its
  // own port, so it earns that port no guaranteed-rate deficit. The 48x48
  // compare has a stage of its own.
  logic [ENTRIES-1:0] behind_own;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      behind_own <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        logic [ENTRIES-1:0] ahead;
        for (int j = 0; j < ENTRIES; j++) begin
          ahead[j] = valid[j] && older[j][i] && (src[j] == src[i]) && (bank[j] == bank[i]);
        end
        behind_own[i] <= |ahead;
      end
    end
  end

  // ==========================================================================
  // Stage 1: sums over the entries
  // ==========================================================================
  logic [  NUM_SRC-1:0][    CNT_W-1:0] rd_count;
  logic [  NUM_SRC-1:0][    CNT_W-1:0] wr_count;
  logic [          1:0]                wr_urgent;
  logic [          1:0]                wr_blocking;

  // Per rank and direction, indexed by pair()
  logic [    PAIRS-1:0]                has_work;
  logic [    PAIRS-1:0][    CNT_W-1:0] ready_count;
  logic [    PAIRS-1:0][  ENTRIES-1:0] ready_member;
  logic [    PAIRS-1:0]                ready_any;
  logic [    PAIRS-1:0]                lead_ready;
  logic [    PAIRS-1:0]                urgent_ready;
  logic [    PAIRS-1:0]                lead_work;
  logic [NUM_PORTS-1:0][MAX_RANKS-1:0] port_other_rank;
  logic                                batch_legal;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_count        <= '0;
      wr_count        <= '0;
      wr_urgent       <= '0;
      wr_blocking     <= '0;
      has_work        <= '0;
      ready_count     <= '0;
      ready_member    <= '0;
      ready_any       <= '0;
      lead_ready      <= '0;
      urgent_ready    <= '0;
      lead_work       <= '0;
      port_other_rank <= '0;
      batch_legal     <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        logic [CNT_W-1:0] rd_sum;
        logic [CNT_W-1:0] wr_sum;
        rd_sum = '0;
        wr_sum = '0;
        for (int i = 0; i < ENTRIES; i++) begin
          rd_sum = rd_sum + CNT_W'(rd_issuable[i] && (src[i] == SRC_W'(s)));
          wr_sum = wr_sum + CNT_W'(wr_issuable[i] && (src[i] == SRC_W'(s)));
        end
        rd_count[s] <= rd_sum;
        wr_count[s] <= wr_sum;
      end
      wr_urgent   <= {wr_urgent[0], |(wr_issuable & urgent)};
      wr_blocking <= {wr_blocking[0], |(wr_issuable & blocks_read)};

      // The ready counts are summed from the members of the cycle before,
      // because the legality that makes an entry ready arrives too late for
      // a 48-input count in the same cycle. Whether a pair has a ready entry
      // at all is an OR, which fits, so the idle exit checks its announced
      // and sibling targets on that flag and ranks the others by the count.
      for (int p = 0; p < PAIRS; p++) begin
        logic [CNT_W-1:0] sum;
        logic             any;
        logic             ready_hit;
        logic             lead_hit;
        logic             lead_any;
        logic             urgent_hit;
        sum        = '0;
        any        = 1'b0;
        ready_hit  = 1'b0;
        lead_hit   = 1'b0;
        lead_any   = 1'b0;
        urgent_hit = 1'b0;
        for (int i = 0; i < ENTRIES; i++) begin
          logic member;
          logic lead;
          member = (rank[i] == RANK_W'(p >> 1)) && !rank_block[rank[i]] &&
              (p[0] ? wr_issuable[i] : rd_issuable[i]);
          lead = urgent[i] || top_class[i] || blocks_read[i];
          any = any || member;
          sum = sum + CNT_W'(ready_member[p][i]);
          ready_member[p][i] <= member && hit_ready[i];
          ready_hit  = ready_hit || (member && hit_ready[i]);
          lead_hit   = lead_hit || (member && hit_ready[i] && lead);
          urgent_hit = urgent_hit || (member && hit_ready[i] && urgent[i]);
          lead_any   = lead_any || (member && lead);
        end
        has_work[p]     <= any;
        urgent_ready[p] <= urgent_hit;
        ready_count[p]  <= sum;
        ready_any[p]    <= ready_hit;
        lead_ready[p]   <= lead_hit;
        lead_work[p]    <= lead_any;
      end

      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [MAX_RANKS-1:0] any;
        any = '0;
        for (int i = 0; i < ENTRIES; i++) begin
          if (!behind_own[i] && (src[i] == SRC_W'(p)) && !rank_block[rank[i]] &&
              (mode_write ? rd_issuable[i] : wr_issuable[i])) begin
            any[rank[i]] = 1'b1;
          end
        end
        port_other_rank[p] <= any;
      end

      batch_legal <= |cur_legal;
    end
  end

  // ==========================================================================
  // Stage 2: totals capped per source
  // ==========================================================================
  // Toward the low watermark a source's writes count only up to its
  // reservation, so one port's slow writes cannot hold write mode. Complete
  // write lines held at a port count toward the high watermark only, with
  // the port's queued and held writes together capped at WR_MAX.
  logic [NUM_SRC-1:0][ CNT_W-1:0] rd_quota;
  logic [NUM_SRC-1:0][ CNT_W-1:0] wr_quota;
  logic [NUM_SRC-1:0][ CNT_W-1:0] wr_quota_res;
  logic [NUM_SRC-1:0][HIGH_W-1:0] wr_pending;

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      if (s < NUM_PORTS) begin
        rd_quota[s]     = CNT_W'(port_qos[s].rd_max);
        wr_quota[s]     = CNT_W'(port_qos[s].wr_max);
        wr_quota_res[s] = CNT_W'(port_qos[s].wr_res);
        wr_pending[s]   = HIGH_W'(wr_count[s]) + HIGH_W'(wr_held[s]);
      end else if (s == SRC_PROF) begin
        rd_quota[s]     = CNT_W'(prof_quota);
        wr_quota[s]     = CNT_W'(prof_quota);
        wr_quota_res[s] = CNT_W'(prof_quota);
        wr_pending[s]   = HIGH_W'(wr_count[s]);
      end else begin
        rd_quota[s]     = CNT_W'(1);
        wr_quota[s]     = CNT_W'(1);
        wr_quota_res[s] = CNT_W'(1);
        wr_pending[s]   = HIGH_W'(wr_count[s]);
      end
    end
  end

  function automatic logic [HIGH_W-1:0] capped(logic [HIGH_W-1:0] count, logic [HIGH_W-1:0] cap);
    return (count > cap) ? cap : count;
  endfunction

  logic [ CNT_W-1:0] rd_total;
  logic [ CNT_W-1:0] wr_total;
  logic [ CNT_W-1:0] wr_reserved;
  logic [HIGH_W-1:0] wr_high_total;
  logic              held_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_total      <= '0;
      wr_total      <= '0;
      wr_reserved   <= '0;
      wr_high_total <= '0;
      held_any      <= 1'b0;
    end else begin
      logic [ CNT_W-1:0] rd_sum;
      logic [ CNT_W-1:0] wr_sum;
      logic [ CNT_W-1:0] res_sum;
      logic [HIGH_W-1:0] high_sum;
      logic              held;
      rd_sum   = '0;
      wr_sum   = '0;
      res_sum  = '0;
      high_sum = '0;
      held     = 1'b0;
      for (int s = 0; s < NUM_SRC; s++) begin
        rd_sum   = rd_sum + CNT_W'(capped(HIGH_W'(rd_count[s]), HIGH_W'(rd_quota[s])));
        wr_sum   = wr_sum + CNT_W'(capped(HIGH_W'(wr_count[s]), HIGH_W'(wr_quota[s])));
        res_sum  = res_sum + CNT_W'(capped(HIGH_W'(wr_count[s]), HIGH_W'(wr_quota_res[s])));
        high_sum = high_sum + capped(wr_pending[s], HIGH_W'(wr_quota[s]));
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        held = held || (wr_held[p] != '0);
      end
      rd_total      <= rd_sum;
      wr_total      <= wr_sum;
      wr_reserved   <= res_sum;
      wr_high_total <= high_sum;
      held_any      <= held;
    end
  end

  // ==========================================================================
  // Stage 3: watermark flags
  // ==========================================================================
  // A write batch expects to turn to reads when the writes counted toward
  // WM_LOW, less the ready writes of its own rank, are at WM_LOW or below.
  logic                 rd_any;
  logic                 wr_any;
  logic                 high_mark;
  logic                 low_mark;
  logic [MAX_RANKS-1:0] low_soon;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_any    <= 1'b0;
      wr_any    <= 1'b0;
      high_mark <= 1'b0;
      low_mark  <= 1'b0;
      low_soon  <= '0;
    end else begin
      rd_any    <= (rd_total != '0);
      wr_any    <= (wr_total != '0);
      high_mark <= (wr_high_total >= HIGH_W'(wm_high));
      low_mark  <= (wr_reserved <= CNT_W'(wm_low));
      for (int r = 0; r < MAX_RANKS; r++) begin
        low_soon[r] <= ((CNT_W + 1)'(wr_reserved) <=
            (CNT_W + 1)'(wm_low) + (CNT_W + 1)'(ready_count[pair(RANK_W'(r), 1'b1)]));
      end
    end
  end

  // ==========================================================================
  // Guaranteed-rate deficit
  // ==========================================================================
  // A port earns its guaranteed rate only in cycles in which it has an
  // issuable entry, not behind its own port, in the direction opposite to the
  // phase, and pays one line for each of its CASs.
  logic [NUM_PORTS-1:0][DEFICIT_W-1:0] deficit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deficit <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [DEFICIT_W:0] level;
        level = {1'b0, deficit[p]};
        if (|port_other_rank[p]) begin
          level = level + (DEFICIT_W + 1)'(port_qos[p].rate_guar);
        end
        if (cas_issued && (cas_src == SRC_W'(p))) begin
          level = (level > (DEFICIT_W + 1)'(LINE)) ? level - (DEFICIT_W + 1)'(LINE) : '0;
        end
        deficit[p] <= (level > (DEFICIT_W + 1)'(DEFICIT_CAP)) ? DEFICIT_CAP : level[DEFICIT_W-1:0];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      below_rate[p] = (deficit[p] >= LINE);
    end
  end

  // ==========================================================================
  // Phase and batch state
  // ==========================================================================
  // A phase whose direction a rule chose keeps it against the idle exit until
  // its first CAS, because its entries may still wait on rows that the last
  // phase held. A phase turned by a watermark or pressing rule may also turn
  // back by the watermarks at once, one turned by the guaranteed-rate or
  // phase-length exit only after MIN_BATCH CAS.
  typedef enum logic [1:0] {
    PHASE_FREE   = 2'd0,
    PHASE_HELD   = 2'd1,
    PHASE_MARKED = 2'd2,
    PHASE_KEPT   = 2'd3
  } phase_state_e;

  phase_state_e                 phase_state;
  logic         [          7:0] batch_cas;
  logic         [          7:0] phase_cas;
  logic         [          7:0] phase_cycles;
  logic         [MAX_RANKS-1:0] phase_ranks;
  logic         [NUM_PORTS-1:0] phase_served;
  logic         [          7:0] wr_idle;
  logic         [          1:0] idle;
  logic         [ SETTLE_W-1:0] settle;

  logic         [   RANK_W-1:0] other_rank;
  logic         [   PAIR_W-1:0] cur_pair;
  logic         [   PAIR_W-1:0] next_pair;
  logic                         settled;
  logic                         next_work;
  logic                         other_work;

  // CAS of the batch and of the phase, counting the one on the DFI this cycle
  logic         [          8:0] batch_count;
  logic         [          8:0] phase_count;

  assign batch_count = 9'(batch_cas) + 9'(cas_issued);
  assign phase_count = 9'(phase_cas) + 9'(cas_issued);

  always_comb begin
    other_rank = ~cur_rank;
    cur_pair = pair(cur_rank, mode_write);
    next_pair = pair(next_rank, next_write);
    settled = (settle == '0);
    next_work = has_work[next_pair] && (next_pair != cur_pair);
    other_work = has_work[pair(RANK_W'(0), !mode_write)] ||
        (two_ranks && has_work[pair(RANK_W'(1), !mode_write)]);
  end

  // ==========================================================================
  // Direction rules
  // ==========================================================================
  logic mark_ok;
  logic rule_write;
  logic rule_read;

  always_comb begin
    mark_ok = (phase_state == PHASE_HELD) || (phase_state == PHASE_MARKED) ||
        (batch_count >= 9'(min_batch)) || !has_work[cur_pair];
    rule_write = wr_any && (!rd_any || high_mark);
    rule_read = (rd_any && low_mark && !wr_urgent[1] && !wr_blocking[1]) ||
        (!wr_any && (wr_idle >= wr_idle_exit));
  end

  // First rank of a new phase: reads on the other rank when it has reads or
  // this one has none, writes on this rank when it has writes or the other
  // has none.
  function automatic logic [RANK_W-1:0] turn_rank(logic write, logic [RANK_W-1:0] r);
    if (!two_ranks) begin
      return r;
    end else if (write) begin
      return (!has_work[pair(r, 1'b1)] && has_work[pair(~r, 1'b1)]) ? ~r : r;
    end
    return (has_work[pair(~r, 1'b0)] || !has_work[pair(r, 1'b0)]) ? ~r : r;
  endfunction

  // ==========================================================================
  // Announced next batch
  // ==========================================================================
  // The batch that follows a batch of pair (write, r), given the CAS that the
  // phase has issued before it. Inside a phase it is the other rank in the
  // same direction, or the same pair with one rank. The phase turns once it
  // is due by its length, or by the watermarks after a batch on each rank
  // that has work. A write phase also turns once no write is counted or the
  // low watermark is near, and it does not wait for a counted read, because
  // reads still at the ports cannot be seen.
  function automatic logic [PAIR_W-1:0] plan(logic write, logic [RANK_W-1:0] r,
                                             logic [8:0] done_cas);
    logic       ranks_done;
    logic       phase_due;
    logic       turn;
    logic [9:0] reach;

    ranks_done = !two_ranks || !has_work[pair(~r, write)] ||
        ((write == mode_write) && phase_ranks[~r]);
    reach = 10'(done_cas) + (two_ranks ? 10'(rank_batch) : 10'd0);
    phase_due = (sched_phase != '0) && (reach >= 10'(sched_phase));

    if (write) begin
      turn = phase_due || !wr_any || (rd_any && low_soon[r] && !wr_urgent[1] && !wr_blocking[1]);
    end else begin
      turn = (phase_due && (wr_any || held_any)) ||
          (ranks_done && ((high_mark && (wr_any || held_any)) || (!rd_any && wr_any)));
    end

    if (two_ranks && lead_work[pair(~r, write)]) begin
      return pair(~r, write);
    end else if (lead_work[pair(r, !write)]) begin
      return pair(r, !write);
    end else if (two_ranks && lead_work[pair(~r, !write)]) begin
      return pair(~r, !write);
    end else if (turn) begin
      return pair(turn_rank(!write, r), !write);
    end
    return pair(two_ranks ? ~r : r, write);
  endfunction

  logic [PAIRS-1:0][PAIR_W-1:0] plans;

  always_comb begin
    for (int p = 0; p < PAIRS; p++) begin
      plans[p] = plan(p[0], RANK_W'(p >> 1), (p[0] == mode_write) ? phase_count : '0);
    end
  end

  // ==========================================================================
  // Exit targets
  // ==========================================================================
  logic       [MAX_RANKS-1:0] guar_ranks;
  logic       [   RANK_W-1:0] guar_rank;
  logic                       guar_due;
  logic                       guar_next;
  logic       [   PAIR_W-1:0] phase_pair;
  logic       [   PAIR_W-1:0] mark_pair;
  batch_end_e                 mark_cause;
  logic                       idle_pick_valid;
  logic       [   PAIR_W-1:0] idle_pick;

  // Ranks where a port below its rate, and not yet served in the phase, has
  // work in the other direction. The turn for it is announced on the other
  // rank when that rank has such work, so its rows open while this batch
  // carries the bus.
  always_comb begin
    guar_ranks = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (below_rate[p] && !phase_served[p]) begin
        guar_ranks = guar_ranks | port_other_rank[p];
      end
    end
    guar_rank = (two_ranks && guar_ranks[other_rank]) ? other_rank : cur_rank;
    guar_due  = settled && (phase_cycles >= guar_floor) && (guar_ranks != '0) &&
        (next_write == mode_write);
  end

  // The phase length turns into the announced batch when it is of the other
  // direction
  always_comb begin
    if (next_write != mode_write) begin
      phase_pair = next_pair;
    end else begin
      phase_pair = pair(turn_rank(!mode_write, cur_rank), !mode_write);
    end
  end

  // Watermark turns, reads to the rank written least recently
  always_comb begin
    mark_pair  = cur_pair;
    mark_cause = BATCH_END_NONE;
    if (!mode_write && rule_write) begin
      mark_pair  = pair(turn_rank(1'b1, cur_rank), 1'b1);
      mark_cause = rd_any ? BATCH_END_WM_HIGH : BATCH_END_NO_READ;
    end else if (mode_write && rule_read) begin
      mark_pair  = pair(turn_rank(1'b0, last_wr_rank), 1'b0);
      mark_cause = wr_any ? BATCH_END_WM_LOW : BATCH_END_WR_IDLE;
    end
  end

  // Idle exit target, registered because the exit needs two quiet cycles of
  // the same batch before it uses it: the announced batch, then the other
  // rank of the phase, then the pair with the most ready entries, reads
  // first from the rank written least recently. A held phase keeps its
  // direction.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_pick       <= '0;
      idle_pick_valid <= 1'b0;
    end else begin
      logic [ CNT_W-1:0] best;
      logic [PAIR_W-1:0] order      [PAIRS];
      logic [PAIR_W-1:0] pick;
      logic              pick_valid;
      logic [PAIR_W-1:0] sibling;
      logic              turn_ok;
      order[0]   = pair(~last_wr_rank, 1'b0);
      order[1]   = pair(last_wr_rank, 1'b0);
      order[2]   = pair(~last_wr_rank, 1'b1);
      order[3]   = pair(last_wr_rank, 1'b1);
      sibling    = pair(other_rank, mode_write);
      turn_ok    = (phase_state != PHASE_HELD) && (phase_state != PHASE_KEPT);
      best       = '0;
      pick       = '0;
      pick_valid = 1'b0;
      for (int k = 0; k < PAIRS; k++) begin
        if ((order[k] != cur_pair) && (turn_ok || (order[k][0] == mode_write)) &&
            (ready_count[order[k]] > best)) begin
          best       = ready_count[order[k]];
          pick       = order[k];
          pick_valid = 1'b1;
        end
      end
      if (two_ranks && ready_any[sibling]) begin
        pick       = sibling;
        pick_valid = 1'b1;
      end
      if ((next_pair != cur_pair) && (turn_ok || (next_write == mode_write)) &&
          ready_any[next_pair]) begin
        pick       = next_pair;
        pick_valid = 1'b1;
      end
      idle_pick       <= pick;
      idle_pick_valid <= pick_valid;
    end
  end

  // A legal pressing entry of another pair, urgent entries first, then the
  // direction on the other rank, then the other direction on this rank
  logic              press_valid;
  logic              press_urgent;
  logic [PAIR_W-1:0] press_pair;

  always_comb begin
    logic [PAIR_W-1:0] order[3];
    order[0]     = pair(other_rank, mode_write);
    order[1]     = pair(cur_rank, !mode_write);
    order[2]     = pair(other_rank, !mode_write);
    press_valid  = 1'b0;
    press_urgent = 1'b0;
    press_pair   = cur_pair;
    for (int k = 2; k >= 0; k--) begin
      if ((two_ranks || (k == 1)) && !lead_ready[cur_pair] && lead_ready[order[k]]) begin
        press_valid = 1'b1;
        press_pair  = order[k];
      end
    end
    for (int k = 2; k >= 0; k--) begin
      if ((two_ranks || (k == 1)) && !urgent_ready[cur_pair] && urgent_ready[order[k]]) begin
        press_valid  = 1'b1;
        press_urgent = 1'b1;
        press_pair   = order[k];
      end
    end
  end

  // ==========================================================================
  // Batch exits
  // ==========================================================================
  logic exit_press;
  logic exit_empty;
  logic exit_length;
  logic exit_phase;
  logic exit_idle;
  logic exit_mark;
  logic exit_rank;

  always_comb begin
    logic length_done;
    logic fall_back;

    length_done = (rank_batch != '0) && (batch_count >= 9'(rank_batch));
    fall_back = (!next_work || (rank_batch == '0)) && mark_ok;

    exit_press = press_valid;
    exit_empty = !has_work[cur_pair] && next_work;
    exit_length = length_done && next_work;
    exit_phase = (sched_phase != '0) && (phase_count >= 9'(sched_phase)) && other_work;
    exit_idle = settled && (idle == 2'd2) && idle_pick_valid;
    exit_mark = fall_back && (mark_cause != BATCH_END_NONE);
    exit_rank = fall_back && two_ranks && has_work[pair(other_rank, mode_write)] &&
        (!has_work[cur_pair] || length_done);
  end

  logic                    end_valid;
  batch_end_e              end_cause;
  logic       [PAIR_W-1:0] end_pair;
  logic                    end_rule;
  logic                    end_kept;

  always_comb begin
    end_valid = 1'b1;
    end_rule  = 1'b1;
    end_kept  = 1'b0;
    end_pair  = next_pair;
    end_cause = BATCH_END_NONE;

    if (exit_press) begin
      end_pair = press_pair;
      if (press_pair[0] && !mode_write) begin
        end_cause = press_urgent ? BATCH_END_WR_URGENT : BATCH_END_WR_BLOCKING;
      end else begin
        end_cause = BATCH_END_PRESSING;
      end
    end else if (exit_empty) begin
      end_cause = BATCH_END_EMPTY;
    end else if (exit_length) begin
      end_cause = BATCH_END_LENGTH;
    end else if (exit_phase) begin
      end_pair  = phase_pair;
      end_kept  = 1'b1;
      end_cause = BATCH_END_PHASE;
    end else if (exit_idle) begin
      end_pair  = idle_pick;
      end_rule  = (idle_pick == next_pair);
      end_cause = BATCH_END_IDLE;
    end else if (exit_mark) begin
      end_pair  = mark_pair;
      end_cause = mark_cause;
    end else if (exit_rank) begin
      end_pair  = pair(other_rank, mode_write);
      end_cause = has_work[cur_pair] ? BATCH_END_LENGTH : BATCH_END_EMPTY;
    end else begin
      end_valid = 1'b0;
      end_pair  = cur_pair;
    end

    // Taking a turn that the guaranteed-rate rule announced
    if (guar_next && (below_rate != '0) && (end_pair == next_pair) &&
        ((end_cause == BATCH_END_EMPTY) || (end_cause == BATCH_END_LENGTH) ||
         (end_cause == BATCH_END_IDLE))) begin
      end_cause = BATCH_END_GUAR;
    end
  end

  assign batch_end_valid = end_valid;
  assign batch_end_cause = end_cause;
  assign end_write       = end_pair[0];
  assign end_rank        = end_pair[PAIR_W-1:1] & rank_mask;

  // ==========================================================================
  // Next batch register
  // ==========================================================================
  // A batch that starts by an exit other than into the announced batch
  // leaves the announcement in place while it has work and the phase keeps
  // its direction, so the rows opened for it stay in use. A batch that turns
  // the phase away from the announced direction is planned again, so that
  // the rest of its phase gets rows. Only a pressing entry renames the
  // announcement otherwise, preferring the direction of the batch on the
  // other rank. An announcement without work, or equal to the current batch
  // as after reset or with one rank, is planned again every cycle.
  logic [PAIR_W-1:0] start_pair;

  assign start_pair = pair(end_rank, end_write);

  // A pressing entry renames an announcement that has no pressing work
  logic press_rename;

  always_comb begin
    logic lead_other;
    lead_other = lead_work[pair(cur_rank, !mode_write)] ||
        (two_ranks &&
         (lead_work[pair(other_rank, mode_write)] || lead_work[pair(other_rank, !mode_write)]));
    press_rename = !lead_work[next_pair] && lead_other;
  end

  // The announcement stands as the guaranteed-rate rule made it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guar_next <= 1'b0;
    end else begin
      guar_next <= !end_valid && (guar_due || (guar_next && next_work && !press_rename));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_write  <= 1'b0;
      next_rank_q <= '0;
    end else if (end_valid) begin
      if ((start_pair == next_pair) || !next_work || (end_write != next_write)) begin
        {next_rank_q, next_write} <= plans[start_pair];
      end
    end else if (guar_due) begin
      next_write  <= !mode_write;
      next_rank_q <= guar_rank;
    end else if (!next_work) begin
      {next_rank_q, next_write} <= plans[cur_pair];
    end else if (!lead_work[next_pair]) begin
      if (two_ranks && lead_work[pair(other_rank, mode_write)]) begin
        next_write  <= mode_write;
        next_rank_q <= other_rank;
      end else if (lead_work[pair(cur_rank, !mode_write)]) begin
        next_write  <= !mode_write;
        next_rank_q <= cur_rank;
      end else if (two_ranks && lead_work[pair(other_rank, !mode_write)]) begin
        next_write  <= !mode_write;
        next_rank_q <= other_rank;
      end
    end
  end

  // ==========================================================================
  // Batch counters
  // ==========================================================================
  // The idle exit waits for the batch's own turnaround or rank switch, the
  // longest of which is write to read on one rank.
  logic [SETTLE_W-1:0] settle_load;

  always_comb begin
    logic [9:0] gap;
    if (mode_write && !end_write && (end_rank == cur_rank)) begin
      gap = 10'(cwl) + 10'd4 + 10'(t_wtr_l);
    end else if (!mode_write && end_write) begin
      gap = 10'(t_rtw);
    end else begin
      gap = 10'(t_rtrs);
    end
    settle_load = SETTLE_W'((gap + 10'd3) >> 2) + SETTLE_W'(2);
  end

  // Phase state after this cycle's CAS
  phase_state_e phase_now;

  always_comb begin
    phase_now = phase_state;
    if (cas_issued && (phase_state == PHASE_HELD)) begin
      phase_now = PHASE_MARKED;
    end else if (cas_issued && (phase_state == PHASE_KEPT)) begin
      phase_now = PHASE_FREE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_write     <= 1'b0;
      cur_rank_q     <= '0;
      phase_state    <= PHASE_MARKED;
      batch_cas      <= '0;
      phase_cas      <= '0;
      phase_cycles   <= '0;
      phase_ranks    <= MAX_RANKS'(1);
      phase_served   <= '0;
      wr_idle        <= '0;
      idle           <= '0;
      settle         <= '0;
      last_wr_rank_q <= '0;
    end else begin
      if (end_valid) begin
        mode_write <= end_write;
        cur_rank_q <= end_rank;
        batch_cas  <= '0;
        idle       <= '0;
        settle     <= settle_load;
      end else begin
        if (cas_issued && (batch_cas != '1)) begin
          batch_cas <= batch_cas + 8'd1;
        end
        if (settle != '0) begin
          settle <= settle - SETTLE_W'(1);
        end
        if (batch_legal || cas_issued || !settled) begin
          idle <= '0;
        end else if (idle != 2'd2) begin
          idle <= idle + 2'd1;
        end
      end

      // A new phase starts its counts, a batch inside the phase keeps them
      if (end_valid && (end_write != mode_write)) begin
        phase_state <= end_kept ? PHASE_KEPT : end_rule ? PHASE_HELD : PHASE_FREE;
        phase_cas <= '0;
        phase_cycles <= '0;
        phase_ranks <= MAX_RANKS'(1) << end_rank;
        phase_served <= '0;
      end else begin
        phase_state <= phase_now;
        if (cas_issued && (phase_cas != '1)) begin
          phase_cas <= phase_cas + 8'd1;
        end
        if (phase_cycles != '1) begin
          phase_cycles <= phase_cycles + 8'd1;
        end
        if (end_valid) begin
          phase_ranks <= phase_ranks | (MAX_RANKS'(1) << end_rank);
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (cas_issued && (cas_src == SRC_W'(p))) begin
            phase_served[p] <= 1'b1;
          end
        end
      end

      if (cas_issued && cas_write) begin
        last_wr_rank_q <= cas_rank;
      end

      if (!mode_write || wr_any) begin
        wr_idle <= '0;
      end else if (wr_idle != '1) begin
        wr_idle <= wr_idle + 8'd1;
      end
    end
  end

endmodule
