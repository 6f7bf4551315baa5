// ============================================================================
// tdmc_sched_mode.sv : read/write mode and rank batches
// ============================================================================
module tdmc_sched_mode
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic          [          5:0] wm_high,
    input logic          [          5:0] wm_low,
    input logic          [          7:0] min_batch,
    input logic          [          7:0] wr_idle_exit,
    input logic          [          7:0] rank_batch,
    input logic          [          7:0] guar_floor,
    input port_qos_cfg_t [NUM_PORTS-1:0] port_qos,
    input logic          [          5:0] prof_quota,
    // verilator lint_off UNUSEDSIGNAL
    input logic          [NUM_PORTS-1:0][BUF_W:0] wr_held,
    // verilator lint_on UNUSEDSIGNAL
    input logic          [          5:0] cwl,
    input logic          [          7:0] t_wtr_l,
    input logic          [          7:0] t_rtw,
    input logic          [          7:0] t_rtrs,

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

    output logic                    mode_write,
    output logic       [RANK_W-1:0] cur_rank,
    output logic                    next_write,
    output logic       [RANK_W-1:0] next_rank,
    output logic                    batch_end_valid,
    output batch_end_e              batch_end_cause,
    output logic                    end_write,
    output logic       [RANK_W-1:0] end_rank,
    output logic       [NUM_PORTS-1:0] below_rate
);

  localparam int unsigned CNT_W = 7;
  localparam int unsigned DEFICIT_W = 13;
  localparam logic [DEFICIT_W-1:0] LINE = DEFICIT_W'(256);
  localparam logic [DEFICIT_W-1:0] DEFICIT_CAP = DEFICIT_W'(4096);
  localparam int unsigned SETTLE_W = 7;
  localparam int unsigned PAIRS = 2 * MAX_RANKS;

  // Index of a rank and direction pair
  function automatic logic [1:0] pair(logic [RANK_W-1:0] r, logic write);
    return {r, write};
  endfunction

  logic [  NUM_SRC-1:0][    CNT_W-1:0] rd_count;
  logic [  NUM_SRC-1:0][    CNT_W-1:0] wr_count;
  logic [  NUM_SRC-1:0][    CNT_W-1:0] quota;
  logic [  NUM_SRC-1:0][    CNT_W-1:0] quota_res;
  logic [    CNT_W-1:0]                rd_total;
  logic [    CNT_W-1:0]                wr_total;
  logic [    CNT_W-1:0]                wr_reserved;
  logic [          1:0]                wr_urgent;
  logic [          1:0]                wr_blocking;
  logic [          1:0]                rd_pressing;

  // Per rank and direction, indexed by pair()
  logic [    PAIRS-1:0]                has_work;
  logic [    PAIRS-1:0][    CNT_W-1:0] ready_count;
  logic [    PAIRS-1:0]                lead_ready;
  logic [    PAIRS-1:0]                urgent_ready;
  logic [    PAIRS-1:0]                lead_work;
  logic [NUM_PORTS-1:0][MAX_RANKS-1:0] port_other_rank;
  logic                                batch_legal;

  logic [          7:0]                batch_cas;
  logic [          7:0]                dir_cas;
  logic [          7:0]                batch_cycles;
  logic [          7:0]                wr_idle;
  logic [          1:0]                idle;
  logic [ SETTLE_W-1:0]                settle;
  logic                                first_cas;
  logic                                by_rule;
  logic [   RANK_W-1:0]                last_wr_rank;
  logic [NUM_PORTS-1:0][DEFICIT_W-1:0] deficit;

  // ==========================================================================
  // Issuable entries per source, rank and direction
  // ==========================================================================
  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      if (s < NUM_PORTS) begin
        quota[s]     = CNT_W'(port_qos[s].rd_max) + CNT_W'(port_qos[s].wr_max);
        quota_res[s] = CNT_W'(port_qos[s].wr_res);
      end else if (s == SRC_PROF) begin
        quota[s]     = CNT_W'(prof_quota);
        quota_res[s] = CNT_W'(prof_quota);
      end else begin
        quota[s]     = CNT_W'(1);
        quota_res[s] = CNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_count        <= '0;
      wr_count        <= '0;
      wr_urgent       <= '0;
      wr_blocking     <= '0;
      rd_pressing     <= '0;
      has_work        <= '0;
      ready_count     <= '0;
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
      rd_pressing <= {rd_pressing[0], |(rd_issuable & (urgent | top_class))};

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

      batch_legal <= |cur_legal;
    end
  end

  // ==========================================================================
  // Totals capped per source
  // ==========================================================================
  // Toward the low watermark a source's writes count only up to its
  // reservation, so one port's slow writes cannot hold write mode.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_total    <= '0;
      wr_total    <= '0;
      wr_reserved <= '0;
    end else begin
      logic [CNT_W-1:0] rd_sum;
      logic [CNT_W-1:0] wr_sum;
      logic [CNT_W-1:0] res_sum;
      rd_sum  = '0;
      wr_sum  = '0;
      res_sum = '0;
      for (int s = 0; s < NUM_SRC; s++) begin
        rd_sum  = rd_sum + ((rd_count[s] > quota[s]) ? quota[s] : rd_count[s]);
        wr_sum  = wr_sum + ((wr_count[s] > quota[s]) ? quota[s] : wr_count[s]);
        res_sum = res_sum + ((wr_count[s] > quota_res[s]) ? quota_res[s] : wr_count[s]);
      end
      rd_total    <= rd_sum;
      wr_total    <= wr_sum;
      wr_reserved <= res_sum;
    end
  end

  // ==========================================================================
  // Guaranteed-rate deficit
  // ==========================================================================
  // A port earns its guaranteed rate only in cycles in which it has a ready
  // entry in the direction opposite to the batch, and pays one line for each
  // of its CASs.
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
  // Direction rules
  // ==========================================================================
  // A read that is urgent or of the top class holds off a switch to writes
  // until the batch has reached min_batch, so two pressing directions
  // alternate in batches instead of starving each other. The watermarks do
  // not end a batch that another exit opened until it has reached min_batch.
  logic to_write;
  logic to_read;
  logic batch_done;
  logic batch_done_pressing;
  logic mark_ok;

  // CASs of the batch and of the direction, counting the one on the DFI
  // this cycle. The pressing rules count the direction, so that rank
  // switches inside it cannot hold off a turn for an urgent entry.
  logic [8:0] batch_count;
  logic [8:0] dir_count;

  assign batch_count = 9'(batch_cas) + 9'(cas_issued);
  assign dir_count   = 9'(dir_cas) + 9'(cas_issued);

  always_comb begin
    logic low_mark;
    batch_done = (dir_count >= 9'(min_batch));
    mark_ok = by_rule || (batch_count >= 9'(min_batch));
    low_mark = mark_ok && (wr_reserved <= CNT_W'(wm_low)) && (rd_total != '0) &&
        !wr_urgent[1] && !wr_blocking[1];

    to_write = (wr_total != '0) && ((rd_total == '0) ||
        ((batch_done || !rd_pressing[1]) &&
         ((mark_ok && (wr_total >= CNT_W'(wm_high))) || wr_urgent[1] || wr_blocking[1])));
    batch_done_pressing = batch_done && rd_pressing[1];
    to_read = low_mark || ((wr_total == '0) && (wr_idle >= wr_idle_exit)) || batch_done_pressing;
  end

  // ==========================================================================
  // Batch exits
  // ==========================================================================
  logic                       other_rank;
  logic                       rd_rank;
  logic                       wr_rank;
  logic                       end_valid;
  batch_end_e                 end_cause;
  logic                       end_rule;
  logic                       settled;
  logic                       idle_pick_valid;
  logic       [          1:0] idle_pick;
  logic       [MAX_RANKS-1:0] guar_ranks;
  logic       [   RANK_W-1:0] guar_first;
  logic       [   RANK_W-1:0] guar_rank;

  // Reads go first to the rank written least recently, writes stay on the
  // rank of the batch when it has writes.
  always_comb begin
    other_rank = ~cur_rank;
    rd_rank = has_work[pair(~last_wr_rank, 1'b0)] ? ~last_wr_rank : last_wr_rank;
    wr_rank = has_work[pair(cur_rank, 1'b1)] ? cur_rank : other_rank;
    settled = (settle == '0);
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
  // from the rank written least recently. A direction set by a rule is not
  // reversed before the first CAS of its batch.
  always_comb begin
    logic [CNT_W-1:0] best;
    logic [      1:0] order[4];
    order[0] = pair(~last_wr_rank, 1'b0);
    order[1] = pair(last_wr_rank, 1'b0);
    order[2] = pair(~last_wr_rank, 1'b1);
    order[3] = pair(last_wr_rank, 1'b1);
    best = '0;
    idle_pick = '0;
    idle_pick_valid = 1'b0;
    for (int k = 0; k < 4; k++) begin
      logic allowed;
      allowed = (order[k] != pair(cur_rank, mode_write)) &&
          (first_cas || !by_rule || (order[k][0] == mode_write));
      if (allowed && (ready_count[order[k]] > best)) begin
        best = ready_count[order[k]];
        idle_pick = order[k];
        idle_pick_valid = 1'b1;
      end
    end
  end

  always_comb begin
    logic              lead_other_dir;
    logic [RANK_W-1:0] lead_rank;
    logic              guar_exit;

    end_valid = 1'b0;
    end_cause = BATCH_END_NONE;
    end_write = mode_write;
    end_rank = cur_rank;
    end_rule = 1'b0;

    lead_other_dir = lead_work[pair(1'b0, !mode_write)] || lead_work[pair(1'b1, !mode_write)];
    lead_rank = lead_work[pair(cur_rank, !mode_write)] ? cur_rank : other_rank;

    guar_exit = settled && (batch_cycles >= guar_floor) && (guar_ranks != '0);

    if (!mode_write && to_write) begin
      end_valid = 1'b1;
      end_write = 1'b1;
      end_rule  = 1'b1;
      end_rank  = wr_rank;
      if (rd_total == '0) begin
        end_cause = BATCH_END_NO_READ;
      end else if (wr_urgent[1]) begin
        end_cause = BATCH_END_WR_URGENT;
        end_rank  = lead_other_dir ? lead_rank : wr_rank;
      end else if (wr_blocking[1]) begin
        end_cause = BATCH_END_WR_BLOCKING;
        end_rank  = lead_other_dir ? lead_rank : wr_rank;
      end else begin
        end_cause = BATCH_END_WM_HIGH;
      end
    end else if (mode_write && to_read) begin
      end_valid = 1'b1;
      end_write = 1'b0;
      end_rule  = 1'b1;
      end_rank  = rd_rank;
      if (batch_done_pressing) begin
        end_cause = BATCH_END_PRESSING;
        end_rank  = lead_other_dir ? lead_rank : rd_rank;
      end else if (wr_total == '0) begin
        end_cause = BATCH_END_WR_IDLE;
      end else begin
        end_cause = BATCH_END_WM_LOW;
      end
    end else if ((urgent_ready[pair(
            other_rank, mode_write
        )] && !urgent_ready[pair(
            cur_rank, mode_write
        )]) || (lead_ready[pair(
            other_rank, mode_write
        )] && !lead_ready[pair(
            cur_rank, mode_write
        )])) begin
      end_valid = 1'b1;
      end_rank  = other_rank;
      end_cause = BATCH_END_PRESSING;
    end else if (!has_work[pair(
            cur_rank, mode_write
        )] && has_work[pair(
            other_rank, mode_write
        )]) begin
      end_valid = 1'b1;
      end_rank  = other_rank;
      end_cause = BATCH_END_EMPTY;
    end else if ((rank_batch != '0) && (batch_count >= 9'(rank_batch)) && has_work[pair(
            other_rank, mode_write
        )]) begin
      end_valid = 1'b1;
      end_rank  = other_rank;
      end_cause = BATCH_END_LENGTH;
    end else if (guar_exit) begin
      end_valid = 1'b1;
      end_write = !mode_write;
      end_rank  = guar_rank;
      end_cause = BATCH_END_GUAR;
    end else if (settled && (idle == 2'd2) && idle_pick_valid) begin
      end_valid = 1'b1;
      end_write = idle_pick[0];
      end_rank  = idle_pick[1];
      end_cause = BATCH_END_IDLE;
    end
  end

  assign batch_end_valid = end_valid;
  assign batch_end_cause = end_cause;

  // ==========================================================================
  // Next batch
  // ==========================================================================
  // The batch the exits will most likely choose next, for row preparation
  // and admission. A pressing entry outside the batch names it; otherwise
  // the direction turns when the watermarks or an empty other rank say so.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_write <= 1'b1;
      next_rank  <= '0;
    end else begin
      logic turn;
      if (mode_write) begin
        turn = !has_work[pair(other_rank, 1'b1)] ||
            (wr_reserved <= CNT_W'(wm_low) + ready_count[pair(cur_rank, 1'b1)]);
      end else begin
        turn = !has_work[pair(other_rank, 1'b0)] || (wr_total >= CNT_W'(wm_high));
      end

      if (lead_work[pair(other_rank, mode_write)]) begin
        next_write <= mode_write;
        next_rank  <= other_rank;
      end else if (lead_work[pair(1'b0, !mode_write)] || lead_work[pair(1'b1, !mode_write)]) begin
        next_write <= !mode_write;
        next_rank  <= lead_work[pair(cur_rank, !mode_write)] ? cur_rank : other_rank;
      end else if (guar_ranks != '0) begin
        next_write <= !mode_write;
        next_rank  <= guar_rank;
      end else if (turn) begin
        next_write <= !mode_write;
        next_rank  <= mode_write ? rd_rank : wr_rank;
      end else begin
        next_write <= mode_write;
        next_rank  <= other_rank;
      end
    end
  end

  // ==========================================================================
  // Batch state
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
      mode_write   <= 1'b0;
      cur_rank     <= '0;
      batch_cas    <= '0;
      dir_cas      <= '0;
      batch_cycles <= '0;
      wr_idle      <= '0;
      idle         <= '0;
      settle       <= '0;
      first_cas    <= 1'b0;
      by_rule      <= 1'b1;
      last_wr_rank <= '0;
    end else begin
      if (end_valid) begin
        mode_write   <= end_write;
        cur_rank     <= end_rank;
        batch_cas    <= '0;
        batch_cycles <= '0;
        idle         <= '0;
        if (end_write != mode_write) begin
          dir_cas <= '0;
        end else if (cas_issued && (dir_cas != '1)) begin
          dir_cas <= dir_cas + 8'd1;
        end
        settle    <= settle_load;
        first_cas <= 1'b0;
        by_rule   <= end_rule || ((end_write == mode_write) && by_rule);
      end else begin
        if (cas_issued && (batch_cas != '1)) begin
          batch_cas <= batch_cas + 8'd1;
        end
        if (cas_issued && (dir_cas != '1)) begin
          dir_cas <= dir_cas + 8'd1;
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
        last_wr_rank <= cas_rank;
      end

      if (!mode_write || (wr_total != '0)) begin
        wr_idle <= '0;
      end else if (wr_idle != '1) begin
        wr_idle <= wr_idle + 8'd1;
      end
    end
  end

endmodule
