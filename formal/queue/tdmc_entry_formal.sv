// ============================================================================
// tdmc_entry_formal.sv : scheduler entry lifecycle proof harness
// ============================================================================
module tdmc_entry_formal
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned BANKS   = 2
) (
    input logic clk,

    // Queue insert
    input logic                  insert_valid,
    input logic    [ENTRY_W-1:0] insert_idx,
    input req_op_e               insert_op,
    input logic                  insert_ba,
    input logic                  insert_row,
    input logic    [CLASS_W-1:0] insert_cls,
    input logic    [  SRC_W-1:0] insert_src,
    input logic    [  BUF_W-1:0] insert_buf,
    input logic    [LINE_ADDR_W-1:0] insert_line,
    input region_attr_t          insert_attr,
    input logic                  insert_pred_valid,
    input logic    [ENTRY_W-1:0] insert_pred,

    // Read results of merge and scrub reads
    input logic                     result_valid,
    input logic       [ENTRY_W-1:0] result_entry,
    input rd_status_e               result_status,

    // Maintenance sources
    input logic    init_req,
    input mnt_op_e init_op,
    input logic    ref_req,
    input mnt_op_e ref_op,
    input logic    ref_block,
    input logic    ref_close,

    input page_policy_e page_policy,

    // Tags the entry inserted with it
    input logic pick
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);

  // Short timings, as profile 0 of the scheduler proofs
  localparam int T_CL = 6;
  localparam int T_CWL = 5;

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started;

  // ==========================================================================
  // Design under proof
  // ==========================================================================
  tdmc_cfg_if       csr ();
  tdmc_queue_if     queue ();
  tdmc_bank_if      bank ();
  tdmc_cmd_if       cmd ();
  tdmc_maint_if     maint_ref ();
  tdmc_maint_if     maint_init ();
  tdmc_rd_result_if rd_result ();

  logic         [MAX_RANKS-1:0] rank_pending;
  logic                         bus_idle;
  batch_hint_t                  batch_hint;
  cfg_t                         cfg;
  page_policy_e                 policy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) policy_q <= page_policy;
  end

  always_comb begin
    cfg                    = '0;
    cfg.timing.cl          = 6'(T_CL);
    cfg.timing.cwl         = 6'(T_CWL);
    cfg.timing.t_rcd       = 8'd6;
    cfg.timing.t_rp        = 8'd6;
    cfg.timing.t_ras       = 8'd12;
    cfg.timing.t_rc        = 8'd18;
    cfg.timing.t_rtp       = 8'd4;
    cfg.timing.t_wr        = 8'd6;
    cfg.timing.t_ccd_s     = 8'd4;
    cfg.timing.t_ccd_l     = 8'd5;
    cfg.timing.t_rrd_s     = 8'd4;
    cfg.timing.t_rrd_l     = 8'd5;
    cfg.timing.t_faw       = 8'd20;
    cfg.timing.t_wtr_s     = 8'd2;
    cfg.timing.t_wtr_l     = 8'd4;
    cfg.timing.t_rtw       = 8'd8;
    cfg.timing.t_rtrs      = 8'd2;
    cfg.timing.t_cke       = 8'd4;
    cfg.timing.t_ckesr     = 8'd5;
    cfg.timing.t_xp        = 8'd6;
    cfg.timing.t_mod       = 8'd8;
    cfg.timing.t_mrd       = 8'd8;
    cfg.timing.t_rfc       = 11'd24;
    cfg.timing.t_xs        = 11'd28;
    cfg.timing.t_xsdll     = 11'd28;
    cfg.timing.t_xpr       = 11'd28;
    cfg.timing.t_zqcs      = 10'd16;
    cfg.timing.t_zqoper    = 10'd32;
    cfg.timing.t_zqinit    = 11'd32;
    cfg.timing.t_refi      = 16'd1560;
    cfg.sched.wm_high      = 6'd6;
    cfg.sched.wm_low       = 6'd2;
    cfg.sched.min_batch    = 8'd1;
    cfg.sched.wr_idle_exit = 8'd4;
    cfg.sched.age_thresh   = 12'd4;
    cfg.sched.escal_time   = 12'd0;
    cfg.sched.page_policy  = policy_q;
    cfg.misc.prof_quota    = 6'(ENTRIES);
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_qos[p].rd_max = 6'(ENTRIES);
      cfg.port_qos[p].wr_max = 6'(ENTRIES);
    end
  end

  assign csr.cfg = cfg;
  assign csr.cmd = '0;

  tdmc_sched #(
      .ENTRIES(ENTRIES),
      .RANKS  (1),
      .BANKS  (BANKS)
  ) u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .csr         (csr),
      .queue       (queue),
      .bank        (bank),
      .cmd         (cmd),
      .maint_ref   (maint_ref),
      .maint_init  (maint_init),
      .rd_result   (rd_result),
      .rank_pending(rank_pending),
      .bus_idle    (bus_idle),
      .wr_held     ('0),
      .batch_hint  (batch_hint)
  );

  tdmc_timing #(
      .RANKS(1),
      .BANKS(BANKS)
  ) u_timing (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr),
      .cmd  (cmd),
      .bank (bank)
  );

  // ==========================================================================
  // Stimulus into the interfaces
  // ==========================================================================
  req_op_e [ENTRIES-1:0]                  shadow_op;
  logic    [ENTRIES-1:0][      SRC_W-1:0] shadow_src;
  logic    [ENTRIES-1:0][      BUF_W-1:0] shadow_buf;
  logic    [ENTRIES-1:0][LINE_ADDR_W-1:0] shadow_line;
  region_attr_t [ENTRIES-1:0]             shadow_attr;

  always_comb begin
    entry_t ins;
    ins                      = '0;
    ins.op                   = insert_op;
    ins.src                  = insert_src;
    ins.buf_idx              = insert_buf;
    ins.line_addr            = insert_line;
    ins.attr                 = insert_attr;
    ins.addr.ba              = BA_W'(insert_ba);
    ins.addr.row             = ROW_W'(insert_row);
    ins.cls                  = insert_cls;
    ins.pred_valid           = insert_pred_valid;
    ins.pred                 = insert_pred;
    queue.insert_valid       = insert_valid;
    queue.insert_idx         = insert_idx;
    queue.insert_entry       = ins;

    rd_result.valid          = result_valid;
    rd_result.info           = '0;
    rd_result.info.tag.op    = shadow_op[result_entry[IDX_W-1:0]];
    rd_result.info.tag.entry = result_entry;
    rd_result.info.status    = result_status;
    rd_result.data           = '0;
    rd_result.ecc            = '0;

    maint_init.req           = init_req;
    maint_init.cmd           = '0;
    maint_init.cmd.op        = init_op;
    maint_init.cmd.rank_mask = 2'b01;
    maint_init.block         = '0;
    maint_init.close         = '0;
    maint_init.hold          = 1'b0;
    maint_ref.req            = ref_req;
    maint_ref.cmd            = '0;
    maint_ref.cmd.op         = ref_op;
    maint_ref.cmd.rank_mask  = 2'b01;
    maint_ref.hold           = 1'b0;
    maint_ref.block          = {1'b0, ref_block};
    maint_ref.close          = {1'b0, ref_close};
  end

  // ==========================================================================
  // Shadow queue
  // ==========================================================================
  logic [ENTRIES-1:0] queued;
  logic [ENTRIES-1:0] read_out;
  logic [ENTRIES-1:0] retiring;
  logic [ENTRIES-1:0] read_on_bus;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      retiring[e] = (queue.retire_valid[0] && (queue.retire_idx[0] == ENTRY_W'(e))) ||
                    (queue.retire_valid[1] && (queue.retire_idx[1] == ENTRY_W'(e)));
      read_on_bus[e] = cmd.cas.valid && !cmd.cas.write && (cmd.cas.tag.entry == ENTRY_W'(e)) &&
                       ((cmd.cas.tag.op == OP_PWRITE) || (cmd.cas.tag.op == OP_SCRUB));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued    <= '0;
      read_out  <= '0;
      shadow_op <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (insert_valid && (insert_idx == ENTRY_W'(e))) begin
          queued[e]      <= 1'b1;
          shadow_op[e]   <= insert_op;
          shadow_src[e]  <= insert_src;
          shadow_buf[e]  <= insert_buf;
          shadow_line[e] <= insert_line;
          shadow_attr[e] <= insert_attr;
        end else if (retiring[e]) begin
          queued[e] <= 1'b0;
        end
        if (read_on_bus[e]) begin
          read_out[e] <= 1'b1;
        end else if (result_valid && (result_entry == ENTRY_W'(e))) begin
          read_out[e] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Maintenance source state
  // ==========================================================================
  logic    rank_up;
  logic    init_pend;
  logic    ref_pend;
  mnt_op_e init_op_q;
  mnt_op_e ref_op_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_up   <= 1'b0;
      init_pend <= 1'b0;
      ref_pend  <= 1'b0;
    end else begin
      if (cmd.mnt.valid && (cmd.mnt.op == MNT_CKE)) rank_up <= 1'b1;
      init_pend <= init_req && !maint_init.gnt;
      ref_pend  <= ref_req && !maint_ref.gnt;
    end
    init_op_q <= init_op;
    ref_op_q  <= ref_op;
  end

  // ==========================================================================
  // Interface rules
  // ==========================================================================
  // As in the scheduler proofs. The predecessor rule is what the chain
  // proof shows of the hazard unit, and the result rule what the data path
  // proof shows of the read path.
  always_comb begin
    if (!rst_n) begin
      assume (!insert_valid && !result_valid && !init_req && !ref_req);
    end
    assume (page_policy inside {PAGE_OPEN, PAGE_CLOSED, PAGE_ADAPTIVE});

    if (insert_valid) begin
      assume (insert_idx < ENTRY_W'(ENTRIES));
      assume (!queued[insert_idx[IDX_W-1:0]] && !retiring[insert_idx[IDX_W-1:0]]);
      assume (insert_op inside {OP_READ, OP_WRITE, OP_PWRITE, OP_SCRUB, OP_FILL, OP_COMPARE});
      assume ((insert_op == OP_SCRUB) == (insert_src == SRC_W'(SRC_SCRUB)));
      assume (((insert_op == OP_FILL) || (insert_op == OP_COMPARE)) ==
              (insert_src == SRC_W'(SRC_PROF)));
      assume (insert_src < SRC_W'(NUM_SRC));
    end
    if (insert_valid && insert_pred_valid) begin
      assume (insert_pred < ENTRY_W'(ENTRIES));
      assume (insert_pred != insert_idx);
      assume (queued[insert_pred[IDX_W-1:0]]);
    end

    if (result_valid) begin
      assume (result_entry < ENTRY_W'(ENTRIES));
      assume (read_out[result_entry[IDX_W-1:0]]);
    end

    if (init_pend) assume (init_req && (init_op == init_op_q));
    if (ref_pend) assume (ref_req && (ref_op == ref_op_q));
    if (init_req) begin
      assume (rank_up ? (init_op inside {MNT_MRS, MNT_ZQCL}) : (init_op == MNT_CKE));
    end
    if (ref_req) begin
      assume (rank_up && (ref_op inside {MNT_REF, MNT_ZQCS, MNT_ZQCL, MNT_MRS, MNT_PDE,
                                         MNT_PDX, MNT_SRE, MNT_SRX}));
    end
  end

  // ==========================================================================
  // Tagged entry
  // ==========================================================================
  // The first insert with pick set is tracking and followed to its retire.
  logic               tracking;
  logic               tag_done;
  logic [ENTRY_W-1:0] tag_idx;
  req_op_e            tag_op;
  logic               tag_pred_live;
  logic               tag_had_pred;
  logic [ENTRY_W-1:0] tag_pred;
  logic               tag_read_cas;
  logic               tag_write_cas;
  logic               tag_merge_ok;
  logic               tag_cancel_due;
  logic               tag_insert;
  logic               cas_of_tag;
  logic               tag_result;
  logic               tag_result_cancels;
  logic               tag_two_phase;

  assign tag_insert    = rst_n && insert_valid && pick && !tracking && !tag_done;
  assign cas_of_tag    = tracking && cmd.cas.valid && (cmd.cas.tag.entry == tag_idx);
  assign tag_result    = tracking && result_valid && (result_entry == tag_idx);
  assign tag_two_phase = (tag_op == OP_PWRITE) || (tag_op == OP_SCRUB);

  always_comb begin
    tag_result_cancels = 1'b0;
    if (tag_op == OP_SCRUB) begin
      tag_result_cancels = (result_status != RD_CORRECTED);
    end else begin
      tag_result_cancels = (result_status == RD_UNCORR) || (result_status == RD_CONTRA);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking   <= 1'b0;
      tag_done <= 1'b0;
    end else if (tag_insert) begin
      tracking <= 1'b1;
    end else if (tracking && retiring[tag_idx]) begin
      tracking   <= 1'b0;
      tag_done <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_insert) begin
      tag_idx        <= insert_idx;
      tag_op         <= insert_op;
      tag_pred_live  <= insert_pred_valid && !retiring[insert_pred[IDX_W-1:0]];
      tag_pred       <= insert_pred;
      tag_had_pred   <= insert_pred_valid;
      tag_read_cas   <= 1'b0;
      tag_write_cas  <= 1'b0;
      tag_merge_ok   <= 1'b0;
      tag_cancel_due <= 1'b0;
    end else if (tracking) begin
      if (retiring[tag_pred[IDX_W-1:0]]) tag_pred_live <= 1'b0;
      if (cas_of_tag && !cmd.cas.write) tag_read_cas <= 1'b1;
      if (cas_of_tag && cmd.cas.write) tag_write_cas <= 1'b1;
      if (tag_result && !tag_result_cancels) tag_merge_ok <= 1'b1;
      tag_cancel_due <= tag_result && tag_result_cancels;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic final_of_tag;

  assign final_of_tag = cas_of_tag &&
      (tag_two_phase ? cmd.cas.write : 1'b1);

  always_comb begin
    if (rst_n) begin
      // Nothing issues for, or retires, an entry that is not queued
      a_cas_queued: assert (!cmd.cas.valid ||
                            ((cmd.cas.tag.entry < ENTRY_W'(ENTRIES)) &&
                             queued[cmd.cas.tag.entry[IDX_W-1:0]]));
      a_retire_queued: assert (!queue.retire_valid[0] ||
                               ((queue.retire_idx[0] < ENTRY_W'(ENTRIES)) &&
                                queued[queue.retire_idx[0][IDX_W-1:0]]));
      a_cancel_queued: assert (!queue.retire_valid[1] ||
                               ((queue.retire_idx[1] < ENTRY_W'(ENTRIES)) &&
                                queued[queue.retire_idx[1][IDX_W-1:0]]));
      a_retire_distinct: assert (!(queue.retire_valid[0] && queue.retire_valid[1] &&
                                   (queue.retire_idx[0] == queue.retire_idx[1])));
      a_cas_entry_op: assert (!cmd.cas.valid ||
                              ((cmd.cas.tag.op == shadow_op[cmd.cas.tag.entry[IDX_W-1:0]]) &&
                               (cmd.cas.tag.src == shadow_src[cmd.cas.tag.entry[IDX_W-1:0]]) &&
                               (cmd.cas.tag.buf_idx == shadow_buf[cmd.cas.tag.entry[IDX_W-1:0]]) &&
                               (cmd.cas.tag.line_addr ==
                                shadow_line[cmd.cas.tag.entry[IDX_W-1:0]])));
      a_cas_attr: assert (!cmd.cas.valid ||
                          (cmd.cas.tag.attr == shadow_attr[cmd.cas.tag.entry[IDX_W-1:0]]));

      // The tracking entry issues each CAS of its operation once, in order,
      // after its predecessor has retired
      a_tag_after_pred: assert (!cas_of_tag || !tag_pred_live);
      a_tag_read: assert (!(cas_of_tag && !cmd.cas.write) ||
                          ((tag_op inside {OP_READ, OP_PWRITE, OP_SCRUB, OP_COMPARE}) &&
                           !tag_read_cas && !tag_write_cas));
      a_tag_write: assert (!(cas_of_tag && cmd.cas.write) ||
                           (((tag_op inside {OP_WRITE, OP_FILL}) ||
                             (tag_two_phase && tag_merge_ok)) && !tag_write_cas));

      // It retires exactly with its final CAS or one cycle after a result
      // that ends it, and never otherwise
      a_tag_retire: assert (!tracking ||
                            ((queue.retire_valid[0] && (queue.retire_idx[0] == tag_idx)) ==
                             final_of_tag));
      a_tag_cancel: assert (!tracking ||
                            ((queue.retire_valid[1] && (queue.retire_idx[1] == tag_idx)) ==
                             tag_cancel_due));
    end
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================
  logic [ENTRIES-1:0] sched_valid;

  assign sched_valid = u_sched.valid;

  always_comb begin
    if (rst_n) begin
      a_inv_tag_idx: assert (!tracking || ((tag_idx < ENTRY_W'(ENTRIES)) && queued[tag_idx[IDX_W-1:0]]));
      a_inv_tag_op: assert (!tracking || (tag_op == shadow_op[tag_idx[IDX_W-1:0]]));
      a_inv_tag_pred: assert (!(tracking && tag_pred_live) ||
                              ((tag_pred < ENTRY_W'(ENTRIES)) && queued[tag_pred[IDX_W-1:0]] &&
                               u_sched.pred_wait[tag_idx[IDX_W-1:0]] &&
                               (u_sched.entry[tag_idx[IDX_W-1:0]].pred == tag_pred)));
      a_inv_tag_pred_first: assert (!(tracking && tag_pred_live) ||
                                    (!tag_read_cas && !tag_merge_ok && !tag_cancel_due));
      a_inv_tag_no_write: assert (!tracking || !tag_write_cas);
      a_inv_tag_wait: assert (!(tracking && tag_read_cas && !tag_merge_ok && !tag_cancel_due) ||
                              u_sched.waiting[tag_idx[IDX_W-1:0]]);
      a_inv_tag_merged: assert (!(tracking && tag_merge_ok) ||
                                (tag_read_cas && !tag_cancel_due &&
                                 (u_sched.want_write[tag_idx[IDX_W-1:0]] || cas_of_tag)));
      a_inv_tag_cancel: assert (!(tracking && tag_cancel_due) ||
                                (tag_read_cas && !sched_valid[tag_idx[IDX_W-1:0]]));
      a_inv_tag_read_first: assert (!(tracking && tag_two_phase && !tag_read_cas) ||
                                    u_sched.want_read[tag_idx[IDX_W-1:0]] ||
                                    (cas_of_tag && !cmd.cas.write));
      a_inv_tag_fresh: assert (!(tracking && !tag_read_cas) ||
                               ((sched_valid[tag_idx[IDX_W-1:0]] && !u_sched.waiting[tag_idx[IDX_W-1:0]])
                                || cas_of_tag));
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_inv
    always_comb begin
      if (rst_n) begin
        a_inv_queued: assert (queued[e] == (sched_valid[e] || retiring[e]));
        a_inv_retire: assert (!retiring[e] || !sched_valid[e]);
        a_inv_fields: assert (!queued[e] || ((shadow_src[e] == u_sched.entry[e].src) &&
                                             (shadow_buf[e] == u_sched.entry[e].buf_idx) &&
                                             (shadow_line[e] == u_sched.entry[e].line_addr) &&
                                             (shadow_attr[e] == u_sched.entry[e].attr)));
        a_inv_op: assert (!queued[e] || ((shadow_op[e] == u_sched.entry[e].op) &&
                                         (shadow_op[e] inside {OP_READ, OP_WRITE, OP_PWRITE,
                                                               OP_SCRUB, OP_FILL, OP_COMPARE})));
        a_inv_read_out: assert (read_out[e] == (u_sched.waiting[e] && !read_on_bus[e]));
        a_inv_read_cas: assert (!read_on_bus[e] || u_sched.waiting[e]);
        a_inv_read_op: assert (!u_sched.waiting[e] ||
                               (u_sched.entry[e].op inside {OP_PWRITE, OP_SCRUB}));
        a_inv_phase_known: assert (!sched_valid[e] || u_sched.want_read[e] ||
                                   u_sched.waiting[e] || u_sched.want_write[e]);
        a_inv_phase: assert (!sched_valid[e] ||
                             (u_sched.entry[e].op inside {OP_PWRITE, OP_SCRUB}) ||
                             (u_sched.want_write[e] ==
                              (u_sched.entry[e].op inside {OP_WRITE, OP_FILL})));
        a_inv_stage: assert (!u_sched.s1_cas[e] || u_sched.u_pick.picked_prev[e] ||
                             (sched_valid[e] && (u_sched.s1_write[e] == u_sched.want_write[e]) &&
                              (u_sched.s1_final[e] == u_sched.final_cas[e])));
        a_inv_pred: assert (!u_sched.pred_wait[e] ||
                            ((u_sched.entry[e].pred < ENTRY_W'(ENTRIES)) &&
                             queued[u_sched.entry[e].pred[IDX_W-1:0]] &&
                             u_sched.older[u_sched.entry[e].pred[IDX_W-1:0]][e]));
        a_inv_self: assert (!u_sched.older[e][e]);
      end
    end

    // The age matrix is a strict order of the valid entries
    for (genvar f = 0; f < ENTRIES; f++) begin : g_pair
      if (e != f) begin : g_other
        always_comb begin
          if (rst_n) begin
            a_inv_order: assert (!(u_sched.older[e][f] && u_sched.older[f][e]) &&
                                 (!(sched_valid[e] && sched_valid[f]) ||
                                  u_sched.older[e][f] || u_sched.older[f][e]));
          end
        end
      end
    end
  end

  // ==========================================================================
  // Covers
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      c_tag_read_retire: cover (final_of_tag && (tag_op == OP_READ));
      c_tag_rmw_retire: cover (final_of_tag && (tag_op == OP_PWRITE));
      c_tag_rmw_cancel: cover (tracking && tag_cancel_due && (tag_op == OP_PWRITE));
      c_tag_after_pred: cover (cas_of_tag && tag_had_pred);
    end
  end

endmodule
