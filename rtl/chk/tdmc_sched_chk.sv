// ============================================================================
// tdmc_sched_chk.sv : scheduler queue, pick and handshake assertions
// ============================================================================
module tdmc_sched_chk
  import tdmc_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// The checker observes a subset of the configuration and command fields.
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES,
    parameter int unsigned RANKS   = MAX_RANKS
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // Queue
    input logic                                insert_valid,
    input logic     [ENTRY_W-1:0]              insert_idx,
    input logic                                insert_pred_valid,
    input logic     [ENTRY_W-1:0]              insert_pred,
    input logic     [        1:0]              retire_valid,
    input logic     [        1:0][ENTRY_W-1:0] retire_idx,
    input logic     [ENTRIES-1:0]              valid,
    input logic     [ENTRIES-1:0]              pred_wait,
    input logic     [ENTRIES-1:0]              waiting,
    input entry_t   [ENTRIES-1:0]              entry,
    input logic     [ENTRIES-1:0][ENTRIES-1:0] older,
    input logic                                result_valid,
    input rd_info_t                            result_info,

    // Masks and commands
    input logic       [NUM_BANKS-1:0]       act_ok,
    input logic       [NUM_BANKS-1:0]       pre_ok,
    input logic       [NUM_BANKS-1:0]       rd_ok,
    input logic       [NUM_BANKS-1:0]       wr_ok,
    input logic       [MAX_RANKS-1:0]       prea_ok,
    input logic       [MAX_RANKS-1:0][15:0] mnt_ok,
    input act_cmd_t                         act,
    input pre_cmd_t                         pre,
    input cas_cmd_t                         cas,
    input mnt_cmd_t                         mnt,
    input logic       [MAX_RANKS-1:0]       rank_block,
    input logic                             batch_write,
    input logic       [   RANK_W-1:0]       batch_rank,
    input logic                             batch_end_valid,
    input batch_end_e                       batch_end_cause,
    input logic                             end_write,
    input logic       [   RANK_W-1:0]       end_rank,
    input logic       [NUM_PORTS-1:0]       below_rate,
    input logic       [  ENTRIES-1:0]       rd_issuable,
    input logic       [  ENTRIES-1:0]       wr_issuable,

    // Bank owners
    input logic [  ENTRIES-1:0]              ready,
    input logic [  ENTRIES-1:0]              owns,
    input logic [  ENTRIES-1:0]              owner_pressed,
    input logic [  ENTRIES-1:0]              owner_member,
    input logic [  ENTRIES-1:0]              owner_current,
    input logic [NUM_BANKS-1:0]              owner_valid,
    input logic [NUM_BANKS-1:0][ENTRY_W-1:0] owner_idx,
    input logic [NUM_BANKS-1:0]              owner_hold,
    input logic [NUM_BANKS-1:0][  ROW_W-1:0] open_row,
    input logic [NUM_BANKS-1:0]              bank_open,
    input logic [  ENTRIES-1:0]              pressing,

    // Maintenance sources
    input logic                     init_req,
    input mnt_cmd_t                 init_cmd,
    input logic                     init_gnt,
    input logic                     ref_req,
    input mnt_cmd_t                 ref_cmd,
    input logic                     ref_gnt,
    input logic     [MAX_RANKS-1:0] init_close,
    input logic     [MAX_RANKS-1:0] ref_close,
    input logic                     bus_idle
);

  localparam logic [MAX_RANKS-1:0] RANK_MASK = MAX_RANKS'((1 << RANKS) - 1);

  function automatic logic bit_at(logic [ENTRIES-1:0] vector, logic [ENTRY_W-1:0] idx);
    for (int j = 0; j < ENTRIES; j++) begin
      if (ENTRY_W'(j) == idx) begin
        return vector[j];
      end
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // History registers
  // ==========================================================================
  logic     [NUM_BANKS-1:0]       act_ok_q;
  logic     [NUM_BANKS-1:0]       pre_ok_q;
  logic     [NUM_BANKS-1:0]       rd_ok_q;
  logic     [NUM_BANKS-1:0]       wr_ok_q;
  logic     [MAX_RANKS-1:0]       prea_ok_q;
  logic     [MAX_RANKS-1:0][15:0] mnt_ok_q;
  logic     [MAX_RANKS-1:0]       block_q;
  logic     [  ENTRIES-1:0]       valid_q;
  logic                           init_req_q;
  logic                           ref_req_q;
  mnt_cmd_t                       init_cmd_q;
  mnt_cmd_t                       ref_cmd_q;
  logic     [MAX_RANKS-1:0]       init_close_q;
  logic     [MAX_RANKS-1:0]       ref_close_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_ok_q  <= '0;
      pre_ok_q  <= '0;
      rd_ok_q   <= '0;
      wr_ok_q   <= '0;
      prea_ok_q <= '0;
      mnt_ok_q  <= '0;
      block_q   <= '0;
      valid_q   <= '0;
      init_req_q   <= 1'b0;
      ref_req_q    <= 1'b0;
      init_cmd_q   <= '0;
      ref_cmd_q    <= '0;
      init_close_q <= '0;
      ref_close_q  <= '0;
    end else begin
      act_ok_q  <= act_ok;
      pre_ok_q  <= pre_ok;
      rd_ok_q   <= rd_ok;
      wr_ok_q   <= wr_ok;
      prea_ok_q <= prea_ok;
      mnt_ok_q  <= mnt_ok;
      block_q   <= rank_block;
      valid_q   <= valid;
      init_req_q   <= init_req;
      ref_req_q    <= ref_req;
      init_cmd_q   <= init_cmd;
      ref_cmd_q    <= ref_cmd;
      init_close_q <= init_close;
      ref_close_q  <= ref_close;
    end
  end

  logic [ENTRIES-1:0][ENTRIES-1:0] older_col;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        older_col[i][j] = older[j][i];
      end
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_age
    // A retire this cycle may still name the predecessor of a waiting entry
    a_pred_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        !pred_wait[i] || (retire_valid[0] && (retire_idx[0] == entry[i].pred)) ||
        (retire_valid[1] && (retire_idx[1] == entry[i].pred)) ||
        ((entry[i].pred < ENTRY_W'(ENTRIES)) && (entry[i].pred != ENTRY_W'(i)) &&
         bit_at(
        valid, entry[i].pred
    ) && bit_at(
        older_col[i], entry[i].pred
    )))
    else $error("entry %0d waits on an invalid or younger entry", i);
  end

  // ==========================================================================
  // Insert, retire and read results
  // ==========================================================================
  a_insert_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !insert_valid || ((insert_idx < ENTRY_W'(ENTRIES)) && !bit_at(
      valid, insert_idx
  )))
  else $error("insert into a busy or missing entry");

  a_insert_pred :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(insert_valid && insert_pred_valid) ||
      ((insert_pred < ENTRY_W'(ENTRIES)) && (insert_pred != insert_idx) && bit_at(
      valid, insert_pred
  )))
  else $error("insert waits on an invalid entry");

  a_retire_valid0 :
  assert property (@(posedge clk) disable iff (!rst_n) !retire_valid[0] || bit_at(
      valid_q, retire_idx[0]
  ))
  else $error("retire[0] of an entry that was not queued");

  a_retire_valid1 :
  assert property (@(posedge clk) disable iff (!rst_n) !retire_valid[1] || bit_at(
      valid_q, retire_idx[1]
  ))
  else $error("retire[1] of an entry that was not queued");

  a_retire_twice :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(retire_valid[0] && retire_valid[1] && (retire_idx[0] == retire_idx[1])))
  else $error("one entry retired twice");

  a_result_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(result_valid && ((result_info.tag.op == OP_PWRITE) || (result_info.tag.op == OP_SCRUB))) ||
      bit_at(
      waiting, result_info.tag.entry
  ))
  else $error("read result for an entry not waiting for one");

  // ==========================================================================
  // Every command was legal in the masks of its pick cycle
  // ==========================================================================
  a_act_legal :
  assert property (@(posedge clk) disable iff (!rst_n) !act.valid || act_ok_q[flat_bank(
      act.rank, act.bg, act.ba
  )])
  else $error("ACT issued against its mask");

  a_pre_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pre.valid || (pre.all ? prea_ok_q[pre.rank] : pre_ok_q[flat_bank(
      pre.rank, pre.bg, pre.ba
  )]))
  else $error("PRE issued against its mask");

  a_cas_legal :
  assert property (@(posedge clk) disable iff (!rst_n) !cas.valid || (cas.write ? wr_ok_q[flat_bank(
      cas.rank, cas.bg, cas.ba
  )] : rd_ok_q[flat_bank(
      cas.rank, cas.bg, cas.ba
  )]))
  else $error("CAS issued against its mask");

  for (genvar r = 0; r < RANKS; r++) begin : g_rank
    a_mnt_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(mnt.valid && mnt.rank_mask[r]) || mnt_ok_q[r][mnt.op])
    else $error("maintenance command issued against its mask");

    a_block_act :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(act.valid && (act.rank == RANK_W'(r)) && block_q[r]))
    else $error("ACT to a blocked rank");

    // Only a read whose bank could not yet be precharged may issue on a
    // rank closing for maintenance
    a_block_cas :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(cas.valid && (cas.rank == RANK_W'(r)) && block_q[r]) ||
        (!cas.write && ref_close_q[r] && !pre_ok_q[flat_bank(
        cas.rank, cas.bg, cas.ba
    )]))
    else $error("CAS to a blocked rank");
  end

  // ==========================================================================
  // Picks of one cycle
  // ==========================================================================
  a_pre_act :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pre.valid && act.valid && (pre.rank == act.rank) &&
        (pre.all || ({pre.bg, pre.ba} == {act.bg, act.ba}))))
  else $error("PRE and ACT to one bank in one cycle");

  a_pre_cas :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pre.valid && cas.valid && (pre.rank == cas.rank) &&
        (pre.all || ({pre.bg, pre.ba} == {cas.bg, cas.ba}))))
  else $error("PRE and CAS to one bank in one cycle");

  a_mnt_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mnt.valid && ((act.valid && mnt.rank_mask[act.rank]) ||
                      (pre.valid && mnt.rank_mask[pre.rank]) ||
                      (cas.valid && mnt.rank_mask[cas.rank]))))
  else $error("maintenance command shares its rank with another command");

  // ==========================================================================
  // Maintenance handshake
  // ==========================================================================
  a_gnt_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) (init_gnt || ref_gnt) == mnt.valid)
  else $error("grant and maintenance command out of step");

  a_gnt_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(init_gnt && ref_gnt))
  else $error("two maintenance grants in one cycle");

  // A source drops req in its grant cycle, so a grant answers the request
  // of the cycle before. A withdrawn refresh request may still be granted.
  a_init_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) init_gnt |-> init_req_q)
  else $error("init grant without a request");

  a_ref_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) ref_gnt |-> ref_req_q)
  else $error("refresh grant without a request");

  a_init_gnt_drop :
  assert property (@(posedge clk) disable iff (!rst_n) init_gnt |-> !init_req)
  else $error("init request held through its grant");

  a_ref_gnt_drop :
  assert property (@(posedge clk) disable iff (!rst_n) ref_gnt |-> !ref_req)
  else $error("refresh request held through its grant");

  a_gnt_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      (init_gnt || ref_gnt) |->
      ((mnt.op == (init_gnt ? init_cmd_q.op : ref_cmd_q.op)) &&
       (mnt.rank_mask == ((init_gnt ? init_cmd_q.rank_mask : ref_cmd_q.rank_mask) & RANK_MASK))))
  else $error("maintenance command differs from the granted request");

  a_init_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_req |=> (init_gnt || (init_req && $stable(
      init_cmd
  ))))
  else $error("init request changed before its grant");

  a_ref_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ref_req |=> (!ref_req || $stable(ref_cmd)))
  else $error("refresh request changed before its grant");

  // PDX and SRX pass the close, because a rank in power-down or self-refresh
  // is woken for the MR write or DBI switch that closes it
  a_ref_closed_rank :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ref_gnt && (ref_cmd_q.op != MNT_PDX) && (ref_cmd_q.op != MNT_SRX)) |->
      ((ref_cmd_q.rank_mask & init_close_q & RANK_MASK) == '0))
  else $error("refresh command other than an exit to a rank closed by initialization");

  // ==========================================================================
  // Bus idle
  // ==========================================================================
  a_idle_cas :
  assert property (@(posedge clk) disable iff (!rst_n) bus_idle |-> !cas.valid)
  else $error("bus idle with a CAS on the interface");

  a_idle_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) bus_idle |-> (waiting == '0))
  else $error("bus idle with a read result outstanding");

  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // CAS from its batch
  // ==========================================================================
  logic              batch_write_q;
  logic [RANK_W-1:0] batch_rank_q;
  logic              batch_end_q;
  logic              end_write_q;
  logic [RANK_W-1:0] end_rank_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      batch_write_q <= 1'b0;
      batch_rank_q  <= '0;
      batch_end_q   <= 1'b0;
      end_write_q   <= 1'b0;
      end_rank_q    <= '0;
    end else begin
      batch_write_q <= batch_write;
      batch_rank_q  <= batch_rank;
      batch_end_q   <= batch_end_valid;
      end_write_q   <= end_write;
      end_rank_q    <= end_rank;
    end
  end

  // A CAS picked in the cycle a batch ends belongs to the batch that starts,
  // so every CAS on the interface matches the batch of its own cycle.
  a_cas_in_batch :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cas.valid || ((cas.write == batch_write) && (cas.rank == batch_rank)))
  else $error("CAS outside its batch");

  // ==========================================================================
  // Bank owners
  // ==========================================================================
  logic [  ENTRIES-1:0]              ready_q;
  logic [  ENTRIES-1:0]              waiting_q;
  logic [  ENTRIES-1:0]              strong_q;
  logic [  ENTRIES-1:0]              member_q;
  logic [  ENTRIES-1:0]              current_q;
  logic [NUM_BANKS-1:0]              owner_valid_q;
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] owner_idx_q;
  logic [NUM_BANKS-1:0]              owner_hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q       <= '0;
      waiting_q     <= '0;
      strong_q      <= '0;
      member_q      <= '0;
      current_q     <= '0;
      owner_valid_q <= '0;
      owner_idx_q   <= '0;
      owner_hold_q  <= '0;
    end else begin
      ready_q       <= ready;
      waiting_q     <= waiting;
      strong_q      <= owner_pressed;
      member_q      <= owner_member;
      current_q     <= owner_current;
      owner_valid_q <= owner_valid;
      owner_idx_q   <= owner_idx;
      owner_hold_q  <= owner_hold;
    end
  end

  function automatic entry_t entry_at(logic [ENTRY_W-1:0] idx);
    for (int j = 0; j < ENTRIES; j++) begin
      if (ENTRY_W'(j) == idx) begin
        return entry[j];
      end
    end
    return '0;
  endfunction

  function automatic logic [FLAT_BANK_W-1:0] bank_of(entry_t item);
    return flat_bank(item.addr.rank, item.addr.bg, item.addr.ba);
  endfunction

  // The takeover rules, with the flags of the cycle the choice was made in
  function automatic logic may_take(logic [ENTRY_W-1:0] taker, logic [ENTRY_W-1:0] holder);
    return (bit_at(strong_q, taker) && !bit_at(strong_q, holder)) ||
        (bit_at(current_q, taker) && !bit_at(strong_q, holder) && !bit_at(member_q, holder));
  endfunction

  for (genvar i = 0; i < ENTRIES; i++) begin : g_owner_entry
    a_owner_unique :
    assert property (@(posedge clk) disable iff (!rst_n) !owns[i] || (owner_valid[bank_of(
        entry[i]
    )] && (owner_idx[bank_of(
        entry[i]
    )] == ENTRY_W'(i))))
    else $error("entry %0d owns a bank that names another owner", i);
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_owner_bank
    a_owner_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        !owner_valid[b] || ((owner_idx[b] < ENTRY_W'(ENTRIES)) && bit_at(
        owns, owner_idx[b]
    ) && (bank_of(
        entry_at(owner_idx[b])
    ) == FLAT_BANK_W'(b))))
    else $error("owner of bank %0d is not an entry of that bank", b);

    a_owner_hold :
    assert property (@(posedge clk) disable iff (!rst_n) !owner_hold[b] || owner_valid[b])
    else $error("bank %0d held without an owner", b);

    // A held owner keeps the bank until its CAS issues, or until an entry
    // allowed by the takeover rules replaces it. A pressing RMW waiting for
    // its merge read counts as held.
    a_owner_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(owner_valid_q[b] && owner_hold_q[b] && (bit_at(
        ready_q, owner_idx_q[b]
    ) || (bit_at(
        waiting_q, owner_idx_q[b]
    ) && bit_at(
        strong_q, owner_idx_q[b]
    )))) || (owner_valid[b] && ((owner_idx[b] == owner_idx_q[b]) || may_take(
        owner_idx[b], owner_idx_q[b]
    ))))
    else $error("held owner of bank %0d displaced against the takeover rules", b);
  end

  a_act_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !act.valid || (owner_valid[flat_bank(
      act.rank, act.bg, act.ba
  )] && owner_hold[flat_bank(
      act.rank, act.bg, act.ba
  )] && (entry_at(
      owner_idx[flat_bank(act.rank, act.bg, act.ba)]
  ).addr.row == act.row)))
  else $error("ACT for a row other than the owner's");

  // ==========================================================================
  // Row runs and the adaptive page policy
  // ==========================================================================
  // A PRE or auto-precharge issued in cycle T was decided from the state of
  // cycle T-2, so the model below is compared two cycles late. The model
  // counts CAS since ACT and cycles since the last ACT or CAS per bank from
  // the commands on the interface.
  localparam int unsigned MODEL_W = 10;

  // Policy of the decision
  // The scheduler's first stage reads PAGE_POLICY and SCHED_ROW in cycle
  // T-2 and the pick stage reads neither, so the rules take them two cycles
  // late. A CTRL or SCHED_ROW write then does not apply to commands that were
  // decided before it.
  sched_cfg_t [1:0] sched_cfg_q;
  sched_cfg_t       decided;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sched_cfg_q <= {cfg.sched, cfg.sched};
    end else begin
      sched_cfg_q <= {sched_cfg_q[0], cfg.sched};
    end
  end

  assign decided = sched_cfg_q[1];

  logic [NUM_BANKS-1:0][  MODEL_W-1:0] model_cas;
  logic [NUM_BANKS-1:0][  MODEL_W-1:0] model_idle;
  logic [NUM_BANKS-1:0]                model_kept;
  logic [NUM_BANKS-1:0]                model_kept_after;
  logic [NUM_BANKS-1:0]                bank_hit;
  logic [NUM_BANKS-1:0]                bank_press;
  logic [NUM_BANKS-1:0]                bank_other;
  logic [          1:0][NUM_BANKS-1:0] kept_q;
  logic [          1:0][NUM_BANKS-1:0] kept_after_q;
  logic [          1:0][NUM_BANKS-1:0] hit_q;
  logic [          1:0][NUM_BANKS-1:0] press_q;
  logic [          1:0][NUM_BANKS-1:0] other_q;

  always_comb begin
    bank_hit   = '0;
    bank_press = '0;
    bank_other = '0;
    for (int j = 0; j < ENTRIES; j++) begin
      if (valid[j] && bank_open[bank_of(
              entry[j]
          )] && (entry[j].addr.row == open_row[bank_of(
              entry[j]
          )])) begin
        bank_hit[bank_of(entry[j])] = 1'b1;
      end
      if (valid[j] && pressing[j] && (entry[j].addr.row != open_row[bank_of(entry[j])])) begin
        bank_press[bank_of(entry[j])] = 1'b1;
      end
      if (ready[j] && (entry[j].addr.row != open_row[bank_of(entry[j])])) begin
        bank_other[bank_of(entry[j])] = 1'b1;
      end
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [MODEL_W-1:0] served;
      logic [MODEL_W-1:0] quiet;
      logic               cas_here;
      cas_here = cas.valid && (flat_bank(cas.rank, cas.bg, cas.ba) == FLAT_BANK_W'(b));
      served = model_cas[b] + MODEL_W'(cas_here);
      quiet = cas_here ? '0 : model_idle[b];
      model_kept[b] = bank_open[b] && (FLAT_BANK_W'(b) >> BANK_W == FLAT_BANK_W'(batch_rank)) &&
          (cfg.sched.row_idle != '0) && (served >= MODEL_W'(2)) &&
          (quiet < MODEL_W'(cfg.sched.row_idle)) &&
          ((cfg.sched.row_run == '0) || (served < MODEL_W'(cfg.sched.row_run)));
      model_kept_after[b] = (cfg.sched.row_idle != '0) && (served + MODEL_W'(1) >= MODEL_W'(2)) &&
          ((cfg.sched.row_run == '0) || (served + MODEL_W'(1) < MODEL_W'(cfg.sched.row_run)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_cas    <= '0;
      model_idle   <= '0;
      kept_q       <= '0;
      kept_after_q <= '0;
      hit_q        <= '0;
      press_q      <= '0;
      other_q      <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic act_here;
        logic cas_here;
        act_here = act.valid && (flat_bank(act.rank, act.bg, act.ba) == FLAT_BANK_W'(b));
        cas_here = cas.valid && (flat_bank(cas.rank, cas.bg, cas.ba) == FLAT_BANK_W'(b));
        if (act_here) begin
          model_cas[b] <= '0;
        end else if (cas_here && (model_cas[b] != '1)) begin
          model_cas[b] <= model_cas[b] + MODEL_W'(1);
        end
        if (act_here || cas_here) begin
          model_idle[b] <= '0;
        end else if (model_idle[b] != '1) begin
          model_idle[b] <= model_idle[b] + MODEL_W'(1);
        end
      end
      kept_q       <= {kept_q[0], model_kept};
      kept_after_q <= {kept_after_q[0], model_kept_after};
      hit_q        <= {hit_q[0], bank_hit};
      press_q      <= {press_q[0], bank_press};
      other_q      <= {other_q[0], bank_other};
    end
  end

  // A PRE closes a row for an owner that needs another row, or under the
  // adaptive policy once the row has had no ACT or CAS for PAGE_IDLE cycles
  // with no queued entry hitting it
  a_pre_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pre.valid && !pre.all) || (owner_valid[flat_bank(
      pre.rank, pre.bg, pre.ba
  )] && (entry_at(
      owner_idx[flat_bank(pre.rank, pre.bg, pre.ba)]
  ).addr.row != open_row[flat_bank(
      pre.rank, pre.bg, pre.ba
  )])) || ((decided.page_policy == PAGE_ADAPTIVE) && !hit_q[1][flat_bank(
      pre.rank, pre.bg, pre.ba
  )] && (model_idle[flat_bank(
      pre.rank, pre.bg, pre.ba
  )] >= MODEL_W'(decided.page_idle) + MODEL_W'(2))))
  else $error("PRE of the owner's row, of a bank without an owner or of a row not idle");

  a_pre_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pre.valid && !pre.all) || !kept_q[1][flat_bank(
      pre.rank, pre.bg, pre.ba
  )] || press_q[1][flat_bank(
      pre.rank, pre.bg, pre.ba
  )])
  else $error("PRE inside a protected row run without a pressing entry for another row");

  a_ap_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cas.valid && cas.ap && (decided.page_policy == PAGE_ADAPTIVE)) ||
      !kept_after_q[1][flat_bank(
      cas.rank, cas.bg, cas.ba
  )] || press_q[1][flat_bank(
      cas.rank, cas.bg, cas.ba
  )])
  else $error("auto-precharge inside a protected row run without a pressing entry for another row");

  // Under the adaptive policy a CAS precharges only while an entry for
  // another row of the bank can issue, or at once with PAGE_IDLE 0
  a_ap_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cas.valid && cas.ap && (decided.page_policy == PAGE_ADAPTIVE)) ||
      (decided.page_idle == '0) || other_q[1][flat_bank(
      cas.rank, cas.bg, cas.ba
  )])
  else $error("auto-precharge under the adaptive policy with no entry for another row");

  // ==========================================================================
  // Batch changes
  // ==========================================================================
  logic batch_same;
  logic batch_taken;

  assign batch_same  = (batch_write == batch_write_q) && (batch_rank == batch_rank_q);
  assign batch_taken = (batch_write == end_write_q) && (batch_rank == end_rank_q);

  a_end_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      batch_end_valid |-> ((end_write != batch_write) || (end_rank != batch_rank)))
  else $error("batch ends into its own rank and direction");

  a_end_taken :
  assert property (@(posedge clk) disable iff (!rst_n) batch_end_q |-> batch_taken)
  else $error("batch after an end is not the pair the end named");

  a_batch_held :
  assert property (@(posedge clk) disable iff (!rst_n) !batch_end_q |-> batch_same)
  else $error("batch changed without an end");

  a_end_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      batch_end_valid == (batch_end_cause != BATCH_END_NONE))
  else $error("batch end and its cause disagree");

  a_guar_below :
  assert property (@(posedge clk) disable iff (!rst_n)
      (batch_end_valid && (batch_end_cause == BATCH_END_GUAR)) |-> (below_rate != '0))
  else $error("guaranteed-rate exit with no port below its rate");

  // ==========================================================================
  // Direction phase length
  // ==========================================================================
  // A phase runs from the batch end that turns the direction. The phase exit
  // sees the other direction's work one cycle late and takes effect on the
  // CAS after it, so a CAS is checked against the work of the cycle two
  // before, and the cycle three before must show work too. An exit ranked
  // above the phase exit in the cycle before excuses the CAS, because that
  // exit passes the phase to a batch of its own direction and the phase exit
  // follows a cycle later.
  logic       [2:0] other_hist;
  logic       [8:0] phase_cas;
  logic             phase_over;
  logic             end_higher_q;
  logic             other_now;
  sched_cfg_t       picked;

  always_comb begin
    other_now = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if ((batch_write ? rd_issuable[i] : wr_issuable[i]) && !rank_block[entry[i].addr.rank]) begin
        other_now = 1'b1;
      end
    end
  end

  // Limit of the pick
  // The mode unit takes the PHASE exit in the pick cycle, one cycle before
  // the CAS, from the SCHED_PHASE of that cycle. The rule reads that value,
  // so a SCHED_PHASE written below the running count ends the phase without
  // blaming the CAS already picked under the old value.
  assign picked = sched_cfg_q[0];
  assign phase_over = (picked.sched_phase != '0) && (phase_cas >= 9'(picked.sched_phase));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      other_hist   <= '0;
      phase_cas    <= '0;
      end_higher_q <= 1'b0;
    end else begin
      end_higher_q <= batch_end_valid && (batch_end_cause != BATCH_END_PHASE);
      if (batch_end_valid && (end_write != batch_write)) begin
        other_hist <= '0;
        phase_cas  <= '0;
      end else begin
        other_hist <= {other_hist[1:0], other_now};
        if (cas.valid && (phase_cas != '1)) begin
          phase_cas <= phase_cas + 9'd1;
        end
      end
    end
  end

  a_phase_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cas.valid && phase_over && other_hist[1] && other_hist[2] && !end_higher_q))
  else $error("direction phase past SCHED_PHASE CAS while the other direction had work");

  a_one_rank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cfg.geom.two_ranks |-> ((batch_rank == '0) && (!batch_end_valid || (end_rank == '0))))
  else $error("rank 1 named as a batch with one rank configured");

endmodule
