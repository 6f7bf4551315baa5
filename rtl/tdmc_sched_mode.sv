// ============================================================================
// tdmc_sched_mode.sv : read/write mode and rank batches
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
    input logic                                   two_ranks,
    input port_qos_cfg_t [NUM_PORTS-1:0]          port_qos,
    input logic          [          5:0]          prof_quota,
    input logic          [NUM_PORTS-1:0][BUF_W:0] wr_held,
    input logic          [          5:0]          cwl,
    input logic          [          7:0]          t_wtr_l,
    input logic          [          7:0]          t_rtw,
    input logic          [          7:0]          t_rtrs,

    // Entry state
    input logic [  ENTRIES-1:0]             rd_issuable,
    input logic [  ENTRIES-1:0]             wr_issuable,
    input logic [  ENTRIES-1:0]             hit_ready,
    input logic [  ENTRIES-1:0][ SRC_W-1:0] src,
    input logic [  ENTRIES-1:0][RANK_W-1:0] rank,
    input logic [  ENTRIES-1:0]             urgent,
    input logic [  ENTRIES-1:0]             top_class,
    input logic [  ENTRIES-1:0]             blocks_read,
    input logic [  ENTRIES-1:0]             cur_legal,
    input logic [MAX_RANKS-1:0]             rank_block,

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
  // Stage 1: sums over the entries
  // ==========================================================================
  logic [  NUM_SRC-1:0][    CNT_W-1:0]            rd_count;
  logic [  NUM_SRC-1:0][    CNT_W-1:0]            wr_count;
  logic [          1:0]                           wr_urgent;
  logic [          1:0]                           wr_blocking;

  // Per rank and direction, indexed by pair()
  logic [    PAIRS-1:0]                           has_work;
  logic [    PAIRS-1:0][    CNT_W-1:0]            ready_count;
  logic [    PAIRS-1:0]                           lead_ready;
  logic [    PAIRS-1:0]                           urgent_ready;
  logic [    PAIRS-1:0]                           lead_work;
  logic [NUM_PORTS-1:0][MAX_RANKS-1:0]            port_other_rank;
  logic                                           batch_legal;

  // Ready writes per port and rank
  logic [NUM_PORTS-1:0][MAX_RANKS-1:0][CNT_W-1:0] port_wr_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_count        <= '0;
      wr_count        <= '0;
      wr_urgent       <= '0;
      wr_blocking     <= '0;
      has_work        <= '0;
      ready_count     <= '0;
      lead_ready      <= '0;
      urgent_ready    <= '0;
      lead_work       <= '0;
      port_other_rank <= '0;
      port_wr_ready   <= '0;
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

      for (int p = 0; p < PAIRS; p++) begin
        logic [CNT_W-1:0] sum;
        logic             any;
        logic             lead_hit;
        logic             lead_any;
        logic             urgent_hit;
        sum        = '0;
        any        = 1'b0;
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
          sum = sum + CNT_W'(member && hit_ready[i]);
          lead_hit = lead_hit || (member && hit_ready[i] && lead);
          urgent_hit = urgent_hit || (member && hit_ready[i] && urgent[i]);
          lead_any = lead_any || (member && lead);
        end
        has_work[p]     <= any;
        urgent_ready[p] <= urgent_hit;
        ready_count[p]  <= sum;
        lead_ready[p]   <= lead_hit;
        lead_work[p]    <= lead_any;
      end

      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [MAX_RANKS-1:0] any;
        any = '0;
        for (int i = 0; i < ENTRIES; i++) begin
          if (hit_ready[i] && (src[i] == SRC_W'(p)) && !rank_block[rank[i]] &&
              (mode_write ? rd_issuable[i] : wr_issuable[i])) begin
            any[rank[i]] = 1'b1;
          end
        end
        port_other_rank[p] <= any;
      end

      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int r = 0; r < MAX_RANKS; r++) begin
          logic [CNT_W-1:0] sum;
          sum = '0;
          for (int i = 0; i < ENTRIES; i++) begin
            sum = sum + CNT_W'(hit_ready[i] && wr_issuable[i] && (src[i] == SRC_W'(p)) &&
                               (rank[i] == RANK_W'(r)) && !rank_block[r]);
          end
          port_wr_ready[p][r] <= sum;
        end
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
  // A port earns its guaranteed rate only in cycles in which it has a ready
  // entry in the direction opposite to the batch, and pays one line for each
  // of its CASs.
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

  // Ranks where a port below its rate has more ready writes than WM_LOW. A
  // port whose writes wait on its own row misses in a few banks has few
  // ready at once, so it never turns the direction this way.
  logic [MAX_RANKS-1:0] owed_ranks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_ranks <= '0;
    end else begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        logic any;
        any = 1'b0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          any = any || (below_rate[p] && (port_wr_ready[p][r] > CNT_W'(wm_low)));
        end
        owed_ranks[r] <= any && ((r == 0) || two_ranks);
      end
    end
  end

  // ==========================================================================
  // Batch state
  // ==========================================================================
  logic [          7:0]      batch_cas;
  logic [          7:0]      batch_cycles;
  logic [          7:0]      wr_idle;
  logic [          1:0]      idle;
  logic [ SETTLE_W-1:0]      settle;
  logic                      first_cas;
  logic                      by_rule;
  logic [MAX_RANKS-1:0]      run_ranks;
  logic [MAX_RANKS-1:0][7:0] run_cas;
  logic [MAX_RANKS-1:0]      run_full;

  logic [   RANK_W-1:0]      other_rank;
  logic [   PAIR_W-1:0]      cur_pair;
  logic [   PAIR_W-1:0]      next_pair;
  logic                      settled;
  logic                      next_work;
  logic                      next_ready;

  // CASs of the batch, counting the one on the DFI this cycle
  logic [          8:0]      batch_count;

  assign batch_count = 9'(batch_cas) + 9'(cas_issued);

  always_comb begin
    other_rank = ~cur_rank;
    cur_pair   = pair(cur_rank, mode_write);
    next_pair  = pair(next_rank, next_write);
    settled    = (settle == '0);
    next_work  = has_work[next_pair] && (next_pair != cur_pair);
    next_ready = (ready_count[next_pair] != '0) && (next_pair != cur_pair);
    for (int r = 0; r < MAX_RANKS; r++) begin
      run_full[r] = (rank_batch == '0) ? run_ranks[r] : (run_cas[r] >= rank_batch);
    end
  end

  // ==========================================================================
  // Direction rules
  // ==========================================================================
  logic mark_ok;
  logic rule_write;
  logic rule_read;

  always_comb begin
    mark_ok = by_rule || (batch_count >= 9'(min_batch)) || !has_work[cur_pair];
    rule_write = wr_any && (!rd_any || high_mark);
    rule_read = (rd_any && low_mark && !wr_urgent[1] && !wr_blocking[1]) ||
        (!wr_any && (wr_idle >= wr_idle_exit));
  end

  // ==========================================================================
  // Announced next batch
  // ==========================================================================
  // The batch that follows a batch of pair (write, r), fixed when that batch
  // starts. A direction turns once it has had one batch length on each rank
  // that has work, counted in CAS over batches that ended early: reads only
  // when the write rules call for writes, writes whenever reads may wait.
  // Reads cannot be seen before admission, so they are assumed to wait:
  // otherwise both batches can stay writes while the ports offer only write
  // heads. The low watermark turns writes at once, because it means the
  // batch drains what is left. With one rank the other direction is
  // announced, so that its rows open while the batch runs. Reads also turn
  // at once for a port below its guaranteed rate with enough ready writes,
  // because one port's writes, capped at WR_MAX, never reach WM_HIGH.
  function automatic logic [PAIR_W-1:0] plan(logic write, logic [RANK_W-1:0] r);
    logic              rank_done;
    logic              turn;
    logic [RANK_W-1:0] turn_rank;

    rank_done = !two_ranks || !has_work[pair(~r, write)] || ((write == mode_write) && run_full[~r]);

    if (write) begin
      turn = rank_done || !wr_any || (rd_any && low_soon[r] && !wr_urgent[1] && !wr_blocking[1]);
      turn_rank = (two_ranks && (has_work[pair(~r, 1'b0)] || !has_work[pair(r, 1'b0)])) ? ~r : r;
    end else if (rank_done && ((high_mark && (wr_any || held_any)) || (!rd_any && wr_any))) begin
      turn = 1'b1;
      turn_rank = (two_ranks && !has_work[pair(r, 1'b1)] && has_work[pair(~r, 1'b1)]) ? ~r : r;
    end else begin
      turn = (owed_ranks != '0);
      turn_rank = owed_ranks[r] ? r : ~r;
    end

    if (two_ranks && lead_work[pair(~r, write)]) begin
      return pair(~r, write);
    end else if (lead_work[pair(r, !write)]) begin
      return pair(r, !write);
    end else if (two_ranks && lead_work[pair(~r, !write)]) begin
      return pair(~r, !write);
    end else if (turn) begin
      return pair(turn_rank, !write);
    end
    return two_ranks ? pair(~r, write) : pair(r, !write);
  endfunction

  logic [PAIRS-1:0][PAIR_W-1:0] plans;

  always_comb begin
    for (int p = 0; p < PAIRS; p++) begin
      plans[p] = plan(p[0], RANK_W'(p >> 1));
    end
  end

  // ==========================================================================
  // Batch exits
  // ==========================================================================
  logic                       end_valid;
  batch_end_e                 end_cause;
  logic                       end_rule;
  logic       [   RANK_W-1:0] pick_rank;
  logic       [   RANK_W-1:0] rd_rank;
  logic       [   RANK_W-1:0] wr_rank;
  logic                       idle_pick_valid;
  logic       [   PAIR_W-1:0] idle_pick;
  logic       [MAX_RANKS-1:0] guar_ranks;
  logic       [   RANK_W-1:0] guar_first;
  logic       [   RANK_W-1:0] guar_rank;

  // Reads go first to the rank written least recently, writes stay on the
  // rank of the batch when it has writes.
  always_comb begin
    rd_rank = (two_ranks && (has_work[pair(~last_wr_rank, 1'b0)] ||
                             !has_work[pair(last_wr_rank, 1'b0)])) ? ~last_wr_rank : last_wr_rank;
    wr_rank = (two_ranks && !has_work[pair(cur_rank, 1'b1)] && has_work[pair(other_rank, 1'b1)]) ?
        other_rank : cur_rank;
  end

  // Ranks where a port below its rate has ready work in the other direction.
  // Reads after a write batch go to the other rank when they can, to skip
  // the write-to-read gap, and writes after reads stay on the rank.
  always_comb begin
    guar_ranks = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (below_rate[p]) begin
        guar_ranks = guar_ranks | port_other_rank[p];
      end
    end
    guar_first = mode_write ? other_rank : cur_rank;
    guar_rank  = guar_ranks[guar_first] ? guar_first : ~guar_first;
  end

  // The pair with the most ready entries other than the batch, reads first
  // from the rank written least recently. It is registered, because the idle
  // exit needs two quiet cycles of the same batch before it uses it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_pick       <= '0;
      idle_pick_valid <= 1'b0;
    end else begin
      logic [ CNT_W-1:0] best;
      logic [PAIR_W-1:0] order      [PAIRS];
      logic [PAIR_W-1:0] pick;
      logic              pick_valid;
      order[0]   = pair(~last_wr_rank, 1'b0);
      order[1]   = pair(last_wr_rank, 1'b0);
      order[2]   = pair(~last_wr_rank, 1'b1);
      order[3]   = pair(last_wr_rank, 1'b1);
      best       = '0;
      pick       = '0;
      pick_valid = 1'b0;
      for (int k = 0; k < PAIRS; k++) begin
        logic allowed;
        allowed = (order[k] != cur_pair) && (first_cas || !by_rule || (order[k][0] == mode_write));
        if (allowed && (ready_count[order[k]] > best)) begin
          best       = ready_count[order[k]];
          pick       = order[k];
          pick_valid = 1'b1;
        end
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

  always_comb begin
    logic length_done;
    logic rule_turn;
    logic next_allowed;
    logic guar_exit;

    end_valid = 1'b0;
    end_cause = BATCH_END_NONE;
    end_write = mode_write;
    pick_rank = cur_rank;
    end_rule = 1'b0;

    length_done = (rank_batch != '0) && (batch_count >= 9'(rank_batch));
    rule_turn = (next_write != mode_write);
    next_allowed = first_cas || !by_rule || !rule_turn;


    guar_exit = settled && (batch_cycles >= guar_floor) && (guar_ranks != '0);

    // Legal pressing entries of another pair
    if (press_valid) begin
      end_valid = 1'b1;
      end_write = press_pair[0];
      pick_rank = press_pair[PAIR_W-1:1];
      end_rule  = (press_pair[0] != mode_write);
      if (press_pair[0] && !mode_write) begin
        end_cause = press_urgent ? BATCH_END_WR_URGENT : BATCH_END_WR_BLOCKING;
      end else begin
        end_cause = BATCH_END_PRESSING;
      end

      // Hand-over to the announced batch
    end else if (!has_work[cur_pair] && next_work) begin
      end_valid = 1'b1;
      end_write = next_write;
      pick_rank = next_rank;
      end_rule  = rule_turn;
      end_cause = BATCH_END_EMPTY;
    end else if (length_done && next_work) begin
      end_valid = 1'b1;
      end_write = next_write;
      pick_rank = next_rank;
      end_rule  = rule_turn;
      end_cause = BATCH_END_LENGTH;
    end else if (guar_exit) begin
      end_valid = 1'b1;
      end_write = !mode_write;
      pick_rank = guar_rank;
      end_cause = BATCH_END_GUAR;
    end else if (settled && (idle == 2'd2) && next_allowed && next_ready) begin
      end_valid = 1'b1;
      end_write = next_write;
      pick_rank = next_rank;
      end_rule  = rule_turn;
      end_cause = BATCH_END_IDLE;
    end else if (settled && (idle == 2'd2) && idle_pick_valid) begin
      end_valid = 1'b1;
      end_write = idle_pick[0];
      pick_rank = idle_pick[PAIR_W-1:1];
      end_cause = BATCH_END_IDLE;

      // Direction rules, when the announced batch has no work. Without a
      // length exit they apply whatever the announced batch holds.
    end else if ((!next_work || (rank_batch == '0)) && mark_ok) begin
      if (!mode_write && rule_write) begin
        end_valid = 1'b1;
        end_write = 1'b1;
        pick_rank = wr_rank;
        end_rule  = 1'b1;
        end_cause = rd_any ? BATCH_END_WM_HIGH : BATCH_END_NO_READ;
      end else if (mode_write && rule_read) begin
        end_valid = 1'b1;
        end_write = 1'b0;
        pick_rank = rd_rank;
        end_rule  = 1'b1;
        end_cause = wr_any ? BATCH_END_WM_LOW : BATCH_END_WR_IDLE;
      end else if (two_ranks && has_work[pair(
              other_rank, mode_write
          )] && (!has_work[cur_pair] || length_done)) begin
        end_valid = 1'b1;
        pick_rank = other_rank;
        end_cause = has_work[cur_pair] ? BATCH_END_LENGTH : BATCH_END_EMPTY;
      end
    end
  end

  assign batch_end_valid = end_valid;
  assign end_rank        = pick_rank & rank_mask;
  assign batch_end_cause = end_cause;

  // ==========================================================================
  // Next batch register
  // ==========================================================================
  // A batch that starts by an exit other than into the announced batch
  // leaves the announcement in place while it has work, so the rows opened
  // for it stay in use. Only a pressing entry renames it, preferring the
  // direction of the batch on the other rank. An announcement equal to the
  // current batch, as after reset, is replaced at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_write  <= 1'b0;
      next_rank_q <= '0;
    end else if (end_valid) begin
      if ((pair(end_rank, end_write) == next_pair) || !next_work) begin
        {next_rank_q, next_write} <= plans[pair(end_rank, end_write)];
      end
    end else if (next_pair == cur_pair) begin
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_write     <= 1'b0;
      cur_rank_q     <= '0;
      batch_cas      <= '0;
      batch_cycles   <= '0;
      wr_idle        <= '0;
      idle           <= '0;
      settle         <= '0;
      first_cas      <= 1'b0;
      by_rule        <= 1'b1;
      last_wr_rank_q <= '0;
      run_ranks      <= MAX_RANKS'(1);
      run_cas        <= '0;
    end else begin
      if (end_valid) begin
        mode_write   <= end_write;
        cur_rank_q   <= end_rank;
        batch_cas    <= '0;
        batch_cycles <= '0;
        idle         <= '0;
        if (end_write != mode_write) begin
          run_ranks <= MAX_RANKS'(1) << end_rank;
          run_cas   <= '0;
        end else begin
          run_ranks <= run_ranks | (MAX_RANKS'(1) << end_rank);
        end
        settle    <= settle_load;
        first_cas <= 1'b0;
        by_rule   <= end_rule || ((end_write == mode_write) && by_rule);
      end else begin
        if (cas_issued && (batch_cas != '1)) begin
          batch_cas <= batch_cas + 8'd1;
        end
        if (batch_cycles != '1) begin
          batch_cycles <= batch_cycles + 8'd1;
        end
        if (cas_issued) begin
          first_cas <= 1'b1;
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

      if (cas_issued && cas_write) begin
        last_wr_rank_q <= cas_rank;
      end

      if (cas_issued && (cas_write == mode_write) && (run_cas[cas_rank] != '1) &&
          !(end_valid && (end_write != mode_write))) begin
        run_cas[cas_rank] <= run_cas[cas_rank] + 8'd1;
      end

      if (!mode_write || wr_any) begin
        wr_idle <= '0;
      end else if (wr_idle != '1) begin
        wr_idle <= wr_idle + 8'd1;
      end
    end
  end

endmodule
