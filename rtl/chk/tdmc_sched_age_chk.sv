// ============================================================================
// tdmc_sched_age_chk.sv : scheduler age cap and its invariants
// ============================================================================
module tdmc_sched_age_chk
  import tdmc_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// The checker observes a subset of the configuration and command fields.
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    input logic                                  insert_valid,
    input logic     [  ENTRY_W-1:0]              insert_idx,
    input logic     [  ENTRIES-1:0]              valid,
    input logic     [  ENTRIES-1:0]              waiting,
    input logic     [  ENTRIES-1:0]              urgent,
    input entry_t   [  ENTRIES-1:0]              entry,
    input logic     [  ENTRIES-1:0][ENTRIES-1:0] older,
    input cas_cmd_t                              cas,
    input logic                                  result_valid,
    input rd_info_t                              result_info,
    input logic     [MAX_RANKS-1:0]              rank_block
);
  // verilator lint_on UNUSEDSIGNAL

  localparam int unsigned WAIT_W = 20;
  localparam int unsigned MERGE_W = 8;

  typedef logic [WAIT_W-1:0] wait_t;

  function automatic wait_t larger(wait_t a, wait_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic wait_t ceil4(wait_t nck);
    return (nck + wait_t'(3)) >> 2;
  endfunction

  // ==========================================================================
  // Merge latency
  // ==========================================================================
  // The cap takes the longest merge read seen so far, from the read CAS of
  // an RMW or scrub to its result, in place of the PHY's read latency limit,
  // which the controller is not told.
  logic [ENTRIES-1:0][MERGE_W-1:0] merge_cycles;
  logic [ENTRIES-1:0]              merge_open;
  logic [MERGE_W-1:0]              merge_max;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_cycles <= '0;
      merge_open   <= '0;
      merge_max    <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (cas.valid && !cas.write && (cas.tag.entry == ENTRY_W'(i)) &&
            (cas.tag.op inside {OP_PWRITE, OP_SCRUB})) begin
          merge_open[i]   <= 1'b1;
          merge_cycles[i] <= '0;
        end else if (result_valid && (result_info.tag.entry == ENTRY_W'(i)) && merge_open[i]) begin
          merge_open[i] <= 1'b0;
          if (merge_cycles[i] + MERGE_W'(1) > merge_max) begin
            merge_max <= merge_cycles[i] + MERGE_W'(1);
          end
        end else if (merge_open[i] && (merge_cycles[i] != '1)) begin
          merge_cycles[i] <= merge_cycles[i] + MERGE_W'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Age cap
  // ==========================================================================
  // Row change, bus turn, access slot, batch, self-refresh exit and
  // maintenance terms of the specification. The floors 13, 11, 14 and 8 nCK
  // are the spacing that the pick pipeline gives by itself.
  wait_t age_cap;

  always_comb begin
    wait_t close;
    wait_t row;
    wait_t turn;
    wait_t slot;
    wait_t batch;
    wait_t exit_time;
    wait_t sched_part;
    wait_t mnt;
    wait_t interval;
    wait_t mnt_count;
    wait_t write_end;
    write_end = wait_t'(cfg.timing.al) + wait_t'(cfg.timing.cwl) + wait_t'(4);
    close = larger(
      larger(
        wait_t'(cfg.timing.t_ras), write_end + wait_t'(cfg.timing.t_wr)
      ),
      larger(
        wait_t'(cfg.timing.al) + wait_t'(cfg.timing.t_rtp), wait_t'(13))
    );
    row = ceil4(
      close + larger(
        wait_t'(cfg.timing.t_rp), wait_t'(11)
      ) + larger(
        wait_t'(cfg.timing.t_rcd), wait_t'(14)) + wait_t'(cfg.timing.t_faw)
    );
    turn = ceil4(
      larger(
        wait_t'(cfg.timing.t_rtw), wait_t'(8)
      ) + larger(
        write_end + wait_t'(cfg.timing.t_wtr_l), wait_t'(8)) + wait_t'(2 * cfg.timing.t_rtrs)
    );
    batch = wait_t'(cfg.sched.rank_batch) * larger(ceil4(wait_t'(cfg.timing.t_ccd_l)), wait_t'(3));
    slot = (row << 1) + turn + wait_t'(merge_max) + batch + wait_t'(4);
    exit_time = ceil4(larger(wait_t'(cfg.timing.t_xs), wait_t'(cfg.timing.t_xsdll)));
    sched_part = wait_t'(cfg.sched.age_thresh) + wait_t'(3 * ENTRIES) * slot + exit_time;
    mnt = ceil4(
      larger(
        larger(
          wait_t'(cfg.timing.t_rfc), wait_t'(cfg.timing.t_zqcs)
        ),
        larger(
          wait_t'(cfg.timing.t_zqoper), wait_t'(cfg.timing.t_mod)))
    ) + row;

    // One closing maintenance command per refresh interval, and two more.
    // The checker is not synthesized, so it divides.
    interval = wait_t'(cfg.timing.t_refi) >> 2;
    mnt_count = wait_t'(2) + ((interval != '0) ? sched_part / interval : '0);
    age_cap = sched_part + mnt_count * mnt;
  end

  // ==========================================================================
  // Waiting time
  // ==========================================================================
  wait_t [ENTRIES-1:0]       wait_cycles;
  logic  [ENTRIES-1:0][11:0] thresh_seen;

  // Urgency is registered from the threshold of the entry's last cycle
  // outside a maintenance block, because it stands still while the rank is
  // blocked and AGE_THRESH may be rewritten in that time
  for (genvar i = 0; i < ENTRIES; i++) begin : g_wait
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wait_cycles[i] <= '0;
        thresh_seen[i] <= '0;
      end else if (insert_valid && (insert_idx == ENTRY_W'(i))) begin
        wait_cycles[i] <= '0;
        thresh_seen[i] <= cfg.sched.age_thresh;
      end else if (valid[i] && !rank_block[entry[i].addr.rank]) begin
        if (wait_cycles[i] != '1) begin
          wait_cycles[i] <= wait_cycles[i] + wait_t'(1);
        end
        thresh_seen[i] <= cfg.sched.age_thresh;
      end
    end
  end

  // ==========================================================================
  // Entries ahead and time at the head
  // ==========================================================================
  // The age proof splits an entry's wait at the retirements of the entries
  // ahead of it. These counts stop while any rank is blocked, as in the
  // proof harness, so that the head and every entry behind it count the
  // same cycles.
  localparam int unsigned AHEAD_W = $clog2(ENTRIES + 1);

  logic  [ENTRIES-1:0][AHEAD_W-1:0] ahead;
  wait_t [ENTRIES-1:0]              queue_cycles;
  wait_t [ENTRIES-1:0]              head_cycles;
  logic                             any_block;

  assign any_block = |rank_block;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      ahead[e] = '0;
      for (int f = 0; f < ENTRIES; f++) begin
        if ((f != e) && valid[f] && older[f][e]) begin
          ahead[e] = ahead[e] + AHEAD_W'(1);
        end
      end
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_head
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        queue_cycles[i] <= '0;
        head_cycles[i]  <= '0;
      end else if (insert_valid && (insert_idx == ENTRY_W'(i))) begin
        queue_cycles[i] <= '0;
        head_cycles[i]  <= '0;
      end else if (valid[i] && !any_block) begin
        if (queue_cycles[i] != '1) begin
          queue_cycles[i] <= queue_cycles[i] + wait_t'(1);
        end
        if ((ahead[i] == '0) && (head_cycles[i] != '1)) begin
          head_cycles[i] <= head_cycles[i] + wait_t'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Cap and invariants
  // ==========================================================================
  // RANK_BATCH 0 turns the length exit off, which puts the cap out of
  // bounds, so the cap is not checked at that setting.
  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    a_age_cap :
    assert property (@(posedge clk) disable iff (!rst_n || (cfg.sched.rank_batch == '0))
        !valid[i] || (wait_cycles[i] <= age_cap))
    else $error("entry %0d waited past the age cap", i);

    a_age_head_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        !valid[i] || (ahead[i] == '0) || (head_cycles[i] == '0))
    else $error("entry %0d has entries ahead of it after reaching the head", i);

    a_age_head_wait :
    assert property (@(posedge clk) disable iff (!rst_n) head_cycles[i] <= queue_cycles[i])
    else $error("entry %0d counts more cycles at the head than in the queue", i);

    a_age_urgent :
    assert property (@(posedge clk) disable iff (!rst_n)
        !valid[i] || (wait_cycles[i] <= wait_t'(thresh_seen[i])) || urgent[i])
    else $error("entry %0d waited past AGE_THRESH and is not urgent", i);

    a_age_merge_op :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(valid[i] && waiting[i]) || (entry[i].op inside {OP_PWRITE, OP_SCRUB}))
    else $error("entry %0d waits for a read result without a merge read", i);

    a_age_self :
    assert property (@(posedge clk) disable iff (!rst_n) !older[i][i])
    else $error("entry %0d is older than itself", i);

    for (genvar j = i + 1; j < ENTRIES; j++) begin : g_pair
      a_age_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(older[i][j] && older[j][i]) && (!(valid[i] && valid[j]) || older[i][j] || older[j][i]))
      else $error("entries %0d and %0d are not ordered by age", i, j);
    end
  end

endmodule
