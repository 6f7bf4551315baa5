// ============================================================================
// tdmc_sched_sim.sv : random legal drive of the scheduler proof harness
// ============================================================================
module tdmc_sched_sim
  import tdmc_pkg::*;
#(
    parameter int unsigned PROFILE     = 1,
    parameter int unsigned AGE_THRESH  = 4,
    parameter int unsigned MNT_GAP     = 390,
    parameter int unsigned RANK_BATCH  = 4,
    parameter int unsigned SCHED_PHASE = 8,
    parameter int unsigned ROW_IDLE    = 4,
    parameter int unsigned ROW_RUN     = 4,
    parameter int unsigned PAGE_IDLE   = 4,
    // Every maintenance and power command at random timings, without the
    // age cap, from the driver (1) or from the refresh and initialization
    // units (2)
    parameter int unsigned MAINT       = 0,
    parameter int unsigned ENTRIES     = 8
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned CYCLES = 200000;
  localparam int unsigned RESULT_LAT = 6;

  logic                              clk = 1'b0;
  logic                              insert_valid;
  logic         [  ENTRY_W-1:0]      insert_idx;
  req_op_e                           insert_op;
  logic         [     BA_W-1:0]      insert_ba;
  logic                              insert_row;
  logic         [  CLASS_W-1:0]      insert_cls;
  logic         [    SRC_W-1:0]      insert_src;
  logic                              insert_pred_valid;
  logic         [  ENTRY_W-1:0]      insert_pred;
  logic                              result_valid;
  logic         [  ENTRY_W-1:0]      result_entry;
  rd_status_e                        result_status;
  logic                              init_req;
  mnt_op_e                           init_op;
  logic                              ref_req;
  mnt_op_e                           ref_op;
  logic                              ref_block;
  logic                              ref_close;
  logic         [MAX_RANKS-1:0]      ref_mask;
  logic         [MAX_RANKS-1:0]      init_mask;
  logic         [MAX_RANKS-1:0]      init_block;
  logic         [MAX_RANKS-1:0]      init_close;
  logic                              mnt_hold;
  logic         [         11:0][5:0] mnt_nck;
  csr_cmd_t                          source_cmd;
  cfg_t                              source_cfg;
  logic         [         16:0]      source_in;
  page_policy_e                      page_policy;

  logic                              rst_n;
  logic         [  ENTRIES-1:0]      queued;
  logic         [  ENTRIES-1:0]      read_out;
  logic         [  ENTRIES-1:0][3:0] read_since;
  logic         [  ENTRIES-1:0]      retiring;
  logic                              init_gnt;
  logic                              ref_gnt;
  logic                              rank_up;
  logic         [         11:0]      since_grant;

  tdmc_sched_formal #(
      .ENTRIES    (ENTRIES),
      .BANKS      (BANKS),
      .AGE_THRESH (AGE_THRESH),
      .RESULT_LAT (RESULT_LAT),
      .MNT_GAP    (MNT_GAP),
      .RANK_BATCH (RANK_BATCH),
      .SCHED_PHASE(SCHED_PHASE),
      .ROW_IDLE   (ROW_IDLE),
      .ROW_RUN    (ROW_RUN),
      .PAGE_IDLE  (PAGE_IDLE),
      .PROFILE    (PROFILE),
      .MAINT      (MAINT)
  ) u_harness (
      .clk              (clk),
      .insert_valid     (insert_valid),
      .insert_idx       (insert_idx),
      .insert_op        (insert_op),
      .insert_ba        (insert_ba),
      .insert_row       (insert_row),
      .insert_cls       (insert_cls),
      .insert_src       (insert_src),
      .insert_pred_valid(insert_pred_valid),
      .insert_pred      (insert_pred),
      .result_valid     (result_valid),
      .result_entry     (result_entry),
      .result_status    (result_status),
      .init_req         (init_req),
      .init_op          (init_op),
      .ref_req          (ref_req),
      .ref_op           (ref_op),
      .ref_block        (ref_block),
      .ref_close        (ref_close),
      .ref_mask         (ref_mask),
      .init_mask        (init_mask),
      .init_block       (init_block),
      .init_close       (init_close),
      .mnt_hold         (mnt_hold),
      .mnt_nck          (mnt_nck),
      .source_cmd       (source_cmd),
      .source_cfg       (source_cfg),
      .source_in        (source_in),
      .page_policy      (page_policy),
      .rst_n            (rst_n),
      .queued           (queued),
      .read_out         (read_out),
      .read_since       (read_since),
      .retiring         (retiring),
      .init_gnt         (init_gnt),
      .ref_gnt          (ref_gnt),
      .rank_up          (rank_up),
      .since_grant      (since_grant)
  );

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic req_op_e pick_op();
    int unsigned draw = $urandom_range(99, 0);
    if (draw < 40) return OP_READ;
    if (draw < 70) return OP_WRITE;
    if (draw < 85) return OP_PWRITE;
    if (draw < 90) return OP_SCRUB;
    if (draw < 95) return OP_FILL;
    return OP_COMPARE;
  endfunction

  task automatic drive_insert(int unsigned load);
    int unsigned free_count = 0;
    int unsigned pick;
    insert_valid      = 1'b0;
    insert_pred_valid = 1'b0;
    if (!rank_up || ($urandom_range(99, 0) >= load)) return;
    if (ref_req && (ref_op == MNT_PDE)) return;
    for (int e = 0; e < ENTRIES; e++) free_count += int'(!queued[e] && !retiring[e]);
    if (free_count == 0) return;
    pick = $urandom_range(free_count - 1, 0);
    for (int e = 0; e < ENTRIES; e++) begin
      if (!queued[e] && !retiring[e]) begin
        if (pick == 0) insert_idx = ENTRY_W'(e);
        pick--;
      end
    end
    insert_valid = 1'b1;
    insert_op    = pick_op();
    insert_ba    = BA_W'($urandom_range(BANKS - 1, 0));
    insert_row   = 1'($urandom);
    insert_cls   = CLASS_W'($urandom);
    case (insert_op)
      OP_SCRUB:            insert_src = SRC_W'(SRC_SCRUB);
      OP_FILL, OP_COMPARE: insert_src = SRC_W'(SRC_PROF);
      default:             insert_src = SRC_W'($urandom_range(NUM_PORTS - 1, 0));
    endcase
    if ((queued != '0) && ($urandom_range(99, 0) < 30)) begin
      int unsigned pred;
      do pred = $urandom_range(ENTRIES - 1, 0); while (!queued[pred]);
      insert_pred_valid = 1'b1;
      insert_pred       = ENTRY_W'(pred);
    end
  endtask

  // The oldest outstanding read is answered when it reaches the latency
  // limit, otherwise any outstanding read may be answered early.
  task automatic drive_result();
    result_valid = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (read_out[e] && (read_since[e] == 4'(RESULT_LAT - 1))) begin
        result_valid = 1'b1;
        result_entry = ENTRY_W'(e);
      end
    end
    if (!result_valid && (read_out != '0) && ($urandom_range(99, 0) < 30)) begin
      int unsigned e;
      do e = $urandom_range(ENTRIES - 1, 0); while (!read_out[e]);
      result_valid = 1'b1;
      result_entry = ENTRY_W'(e);
    end
    result_status = rd_status_e'($urandom_range(3, 0));
  endtask

  int unsigned ref_wait = 0;

  // Initialization raises CKE once. Afterwards refresh, ZQCS and MRS come
  // from the refresh source, each covered by block until its grant, or with
  // MAINT 1 every maintenance command.
  task automatic drive_maint();
    if (init_req && init_gnt) init_req = 1'b0;
    ref_wait = ref_req ? ref_wait + 1 : 0;
    if (ref_req && (ref_gnt || ((MAINT != 0) && (ref_wait > 64)))) begin
      ref_req   = 1'b0;
      ref_block = 1'b0;
      ref_close = 1'b0;
    end
    if (!rank_up && !init_req && !init_gnt && (since_grant == '1)) begin
      init_req = 1'b1;
      init_op  = MNT_CKE;
    end
    if (rank_up && !ref_req && (MAINT == 1)) begin
      if ($urandom_range(99, 0) < 3) drive_power();
    end
    if (rank_up && !ref_req && (MAINT == 0) && (since_grant >= 12'(MNT_GAP))) begin
      if ($urandom_range(99, 0) < 5) begin
        int unsigned draw = $urandom_range(9, 0);
        ref_req   = 1'b1;
        ref_op    = (draw < 7) ? MNT_REF : ((draw < 9) ? MNT_ZQCS : MNT_MRS);
        ref_block = 1'b1;
        ref_close = 1'b1;
      end
    end
  endtask

  // A rank in power-down or self-refresh gets its exit. Otherwise any
  // maintenance command, the ones that need the banks closed with block
  // and close. Inserts pause while power-down entry is requested, so that
  // the queue drains. A request not granted within 64 cycles is withdrawn.
  task automatic drive_power();
    int unsigned draw = $urandom_range(99, 0);
    ref_req = 1'b1;
    case (u_harness.power[0])
      2'd2: ref_op = MNT_PDX;
      2'd3: ref_op = MNT_SRX;
      default: begin
        if (draw < 25) ref_op = MNT_REF;
        else if (draw < 40) ref_op = MNT_ZQCS;
        else if (draw < 50) ref_op = MNT_ZQCL;
        else if (draw < 65) ref_op = MNT_MRS;
        else if (draw < 85) ref_op = MNT_PDE;
        else ref_op = MNT_SRE;
      end
    endcase
    ref_block = ref_op inside {MNT_REF, MNT_ZQCS, MNT_ZQCL, MNT_MRS, MNT_SRE};
    ref_close = ref_block;
  endtask

  // Short idle timers and intervals, three MR table entries and a PHY that
  // completes initialization at once. Firmware starts initialization in
  // the first cycle after reset.
  task automatic set_sources();
    source_cmd                      = '0;
    source_cfg                      = '0;
    source_in                       = '0;
    source_cfg.timing.t_refi        = 16'd800;
    source_cfg.refresh.ref_en       = 1'b1;
    source_cfg.refresh.postpone_max = 4'd4;
    source_cfg.refresh.pullin_max   = 4'd2;
    source_cfg.refresh.zq_en        = 1'b1;
    source_cfg.refresh.zq_interval  = 16'd2;
    source_cfg.refresh.zq_limit     = 16'd2048;
    source_cfg.refresh.zq_guard     = 12'd32;
    source_cfg.refresh.pd_en        = 1'b1;
    source_cfg.refresh.pd_idle      = 12'd16;
    source_cfg.refresh.sr_en        = 1'b1;
    source_cfg.refresh.sr_idle      = 16'd1;
    source_cfg.init.reset_cycles    = 20'd4;
    source_cfg.init.cke_cycles      = 20'd4;
    for (int k = 0; k < 3; k++) begin
      source_cfg.init.mr_table[k].valid       = 1'b1;
      source_cfg.init.mr_table[k].rank_mask   = '1;
      source_cfg.init.mr_table[k].mr          = 3'(k);
      source_cfg.init.mr_table[k].wait_cycles = 12'd2;
    end
    source_in[2] = 1'b1;
    source_in[5] = 1'b1;
    source_in[6] = 1'b1;
  endtask

  initial begin
    int unsigned seed = 1;
    int unsigned load;
    int unsigned cas_count = 0;
    int unsigned max_wait = 0;
    int unsigned max_head = 0;
    int unsigned mnt_count[10] = '{default: 0};
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    page_policy  = page_policy_e'($urandom_range(2, 0));
    insert_valid = 1'b0;
    result_valid = 1'b0;
    init_req     = 1'b0;
    ref_req      = 1'b0;
    ref_block    = 1'b0;
    ref_close    = 1'b0;
    ref_mask     = '1;
    init_mask    = '1;
    init_block   = '0;
    init_close   = '0;
    mnt_hold     = 1'b0;
    mnt_nck      = '0;
    if (MAINT != 0) begin
      for (int k = 0; k < 12; k++) mnt_nck[k] = 6'($urandom_range(48, 1));
    end
    set_sources();
    insert_idx  = '0;
    insert_pred = '0;
    insert_op   = OP_READ;
    init_op     = MNT_NOP;
    ref_op      = MNT_NOP;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      #1 clk = 1'b1;
      #1 clk = 1'b0;
      if (u_harness.cmd.cas.valid) cas_count++;
      if (u_harness.cmd.mnt.valid) mnt_count[int'(u_harness.cmd.mnt.op)]++;
      for (int e = 0; e < ENTRIES; e++) begin
        if (queued[e] && (int'(u_harness.wait_cycles[e]) > max_wait)) begin
          max_wait = int'(u_harness.wait_cycles[e]);
        end
        if (queued[e] && (int'(u_harness.head_cycles[e]) > max_head)) begin
          max_head = int'(u_harness.head_cycles[e]);
        end
      end
      load = ((cycle / 5000) % 2 == 0) ? 20 : 80;
      if (MAINT == 2) begin
        load = ((cycle / 5000) % 2 == 0) ? 0 : 50;
        source_cmd.init_start = (cycle == 1);
      end
      if (rst_n) begin
        if (MAINT == 1) mnt_hold = ($urandom_range(99, 0) < 5);
        drive_insert(load);
        drive_result();
        drive_maint();
      end
    end
    if (cas_count == 0) $fatal(1, "no CAS issued");
    if (MAINT != 0) begin
      $display("REF %0d, MRS %0d, ZQCS %0d, ZQCL %0d, SRE %0d, SRX %0d, PDE %0d, PDX %0d",
               mnt_count[MNT_REF], mnt_count[MNT_MRS], mnt_count[MNT_ZQCS], mnt_count[MNT_ZQCL],
               mnt_count[MNT_SRE], mnt_count[MNT_SRX], mnt_count[MNT_PDE], mnt_count[MNT_PDX]);
      for (int op = int'(MNT_REF); op <= int'(MNT_PDX); op++) begin
        if (mnt_count[op] == 0) $fatal(1, "no %s issued", mnt_op_e'(op));
      end
    end
    // The harness and the assertion module compute the cap separately
    if ((MAINT == 0) && (int'(u_harness.u_sva.age_cap) != u_harness.AGE_CAP)) begin
      $fatal(1, "age cap %0d of the assertions against %0d of the harness",
             u_harness.u_sva.age_cap, u_harness.AGE_CAP);
    end
    $display("PASS %0d cycles, %0d CAS, page policy %0d, longest wait %0d of %0d cycles", CYCLES,
             cas_count, page_policy, max_wait, u_harness.u_sva.age_cap);
    $display("longest time at the head %0d cycles", max_head);
    $finish;
  end

endmodule

bind tdmc_sched_formal tdmc_sched_formal_sva #(
    .ENTRIES   (ENTRIES),
    .BANKS     (BANKS),
    .RESULT_LAT(RESULT_LAT),
    .CHECK_AGE (MAINT == 0)
) u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .timing      (cfg.timing),
    .sched       (cfg.sched),
    .act         (cmd.act),
    .pre         (cmd.pre),
    .cas         (cmd.cas),
    .mnt         (cmd.mnt),
    .insert_valid(insert_valid),
    .insert_idx  (insert_idx),
    .queued      (queued),
    .blocked     (blocked)
);
