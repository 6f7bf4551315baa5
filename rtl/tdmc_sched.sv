// ============================================================================
// tdmc_sched.sv : 48-entry reordering command scheduler
// ============================================================================
module tdmc_sched
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES,
    parameter int unsigned RANKS   = MAX_RANKS,
    // verilator lint_off UNUSEDPARAM
    // Kept for the top-level parameter list. Entries carry flat bank
    // indices, so the bank count per rank does not change the logic here.
    parameter int unsigned BANKS   = BANKS_PER_RANK
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
           tdmc_cfg_if.unit                       csr,
           tdmc_queue_if.sched                    queue,
           tdmc_bank_if.sched                     bank,
           tdmc_cmd_if.sched                      cmd,
           tdmc_maint_if.sched                    maint_ref,
           tdmc_maint_if.sched                    maint_init,
           tdmc_rd_result_if.sink                 rd_result,
    output logic                  [MAX_RANKS-1:0] rank_pending,
    output logic                                  bus_idle,
    input  logic [NUM_PORTS-1:0][BUF_W:0]         wr_held,
    output batch_hint_t                           batch_hint
);

  localparam int unsigned DRAIN_W = 8;

  // Urgent entries share the top key value so that age alone orders them.
  // The other entries rank by class.
  localparam int unsigned KEY_W = CLASS_W + 1;
  localparam logic [KEY_W-1:0] KEY_URGENT = {1'b1, {CLASS_W{1'b0}}};

  localparam int unsigned GROUP_W = 3;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  // The batch, rank and threshold compares feed the bank owner flops and
  // leave no time for the wiring from the register file, so the fields are
  // registered here. A write takes effect in the scheduler one cycle after
  // it reaches the register file.
  // verilator lint_off UNUSEDSIGNAL
  // The fields of other units are removed by synthesis
  cfg_t cfg_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    cfg_q <= csr.cfg;
  end

  // ==========================================================================
  // Entry state
  // ==========================================================================
  entry_t     [  ENTRIES-1:0]                  entry;
  logic       [  ENTRIES-1:0]                  valid;
  logic       [  ENTRIES-1:0]                  ready;
  logic       [  ENTRIES-1:0]                  pred_wait;
  logic       [  ENTRIES-1:0]                  waiting;
  logic       [  ENTRIES-1:0]                  want_read;
  logic       [  ENTRIES-1:0]                  want_write;
  logic       [  ENTRIES-1:0]                  rmw_read;
  logic       [  ENTRIES-1:0]                  urgent;
  logic       [  ENTRIES-1:0][    CLASS_W-1:0] cls;
  logic       [  ENTRIES-1:0]                  blocks_read;
  logic       [  ENTRIES-1:0][FLAT_BANK_W-1:0] entry_bank;
  logic       [  ENTRIES-1:0]                  row_open;
  logic       [  ENTRIES-1:0]                  row_hit;
  logic       [  ENTRIES-1:0]                  final_cas;
  logic       [  ENTRIES-1:0]                  cancel;
  logic       [  ENTRIES-1:0]                  cas_picked;
  logic       [  ENTRIES-1:0]                  inherit_urgent;
  logic       [  ENTRIES-1:0][    CLASS_W-1:0] inherit_cls;
  logic       [  ENTRIES-1:0]                  inherit_read;
  logic       [  ENTRIES-1:0][    ENTRIES-1:0] older;

  logic       [          1:0]                  retire_valid;
  logic       [          1:0][    ENTRY_W-1:0] retire_idx;
  logic                                        insert_pred_valid;
  logic                                        mode_write;
  logic       [   RANK_W-1:0]                  cur_rank;
  logic                                        next_write;
  logic       [   RANK_W-1:0]                  next_rank;
  logic                                        batch_end_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the coverage points and the bound checker only
  batch_end_e                                  batch_end_cause;
  // verilator lint_on UNUSEDSIGNAL
  logic                                        end_write;
  logic       [   RANK_W-1:0]                  end_rank;
  logic       [NUM_PORTS-1:0]                  below_rate;
  logic       [MAX_RANKS-1:0]                  rank_block;
  logic       [MAX_RANKS-1:0]                  ref_close;
  logic       [MAX_RANKS-1:0]                  mode_block;

  always_comb begin
    insert_pred_valid = queue.insert_entry.pred_valid;
    for (int k = 0; k < 2; k++) begin
      if (retire_valid[k] && (retire_idx[k] == queue.insert_entry.pred)) begin
        insert_pred_valid = 1'b0;
      end
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    logic insert_en;
    logic result_en;

    assign insert_en = queue.insert_valid && (queue.insert_idx == ENTRY_W'(i));
    assign result_en = rd_result.valid && (rd_result.info.tag.entry == ENTRY_W'(i)) &&
        ((rd_result.info.tag.op == OP_PWRITE) || (rd_result.info.tag.op == OP_SCRUB));

    tdmc_sched_entry u_entry (
        .clk              (clk),
        .rst_n            (rst_n),
        .insert_en        (insert_en),
        .insert_entry     (queue.insert_entry),
        .insert_pred_valid(insert_pred_valid),
        .retire_valid     (retire_valid),
        .retire_idx       (retire_idx),
        .cas_picked       (cas_picked[i]),
        .result_en        (result_en),
        .result_status    (rd_result.info.status),
        .age_thresh       (cfg_q.sched.age_thresh),
        .escal_time       (cfg_q.sched.escal_time),
        .rank_blocked     (rank_block[entry[i].addr.rank]),
        .inherit_urgent   (inherit_urgent[i]),
        .inherit_cls      (inherit_cls[i]),
        .inherit_read     (inherit_read[i]),
        .bank_open        (bank.open),
        .bank_row         (bank.open_row),
        .valid            (valid[i]),
        .entry            (entry[i]),
        .ready            (ready[i]),
        .pred_wait        (pred_wait[i]),
        .waiting          (waiting[i]),
        .want_read        (want_read[i]),
        .want_write       (want_write[i]),
        .rmw_read         (rmw_read[i]),
        .urgent           (urgent[i]),
        .cls              (cls[i]),
        .blocks_read      (blocks_read[i]),
        .bank             (entry_bank[i]),
        .row_open         (row_open[i]),
        .row_hit          (row_hit[i]),
        .final_cas        (final_cas[i]),
        .cancel           (cancel[i])
    );
  end

  tdmc_age_matrix #(
      .ENTRIES(ENTRIES)
  ) u_age (
      .clk         (clk),
      .rst_n       (rst_n),
      .insert_valid(queue.insert_valid),
      .insert_idx  (queue.insert_idx),
      .older       (older)
  );

  // ==========================================================================
  // Priority inheritance along the chain
  // ==========================================================================
  // Every entry waiting on entry x lends x its class and urgency. The result
  // is registered, so a longer chain passes it on one link per cycle.
  logic [ENTRIES-1:0][ENTRIES-1:0] waits_on;
  logic [CLASS_TOP:1][ENTRIES-1:0] cls_at_least;

  always_comb begin
    for (int level = 1; level <= CLASS_TOP; level++) begin
      for (int y = 0; y < ENTRIES; y++) begin
        cls_at_least[level][y] = (cls[y] >= CLASS_W'(level));
      end
    end
  end

  for (genvar x = 0; x < ENTRIES; x++) begin : g_inherit
    logic [CLASS_TOP:1] lent;

    for (genvar y = 0; y < ENTRIES; y++) begin : g_succ
      assign waits_on[x][y] = pred_wait[y] && (entry[y].pred == ENTRY_W'(x));
    end

    for (genvar level = 1; level <= CLASS_TOP; level++) begin : g_level
      assign lent[level] = |(waits_on[x] & cls_at_least[level]);
    end

    assign inherit_urgent[x] = |(waits_on[x] & urgent);
    assign inherit_read[x]   = |(waits_on[x] & (want_read | blocks_read));

    always_comb begin
      inherit_cls[x] = '0;
      for (int level = 1; level <= CLASS_TOP; level++) begin
        if (lent[level]) begin
          inherit_cls[x] = CLASS_W'(level);
        end
      end
    end
  end

  // ==========================================================================
  // Stage 1: eligibility
  // ==========================================================================
  logic [ENTRIES-1:0]              s1_cas;
  logic [ENTRIES-1:0]              s1_act;
  logic [ENTRIES-1:0]              s1_pre;
  logic [ENTRIES-1:0]              s1_write;
  logic [ENTRIES-1:0][  KEY_W-1:0] s1_key;
  logic [ENTRIES-1:0][GROUP_W-1:0] s1_group;
  logic [ENTRIES-1:0]              s1_ap;
  logic [ENTRIES-1:0]              s1_final;
  logic [ENTRIES-1:0]              s1_close_read;

  logic [ENTRIES-1:0][  KEY_W-1:0] key;
  logic [ENTRIES-1:0]              pressing;
  logic [ENTRIES-1:0]              owed;
  logic [ENTRIES-1:0]              cas_ready;
  logic [ENTRIES-1:0]              pre_need;
  logic [ENTRIES-1:0]              act_need;
  logic [ENTRIES-1:0]              in_cur;
  logic [ENTRIES-1:0]              in_next;
  logic [ENTRIES-1:0]              auto_pre;
  logic [ENTRIES-1:0]              cur_legal;
  logic [ENTRIES-1:0]              close_read;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic entry_write;
      entry_write = want_write[i];
      key[i] = urgent[i] ? KEY_URGENT : {1'b0, cls[i]};
      pressing[i] = urgent[i] || (cls[i] == CLASS_W'(CLASS_TOP));
      owed[i] = (entry[i].src < SRC_W'(NUM_PORTS)) &&
          below_rate[entry[i].src[$clog2(NUM_PORTS)-1:0]];
      cas_ready[i] = ready[i] && row_hit[i];
      pre_need[i] = ready[i] && row_open[i] && !row_hit[i];
      act_need[i] = ready[i] && !row_open[i];
      in_cur[i] = ready[i] && (entry_write == mode_write) && (entry[i].addr.rank == cur_rank);
      in_next[i] = ready[i] && (entry_write == next_write) && (entry[i].addr.rank == next_rank);
    end
  end

  // ==========================================================================
  // Bank owners
  // ==========================================================================
  logic [  ENTRIES-1:0]              lose;
  logic [  ENTRIES-1:0]              act_elig;
  logic [  ENTRIES-1:0]              pre_elig;
  logic [  ENTRIES-1:0]              cas_withheld;
  logic [  ENTRIES-1:0]              other_hit;
  logic [  ENTRIES-1:0]              other_cand;
  logic [  ENTRIES-1:0]              row_held;
  logic [  ENTRIES-1:0][GROUP_W-1:0] owner_group;
  logic [  ENTRIES-1:0]              act_picked;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only
  logic [  ENTRIES-1:0]              owns;
  logic [  ENTRIES-1:0]              owner_pressed;
  logic [  ENTRIES-1:0]              owner_member;
  logic [  ENTRIES-1:0]              owner_current;
  logic [NUM_BANKS-1:0]              owner_valid;
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] owner_idx;
  logic [NUM_BANKS-1:0]              owner_hold;
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Row runs and page policy
  // ==========================================================================
  logic [NUM_BANKS-1:0]              bank_kept;
  logic [NUM_BANKS-1:0]              bank_kept_after;
  logic [NUM_BANKS-1:0]              bank_run_over;
  logic [NUM_BANKS-1:0]              bank_run_ending;
  logic [NUM_BANKS-1:0]              bank_idle_over;
  logic [NUM_BANKS-1:0]              bank_hit;
  logic [NUM_BANKS-1:0]              idle_close;
  logic [NUM_BANKS-1:0]              s1_close;

  tdmc_sched_rows u_rows (
      .clk       (clk),
      .rst_n     (rst_n),
      .row_idle  (cfg_q.sched.row_idle),
      .row_run   (cfg_q.sched.row_run),
      .page_idle (cfg_q.sched.page_idle),
      .cur_rank  (cur_rank),
      .bank_open (bank.open),
      .act_valid (cmd.act.valid),
      .act_bank  (flat_bank(cmd.act.rank, cmd.act.bg, cmd.act.ba)),
      .cas_valid (cmd.cas.valid),
      .cas_bank  (flat_bank(cmd.cas.rank, cmd.cas.bg, cmd.cas.ba)),
      .kept      (bank_kept),
      .kept_after(bank_kept_after),
      .run_over  (bank_run_over),
      .run_ending(bank_run_ending),
      .idle_over (bank_idle_over)
  );

  // Every queued entry counts as a hit, whether or not it can issue
  always_comb begin
    bank_hit = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (row_hit[i]) begin
        bank_hit[entry_bank[i]] = 1'b1;
      end
    end
  end

  // Adaptive policy: a CAS auto-precharges only when no other entry hits its
  // row and either another entry of an owner group waits for the bank or
  // PAGE_IDLE is 0, and never inside a protected run. With no other hit, that
  // entry owns the bank once the CAS has issued. The idle close is a PRE of
  // no entry.
  // Under the closed policy a CAS to a row that another entry holds the bank
  // for leaves the row open, because that owner has not yet issued its CAS.
  always_comb begin
    logic adaptive;
    adaptive = (cfg_q.sched.page_policy == PAGE_ADAPTIVE);
    for (int i = 0; i < ENTRIES; i++) begin
      case (cfg_q.sched.page_policy)
        PAGE_CLOSED: auto_pre[i] = !row_held[i];
        PAGE_ADAPTIVE:
        auto_pre[i] = !other_hit[i] && !rmw_read[i] && !bank_kept_after[entry_bank[i]] &&
            (other_cand[i] || (cfg_q.sched.page_idle == '0));
        default: auto_pre[i] = 1'b0;
      endcase
    end
    idle_close = adaptive ? (bank_idle_over & ~bank_kept & ~bank_hit) : '0;
  end

  tdmc_sched_owner #(
      .ENTRIES(ENTRIES),
      .GROUP_W(GROUP_W)
  ) u_owner (
      .clk            (clk),
      .rst_n          (rst_n),
      .ready          (ready),
      .waiting        (waiting),
      .urgent         (urgent),
      .pressing       (pressing),
      .in_cur         (in_cur),
      .in_next        (in_next),
      .owed           (owed),
      .row_hit        (row_hit),
      .act_need       (act_need),
      .pre_need       (pre_need),
      .entry_bank     (entry_bank),
      .older          (older),
      .bank_kept      (bank_kept),
      .bank_run_over  (bank_run_over),
      .bank_run_ending(bank_run_ending),
      .act_picked     (act_picked),
      .rmw_picked     (cas_picked & rmw_read & pressing),
      .owns           (owns),
      .lose           (lose),
      .act_elig       (act_elig),
      .pre_elig       (pre_elig),
      .cas_withheld   (cas_withheld),
      .other_hit      (other_hit),
      .other_cand     (other_cand),
      .row_held       (row_held),
      .group          (owner_group),
      .pressed        (owner_pressed),
      .member         (owner_member),
      .current        (owner_current),
      .owner_valid    (owner_valid),
      .owner_idx      (owner_idx),
      .owner_hold     (owner_hold)
  );

  // Ranks closed by the refresh unit alone
  assign ref_close = maint_ref.close & ~maint_init.close & ~maint_init.block;

  // A pressing read whose row was opened for it may still issue on a rank
  // closing for maintenance, while its bank cannot yet be precharged. Its
  // CAS then delays the precharge by at most AL + tRTP.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      close_read[i] = cas_ready[i] && pressing[i] && want_read[i] && owns[i] &&
          owner_hold[entry_bank[i]] && ref_close[entry[i].addr.rank] &&
          !bank.pre_ok[entry_bank[i]];
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      cur_legal[i] = cas_ready[i] && in_cur[i] &&
          (!rank_block[entry[i].addr.rank] || close_read[i]) &&
          (want_write[i] ? bank.wr_ok[entry_bank[i]] : bank.rd_ok[entry_bank[i]]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_cas   <= '0;
      s1_act   <= '0;
      s1_pre   <= '0;
      s1_write <= '0;
      s1_key   <= '0;
      s1_group <= '0;
      s1_ap    <= '0;
      s1_final <= '0;
      s1_close <= '0;
      s1_close_read <= '0;
    end else begin
      s1_cas   <= cas_ready & ~cas_withheld;
      s1_act   <= act_elig;
      s1_pre   <= pre_elig;
      s1_write <= want_write;
      s1_key   <= key;
      s1_group <= owner_group;
      s1_ap    <= auto_pre;
      s1_final <= final_cas;
      s1_close <= idle_close;
      s1_close_read <= close_read;
    end
  end

  // ==========================================================================
  // Read/write mode
  // ==========================================================================
  logic [ENTRIES-1:0]             rd_issuable;
  logic [ENTRIES-1:0]             wr_issuable;
  logic [ENTRIES-1:0][ SRC_W-1:0] entry_src;
  logic [ENTRIES-1:0]             top_class;
  logic [ENTRIES-1:0][RANK_W-1:0] entry_rank;
  logic [ENTRIES-1:0]             hit_ready;

  // A rank closing with a pressing read still to issue on a held row keeps
  // its batch until that read has gone
  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      logic close_work;
      close_work = 1'b0;
      for (int i = 0; i < ENTRIES; i++) begin
        close_work = close_work || (close_read[i] && (entry[i].addr.rank == RANK_W'(r)));
      end
      mode_block[r] = rank_block[r] && !close_work;
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      rd_issuable[i] = ready[i] && want_read[i];
      wr_issuable[i] = ready[i] && want_write[i];
      entry_src[i]   = entry[i].src;
      top_class[i]   = (cls[i] == CLASS_W'(CLASS_TOP));
      entry_rank[i]  = entry[i].addr.rank;
      hit_ready[i]   = ready[i] && row_hit[i];
    end
  end

  tdmc_sched_mode #(
      .ENTRIES(ENTRIES)
  ) u_mode (
      .clk            (clk),
      .rst_n          (rst_n),
      .wm_high        (cfg_q.sched.wm_high),
      .wm_low         (cfg_q.sched.wm_low),
      .min_batch      (cfg_q.sched.min_batch),
      .wr_idle_exit   (cfg_q.sched.wr_idle_exit),
      .rank_batch     (cfg_q.sched.rank_batch),
      .guar_floor     (cfg_q.sched.guar_floor),
      .sched_phase    (cfg_q.sched.sched_phase),
      .two_ranks      ((RANKS > 1) && cfg_q.geom.two_ranks),
      .port_qos       (cfg_q.port_qos),
      .wr_held        (wr_held),
      .prof_quota     (cfg_q.misc.prof_quota),
      .cwl            (cfg_q.timing.cwl),
      .t_wtr_l        (cfg_q.timing.t_wtr_l),
      .t_rtw          (cfg_q.timing.t_rtw),
      .t_rtrs         (cfg_q.timing.t_rtrs),
      .valid          (valid),
      .older          (older),
      .bank           (entry_bank),
      .rd_issuable    (rd_issuable),
      .wr_issuable    (wr_issuable),
      .hit_ready      (hit_ready),
      .src            (entry_src),
      .rank           (entry_rank),
      .urgent         (urgent),
      .top_class      (top_class),
      .blocks_read    (blocks_read),
      .cur_legal      (cur_legal),
      .rank_block     (mode_block),
      .cas_issued     (cmd.cas.valid),
      .cas_write      (cmd.cas.write),
      .cas_rank       (cmd.cas.rank),
      .cas_src        (cmd.cas.tag.src),
      .mode_write     (mode_write),
      .cur_rank       (cur_rank),
      .next_write     (next_write),
      .next_rank      (next_rank),
      .batch_end_valid(batch_end_valid),
      .batch_end_cause(batch_end_cause),
      .end_write      (end_write),
      .end_rank       (end_rank),
      .below_rate     (below_rate)
  );

  // ==========================================================================
  // Maintenance
  // ==========================================================================
  logic                  prea_sel;
  logic     [RANK_W-1:0] prea_rank;
  logic                  mnt_sel;
  mnt_cmd_t              mnt_sel_cmd;

  tdmc_sched_maint #(
      .ENTRIES(ENTRIES),
      .RANKS  (RANKS)
  ) u_maint (
      .clk         (clk),
      .rst_n       (rst_n),
      .maint_init  (maint_init),
      .maint_ref   (maint_ref),
      .bank_open   (bank.open),
      .prea_ok     (bank.prea_ok),
      .mnt_ok      (bank.mnt_ok),
      .act_now     (cmd.act.valid),
      .act_rank    (cmd.act.rank),
      .entry_valid (valid),
      .entry_rank  (entry_rank),
      .entry_top   (top_class),
      .rank_block  (rank_block),
      .prea_sel    (prea_sel),
      .prea_rank   (prea_rank),
      .mnt_sel     (mnt_sel),
      .mnt_sel_cmd (mnt_sel_cmd),
      .rank_pending(rank_pending)
  );

  // ==========================================================================
  // Stage 2: selection and command issue
  // ==========================================================================
  act_cmd_t act_q;
  pre_cmd_t pre_q;
  cas_cmd_t cas_q;
  mnt_cmd_t mnt_q;
  logic     cas_retire;

  tdmc_sched_pick #(
      .ENTRIES(ENTRIES),
      .KEY_W  (KEY_W),
      .GROUP_W(GROUP_W)
  ) u_pick (
      .clk          (clk),
      .rst_n        (rst_n),
      .s1_cas       (s1_cas),
      .s1_act       (s1_act),
      .s1_pre       (s1_pre),
      .s1_write     (s1_write),
      .s1_key       (s1_key),
      .s1_group     (s1_group),
      .s1_ap        (s1_ap),
      .s1_final     (s1_final),
      .s1_close_read(s1_close_read),
      .s1_close     (s1_close),
      .entry        (entry),
      .older        (older),
      .lose         (lose),
      .act_ok       (bank.act_ok),
      .pre_ok       (bank.pre_ok),
      .rd_ok        (bank.rd_ok),
      .wr_ok        (bank.wr_ok),
      .mode_write   (mode_write),
      .cur_rank     (cur_rank),
      .batch_end    (batch_end_valid),
      .end_write    (end_write),
      .end_rank     (end_rank),
      .rank_block   (rank_block),
      .rank_close   (ref_close),
      .prea_sel     (prea_sel),
      .prea_rank    (prea_rank),
      .mnt_sel      (mnt_sel),
      .mnt_sel_cmd  (mnt_sel_cmd),
      .cas_picked   (cas_picked),
      .act_picked   (act_picked),
      .act_q        (act_q),
      .pre_q        (pre_q),
      .cas_q        (cas_q),
      .mnt_q        (mnt_q),
      .retire_valid (cas_retire)
  );

  assign cmd.act = act_q;
  assign cmd.pre = pre_q;
  assign cmd.cas = cas_q;
  assign cmd.mnt = mnt_q;

  // ==========================================================================
  // Final events
  // ==========================================================================
  logic               cancel_valid;
  logic [ENTRY_W-1:0] cancel_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_valid <= 1'b0;
      cancel_idx   <= '0;
    end else begin
      cancel_valid <= |cancel;
      cancel_idx   <= rd_result.info.tag.entry;
    end
  end

  assign retire_valid[0] = cas_retire;
  assign retire_idx[0] = cas_q.tag.entry;
  assign retire_valid[1] = cancel_valid;
  assign retire_idx[1] = cancel_idx;
  assign queue.retire_valid = retire_valid;
  assign queue.retire_idx = retire_idx;

  // ==========================================================================
  // Batch hint for admission
  // ==========================================================================
  assign batch_hint = '{
          cur_write: mode_write,
          cur_rank: cur_rank,
          next_write: next_write,
          next_rank: next_rank
      };

  // ==========================================================================
  // Bus idle for PHY handshakes
  // ==========================================================================
  // Read data returns after trddata_en plus an unknown PHY latency, so the
  // drain time after the last CAS carries a fixed allowance on top of the
  // programmed latencies.
  logic [DRAIN_W-1:0] drain;
  logic [DRAIN_W-1:0] drain_load;
  logic               cas_work;
  logic [ENTRIES-1:0] live_work;

  always_comb begin
    logic [9:0] latency_sum;
    latency_sum = 10'(cfg_q.timing.cl) + 10'(cfg_q.timing.cwl) + 10'(cfg_q.timing.al) +
        10'(cfg_q.dfi.tphy_wrlat) + 10'(cfg_q.dfi.tphy_wrdata) +
        10'(cfg_q.dfi.trddata_en) + 10'd8;
    drain_load = DRAIN_W'(latency_sum >> 2) + DRAIN_W'(16);

    for (int i = 0; i < ENTRIES; i++) begin
      live_work[i] = (ready[i] && !rank_block[entry[i].addr.rank]) || close_read[i] || waiting[i];
    end
    cas_work = |live_work;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain    <= '0;
      bus_idle <= 1'b0;
    end else begin
      if (cmd.cas.valid) begin
        drain <= drain_load;
      end else if (drain != '0) begin
        drain <= drain - DRAIN_W'(1);
      end
      bus_idle <= !cas_work && !cmd.cas.valid && (drain == '0);
    end
  end

endmodule
