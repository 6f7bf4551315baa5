// ============================================================================
// tdmc_sched_formal.sv : scheduler and timing engine proof harness
// ============================================================================
module tdmc_sched_formal
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES     = 8,
    parameter int unsigned RANKS       = 1,
    parameter int unsigned BANKS       = 2,
    // Banks of the two slots: 0 banks 0 and 1 of bank group 0, 1 bank 0 of
    // bank groups 0 and 1 (BANKS 5), 2 bank 0 of ranks 0 and 1 (RANKS 2)
    parameter int unsigned LAYOUT      = 0,
    parameter int unsigned AGE_THRESH  = 4,
    parameter int unsigned MIN_BATCH   = 1,
    // Batch, phase and row registers. RANK_BATCH 0 is outside the age cap.
    parameter int unsigned RANK_BATCH  = 0,
    parameter int unsigned SCHED_PHASE = 0,
    parameter int unsigned ROW_IDLE    = 0,
    parameter int unsigned ROW_RUN     = 0,
    parameter int unsigned PAGE_IDLE   = 0,
    // Age proof only: read results within RESULT_LAT cycles of the CAS, and
    // maintenance grants at least MNT_GAP cycles apart (0 leaves both free)
    parameter int unsigned RESULT_LAT  = 0,
    parameter int unsigned MNT_GAP     = 0,
    parameter int unsigned RESULT_W    = 4,
    // Age proof only: the longest time an entry spends as the oldest queued
    // entry (0 takes the share of one entry in the age cap)
    parameter int unsigned HEAD_CAP    = 0,
    // Age proof only: the longest block and close episode of the refresh
    // source, in cycles
    parameter int unsigned BLOCK_MAX   = 8,
    parameter int unsigned PROFILE     = 1,
    // Maintenance proof: symbolic maintenance timings, and free rank masks,
    // block, close and hold on both maintenance sources (1), or the refresh
    // and initialization units as the sources (2)
    parameter int unsigned MAINT       = 0
) (
    input logic clk,

    // Queue insert
    input logic                  insert_valid,
    input logic    [ENTRY_W-1:0] insert_idx,
    input req_op_e               insert_op,
    input logic    [   BA_W-1:0] insert_ba,
    input logic                  insert_row,
    input logic    [CLASS_W-1:0] insert_cls,
    input logic    [  SRC_W-1:0] insert_src,
    input logic                  insert_pred_valid,
    input logic    [ENTRY_W-1:0] insert_pred,

    // Read results of merge and scrub reads
    input logic                     result_valid,
    input logic       [ENTRY_W-1:0] result_entry,
    input rd_status_e               result_status,

    // Maintenance sources
    input logic                    init_req,
    input mnt_op_e                 init_op,
    input logic                    ref_req,
    input mnt_op_e                 ref_op,
    input logic                    ref_block,
    input logic                    ref_close,
    input logic    [MAX_RANKS-1:0] ref_mask,
    input logic    [MAX_RANKS-1:0] init_mask,
    input logic    [MAX_RANKS-1:0] init_block,
    input logic    [MAX_RANKS-1:0] init_close,
    input logic                    mnt_hold,

    // Maintenance timings in nCK, taken in reset (MAINT only)
    input logic [11:0][5:0] mnt_nck,

    // Refresh and initialization units in the design (MAINT 2 only): their
    // register commands, their configuration taken in reset and their PHY
    // and status inputs
    input csr_cmd_t        source_cmd,
    input cfg_t            source_cfg,
    input logic     [16:0] source_in,

    input page_policy_e page_policy,

    // Shadow state for a simulation driver
    output logic                             rst_n,
    output logic [ENTRIES-1:0]               queued,
    output logic [ENTRIES-1:0]               read_out,
    output logic [ENTRIES-1:0][RESULT_W-1:0] read_since,
    output logic [ENTRIES-1:0]               retiring,
    output logic                             init_gnt,
    output logic                             ref_gnt,
    output logic                             rank_up,
    output logic [       11:0]               since_grant
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned SLOTS = 2;
  localparam int unsigned BGS = 1 << BG_W;
  localparam logic [MAX_RANKS-1:0] RANK_MASK = (RANKS > 1) ? 2'b11 : 2'b01;

  function automatic logic [RANK_W-1:0] slot_rank(int s);
    return (LAYOUT == 2) ? RANK_W'(s) : '0;
  endfunction

  function automatic logic [BG_W-1:0] slot_bg(int s);
    return (LAYOUT == 1) ? BG_W'(s) : '0;
  endfunction

  function automatic logic [BA_W-1:0] slot_ba(int s);
    return (LAYOUT == 0) ? BA_W'(s) : '0;
  endfunction

  req_op_e [ENTRIES-1:0] shadow_op;

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int max4(int a, int b, int c, int d);
    return max2(max2(a, b), max2(c, d));
  endfunction

  // ==========================================================================
  // Programmed timings in nCK
  // ==========================================================================
  // Profile 0 is a short set. Profile 1 sets each bank, column and
  // activate rule above the spacing that the two-stage pick pipeline gives
  // by itself (ACT to CAS 14 nCK, PRE to ACT 11, ACT to PRE 13, CAS to PRE 7),
  // so that the proof depends on the timing engine. With two banks in one
  // bank group, tFAW binds only above two tRC, hence its large value.
  // Profile 2 is profile 0 with the bank group, activate window and rank
  // switch rules above one command a cycle (4 nCK), for the layouts with
  // two bank groups or two ranks. Each _S and _L pair rounds to different
  // cycle counts, so that a command allowed only by the _S rule exists. Its
  // short tXPR brings the first ACT forward by five cycles, which the bounded
  // depth needs. Profile 3, for the age proof, keeps CL 6, CWL 5 and one
  // command a cycle and sets every other timing to 1 nCK except tRC (5). It gives
  // the smallest age cap and leaves the pick pipeline as the only spacing.
  function automatic int by_profile(int p0, int p1, int p2, int p3);
    case (PROFILE)
      0: return p0;
      1: return p1;
      2: return p2;
      default: return p3;
    endcase
  endfunction

  localparam int T_CL = by_profile(6, 10, 6, 6);
  localparam int T_CWL = by_profile(5, 9, 5, 5);
  localparam int T_AL = 0;
  localparam int T_RCD = by_profile(6, 18, 6, 1);
  localparam int T_RP = by_profile(6, 16, 6, 1);
  localparam int T_RAS = by_profile(12, 20, 12, 1);
  localparam int T_RC = by_profile(18, 44, 18, 5);
  localparam int T_RTP = by_profile(4, 10, 4, 1);
  localparam int T_WR = by_profile(6, 10, 6, 1);
  localparam int T_CCD_S = by_profile(4, 4, 5, 4);
  localparam int T_CCD_L = by_profile(5, 6, 9, 4);
  localparam int T_RRD_S = by_profile(4, 4, 5, 4);
  localparam int T_RRD_L = by_profile(5, 6, 9, 4);
  localparam int T_FAW = by_profile(20, 96, 48, 1);
  localparam int T_WTR_S = by_profile(2, 3, 2, 1);
  localparam int T_WTR_L = by_profile(4, 8, 6, 1);
  localparam int T_RTW = by_profile(8, 14, 8, 1);
  localparam int T_RTRS = by_profile(2, 2, 3, 1);
  localparam int T_RFC = by_profile(24, 40, 24, 1);
  localparam int T_XS = by_profile(28, 48, 28, 1);
  localparam int T_XSDLL = by_profile(28, 48, 28, 1);
  localparam int T_XP = by_profile(6, 6, 6, 1);
  localparam int T_CKE = by_profile(4, 4, 4, 1);
  localparam int T_CKESR = by_profile(5, 5, 5, 1);
  localparam int T_MOD = by_profile(8, 8, 8, 1);
  localparam int T_MRD = by_profile(8, 8, 8, 1);
  localparam int T_ZQCS = by_profile(16, 16, 16, 1);
  localparam int T_ZQOPER = by_profile(32, 32, 32, 1);
  localparam int T_ZQINIT = by_profile(32, 32, 32, 1);
  localparam int T_XPR = by_profile(28, 48, 8, 1);

  localparam int WL_BURST = T_CWL + T_AL + 4;

  // ==========================================================================
  // Maintenance timings
  // ==========================================================================
  // With MAINT set each one is a free choice of 1 to MNT_MAX nCK made in
  // reset, otherwise the value of the profile.
  localparam int MNT_MAX = 48;
  localparam int MT_RFC = 0;
  localparam int MT_XS = 1;
  localparam int MT_XSDLL = 2;
  localparam int MT_XP = 3;
  localparam int MT_CKE = 4;
  localparam int MT_CKESR = 5;
  localparam int MT_MOD = 6;
  localparam int MT_MRD = 7;
  localparam int MT_ZQCS = 8;
  localparam int MT_ZQOPER = 9;
  localparam int MT_ZQINIT = 10;
  localparam int MT_XPR = 11;

  logic [11:0][5:0] mnt_nck_q;
  int               t_rfc;
  int               t_xs;
  int               t_xsdll;
  int               t_xp;
  int               t_cke;
  int               t_ckesr;
  int               t_mod;
  int               t_mrd;
  int               t_zqcs;
  int               t_zqoper;
  int               t_zqinit;
  int               t_xpr;

  function automatic int mnt_value(int index, int profile_value);
    return (MAINT != 0) ? int'(mnt_nck_q[index]) : profile_value;
  endfunction

  assign t_rfc    = mnt_value(MT_RFC, T_RFC);
  assign t_xs     = mnt_value(MT_XS, T_XS);
  assign t_xsdll  = mnt_value(MT_XSDLL, T_XSDLL);
  assign t_xp     = mnt_value(MT_XP, T_XP);
  assign t_cke    = mnt_value(MT_CKE, T_CKE);
  assign t_ckesr  = mnt_value(MT_CKESR, T_CKESR);
  assign t_mod    = mnt_value(MT_MOD, T_MOD);
  assign t_mrd    = mnt_value(MT_MRD, T_MRD);
  assign t_zqcs   = mnt_value(MT_ZQCS, T_ZQCS);
  assign t_zqoper = mnt_value(MT_ZQOPER, T_ZQOPER);
  assign t_zqinit = mnt_value(MT_ZQINIT, T_ZQINIT);
  assign t_xpr    = mnt_value(MT_XPR, T_XPR);

  // ==========================================================================
  // Age cap at this size
  // ==========================================================================
  // Row change, bus turn, access slot, batch, maintenance and self-refresh
  // exit terms of the interface specification, in cycles. The floors 13, 11,
  // 14 and 8 nCK are the spacing that the pick pipeline gives by itself.
  localparam int T_REFI = 1560;
  localparam int CAP_CLOSE = max4(T_RAS, WL_BURST + T_WR, T_AL + T_RTP, 13);
  localparam int CAP_ROW = (CAP_CLOSE + max2(T_RP, 11) + max2(T_RCD, 14) + T_FAW + 3) / 4;
  localparam int CAP_TURN = (max2(T_RTW, 8) + max2(WL_BURST + T_WTR_L, 8) + 2 * T_RTRS + 3) / 4;
  localparam int CAP_BATCH = RANK_BATCH * max2((T_CCD_L + 3) / 4, 3);
  localparam int CAP_SLOT = 2 * CAP_ROW + CAP_TURN + RESULT_LAT + CAP_BATCH + 4;
  localparam int CAP_EXIT = (max2(T_XS, T_XSDLL) + 3) / 4;
  localparam int CAP_SCHED = AGE_THRESH + 3 * ENTRIES * CAP_SLOT + CAP_EXIT;
  localparam int CAP_MNT = (max4(T_RFC, T_ZQCS, T_ZQOPER, T_MOD) + 3) / 4 + CAP_ROW;
  localparam int CAP_MNT_COUNT = 2 + CAP_SCHED / (T_REFI / 4);
  localparam int AGE_CAP = CAP_SCHED + CAP_MNT_COUNT * CAP_MNT;
  localparam int HEAD_LIMIT = (HEAD_CAP != 0) ? HEAD_CAP : (AGE_CAP + 1) / ENTRIES - 1;

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started;

  // ==========================================================================
  // Design under proof
  // ==========================================================================
  tdmc_cfg_if csr ();
  tdmc_queue_if queue ();
  tdmc_bank_if bank ();
  tdmc_cmd_if cmd ();
  tdmc_maint_if maint_ref ();
  tdmc_maint_if maint_init ();
  tdmc_rd_result_if rd_result ();

  logic         [MAX_RANKS-1:0] rank_pending;
  logic                         bus_idle;
  batch_hint_t                  batch_hint;
  cfg_t                         cfg;
  page_policy_e                 policy_q;
  cfg_t                         source_cfg_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      policy_q     <= page_policy;
      mnt_nck_q    <= mnt_nck;
      source_cfg_q <= source_cfg;
    end
  end

  always_comb begin
    cfg                    = '0;
    cfg.geom.two_ranks     = (RANKS > 1);
    cfg.timing.cl          = 6'(T_CL);
    cfg.timing.cwl         = 6'(T_CWL);
    cfg.timing.al          = 6'(T_AL);
    cfg.timing.t_rcd       = 8'(T_RCD);
    cfg.timing.t_rp        = 8'(T_RP);
    cfg.timing.t_ras       = 8'(T_RAS);
    cfg.timing.t_rc        = 8'(T_RC);
    cfg.timing.t_rtp       = 8'(T_RTP);
    cfg.timing.t_wr        = 8'(T_WR);
    cfg.timing.t_ccd_s     = 8'(T_CCD_S);
    cfg.timing.t_ccd_l     = 8'(T_CCD_L);
    cfg.timing.t_rrd_s     = 8'(T_RRD_S);
    cfg.timing.t_rrd_l     = 8'(T_RRD_L);
    cfg.timing.t_faw       = 8'(T_FAW);
    cfg.timing.t_wtr_s     = 8'(T_WTR_S);
    cfg.timing.t_wtr_l     = 8'(T_WTR_L);
    cfg.timing.t_rtw       = 8'(T_RTW);
    cfg.timing.t_rtrs      = 8'(T_RTRS);
    cfg.timing.t_cke       = 8'(t_cke);
    cfg.timing.t_ckesr     = 8'(t_ckesr);
    cfg.timing.t_xp        = 8'(t_xp);
    cfg.timing.t_mod       = 8'(t_mod);
    cfg.timing.t_mrd       = 8'(t_mrd);
    cfg.timing.t_rfc       = 11'(t_rfc);
    cfg.timing.t_xs        = 11'(t_xs);
    cfg.timing.t_xsdll     = 11'(t_xsdll);
    cfg.timing.t_xpr       = 11'(t_xpr);
    cfg.timing.t_zqcs      = 10'(t_zqcs);
    cfg.timing.t_zqoper    = 10'(t_zqoper);
    cfg.timing.t_zqinit    = 11'(t_zqinit);
    cfg.timing.t_refi      = 16'(T_REFI);
    cfg.sched.wm_high      = 6'd6;
    cfg.sched.wm_low       = 6'd2;
    cfg.sched.min_batch    = 8'(MIN_BATCH);
    cfg.sched.wr_idle_exit = 8'd4;
    cfg.sched.age_thresh   = 12'(AGE_THRESH);
    cfg.sched.escal_time   = 12'd0;
    cfg.sched.page_policy  = policy_q;
    cfg.sched.rank_batch   = 8'(RANK_BATCH);
    cfg.sched.sched_phase  = 8'(SCHED_PHASE);
    cfg.sched.row_idle     = 8'(ROW_IDLE);
    cfg.sched.row_run      = 8'(ROW_RUN);
    cfg.sched.page_idle    = 8'(PAGE_IDLE);
    cfg.misc.prof_quota    = 6'(ENTRIES);
    if (MAINT == 2) begin
      cfg.refresh           = source_cfg_q.refresh;
      cfg.init              = source_cfg_q.init;
      cfg.dfi               = source_cfg_q.dfi;
      cfg.misc.rank_offline = source_cfg_q.misc.rank_offline;
      cfg.timing.t_refi     = source_cfg_q.timing.t_refi;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_qos[p].rd_max = 6'(ENTRIES);
      cfg.port_qos[p].wr_max = 6'(ENTRIES);
    end
  end

  assign csr.cfg = cfg;
  assign csr.cmd = (MAINT == 2) ? source_cmd : '0;

  tdmc_sched #(
      .ENTRIES(ENTRIES),
      .RANKS  (RANKS),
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
      .batch_hint  (batch_hint)
  );

  tdmc_timing #(
      .RANKS(RANKS),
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
  always_comb begin
    entry_t ins;
    ins                      = '0;
    ins.op                   = insert_op;
    ins.src                  = insert_src;
    ins.addr.rank            = slot_rank(int'(insert_ba[0]));
    ins.addr.bg              = slot_bg(int'(insert_ba[0]));
    ins.addr.ba              = slot_ba(int'(insert_ba[0]));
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

  end

  // ==========================================================================
  // Maintenance sources
  // ==========================================================================
  logic init_done;
  logic zq_done;
  logic upd_defer;
  logic upd_stop;
  logic [MAX_RANKS-1:0] ref_forced;
  logic [MAX_RANKS-1:0] rank_sref;
  logic [MAX_RANKS-1:0] rank_pdown;

  if (MAINT == 2) begin : g_sources
    logic                 mstr_active;
    logic                 mstr_prep;
    logic [MAX_RANKS-1:0] mstr_sr;
    logic [          1:0] mstr_type;
    logic                 mstr_ready;

    // verilator lint_off PINCONNECTEMPTY
    tdmc_refresh #(
        .RANKS(RANKS)
    ) u_refresh (
        .clk          (clk),
        .rst_n        (rst_n),
        .csr          (csr),
        .cmd          (cmd),
        .maint        (maint_ref),
        .init_done    (init_done),
        .prof_hold    (source_in[1:0]),
        .rank_sref    (rank_sref),
        .rank_pdown   (rank_pdown),
        .zq_done      (zq_done),
        .mstr_active  (mstr_active),
        .mstr_prep    (mstr_prep),
        .mstr_sr      (mstr_sr),
        .mstr_type    (mstr_type),
        .mstr_ready   (mstr_ready),
        .clk_ready    (source_in[2]),
        .clk_stop_ok  (),
        .insert_valid (queue.insert_valid),
        .insert_entry (queue.insert_entry),
        .bank_open    (bank.open),
        .bank_open_row(bank.open_row),
        .upd_defer    (upd_defer),
        .upd_stop     (upd_stop),
        .ref_forced   (ref_forced)
    );

    tdmc_init #(
        .RANKS(RANKS)
    ) u_init (
        .clk                  (clk),
        .rst_n                (rst_n),
        .csr                  (csr),
        .maint                (maint_init),
        .bus_idle             (bus_idle),
        .zq_done              (zq_done),
        .dram_reset_n         (),
        .init_done            (init_done),
        .init_done_pulse      (),
        .init_busy            (),
        .init_error           (),
        .mr_busy              (),
        .phymstr_active       (),
        .phymstr_late         (),
        .upd_defer            (upd_defer),
        .upd_stop             (upd_stop),
        .ref_forced           (ref_forced),
        .wr_dbi_prog          (source_in[3]),
        .rd_dbi_prog          (source_in[4]),
        .cl_base              (6'(T_CL)),
        .rank_pending         (rank_pending),
        .rd_idle              (source_in[5]),
        .rank_sref            (rank_sref),
        .rank_pdown           (rank_pdown),
        .wr_dbi_active        (),
        .rd_dbi_active        (),
        .admit_hold           (),
        .lp_suspend           (),
        .dbi_busy             (),
        .mstr_active          (mstr_active),
        .mstr_prep            (mstr_prep),
        .mstr_sr              (mstr_sr),
        .mstr_type            (mstr_type),
        .mstr_ready           (mstr_ready),
        .dfi_init_start       (),
        .dfi_init_complete    (source_in[6]),
        .dfi_phymstr_req      (source_in[7]),
        .dfi_phymstr_cs_state (source_in[9:8]),
        .dfi_phymstr_state_sel(source_in[10]),
        .dfi_phymstr_type     (source_in[12:11]),
        .dfi_phymstr_ack      (),
        .dfi_phyupd_req       (source_in[13]),
        .dfi_phyupd_type      (source_in[15:14]),
        .dfi_phyupd_ack       (),
        .ctrlupd_req          (),
        .dfi_ctrlupd_ack      (source_in[16])
    );
    // verilator lint_on PINCONNECTEMPTY
  end else begin : g_free_sources
    assign init_done  = 1'b0;
    assign zq_done    = 1'b0;
    assign upd_defer  = 1'b0;
    assign upd_stop   = 1'b0;
    assign ref_forced = '0;
    assign rank_sref  = '0;
    assign rank_pdown = '0;

    always_comb begin
      maint_init.req           = init_req;
      maint_init.cmd           = '0;
      maint_init.cmd.op        = init_op;
      maint_init.cmd.rank_mask = RANK_MASK;
      maint_init.block         = '0;
      maint_init.close         = '0;
      maint_init.hold          = 1'b0;
      if (MAINT != 0) begin
        maint_init.cmd.rank_mask = init_mask & RANK_MASK;
        maint_init.block         = init_block & RANK_MASK;
        maint_init.close         = init_close & RANK_MASK;
        maint_init.hold          = mnt_hold;
      end
      maint_ref.req           = ref_req;
      maint_ref.cmd           = '0;
      maint_ref.cmd.op        = ref_op;
      maint_ref.cmd.rank_mask = (MAINT != 0) ? (ref_mask & RANK_MASK) : RANK_MASK;
      maint_ref.hold          = 1'b0;
      maint_ref.block         = RANK_MASK & {MAX_RANKS{ref_block}};
      maint_ref.close         = RANK_MASK & {MAX_RANKS{ref_close}};
    end
  end

  // ==========================================================================
  // Shadow queue state seen at the interfaces
  // ==========================================================================
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      retiring[e] = (queue.retire_valid[0] && (queue.retire_idx[0] == ENTRY_W'(e))) ||
          (queue.retire_valid[1] && (queue.retire_idx[1] == ENTRY_W'(e)));
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_shadow
    logic read_cas;
    logic result_here;

    assign read_cas = cmd.cas.valid && !cmd.cas.write && (cmd.cas.tag.entry == ENTRY_W'(e)) &&
        ((cmd.cas.tag.op == OP_PWRITE) || (cmd.cas.tag.op == OP_SCRUB));
    assign result_here = result_valid && (result_entry == ENTRY_W'(e));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        queued[e]     <= 1'b0;
        read_out[e]   <= 1'b0;
        read_since[e] <= '0;
        shadow_op[e]  <= OP_READ;
      end else begin
        if (insert_valid && (insert_idx == ENTRY_W'(e))) begin
          queued[e]    <= 1'b1;
          shadow_op[e] <= insert_op;
        end else if (retiring[e]) begin
          queued[e] <= 1'b0;
        end

        if (read_cas) begin
          read_out[e]   <= 1'b1;
          read_since[e] <= '0;
        end else if (result_here) begin
          read_out[e] <= 1'b0;
        end else if (read_out[e] && (read_since[e] != '1)) begin
          read_since[e] <= read_since[e] + RESULT_W'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Maintenance source state
  // ==========================================================================
  logic init_pend;
  logic ref_pend;

  assign init_gnt = maint_init.gnt;
  assign ref_gnt  = maint_ref.gnt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_up     <= 1'b0;
      init_pend   <= 1'b0;
      ref_pend    <= 1'b0;
      since_grant <= '1;
    end else begin
      if (cmd.mnt.valid && (cmd.mnt.op == MNT_CKE)) begin
        rank_up <= 1'b1;
      end
      init_pend <= init_req && !maint_init.gnt;
      ref_pend  <= ref_req && !maint_ref.gnt;
      if (cmd.mnt.valid) begin
        since_grant <= '0;
      end else if (since_grant != '1) begin
        since_grant <= since_grant + 12'd1;
      end
    end
  end

`ifdef FORMAL
  // ==========================================================================
  // Interface rules
  // ==========================================================================
  mnt_op_e                 init_op_q;
  mnt_op_e                 ref_op_q;
  logic    [MAX_RANKS-1:0] ref_mask_q;
  logic    [MAX_RANKS-1:0] init_mask_q;

  always_ff @(posedge clk) begin
    init_op_q   <= init_op;
    ref_op_q    <= ref_op;
    ref_mask_q  <= maint_ref.cmd.rank_mask;
    init_mask_q <= maint_init.cmd.rank_mask;
  end

  always_comb begin
    if (!rst_n) begin
      assume (!insert_valid && !result_valid && !init_req && !ref_req);
    end
    assume (page_policy inside {PAGE_OPEN, PAGE_CLOSED, PAGE_ADAPTIVE});

    // Inserts into a free entry, one that is not freed in this cycle
    if (insert_valid) begin
      assume (insert_idx < ENTRY_W'(ENTRIES));
      assume (!queued[insert_idx[IDX_W-1:0]] && !retiring[insert_idx[IDX_W-1:0]]);
      assume (insert_ba < BA_W'(SLOTS));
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

    // Read results only for merge and scrub reads on the bus
    if (result_valid) begin
      assume (result_entry < ENTRY_W'(ENTRIES));
      assume (read_out[result_entry[IDX_W-1:0]]);
    end

    // Maintenance requests hold until granted. The maintenance proof drops
    // this rule, because the refresh unit withdraws requests.
    if (init_pend && (MAINT == 0)) begin
      assume (init_req && (init_op == init_op_q) && (maint_init.cmd.rank_mask == init_mask_q));
    end
    if (init_req) begin
      assume ((init_op == MNT_CKE) ? (maint_init.cmd.rank_mask == RANK_MASK) :
              (maint_init.cmd.rank_mask != '0));
    end
    if (ref_pend && (MAINT == 0)) begin
      assume (ref_req && (ref_op == ref_op_q) && (maint_ref.cmd.rank_mask == ref_mask_q));
    end
    if (ref_req) begin
      assume (maint_ref.cmd.rank_mask != '0);
    end
    if (rst_n && (MAINT != 0)) begin
      for (int k = 0; k < 12; k++) begin
        assume ((mnt_nck_q[k] != '0) && (int'(mnt_nck_q[k]) <= MNT_MAX));
      end
    end
    if (init_req) begin
      assume (rank_up ? (init_op inside {MNT_MRS, MNT_ZQCL}) : (init_op == MNT_CKE));
    end
    if (ref_req) begin
      assume (rank_up && (ref_op inside {MNT_REF, MNT_ZQCS, MNT_ZQCL, MNT_MRS, MNT_PDE,
                                         MNT_PDX, MNT_SRE, MNT_SRX}));
    end
  end

  // Firmware starts initialization once and never again, because a second
  // start resets the devices.
  logic init_started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_started <= 1'b0;
    end else if (csr.cmd.init_start) begin
      init_started <= 1'b1;
    end
  end

  always_comb begin
    if (!rst_n || init_started) begin
      assume (!source_cmd.init_start);
    end
  end

  // Age proof only: a read path of bounded latency and sparse maintenance
  // that the refresh unit covers with block until its grant.
  if (RESULT_LAT != 0) begin : g_result_lat
    always_comb begin
      for (int e = 0; e < ENTRIES; e++) begin
        assume (!read_out[e] || (read_since[e] < RESULT_W'(RESULT_LAT)));
      end
    end
  end

  // Initialization raises CKE in the first cycle and sends nothing else.
  // The ports open once the rank is up, and the refresh source sends REF,
  // ZQ calibration and MR writes only, because power-down and self-refresh
  // need the rank idle and are left out of the age proof.
  if (MNT_GAP != 0) begin : g_mnt_gap
    logic        ref_busy;
    logic        ref_busy_q;
    logic [11:0] since_busy;

    // Block and close of the refresh source start an episode at most once
    // per MNT_GAP, as the refresh unit does once per refresh interval.
    // Free episodes would let the harness close the rows of an entry faster
    // than it can open them.
    assign ref_busy = ref_block || ref_close;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ref_busy_q <= 1'b0;
        since_busy <= '1;
      end else begin
        ref_busy_q <= ref_busy;
        if (ref_busy) begin
          since_busy <= '0;
        end else if (since_busy != '1) begin
          since_busy <= since_busy + 12'd1;
        end
      end
    end

    // An episode lasts at most BLOCK_MAX cycles, which also asks the
    // scheduler to grant a request within that time. Cycles of a block are
    // not counted in the waits, so without this bound an induction trace can
    // pass its whole depth in one block.
    logic [3:0] busy_cycles;

    always_ff @(posedge clk) begin
      if (!rst_n || !ref_busy) begin
        busy_cycles <= '0;
      end else if (busy_cycles != '1) begin
        busy_cycles <= busy_cycles + 4'd1;
      end
    end

    // The queue invariants are proved without the episode rule
`ifdef PROVE_AGE
    always_comb begin
      if (rst_n && ref_busy && !ref_busy_q) begin
        assume (since_busy >= 12'(MNT_GAP));
      end
      if (rst_n && ref_busy) begin
        assume (busy_cycles < 4'(BLOCK_MAX));
      end
    end
`endif

    always_comb begin
      if (rst_n && !rank_up && (since_grant == '1)) begin
        assume (init_req);
      end
      if (rank_up) begin
        assume (!init_req);
      end
      if (!rank_up) begin
        assume (!insert_valid);
      end
      if (ref_req) begin
        assume (ref_op inside {MNT_REF, MNT_ZQCS, MNT_ZQCL, MNT_MRS});
      end
      if (rank_up && ref_req) begin
        assume (ref_block && (since_grant >= 12'(MNT_GAP)));
      end
    end
  end
`endif

  // ==========================================================================
  // Command history in nCK
  // ==========================================================================
  // Each record holds the nCK from its command to phase 0 of this cycle,
  // saturating at AGE_SAT, which lies above every rule. An implied
  // precharge still ahead is negative.
  localparam int unsigned HW = 8;
  localparam logic signed [HW-1:0] AGE_SAT = 8'sd120;

  typedef logic signed [HW-1:0] hist_t;

  function automatic hist_t advance(hist_t value);
    return (value >= AGE_SAT) ? AGE_SAT : value + hist_t'(4);
  endfunction

  function automatic hist_t at_phase(int unsigned phase);
    return hist_t'(4 - int'(phase));
  endfunction

  hist_t [SLOTS-1:0]          act_age;
  hist_t [SLOTS-1:0]          pre_age;
  hist_t [SLOTS-1:0]          rd_age;
  hist_t [SLOTS-1:0]          wr_age;
  logic  [SLOTS-1:0]          open;
  hist_t [RANKS-1:0][BGS-1:0] bg_act_age;
  hist_t [RANKS-1:0][BGS-1:0] bg_rd_age;
  hist_t [RANKS-1:0][BGS-1:0] bg_wr_age;
  hist_t [RANKS-1:0]          rank_act_age;
  hist_t [RANKS-1:0]          rank_rd_age;
  hist_t [RANKS-1:0]          rank_wr_age;
  hist_t [RANKS-1:0][    3:0] faw_age;
  hist_t [RANKS-1:0]          ref_age;

  logic  [SLOTS-1:0]          act_here;
  logic  [SLOTS-1:0]          pre_here;
  logic  [SLOTS-1:0]          cas_here;
  logic  [RANKS-1:0]          ref_here;
  logic  [RANKS-1:0]          cke_here;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      act_here[s] = cmd.act.valid && (cmd.act.rank == slot_rank(s)) && (cmd.act.bg == slot_bg(s)) &&
          (cmd.act.ba == slot_ba(s));
      pre_here[s] = cmd.pre.valid && (cmd.pre.rank == slot_rank(s)) &&
          (cmd.pre.all || ((cmd.pre.bg == slot_bg(s)) && (cmd.pre.ba == slot_ba(s))));
      cas_here[s] = cmd.cas.valid && (cmd.cas.rank == slot_rank(s)) && (cmd.cas.bg == slot_bg(s)) &&
          (cmd.cas.ba == slot_ba(s));
    end
    for (int r = 0; r < RANKS; r++) begin
      ref_here[r] = cmd.mnt.valid && cmd.mnt.rank_mask[r] && (cmd.mnt.op == MNT_REF);
      cke_here[r] = cmd.mnt.valid && cmd.mnt.rank_mask[r] && (cmd.mnt.op == MNT_CKE);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_age      <= {SLOTS{AGE_SAT}};
      pre_age      <= {SLOTS{AGE_SAT}};
      rd_age       <= {SLOTS{AGE_SAT}};
      wr_age       <= {SLOTS{AGE_SAT}};
      open         <= '0;
      bg_act_age   <= {(RANKS * BGS) {AGE_SAT}};
      bg_rd_age    <= {(RANKS * BGS) {AGE_SAT}};
      bg_wr_age    <= {(RANKS * BGS) {AGE_SAT}};
      rank_act_age <= {RANKS{AGE_SAT}};
      rank_rd_age  <= {RANKS{AGE_SAT}};
      rank_wr_age  <= {RANKS{AGE_SAT}};
      faw_age      <= {(RANKS * 4) {AGE_SAT}};
      ref_age      <= {RANKS{AGE_SAT}};
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        act_age[s] <= act_here[s] ? at_phase(PHASE_ACT) : advance(act_age[s]);
        rd_age[s]  <= (cas_here[s] && !cmd.cas.write) ? at_phase(PHASE_CAS) : advance(rd_age[s]);
        wr_age[s]  <= (cas_here[s] && cmd.cas.write) ? at_phase(PHASE_CAS) : advance(wr_age[s]);

        // The device starts an auto-precharge once the CAS recovery and tRAS
        // have both passed.
        if (cas_here[s] && cmd.cas.ap) begin
          hist_t recovery;
          hist_t ras_done;
          recovery = hist_t'(PHASE_CAS) + (cmd.cas.write ? hist_t'(WL_BURST + T_WR) :
                                                          hist_t'(T_AL + T_RTP));
          ras_done = hist_t'(T_RAS) - act_age[s];
          pre_age[s] <= hist_t'(4) - ((recovery > ras_done) ? recovery : ras_done);
          open[s]    <= 1'b0;
        end else if (pre_here[s] && open[s]) begin
          pre_age[s] <= at_phase(PHASE_PRE);
          open[s]    <= 1'b0;
        end else begin
          pre_age[s] <= advance(pre_age[s]);
          if (act_here[s]) begin
            open[s] <= 1'b1;
          end else if (cke_here[slot_rank(s)]) begin
            open[s] <= 1'b0;
          end
        end
      end

      for (int r = 0; r < RANKS; r++) begin
        logic act_rank;
        logic rd_rank;
        logic wr_rank;
        act_rank = cmd.act.valid && (cmd.act.rank == RANK_W'(r));
        rd_rank  = cmd.cas.valid && !cmd.cas.write && (cmd.cas.rank == RANK_W'(r));
        wr_rank  = cmd.cas.valid && cmd.cas.write && (cmd.cas.rank == RANK_W'(r));

        for (int g = 0; g < BGS; g++) begin
          bg_act_age[r][g] <= (act_rank && (cmd.act.bg == BG_W'(g))) ? at_phase(
              PHASE_ACT
          ) : advance(
              bg_act_age[r][g]
          );
          bg_rd_age[r][g] <= (rd_rank && (cmd.cas.bg == BG_W'(g))) ? at_phase(
              PHASE_CAS
          ) : advance(
              bg_rd_age[r][g]
          );
          bg_wr_age[r][g] <= (wr_rank && (cmd.cas.bg == BG_W'(g))) ? at_phase(
              PHASE_CAS
          ) : advance(
              bg_wr_age[r][g]
          );
        end

        rank_act_age[r] <= act_rank ? at_phase(PHASE_ACT) : advance(rank_act_age[r]);
        rank_rd_age[r]  <= rd_rank ? at_phase(PHASE_CAS) : advance(rank_rd_age[r]);
        rank_wr_age[r]  <= wr_rank ? at_phase(PHASE_CAS) : advance(rank_wr_age[r]);

        if (act_rank) begin
          faw_age[r] <= {
            advance(faw_age[r][2]),
            advance(faw_age[r][1]),
            advance(faw_age[r][0]),
            at_phase(PHASE_ACT)
          };
        end else begin
          for (int k = 0; k < 4; k++) begin
            faw_age[r][k] <= advance(faw_age[r][k]);
          end
        end

        ref_age[r] <= ref_here[r] ? at_phase(PHASE_MNT) : advance(ref_age[r]);
      end
    end
  end

  // ==========================================================================
  // Maintenance history per rank
  // ==========================================================================
  // The power state follows the commands on the bus (0 reset, 1 active,
  // 2 power-down, 3 self-refresh). The last CKE edge is the latest CKE,
  // PDE, PDX, SRE or SRX.
  localparam logic [1:0] POWER_RESET = 2'd0;
  localparam logic [1:0] POWER_ACTIVE = 2'd1;
  localparam logic [1:0] POWER_DOWN = 2'd2;
  localparam logic [1:0] POWER_SREF = 2'd3;

  hist_t [RANKS-1:0]      mrs_age;
  hist_t [RANKS-1:0]      zqcs_age;
  hist_t [RANKS-1:0]      zqcl_age;
  hist_t [RANKS-1:0]      srx_age;
  hist_t [RANKS-1:0]      pdx_age;
  hist_t [RANKS-1:0]      cke_age;
  hist_t [RANKS-1:0]      edge_age;
  logic  [RANKS-1:0]      edge_sre;
  logic  [RANKS-1:0]      zq_first;
  logic  [RANKS-1:0]      zq_init;
  logic  [RANKS-1:0][1:0] power;
  logic  [RANKS-1:0]      mnt_here;

  always_comb begin
    for (int r = 0; r < RANKS; r++) begin
      mnt_here[r] = cmd.mnt.valid && cmd.mnt.rank_mask[r];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mrs_age  <= {RANKS{AGE_SAT}};
      zqcs_age <= {RANKS{AGE_SAT}};
      zqcl_age <= {RANKS{AGE_SAT}};
      srx_age  <= {RANKS{AGE_SAT}};
      pdx_age  <= {RANKS{AGE_SAT}};
      cke_age  <= {RANKS{AGE_SAT}};
      edge_age <= {RANKS{AGE_SAT}};
      edge_sre <= '0;
      zq_first <= '1;
      zq_init  <= '0;
      power    <= '0;
    end else begin
      for (int r = 0; r < RANKS; r++) begin
        mnt_op_e op;
        logic    edge_now;
        op = cmd.mnt.op;
        edge_now = mnt_here[r] && (op inside {MNT_CKE, MNT_PDE, MNT_PDX, MNT_SRE, MNT_SRX});

        mrs_age[r] <= (mnt_here[r] && (op == MNT_MRS)) ? at_phase(PHASE_MNT) : advance(mrs_age[r]);
        zqcs_age[r] <= (mnt_here[r] && (op == MNT_ZQCS)) ? at_phase(
            PHASE_MNT
        ) : advance(
            zqcs_age[r]
        );
        zqcl_age[r] <= (mnt_here[r] && (op == MNT_ZQCL)) ? at_phase(
            PHASE_MNT
        ) : advance(
            zqcl_age[r]
        );
        srx_age[r] <= (mnt_here[r] && (op == MNT_SRX)) ? at_phase(PHASE_MNT) : advance(srx_age[r]);
        pdx_age[r] <= (mnt_here[r] && (op == MNT_PDX)) ? at_phase(PHASE_MNT) : advance(pdx_age[r]);
        cke_age[r] <= (mnt_here[r] && (op == MNT_CKE)) ? at_phase(PHASE_MNT) : advance(cke_age[r]);
        edge_age[r] <= edge_now ? at_phase(PHASE_MNT) : advance(edge_age[r]);
        if (edge_now) begin
          edge_sre[r] <= (op == MNT_SRE);
        end

        if (mnt_here[r]) begin
          case (op)
            MNT_CKE: begin
              power[r]    <= POWER_ACTIVE;
              zq_first[r] <= 1'b1;
            end
            MNT_ZQCL: begin
              zq_init[r]  <= zq_first[r];
              zq_first[r] <= 1'b0;
            end
            MNT_PDE: power[r] <= POWER_DOWN;
            MNT_SRE: power[r] <= POWER_SREF;
            MNT_PDX, MNT_SRX: power[r] <= POWER_ACTIVE;
            default: ;
          endcase
        end
      end
    end
  end

  // ==========================================================================
  // Timing rules on the commands of this cycle
  // ==========================================================================
  // Every rule reads as a gap in nCK from the recorded command to the phase
  // of the command now. A command to a bank outside the slots fails the
  // bank state rules.
  localparam int WTR_RANK = (T_CWL + 4 + T_RTRS > T_CL) ? T_CWL + 4 + T_RTRS - T_CL : 0;

  logic ok_act_closed;
  logic ok_trc;
  logic ok_trp;
  logic ok_trrd_s;
  logic ok_trrd_l;
  logic ok_tfaw;
  logic ok_act_trfc;
  logic ok_tras;
  logic ok_trtp;
  logic ok_twr;
  logic ok_cas_open;
  logic ok_trcd;
  logic ok_tccd_s;
  logic ok_tccd_l;
  logic ok_twtr_s;
  logic ok_twtr_l;
  logic ok_trtw;
  logic ok_trank;
  logic ok_ref_closed;
  logic ok_ref_trp;
  logic ok_ref_trfc;

  function automatic logic gap(hist_t age, int unsigned phase, int nck);
    return (age + hist_t'(phase)) >= hist_t'(nck);
  endfunction

  always_comb begin
    logic              cas_rd;
    logic              cas_wr;
    logic [RANK_W-1:0] ar;
    logic [RANK_W-1:0] cr;
    cas_rd        = cmd.cas.valid && !cmd.cas.write;
    cas_wr        = cmd.cas.valid && cmd.cas.write;
    ar            = (RANKS > 1) ? cmd.act.rank : '0;
    cr            = (RANKS > 1) ? cmd.cas.rank : '0;

    // Activate
    ok_act_closed = !cmd.act.valid || (act_here != '0);
    ok_trc        = 1'b1;
    ok_trp        = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (act_here[s]) begin
        ok_act_closed = ok_act_closed && !open[s];
        ok_trc        = gap(act_age[s], PHASE_ACT, T_RC);
        ok_trp        = gap(pre_age[s], PHASE_ACT, T_RP);
      end
    end
    ok_trrd_s   = !cmd.act.valid || gap(rank_act_age[ar], PHASE_ACT, T_RRD_S);
    ok_trrd_l   = !cmd.act.valid || gap(bg_act_age[ar][cmd.act.bg], PHASE_ACT, T_RRD_L);
    ok_tfaw     = !cmd.act.valid || gap(faw_age[ar][3], PHASE_ACT, T_FAW);
    ok_act_trfc = !cmd.act.valid || gap(ref_age[ar], PHASE_ACT, t_rfc);

    // Precharge of an open bank, one or all
    ok_tras     = 1'b1;
    ok_trtp     = 1'b1;
    ok_twr      = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (pre_here[s] && open[s]) begin
        ok_tras = ok_tras && gap(act_age[s], PHASE_PRE, T_RAS);
        ok_trtp = ok_trtp && gap(rd_age[s], PHASE_PRE, T_AL + T_RTP);
        ok_twr  = ok_twr && gap(wr_age[s], PHASE_PRE, WL_BURST + T_WR);
      end
    end

    // Column
    ok_cas_open = !cmd.cas.valid || (cas_here != '0);
    ok_trcd     = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (cas_here[s]) begin
        ok_cas_open = ok_cas_open && open[s];
        ok_trcd     = gap(act_age[s], PHASE_CAS, T_RCD);
      end
    end
    ok_tccd_s = !(cas_rd && !gap(rank_rd_age[cr], PHASE_CAS, T_CCD_S)) &&
        !(cas_wr && !gap(rank_wr_age[cr], PHASE_CAS, T_CCD_S));
    ok_tccd_l = !(cas_rd && !gap(bg_rd_age[cr][cmd.cas.bg], PHASE_CAS, T_CCD_L)) &&
        !(cas_wr && !gap(bg_wr_age[cr][cmd.cas.bg], PHASE_CAS, T_CCD_L));
    ok_twtr_s = !cas_rd || gap(rank_wr_age[cr], PHASE_CAS, WL_BURST + T_WTR_S);
    ok_twtr_l = !cas_rd || gap(bg_wr_age[cr][cmd.cas.bg], PHASE_CAS, WL_BURST + T_WTR_L);
    ok_trtw = !cas_wr || gap(rank_rd_age[cr], PHASE_CAS, T_RTW);

    // Rank switch, a CAS after a CAS to the other rank
    ok_trank = 1'b1;
    for (int r = 0; r < RANKS; r++) begin
      if (cmd.cas.valid && (RANK_W'(r) != cr)) begin
        ok_trank = ok_trank && (cas_wr ? (gap(rank_wr_age[r], PHASE_CAS, 4 + T_RTRS) &&
                                          gap(rank_rd_age[r], PHASE_CAS, T_RTW + T_RTRS)) :
                                (gap(rank_rd_age[r], PHASE_CAS, 4 + T_RTRS) &&
                                 gap(rank_wr_age[r], PHASE_CAS, WTR_RANK)));
      end
    end

    // Refresh
    ok_ref_closed = 1'b1;
    ok_ref_trp    = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (ref_here[slot_rank(s)]) begin
        ok_ref_closed = ok_ref_closed && !open[s];
        ok_ref_trp = ok_ref_trp && gap(pre_age[s], PHASE_MNT, T_RP) &&
            gap(act_age[s], PHASE_MNT, T_RC);
      end
    end
    ok_ref_trfc = 1'b1;
    for (int r = 0; r < RANKS; r++) begin
      ok_ref_trfc = ok_ref_trfc && (!ref_here[r] || gap(ref_age[r], PHASE_MNT, t_rfc));
    end
  end

  // ==========================================================================
  // Maintenance and power rules
  // ==========================================================================
  // A busy time applies to every later command of the rank on the bus
  // other than CKE, PDX and SRX. tMOD leaves out MRS, which waits tMRD.
  logic ok_trfc;
  logic ok_tmod;
  logic ok_tmrd;
  logic ok_tzq;
  logic ok_txs;
  logic ok_txsdll;
  logic ok_txp;
  logic ok_txpr;
  logic ok_tcke;
  logic ok_pde_cas;
  logic ok_mnt_closed;
  logic ok_mnt_trp;
  logic ok_power;

  function automatic logic spaced_all(hist_t age, int nck, logic act_now, logic pre_now,
                                      logic cas_now, logic mnt_now);
    return (!act_now || gap(age, PHASE_ACT, nck)) && (!pre_now || gap(age, PHASE_PRE, nck)) &&
        (!cas_now || gap(age, PHASE_CAS, nck)) && (!mnt_now || gap(age, PHASE_MNT, nck));
  endfunction

  always_comb begin
    ok_trfc       = 1'b1;
    ok_tmod       = 1'b1;
    ok_tmrd       = 1'b1;
    ok_tzq        = 1'b1;
    ok_txs        = 1'b1;
    ok_txsdll     = 1'b1;
    ok_txp        = 1'b1;
    ok_txpr       = 1'b1;
    ok_tcke       = 1'b1;
    ok_pde_cas    = 1'b1;
    ok_mnt_closed = 1'b1;
    ok_mnt_trp    = 1'b1;
    ok_power      = 1'b1;
    for (int r = 0; r < RANKS; r++) begin
      logic    act_r;
      logic    pre_r;
      logic    cas_r;
      logic    rd_r;
      logic    busy_r;
      logic    mod_r;
      mnt_op_e op;
      op = cmd.mnt.op;
      act_r = cmd.act.valid && ((RANKS == 1) || (cmd.act.rank == RANK_W'(r)));
      pre_r = cmd.pre.valid && ((RANKS == 1) || (cmd.pre.rank == RANK_W'(r)));
      cas_r = cmd.cas.valid && ((RANKS == 1) || (cmd.cas.rank == RANK_W'(r)));
      rd_r = cas_r && !cmd.cas.write;
      busy_r = mnt_here[r] && (op inside {MNT_REF, MNT_MRS, MNT_ZQCS, MNT_ZQCL, MNT_SRE, MNT_PDE});
      mod_r = busy_r && (op != MNT_MRS);

      ok_trfc = ok_trfc && spaced_all(ref_age[r], t_rfc, act_r, pre_r, cas_r, busy_r);
      ok_tmod = ok_tmod && spaced_all(mrs_age[r], t_mod, act_r, pre_r, cas_r, mod_r);
      ok_tmrd = ok_tmrd && !(mnt_here[r] && (op == MNT_MRS) && !gap(mrs_age[r], PHASE_MNT, t_mrd));
      ok_tzq = ok_tzq && spaced_all(zqcs_age[r], t_zqcs, act_r, pre_r, cas_r, busy_r) &&
          spaced_all(zqcl_age[r], zq_init[r] ? t_zqinit : t_zqoper, act_r, pre_r, cas_r, busy_r);
      ok_txs = ok_txs && spaced_all(srx_age[r], t_xs, act_r, pre_r, cas_r, busy_r);
      ok_txsdll = ok_txsdll && !(rd_r && !gap(srx_age[r], PHASE_CAS, t_xsdll));
      ok_txp = ok_txp && spaced_all(pdx_age[r], t_xp, act_r, pre_r, cas_r, busy_r);
      ok_txpr = ok_txpr && spaced_all(cke_age[r], t_xpr, act_r, pre_r, cas_r, busy_r);
      ok_tcke = ok_tcke && !(mnt_here[r] && (op inside {MNT_PDE, MNT_PDX, MNT_SRE, MNT_SRX}) &&
                             !gap(edge_age[r], PHASE_MNT, edge_sre[r] ? t_ckesr : t_cke));
      ok_pde_cas = ok_pde_cas &&
          !(mnt_here[r] && (op == MNT_PDE) && !(gap(rank_rd_age[r], PHASE_MNT, T_CL + T_AL + 5) &&
                                                gap(rank_wr_age[r], PHASE_MNT, WL_BURST + T_WR)));

      // Rank state
      ok_power = ok_power && !((act_r || pre_r || cas_r || busy_r) && (power[r] != POWER_ACTIVE)) &&
          !(mnt_here[r] && (op == MNT_PDX) && (power[r] != POWER_DOWN)) &&
          !(mnt_here[r] && (op == MNT_SRX) && (power[r] != POWER_SREF));
    end

    // MRS, ZQ calibration and self-refresh entry need the rank precharged
    for (int s = 0; s < SLOTS; s++) begin
      if (mnt_here[slot_rank(
              s
          )] && (cmd.mnt.op inside {MNT_MRS, MNT_ZQCS, MNT_ZQCL, MNT_SRE})) begin
        ok_mnt_closed = ok_mnt_closed && !open[s];
        ok_mnt_trp = ok_mnt_trp && gap(pre_age[s], PHASE_MNT, T_RP) &&
            gap(act_age[s], PHASE_MNT, T_RC);
      end
    end
  end

`ifdef PROVE_TIMING_KIND
  // ==========================================================================
  // Timing engine counters against the command history
  // ==========================================================================
  // A counter loaded with w cycles by a command at phase p stays at least
  // w minus the cycles since, which in nCK reads 4 x counter + age + p >=
  // 4 x w. A saturated age lies above every rule.
  function automatic int conv(int nck, int phase_from, int phase_to);
    int span;
    span = nck + phase_from - phase_to - 1;
    return (span < 0) ? 0 : (span >>> 2);
  endfunction

  function automatic logic covers(int count, hist_t age, int phase, int cycles);
    return (age >= AGE_SAT) || ((4 * count + int'(age) + phase) >= 4 * cycles);
  endfunction

  localparam int W_RC = conv(T_RC, PHASE_ACT, PHASE_ACT);
  localparam int W_RRD_S = conv(T_RRD_S, PHASE_ACT, PHASE_ACT);
  localparam int W_RRD_L = conv(T_RRD_L, PHASE_ACT, PHASE_ACT);
  localparam int W_FAW = conv(T_FAW, PHASE_ACT, PHASE_ACT);
  localparam int W_CCD_S = conv(T_CCD_S, PHASE_CAS, PHASE_CAS);
  localparam int W_CCD_L = conv(T_CCD_L, PHASE_CAS, PHASE_CAS);
  localparam int W_WTR_S = conv(WL_BURST + T_WTR_S, PHASE_CAS, PHASE_CAS);
  localparam int W_WTR_L = conv(WL_BURST + T_WTR_L, PHASE_CAS, PHASE_CAS);
  localparam int W_RTW = conv(T_RTW, PHASE_CAS, PHASE_CAS);
  localparam int W_RCD = conv(T_RCD, PHASE_ACT, PHASE_CAS);
  localparam int W_RAS = conv(T_RAS, PHASE_ACT, PHASE_PRE);
  localparam int W_RP = conv(T_RP, PHASE_PRE, PHASE_ACT);
  localparam int W_RTP = conv(T_AL + T_RTP, PHASE_CAS, PHASE_PRE);
  localparam int W_WRPRE = conv(WL_BURST + T_WR, PHASE_CAS, PHASE_PRE);
  localparam int W_RP_MNT = conv(T_RP, PHASE_PRE, PHASE_MNT);
  localparam int W_RC_MNT = conv(T_RC, PHASE_ACT, PHASE_MNT);

  // Maintenance timings in cycles, from the values in use
  int rfc_cycles;
  int mod_cycles;
  int mrd_cycles;
  int zqcs_cycles;
  int zqoper_cycles;
  int zqinit_cycles;
  int xp_cycles;
  int xs_cycles;
  int xsdll_cycles;
  int xpr_cycles;
  int cke_cycles;
  int ckesr_cycles;

  assign rfc_cycles    = conv(t_rfc, PHASE_MNT, PHASE_ACT);
  assign mod_cycles    = conv(t_mod, PHASE_MNT, PHASE_ACT);
  assign mrd_cycles    = conv(t_mrd, PHASE_MNT, PHASE_MNT);
  assign zqcs_cycles   = conv(t_zqcs, PHASE_MNT, PHASE_ACT);
  assign zqoper_cycles = conv(t_zqoper, PHASE_MNT, PHASE_ACT);
  assign zqinit_cycles = conv(t_zqinit, PHASE_MNT, PHASE_ACT);
  assign xp_cycles     = conv(t_xp, PHASE_MNT, PHASE_ACT);
  assign xs_cycles     = conv(t_xs, PHASE_MNT, PHASE_ACT);
  assign xsdll_cycles  = conv(t_xsdll, PHASE_MNT, PHASE_CAS);
  assign xpr_cycles    = conv(t_xpr, PHASE_MNT, PHASE_ACT);
  assign cke_cycles    = conv(t_cke, PHASE_MNT, PHASE_MNT);
  assign ckesr_cycles  = conv(t_ckesr, PHASE_MNT, PHASE_MNT);

  localparam int W_RDPDE = conv(T_CL + T_AL + 5, PHASE_CAS, PHASE_MNT);
  localparam int W_WRPDE = conv(WL_BURST + T_WR, PHASE_CAS, PHASE_MNT);

  function automatic int min3(int a, int b, int c);
    int m;
    m = (a < b) ? a : b;
    return (m < c) ? m : c;
  endfunction

  localparam int W_RR_RANK = conv(4 + T_RTRS, PHASE_CAS, PHASE_CAS);
  localparam int W_RTW_RANK = conv(T_RTW + T_RTRS, PHASE_CAS, PHASE_CAS);
  localparam int W_WTR_RANK = conv(WTR_RANK, PHASE_CAS, PHASE_CAS);

  function automatic logic in_slots(logic [RANK_W-1:0] rank, logic [BG_W-1:0] bg,
                                    logic [BA_W-1:0] ba);
    logic hit;
    hit = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      hit = hit || ((rank == slot_rank(s)) && (bg == slot_bg(s)) && (ba == slot_ba(s)));
    end
    return hit;
  endfunction

  function automatic logic above_floor(hist_t age, int phase);
    return age >= hist_t'(4 - phase);
  endfunction

  logic converted = 1'b0;

  // The converted timings are registered once after reset
  always_ff @(posedge clk) converted <= rst_n;

  always_comb begin
    if (converted) begin
      a_w_act :
      assert ((int'(u_timing.w_rc) == W_RC) && (int'(u_timing.w_rrd_s) == W_RRD_S) &&
                        (int'(u_timing.w_rrd_l) == W_RRD_L) && (int'(u_timing.w_faw) == W_FAW));
      a_w_cas :
      assert ((int'(u_timing.w_ccd_s) == W_CCD_S) &&
                        (int'(u_timing.w_ccd_l) == W_CCD_L) &&
                        (int'(u_timing.w_wtr_s) == W_WTR_S) &&
                        (int'(u_timing.w_wtr_l) == W_WTR_L) && (int'(u_timing.w_rtw) == W_RTW));
      a_w_rank :
      assert ((int'(u_timing.w_rr_rank) == W_RR_RANK) &&
                         (int'(u_timing.w_rtw_rank) == W_RTW_RANK) &&
                         (int'(u_timing.w_wtr_rank) == W_WTR_RANK));
      a_w_bank :
      assert ((int'(u_timing.w_rcd) == W_RCD) && (int'(u_timing.w_ras) == W_RAS) &&
                         (int'(u_timing.w_rp) == W_RP) && (int'(u_timing.w_rtp) == W_RTP) &&
                         (int'(u_timing.w_wrpre) == W_WRPRE));
      a_w_mnt :
      assert ((int'(u_timing.w_rp_mnt) == W_RP_MNT) &&
                        (int'(u_timing.w_rc_mnt) == W_RC_MNT) && (int'(u_timing.w_rfc) == rfc_cycles));
    end
    if (rst_n) begin
      a_inv_cke :
      assert (!(cmd.mnt.valid && (cmd.mnt.op == MNT_CKE)) ||
                          (!rank_up && u_sched.u_maint.init_granted));
      a_inv_init : assert (rank_up || (!cmd.act.valid && !cmd.cas.valid && !cmd.pre.valid));
      a_inv_cmd :
      assert ((!cmd.act.valid || in_slots(
          cmd.act.rank, cmd.act.bg, cmd.act.ba
      )) && (!cmd.cas.valid || in_slots(
          cmd.cas.rank, cmd.cas.bg, cmd.cas.ba
      )) && (!cmd.pre.valid || (32'(cmd.pre.rank) < RANKS)) &&
          (!cmd.pre.valid || cmd.pre.all || in_slots(
          cmd.pre.rank, cmd.pre.bg, cmd.pre.ba
      )));
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry_inv
    always_comb begin
      if (rst_n) begin
        a_inv_entry :
        assert (!(u_sched.valid[e] || u_sched.s1_act[e] || u_sched.s1_pre[e] ||
                                u_sched.s1_cas[e]) ||
                              in_slots(
            u_sched.entry[e].addr.rank, u_sched.entry[e].addr.bg, u_sched.entry[e].addr.ba
        ));
      end
    end
  end

  // Rank counters, per bank group and against the other rank
  for (genvar r = 0; r < RANKS; r++) begin : g_rank_inv
    logic [7:0]      rrd_s_wait;
    logic [3:0][7:0] faw_wait;
    logic [1:0]      faw_ptr;
    int              busy_wait;

    assign rrd_s_wait = u_timing.g_rank[r].g_used.u_rank.rrd_s_wait;
    assign faw_wait   = u_timing.g_rank[r].g_used.u_rank.faw_wait;
    assign faw_ptr    = u_timing.g_rank[r].g_used.u_rank.faw_ptr;
    assign busy_wait  = int'(u_timing.g_rank[r].g_used.u_rank.busy_wait);

    always_comb begin
      if (rst_n) begin
        a_clear_rank :
        assert (
            (u_timing.g_rank[r].g_used.u_rank.rrd_s_clear == (rrd_s_wait == '0)) &&
            (u_timing.g_rank[r].g_used.u_rank.prech_clear ==
             (u_timing.g_rank[r].g_used.u_rank.prech_wait == '0)) &&
            (u_timing.g_rank[r].g_used.u_rank.busy_clear == (busy_wait == 0)));
        a_inv_floor_rank :
        assert (above_floor(
            ref_age[r], PHASE_MNT
        ) && above_floor(
            rank_act_age[r], PHASE_ACT
        ) && above_floor(
            rank_rd_age[r], PHASE_CAS
        ) && above_floor(
            rank_wr_age[r], PHASE_CAS
        ) && above_floor(
            faw_age[r][0], PHASE_ACT
        ) && above_floor(
            faw_age[r][1], PHASE_ACT
        ) && above_floor(
            faw_age[r][2], PHASE_ACT
        ) && above_floor(
            faw_age[r][3], PHASE_ACT
        ));
        a_inv_init_rank : assert (rank_up || (u_timing.g_rank[r].g_used.u_rank.state == 2'd0));
        a_inv_rrd_s : assert (covers(int'(rrd_s_wait), rank_act_age[r], PHASE_ACT, W_RRD_S));
        a_inv_ref : assert (covers(busy_wait, ref_age[r], PHASE_MNT, rfc_cycles));
      end
    end

    // The window slot at faw_ptr holds the oldest of the last four ACTs
    for (genvar k = 0; k < 4; k++) begin : g_faw
      always_comb begin
        if (rst_n) begin
          a_clear_faw :
          assert (u_timing.g_rank[r].g_used.u_rank.faw_clear[k] == (faw_wait[k] == '0));
          a_inv_faw :
          assert (covers(int'(faw_wait[2'(faw_ptr-2'(k+1))]), faw_age[r][k], PHASE_ACT, W_FAW));
        end
      end
    end

    for (genvar g = 0; g < BGS; g++) begin : g_bg
      int   rrd_l_wait;
      int   rd_wait;
      int   wr_wait;
      logic other_ok;

      assign rrd_l_wait = int'(u_timing.g_rank[r].g_used.u_rank.rrd_l_wait[g]);
      assign rd_wait    = int'(u_timing.g_rank[r].g_used.u_rank.rd_wait[g]);
      assign wr_wait    = int'(u_timing.g_rank[r].g_used.u_rank.wr_wait[g]);

      always_comb begin
        other_ok = 1'b1;
        for (int o = 0; o < RANKS; o++) begin
          if (o != r) begin
            other_ok = other_ok && covers(rd_wait, rank_rd_age[o], PHASE_CAS, W_RR_RANK) &&
                covers(rd_wait, rank_wr_age[o], PHASE_CAS, W_WTR_RANK) &&
                covers(wr_wait, rank_wr_age[o], PHASE_CAS, W_RR_RANK) &&
                covers(wr_wait, rank_rd_age[o], PHASE_CAS, W_RTW_RANK);
          end
        end
      end

      always_comb begin
        if (rst_n) begin
          a_clear_bg :
          assert (
              (u_timing.g_rank[r].g_used.u_rank.rrd_l_clear[g] == (rrd_l_wait == 0)) &&
              (u_timing.g_rank[r].g_used.u_rank.rd_clear[g] == (rd_wait == 0)) &&
              (u_timing.g_rank[r].g_used.u_rank.wr_clear[g] == (wr_wait == 0)));
          a_inv_floor_bg :
          assert (above_floor(
              bg_act_age[r][g], PHASE_ACT
          ) && above_floor(
              bg_rd_age[r][g], PHASE_CAS
          ) && above_floor(
              bg_wr_age[r][g], PHASE_CAS
          ));
          a_inv_rrd_l : assert (covers(rrd_l_wait, bg_act_age[r][g], PHASE_ACT, W_RRD_L));
          a_inv_rd :
          assert (covers(
              rd_wait, rank_rd_age[r], PHASE_CAS, W_CCD_S
          ) && covers(
              rd_wait, bg_rd_age[r][g], PHASE_CAS, W_CCD_L
          ) && covers(
              rd_wait, rank_wr_age[r], PHASE_CAS, W_WTR_S
          ) && covers(
              rd_wait, bg_wr_age[r][g], PHASE_CAS, W_WTR_L
          ));
          a_inv_wr :
          assert (covers(
              wr_wait, rank_wr_age[r], PHASE_CAS, W_CCD_S
          ) && covers(
              wr_wait, bg_wr_age[r][g], PHASE_CAS, W_CCD_L
          ) && covers(
              wr_wait, rank_rd_age[r], PHASE_CAS, W_RTW
          ));
          a_inv_other : assert (other_ok);
        end
      end
    end
  end

`ifdef PROVE_MAINT
  // Maintenance counters of each rank against the maintenance history
  for (genvar r = 0; r < RANKS; r++) begin : g_mnt_inv
    int         busy_wait;
    int         mrs_wait;
    int         cke_wait;
    int         rdblk_wait;
    int         pde_wait;
    logic [1:0] state;
    logic       engine_zq_first;
    int         zqcl_cycles;

    assign busy_wait       = int'(u_timing.g_rank[r].g_used.u_rank.busy_wait);
    assign mrs_wait        = int'(u_timing.g_rank[r].g_used.u_rank.mrs_wait);
    assign cke_wait        = int'(u_timing.g_rank[r].g_used.u_rank.cke_wait);
    assign rdblk_wait      = int'(u_timing.g_rank[r].g_used.u_rank.rdblk_wait);
    assign pde_wait        = int'(u_timing.g_rank[r].g_used.u_rank.pde_wait);
    assign state           = u_timing.g_rank[r].g_used.u_rank.state;
    assign engine_zq_first = u_timing.g_rank[r].g_used.u_rank.zq_first;
    assign zqcl_cycles     = zq_init[r] ? zqinit_cycles : zqoper_cycles;

    always_comb begin
      if (rst_n) begin
        a_clear_mnt :
        assert ((u_timing.g_rank[r].g_used.u_rank.mrs_clear == (mrs_wait == 0)) &&
                (u_timing.g_rank[r].g_used.u_rank.cke_clear == (cke_wait == 0)) &&
                (u_timing.g_rank[r].g_used.u_rank.rdblk_clear == (rdblk_wait == 0)) &&
                (u_timing.g_rank[r].g_used.u_rank.pde_clear == (pde_wait == 0)));
        a_inv_floor_mnt :
        assert (above_floor(
            mrs_age[r], PHASE_MNT
        ) && above_floor(
            zqcs_age[r], PHASE_MNT
        ) && above_floor(
            zqcl_age[r], PHASE_MNT
        ) && above_floor(
            srx_age[r], PHASE_MNT
        ) && above_floor(
            pdx_age[r], PHASE_MNT
        ) && above_floor(
            cke_age[r], PHASE_MNT
        ) && above_floor(
            edge_age[r], PHASE_MNT
        ));
        a_inv_power :
        assert ((state == power[r]) && ((power[r] == POWER_RESET) ||
                                        (engine_zq_first == zq_first[r])));
        a_inv_busy :
        assert (covers(
            busy_wait, mrs_age[r], PHASE_MNT, mod_cycles
        ) && covers(
            busy_wait, zqcs_age[r], PHASE_MNT, zqcs_cycles
        ) && covers(
            busy_wait, zqcl_age[r], PHASE_MNT, zqcl_cycles
        ) && covers(
            busy_wait, srx_age[r], PHASE_MNT, xs_cycles
        ) && covers(
            busy_wait, pdx_age[r], PHASE_MNT, xp_cycles
        ) && covers(
            busy_wait, cke_age[r], PHASE_MNT, xpr_cycles
        ));
        a_inv_mrs :
        assert (covers(
            mrs_wait, mrs_age[r], PHASE_MNT, mrd_cycles
        ) && covers(
            mrs_wait, ref_age[r], PHASE_MNT, rfc_cycles
        ) && covers(
            mrs_wait, zqcs_age[r], PHASE_MNT, zqcs_cycles
        ) && covers(
            mrs_wait, zqcl_age[r], PHASE_MNT, zqcl_cycles
        ) && covers(
            mrs_wait, srx_age[r], PHASE_MNT, xs_cycles
        ) && covers(
            mrs_wait, pdx_age[r], PHASE_MNT, xp_cycles
        ) && covers(
            mrs_wait, cke_age[r], PHASE_MNT, xpr_cycles
        ));
        a_inv_edge :
        assert (covers(cke_wait, edge_age[r], PHASE_MNT, edge_sre[r] ? ckesr_cycles : cke_cycles));
        a_inv_rdblk : assert (covers(rdblk_wait, srx_age[r], PHASE_MNT, xsdll_cycles));
        a_inv_pde :
        assert (covers(
            pde_wait, rank_rd_age[r], PHASE_CAS, W_RDPDE
        ) && covers(
            pde_wait, rank_wr_age[r], PHASE_CAS, W_WRPDE
        ));
      end
    end
  end

  // The initialization sequence has raised CKE exactly when the rank is up
  if (MAINT == 2) begin : g_seq_inv
    int seq_state;

    assign seq_state = int'(g_sources.u_init.u_seq.state_q);

    always_comb begin
      if (rst_n) begin
        a_inv_seq :
        assert ((rank_up == !(seq_state inside {0, 1, 2, 3, 4})) &&
                (!g_sources.u_init.start_pending_q || (seq_state == 0)) &&
                (init_started || ((seq_state == 0) && !g_sources.u_init.start_pending_q)));
        a_inv_source_op :
        assert (g_sources.u_refresh.op_q inside {MNT_NOP, MNT_REF, MNT_ZQCS, MNT_PDE, MNT_PDX,
                                                 MNT_SRE, MNT_SRX});
        a_inv_grant :
        assert (!(u_sched.u_maint.init_granted || u_sched.u_maint.ref_granted) ||
                (cmd.mnt.valid && !(u_sched.u_maint.init_granted && u_sched.u_maint.ref_granted) &&
                 (!((seq_state == 4) && u_sched.u_maint.init_granted) ||
                  (cmd.mnt.op == MNT_CKE))));
      end
    end
  end

  if (MAINT == 2) begin : g_source_rank_inv
    for (genvar r = 0; r < RANKS; r++) begin : g_rank
      always_comb begin
        if (rst_n) begin
          a_inv_rank_op :
          assert (g_sources.u_refresh.g_rank[r].g_used.u_rank.op_q inside
                  {MNT_NOP, MNT_REF, MNT_ZQCS, MNT_PDE, MNT_PDX, MNT_SRE, MNT_SRX});
        end
      end
    end
  end

  always_comb begin
    if (converted) begin
      a_w_power :
      assert ((int'(u_timing.w_mod) == mod_cycles) && (int'(u_timing.w_mrd) == mrd_cycles) &&
              (int'(u_timing.w_zqcs) == zqcs_cycles) &&
              (int'(u_timing.w_zqoper) == zqoper_cycles) &&
              (int'(u_timing.w_zqinit) == zqinit_cycles) && (int'(u_timing.w_xp) == xp_cycles) &&
              (int'(u_timing.w_xs) == xs_cycles) && (int'(u_timing.w_xsdll) == xsdll_cycles) &&
              (int'(u_timing.w_xpr) == xpr_cycles) && (int'(u_timing.w_cke) == cke_cycles) &&
              (int'(u_timing.w_ckesr) == ckesr_cycles) && (int'(u_timing.w_rdpde) == W_RDPDE) &&
              (int'(u_timing.w_wrpde) == W_WRPDE));
    end
  end
`endif

  // Bank counters. While an auto-precharge is pending in the engine, the
  // recorded precharge lies no later than the end of the last CAS recovery
  // or tRAS.
  for (genvar b = 0; b < SLOTS; b++) begin : g_bank_inv
    localparam int unsigned R = (LAYOUT == 2) ? b : 0;
    localparam int unsigned FB = (LAYOUT == 0) ? b : ((LAYOUT == 1) ? 4 * b : 16 * b);
    int   act_wait;
    int   pre_wait;
    int   cas_wait;
    int   prech_wait;
    logic ap_idle;

    assign act_wait   = int'(u_timing.g_bank[FB].g_used.u_bank.act_wait);
    assign pre_wait   = int'(u_timing.g_bank[FB].g_used.u_bank.pre_wait);
    assign cas_wait   = int'(u_timing.g_bank[FB].g_used.u_bank.cas_wait);
    assign prech_wait = int'(u_timing.g_rank[R].g_used.u_rank.prech_wait);
    assign ap_idle    = (u_timing.g_bank[FB].g_used.u_bank.ap_state == 2'd0);

    always_comb begin
      if (rst_n) begin
        a_slot : assert (FB == flat_bank(slot_rank(b), slot_bg(b), slot_ba(b)));
        a_clear_bank :
        assert ((u_timing.g_bank[FB].g_used.u_bank.act_clear == (act_wait == 0)) &&
                               (u_timing.g_bank[FB].g_used.u_bank.pre_clear == (pre_wait == 0)) &&
                               (u_timing.g_bank[FB].g_used.u_bank.cas_clear == (cas_wait == 0)));
        a_inv_floor_bank :
        assert (above_floor(
            act_age[b], PHASE_ACT
        ) && above_floor(
            rd_age[b], PHASE_CAS
        ) && above_floor(
            wr_age[b], PHASE_CAS
        ));
        a_inv_init_bank :
        assert (rank_up || (ap_idle && !open[b] && (pre_age[b] >= AGE_SAT) &&
                                              (act_age[b] >= AGE_SAT) && (rd_age[b] >= AGE_SAT) &&
                                              (wr_age[b] >= AGE_SAT)));
        a_inv_open : assert (open[b] == u_timing.g_bank[FB].g_used.u_bank.open);
        a_inv_act :
        assert (covers(
            act_wait, act_age[b], PHASE_ACT, W_RC
        ) && (!ap_idle || covers(
            act_wait, pre_age[b], PHASE_PRE, W_RP
        )));
        a_inv_cas : assert (covers(cas_wait, act_age[b], PHASE_ACT, W_RCD));
        a_inv_pre :
        assert (covers(
            pre_wait, act_age[b], PHASE_ACT, W_RAS
        ) && covers(
            pre_wait, rd_age[b], PHASE_CAS, W_RTP
        ) && covers(
            pre_wait, wr_age[b], PHASE_CAS, W_WRPRE
        ));
        a_inv_prech :
        assert (covers(
            prech_wait, act_age[b], PHASE_ACT, W_RC_MNT
        ) && (!ap_idle || covers(
            prech_wait, pre_age[b], PHASE_PRE, W_RP_MNT
        )));
        a_inv_ap :
        assert (ap_idle || (!open[b] && (int'(pre_age[b]) >= min3(
            int'(rd_age[b]) - (T_AL + T_RTP),
            int'(wr_age[b]) - (WL_BURST + T_WR),
            int'(act_age[b]) - T_RAS
        ))));
      end
    end
  end

  // Banks of the timing engine that no slot uses are never opened. The
  // idle close of the adaptive page policy picks any open bank, so the
  // induction needs this to keep its PRE inside the slots.
  for (genvar fb = 0; fb < NUM_BANKS; fb++) begin : g_spare_bank
    localparam int unsigned R = fb / BANKS_PER_RANK;
    localparam int unsigned K = fb % BANKS_PER_RANK;
    if ((R < RANKS) && (K < BANKS) &&
        !(((LAYOUT == 0) && (fb < SLOTS)) || ((LAYOUT == 1) && (fb % 4 == 0) && (fb / 4 < SLOTS)) ||
          ((LAYOUT == 2) && (K == 0) && (R < SLOTS)))) begin : g_spare
      always_comb begin
        if (rst_n) begin
          a_inv_spare :
          assert (!u_timing.g_bank[fb].g_used.u_bank.open &&
                  (u_timing.g_bank[fb].g_used.u_bank.ap_state == 2'd0));
        end
      end
    end
  end
`endif

  // ==========================================================================
  // Waiting time of every entry
  // ==========================================================================
  logic [ENTRIES-1:0][11:0] wait_cycles;
  logic                     blocked;

  // The scheduler's own rank block, which also stops its entry ages
  assign blocked = |u_sched.rank_block;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_wait
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wait_cycles[e] <= '0;
      end else if (insert_valid && (insert_idx == ENTRY_W'(e))) begin
        wait_cycles[e] <= '0;
      end else if (queued[e] && !blocked && (wait_cycles[e] != '1)) begin
        wait_cycles[e] <= wait_cycles[e] + 12'd1;
      end
    end
  end

  // ==========================================================================
  // Entries ahead and time at the head of the queue
  // ==========================================================================
  // An entry's wait is split at the retirements of the entries queued ahead
  // of it. Each of these was the oldest queued entry for at most HEAD_CAP
  // cycles, and the entry itself is then the oldest for at most HEAD_CAP.
  logic [ENTRIES-1:0][IDX_W:0] ahead;
  logic [ENTRIES-1:0][   11:0] head_cycles;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      ahead[e] = '0;
      for (int f = 0; f < ENTRIES; f++) begin
        if ((f != e) && queued[f] && u_sched.older[f][e]) begin
          ahead[e] = ahead[e] + (IDX_W + 1)'(1);
        end
      end
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_head
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_cycles[e] <= '0;
      end else if (insert_valid && (insert_idx == ENTRY_W'(e))) begin
        head_cycles[e] <= '0;
      end else if (queued[e] && (ahead[e] == '0) && !blocked && (head_cycles[e] != '1)) begin
        head_cycles[e] <= head_cycles[e] + 12'd1;
      end
    end
  end

`ifdef FORMAL
  // ==========================================================================
  // Proof obligations
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
`ifdef PROVE_TIMING
      a_act_closed : assert (ok_act_closed);
      a_trc : assert (ok_trc);
      a_trp : assert (ok_trp);
      a_trrd_s : assert (ok_trrd_s);
      a_trrd_l : assert (ok_trrd_l);
      a_tfaw : assert (ok_tfaw);
      a_act_trfc : assert (ok_act_trfc);
      a_tras : assert (ok_tras);
      a_trtp : assert (ok_trtp);
      a_twr : assert (ok_twr);
      a_cas_open : assert (ok_cas_open);
      a_trcd : assert (ok_trcd);
      a_tccd_s : assert (ok_tccd_s);
      a_tccd_l : assert (ok_tccd_l);
      a_twtr_s : assert (ok_twtr_s);
      a_twtr_l : assert (ok_twtr_l);
      a_trtw : assert (ok_trtw);
      a_ref_closed : assert (ok_ref_closed);
      a_ref_trp : assert (ok_ref_trp);
      a_ref_trfc : assert (ok_ref_trfc);
      a_trank : assert (ok_trank);
`endif
    end
  end

`ifdef PROVE_TIMING_KIND
  always_comb begin
    if (rst_n) begin
      a_act_closed : assert (ok_act_closed);
      a_trp : assert (ok_trp);
      a_act_trfc : assert (ok_act_trfc);
      a_tras : assert (ok_tras);
      a_trtp : assert (ok_trtp);
      a_twr : assert (ok_twr);
      a_cas_open : assert (ok_cas_open);
      a_trcd : assert (ok_trcd);
      a_ref_closed : assert (ok_ref_closed);
      a_ref_trp : assert (ok_ref_trp);
      a_ref_trfc : assert (ok_ref_trfc);
      a_trank : assert (ok_trank);
      a_trc : assert (ok_trc);
      a_trrd_s : assert (ok_trrd_s);
      a_trrd_l : assert (ok_trrd_l);
      a_tfaw : assert (ok_tfaw);
      a_tccd_s : assert (ok_tccd_s);
      a_tccd_l : assert (ok_tccd_l);
      a_twtr_s : assert (ok_twtr_s);
      a_twtr_l : assert (ok_twtr_l);
      a_trtw : assert (ok_trtw);
    end
  end
`endif

`ifdef PROVE_MAINT
  always_comb begin
    if (rst_n) begin
      a_trfc : assert (ok_trfc);
      a_tmod : assert (ok_tmod);
      a_tmrd : assert (ok_tmrd);
      a_tzq : assert (ok_tzq);
      a_txs : assert (ok_txs);
      a_txsdll : assert (ok_txsdll);
      a_txp : assert (ok_txp);
      a_txpr : assert (ok_txpr);
      a_tcke : assert (ok_tcke);
      a_pde_cas : assert (ok_pde_cas);
      a_mnt_closed : assert (ok_mnt_closed);
      a_mnt_trp : assert (ok_mnt_trp);
      a_power : assert (ok_power);
    end
  end
`endif

`ifdef COVER_TIMING
  // ==========================================================================
  // Reach of the bank group, activate window and rank switch rules
  // ==========================================================================
  // Each cover is a command that only the shorter of two rules allows, or
  // one that lies within a cycle of its limit.
  logic near_faw;
  logic act_other_bg;
  logic cas_other_bg;
  logic rd_after_wr_other_bg;
  logic cas_other_rank;

  always_comb begin
    logic [BG_W-1:0] other_bg;
    other_bg = cmd.cas.bg ^ BG_W'(1);
    near_faw = cmd.act.valid && !gap(faw_age[0][3], PHASE_ACT, T_FAW + 4);
    act_other_bg = cmd.act.valid && !gap(bg_act_age[0][cmd.act.bg^BG_W'(1)], PHASE_ACT, T_RRD_L);
    cas_other_bg = cmd.cas.valid && (cmd.cas.write ? !gap(bg_wr_age[0][other_bg], PHASE_CAS, T_CCD_L
                                     ) : !gap(bg_rd_age[0][other_bg], PHASE_CAS, T_CCD_L));
    rd_after_wr_other_bg = cmd.cas.valid && !cmd.cas.write &&
        !gap(bg_wr_age[0][other_bg], PHASE_CAS, WL_BURST + T_WTR_L);
    cas_other_rank = 1'b0;
    for (int r = 0; r < RANKS; r++) begin
      if (cmd.cas.valid && (RANK_W'(r) != cmd.cas.rank)) begin
        cas_other_rank = !gap(rank_rd_age[r], PHASE_CAS, T_RTW + T_RTRS + 4) ||
            !gap(rank_wr_age[r], PHASE_CAS, WL_BURST + T_RTRS + 4);
      end
    end
  end

  if (LAYOUT == 1) begin : g_cover_bg
    always_comb begin
      if (rst_n) begin
        c_near_faw : cover (near_faw);
        c_act_other_bg : cover (act_other_bg);
        c_cas_other_bg : cover (cas_other_bg);
        c_rd_after_wr_other_bg : cover (rd_after_wr_other_bg);
      end
    end
  end

  if (LAYOUT == 2) begin : g_cover_rank
    always_comb begin
      if (rst_n) begin
        c_cas_other_rank : cover (cas_other_rank);
      end
    end
  end
`endif

`ifdef COVER_MAINT
  // ==========================================================================
  // Reach of the maintenance and power rules
  // ==========================================================================
  // Each cover is a command of rank 0 less than one cycle beyond the limit
  // of its rule.
  logic act_0;
  logic pre_0;
  logic cas_0;
  logic busy_0;
  logic mod_0;
  logic near_mnt_trp;

  assign act_0 = cmd.act.valid && (cmd.act.rank == '0);
  assign pre_0 = cmd.pre.valid && (cmd.pre.rank == '0);
  assign cas_0 = cmd.cas.valid && (cmd.cas.rank == '0);
  assign busy_0 = mnt_here[0] &&
      (cmd.mnt.op inside {MNT_REF, MNT_MRS, MNT_ZQCS, MNT_ZQCL, MNT_SRE, MNT_PDE});
  assign mod_0 = busy_0 && (cmd.mnt.op != MNT_MRS);

  always_comb begin
    near_mnt_trp = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if ((slot_rank(
              s
          ) == '0) && mnt_here[0] && (cmd.mnt.op inside {MNT_MRS, MNT_ZQCS, MNT_ZQCL, MNT_SRE}) &&
              !gap(
              pre_age[s], PHASE_MNT, T_RP + 4
          )) begin
        near_mnt_trp = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_trfc : cover (!spaced_all(ref_age[0], t_rfc + 4, act_0, pre_0, cas_0, busy_0));
      c_tmod : cover (!spaced_all(mrs_age[0], t_mod + 4, act_0, pre_0, cas_0, mod_0));
      c_tmrd :
      cover (mnt_here[0] && (cmd.mnt.op == MNT_MRS) && !gap(mrs_age[0], PHASE_MNT, t_mrd + 4));
      c_tzqcs : cover (!spaced_all(zqcs_age[0], t_zqcs + 4, act_0, pre_0, cas_0, busy_0));
      c_tzqinit :
      cover (zq_init[0] && !spaced_all(zqcl_age[0], t_zqinit + 4, act_0, pre_0, cas_0, busy_0));
      c_tzqoper :
      cover (!zq_init[0] && !spaced_all(zqcl_age[0], t_zqoper + 4, act_0, pre_0, cas_0, busy_0));
      c_txs : cover (!spaced_all(srx_age[0], t_xs + 4, act_0, pre_0, cas_0, busy_0));
      c_txsdll : cover (cas_0 && !cmd.cas.write && !gap(srx_age[0], PHASE_CAS, t_xsdll + 4));
      c_txp : cover (!spaced_all(pdx_age[0], t_xp + 4, act_0, pre_0, cas_0, busy_0));
      c_txpr : cover (!spaced_all(cke_age[0], t_xpr + 4, act_0, pre_0, cas_0, busy_0));
      c_tcke :
      cover (mnt_here[0] && (cmd.mnt.op inside {MNT_PDE, MNT_PDX, MNT_SRE}) && !edge_sre[0] && !gap(
          edge_age[0], PHASE_MNT, t_cke + 4
      ));
      c_tckesr :
      cover (mnt_here[0] && (cmd.mnt.op == MNT_SRX) && !gap(edge_age[0], PHASE_MNT, t_ckesr + 4));
      c_pde_cas :
      cover (mnt_here[0] && (cmd.mnt.op == MNT_PDE) && !(gap(
          rank_rd_age[0], PHASE_MNT, T_CL + T_AL + 9
      ) && gap(
          rank_wr_age[0], PHASE_MNT, WL_BURST + T_WR + 4
      )));
      c_mnt_trp : cover (near_mnt_trp);
    end
  end
`endif

`ifdef COVER_SOURCES
  // ==========================================================================
  // Commands of the refresh and initialization units
  // ==========================================================================
  // SRE, SRX and ZQCS come only after SR_IDLE x 256 or ZQ_INTERVAL x 1024
  // cycles, beyond the depth of a cover task.
  for (genvar k = 0; k < 6; k++) begin : g_cover_source
    localparam mnt_op_e OP = (k == 0) ? MNT_CKE : (k == 1) ? MNT_MRS : (k == 2) ? MNT_ZQCL :
        (k == 3) ? MNT_REF : (k == 4) ? MNT_PDE : MNT_PDX;

    always_comb begin
      if (rst_n) begin
        c_source_cmd : cover (cmd.mnt.valid && (cmd.mnt.op == OP));
      end
    end
  end
`endif

`ifdef PROVE_AGE
  // The timing rules are left to the design, not assumed, because their
  // proofs run at other batch and row settings.
  for (genvar e = 0; e < ENTRIES; e++) begin : g_age_cap
    always_comb begin
      if (rst_n) begin
        a_age_cap : assert (!queued[e] || (wait_cycles[e] <= 12'(AGE_CAP)));
      end
    end
  end
`endif

`ifdef AGE_INVARIANTS
  `define AGE_QUEUE_INV
`endif
`ifdef PROVE_AGE_INV
  `define AGE_QUEUE_INV
`endif

`ifdef AGE_QUEUE_INV
  // ==========================================================================
  // Queue invariants for the age proof
  // ==========================================================================
  // The shadow queue and the scheduler's entries agree, the age matrix is a
  // strict order of the valid entries, a predecessor is queued and older,
  // and a merge or scrub read waits for its result exactly while the
  // harness has it outstanding.
  logic [ENTRIES-1:0] sched_valid;
  logic [ENTRIES-1:0] sched_waiting;
  logic [ENTRIES-1:0] sched_pred_wait;
  logic [ENTRIES-1:0][ENTRIES-1:0] sched_older;
  logic [ENTRIES-1:0][12:0] sched_age;
  logic [ENTRIES-1:0] read_on_bus;

  assign sched_valid     = u_sched.valid;
  assign sched_waiting   = u_sched.waiting;
  assign sched_pred_wait = u_sched.pred_wait;
  assign sched_older     = u_sched.older;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_inv
    logic [IDX_W-1:0] pred;

    assign sched_age[e] = u_sched.g_entry[e].u_entry.age;
    assign pred = u_sched.entry[e].pred[IDX_W-1:0];
    assign read_on_bus[e] = g_shadow[e].read_cas;

    always_comb begin
      if (rst_n) begin
        a_inv_queued : assert (queued[e] == (sched_valid[e] || retiring[e]));
        a_inv_retire : assert (!retiring[e] || !sched_valid[e]);
        a_inv_op : assert (!queued[e] || (shadow_op[e] == u_sched.entry[e].op));
        a_inv_wait : assert (!sched_valid[e] || (13'(wait_cycles[e]) <= sched_age[e]));
        a_inv_age_urgent :
        assert (!sched_valid[e] || (sched_age[e] <= 13'(AGE_THRESH)) ||
                u_sched.g_entry[e].u_entry.own_urgent);
        a_inv_urgent :
        assert (!sched_valid[e] || (wait_cycles[e] <= 12'(AGE_THRESH)) || u_sched.urgent[e]);
        a_inv_read_out : assert (read_out[e] == (sched_waiting[e] && !read_on_bus[e]));
        a_inv_read_cas : assert (!read_on_bus[e] || sched_waiting[e]);
        a_inv_read_op :
        assert (!sched_waiting[e] || (u_sched.entry[e].op inside {OP_PWRITE, OP_SCRUB}));
        a_inv_phase_known :
        assert (!sched_valid[e] || u_sched.want_read[e] ||
                                    sched_waiting[e] || u_sched.want_write[e]);
        a_inv_phase :
        assert (!sched_valid[e] ||
                              (u_sched.entry[e].op inside {OP_PWRITE, OP_SCRUB}) ||
                              (u_sched.want_write[e] ==
                               (u_sched.entry[e].op inside {OP_WRITE, OP_FILL})));
        a_inv_stage :
        assert (!u_sched.s1_cas[e] || u_sched.u_pick.picked_prev[e] ||
                              (sched_valid[e] && (u_sched.s1_write[e] == u_sched.want_write[e]) &&
                               (u_sched.s1_final[e] == u_sched.final_cas[e])));
        a_inv_pred :
        assert (!sched_pred_wait[e] ||
                             ((u_sched.entry[e].pred < ENTRY_W'(ENTRIES)) && queued[pred] &&
                              sched_older[pred][e]));
        a_inv_self : assert (!sched_older[e][e]);
      end
    end

    for (genvar f = 0; f < ENTRIES; f++) begin : g_pair
      if (e != f) begin : g_other
        always_comb begin
          if (rst_n) begin
            a_inv_order :
            assert (!(sched_older[e][f] && sched_older[f][e]) &&
                                  (!(sched_valid[e] && sched_valid[f]) ||
                                   sched_older[e][f] || sched_older[f][e]));
          end
        end
      end
    end
  end
`endif

`ifdef AGE_INVARIANTS
  // ==========================================================================
  // Head of the queue for the age proof
  // ==========================================================================
  // Every timing counter lies at or below the longest converted wait, as it
  // loads only converted waits and counts down. The invariants of the timing
  // tasks bound the counters from below only.
  int   wait_max;
  logic loaded = 1'b0;

  always_ff @(posedge clk) loaded <= rst_n;

  always_comb begin
    int w[33];
    w = '{
        int'(u_timing.w_rcd),
        int'(u_timing.w_ras),
        int'(u_timing.w_rc),
        int'(u_timing.w_rp),
        int'(u_timing.w_rtp),
        int'(u_timing.w_wrpre),
        int'(u_timing.w_rrd_s),
        int'(u_timing.w_rrd_l),
        int'(u_timing.w_faw),
        int'(u_timing.w_ccd_s),
        int'(u_timing.w_ccd_l),
        int'(u_timing.w_wtr_s),
        int'(u_timing.w_wtr_l),
        int'(u_timing.w_rtw),
        int'(u_timing.w_rr_rank),
        int'(u_timing.w_rtw_rank),
        int'(u_timing.w_wtr_rank),
        int'(u_timing.w_rp_mnt),
        int'(u_timing.w_rc_mnt),
        int'(u_timing.w_rdpde),
        int'(u_timing.w_wrpde),
        int'(u_timing.w_rfc),
        int'(u_timing.w_mod),
        int'(u_timing.w_mrd),
        int'(u_timing.w_zqcs),
        int'(u_timing.w_zqoper),
        int'(u_timing.w_zqinit),
        int'(u_timing.w_xp),
        int'(u_timing.w_xs),
        int'(u_timing.w_xsdll),
        int'(u_timing.w_xpr),
        int'(u_timing.w_cke),
        int'(u_timing.w_ckesr)
    };
    wait_max = 0;
    for (int k = 0; k < 33; k++) begin
      wait_max = (w[k] > wait_max) ? w[k] : wait_max;
    end
  end

  for (genvar r = 0; r < RANKS; r++) begin : g_rank_bound
    always_comb begin
      if (loaded) begin
        a_bound_rank :
        assert ((int'(u_timing.g_rank[r].g_used.u_rank.rrd_s_wait) <= wait_max) &&
                (int'(u_timing.g_rank[r].g_used.u_rank.busy_wait) <= wait_max) &&
                (int'(u_timing.g_rank[r].g_used.u_rank.mrs_wait) <= wait_max) &&
                (int'(u_timing.g_rank[r].g_used.u_rank.prech_wait) <= wait_max) &&
                (int'(u_timing.g_rank[r].g_used.u_rank.pde_wait) <= wait_max) &&
                (int'(u_timing.g_rank[r].g_used.u_rank.rdblk_wait) <= wait_max) &&
                (int'(u_timing.g_rank[r].g_used.u_rank.cke_wait) <= wait_max));
      end
    end

    for (genvar g = 0; g < BGS; g++) begin : g_bg
      always_comb begin
        if (loaded) begin
          a_bound_bg :
          assert ((int'(u_timing.g_rank[r].g_used.u_rank.rrd_l_wait[g]) <= wait_max) &&
                  (int'(u_timing.g_rank[r].g_used.u_rank.rd_wait[g]) <= wait_max) &&
                  (int'(u_timing.g_rank[r].g_used.u_rank.wr_wait[g]) <= wait_max));
        end
      end
    end

    for (genvar k = 0; k < 4; k++) begin : g_faw
      always_comb begin
        if (loaded) begin
          a_bound_faw : assert (int'(u_timing.g_rank[r].g_used.u_rank.faw_wait[k]) <= wait_max);
        end
      end
    end
  end

  // Entries come only after CKE, and the age harness sends no power-down
  // or self-refresh, so a rank that is up stays active
  for (genvar r = 0; r < RANKS; r++) begin : g_rank_active
    always_comb begin
      if (rst_n) begin
        a_age_active : assert (!rank_up || (u_timing.g_rank[r].g_used.u_rank.state == 2'd1));
      end
    end
  end

  for (genvar b = 0; b < SLOTS; b++) begin : g_bank_bound
    localparam int unsigned FB = (LAYOUT == 0) ? b : ((LAYOUT == 1) ? 4 * b : 16 * b);

    always_comb begin
      if (loaded) begin
        a_bound_bank :
        assert ((int'(u_timing.g_bank[FB].g_used.u_bank.act_wait) <= wait_max) &&
                (int'(u_timing.g_bank[FB].g_used.u_bank.pre_wait) <= wait_max) &&
                (int'(u_timing.g_bank[FB].g_used.u_bank.cas_wait) <= wait_max));
      end
    end
  end

  logic [ENTRIES-1:0] entry_in_slots;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_in_slots[e] = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        if ((u_sched.entry[e].addr.rank == slot_rank(
                s
            )) && (u_sched.entry[e].addr.bg == slot_bg(
                s
            )) && (u_sched.entry[e].addr.ba == slot_ba(
                s
            ))) begin
          entry_in_slots[e] = 1'b1;
        end
      end
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_head_inv
    always_comb begin
      if (rst_n) begin
        a_age_up : assert (!queued[e] || rank_up);
        a_age_slot :
        assert (!(sched_valid[e] || u_sched.s1_act[e] || u_sched.s1_pre[e] || u_sched.s1_cas[e]) ||
                entry_in_slots[e]);
        a_head_first : assert ((ahead[e] == '0) || (head_cycles[e] == '0));
        a_head_wait : assert (head_cycles[e] <= wait_cycles[e]);
        a_head_cap : assert (!queued[e] || (ahead[e] != '0) || (head_cycles[e] <= 12'(HEAD_LIMIT)));
      end
    end

    for (genvar f = 0; f < ENTRIES; f++) begin : g_pair
      // The entries ahead of e leave one by one, each after at most
      // HEAD_LIMIT cycles at the head
      always_comb begin
        if (rst_n) begin
          a_wait_ahead :
          assert (!(queued[e] && queued[f] && (ahead[f] == '0)) ||
                  (32'(wait_cycles[e]) <=
                   (ENTRIES - 1 - 32'(ahead[e])) * (HEAD_LIMIT + 1) + 32'(head_cycles[f])));
        end
      end

      if (e != f) begin : g_other
        always_comb begin
          if (rst_n) begin
            a_queue_order :
            assert (!(queued[e] && queued[f]) || sched_older[e][f] || sched_older[f][e]);
          end
        end
      end
    end
  end
`endif
`endif

endmodule
