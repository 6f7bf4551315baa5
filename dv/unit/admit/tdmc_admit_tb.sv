// ============================================================================
// tdmc_admit_tb.sv : unit testbench for admission and address map
// ============================================================================
module tdmc_admit_tb;
  import tdmc_pkg::*;

  parameter int unsigned ENTRIES = NUM_ENTRIES;

  localparam int unsigned NUM_REQ = 2 * NUM_PORTS + 2;
  localparam int unsigned REQ_WR = NUM_PORTS;
  localparam int unsigned REQ_SCRUB = 2 * NUM_PORTS;
  localparam int unsigned REQ_PROF = 2 * NUM_PORTS + 1;
  localparam int unsigned POOL = 40;
  localparam int unsigned WATCHDOG = 4000;

  // ==========================================================================
  // Clock, reset and harness
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  cfg_t                                     cfg;
  logic      [NUM_REQ-1:0]                  req_valid;
  line_req_t [NUM_REQ-1:0]                  req_line;
  logic      [NUM_REQ-1:0]                  req_excl_ok;
  logic      [NUM_REQ-1:0]                  req_ready;
  logic      [NUM_REQ-1:0]                  resp_valid;
  logic      [NUM_REQ-1:0]                  resp_write;
  logic      [NUM_REQ-1:0][      BUF_W-1:0] resp_buf_idx;
  axi_resp_e [NUM_REQ-1:0]                  resp_code;
  logic      [NUM_REQ-1:0]                  snoop_valid;
  logic      [NUM_REQ-1:0][LINE_ADDR_W-1:0] snoop_line_addr;
  logic                                     insert_valid;
  logic      [ENTRY_W-1:0]                  insert_idx;
  entry_t                                   insert_entry;
  logic      [        1:0]                  retire_valid;
  logic      [        1:0][    ENTRY_W-1:0] retire_idx;

  batch_hint_t                              batch_hint;
  logic      [NUM_PORTS-1:0][      BUF_W:0] req_backlog;
  logic      [NUM_PORTS-1:0][      BUF_W:0] wr_held;

  tdmc_admit_harness #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .batch_hint     (batch_hint),
      .req_backlog    (req_backlog),
      .wr_held        (wr_held),
      .req_valid      (req_valid),
      .req_line       (req_line),
      .req_excl_ok    (req_excl_ok),
      .req_ready      (req_ready),
      .resp_valid     (resp_valid),
      .resp_write     (resp_write),
      .resp_buf_idx   (resp_buf_idx),
      .resp_code      (resp_code),
      .snoop_valid    (snoop_valid),
      .snoop_line_addr(snoop_line_addr),
      .insert_valid   (insert_valid),
      .insert_idx     (insert_idx),
      .insert_entry   (insert_entry),
      .retire_valid   (retire_valid),
      .retire_idx     (retire_idx)
  );

  // ==========================================================================
  // Error reporting
  // ==========================================================================
  int unsigned errors = 0;
  int unsigned max_print = 20;
  longint      cycle = 0;

  initial void'($value$plusargs("max_errors=%d", max_print));

  task automatic fail(string msg);
    errors++;
    if (errors <= max_print) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // ==========================================================================
  // Reference functions
  // ==========================================================================
  function automatic logic [SRC_W-1:0] src_of(int r);
    if (r == REQ_SCRUB) return SRC_W'(SRC_SCRUB);
    if (r == REQ_PROF) return SRC_W'(SRC_PROF);
    return SRC_W'(r % NUM_PORTS);
  endfunction

  function automatic bit write_op(req_op_e op);
    return op inside {OP_WRITE, OP_PWRITE, OP_FILL};
  endfunction

  function automatic dram_addr_t ref_map(logic [LINE_ADDR_W-1:0] a);
    dram_addr_t d;
    d.rank = (cfg.geom.map_rank < LINE_ADDR_W) ? a[cfg.geom.map_rank] : 1'b0;
    for (int k = 0; k < BG_W; k++)
    d.bg[k] = (cfg.geom.map_bg[k] < LINE_ADDR_W) ? a[cfg.geom.map_bg[k]] : 1'b0;
    for (int k = 0; k < BA_W; k++)
    d.ba[k] = (cfg.geom.map_ba[k] < LINE_ADDR_W) ? a[cfg.geom.map_ba[k]] : 1'b0;
    for (int k = 0; k < ROW_W; k++)
    d.row[k] = (cfg.geom.map_row[k] < LINE_ADDR_W) ? a[cfg.geom.map_row[k]] : 1'b0;
    for (int k = 0; k < LCOL_W; k++)
    d.col[k] = (cfg.geom.map_col[k] < LINE_ADDR_W) ? a[cfg.geom.map_col[k]] : 1'b0;
    if (cfg.geom.bank_hash) begin
      d.bg = d.bg ^ d.row[1:0];
      d.ba = d.ba ^ d.row[3:2];
    end
    return d;
  endfunction

  function automatic bit ref_beyond(logic [LINE_ADDR_W-1:0] a);
    int bits;
    bits = int'(cfg.geom.two_ranks) + 4 + int'(cfg.geom.row_w) + int'(cfg.geom.col_w) - 3;
    return bits < LINE_ADDR_W && (a >> bits) != 0;
  endfunction

  function automatic region_attr_t ref_region(logic [LINE_ADDR_W-1:0] a, req_op_e op);
    region_attr_t attr;
    int unsigned  page;
    page       = a >> 6;
    attr.index = REGION_W'(REGION_DEFAULT);
    attr.pol   = cfg.def_pol;
    attr.mode  = cfg.def_mode;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (cfg.region[r].enable && page >= cfg.region[r].base && page <= cfg.region[r].limit) begin
        attr.index = REGION_W'(r);
        attr.pol   = cfg.region[r].pol;
        attr.mode  = cfg.region[r].mode;
        break;
      end
    end
    if (op inside {OP_FILL, OP_COMPARE}) attr.mode = CODE_RAW;
    else if (attr.mode == CODE_RAW) attr.mode = CODE_SECDED;
    return attr;
  endfunction

  function automatic logic [CLASS_W-1:0] ref_class(int r, logic [3:0] qos);
    logic [CLASS_W-1:0] mapped;
    logic [CLASS_W-1:0] base;
    if (r >= REQ_SCRUB) return '0;
    base   = cfg.port_qos[r%NUM_PORTS].def_class;
    mapped = cfg.qos_map[qos];
    return mapped > base ? mapped : base;
  endfunction

  // ==========================================================================
  // Random draws
  // ==========================================================================
  // Draws go through $urandom_range. Verilator folds plain $urandom writes to
  // neighbouring bits into one draw unless coverage counters sit between
  // them, which gave the builds with and without coverage different stimulus.
  function automatic int unsigned draw_bits(int unsigned width);
    return $urandom_range((1 << width) - 1);
  endfunction

  // ==========================================================================
  // Requesters
  // ==========================================================================
  logic        [LINE_ADDR_W-1:0] pool        [   POOL];
  int unsigned                   valid_pct   [NUM_REQ];
  int unsigned                   pwrite_pct;
  int unsigned                   excl_pct;
  bit                            generate_on;
  int unsigned                   lock_left   [NUM_REQ];
  bit                            excl_ok_seq [NUM_REQ];

  // A forced rank sets or clears the rank bit of the pool line
  int rank_force[NUM_REQ];

  function automatic line_req_t new_line(int r);
    line_req_t l;
    l           = '0;
    l.line_addr = pool[$urandom_range(POOL-1)];
    if (rank_force[r] >= 0 && cfg.geom.map_rank < LINE_ADDR_W)
      l.line_addr[cfg.geom.map_rank] = 1'(rank_force[r]);
    l.buf_idx   = BUF_W'(draw_bits(BUF_W));
    l.axi_id    = AXI_ID_W'(draw_bits(AXI_ID_W));
    l.qos       = (qos_force[r] >= 0) ? 4'(qos_force[r]) : 4'(draw_bits(4));
    if (r < REQ_WR) l.op = OP_READ;
    else if (r < REQ_SCRUB) l.op = ($urandom_range(99) < pwrite_pct) ? OP_PWRITE : OP_WRITE;
    else if (r == REQ_SCRUB) l.op = OP_SCRUB;
    else l.op = $urandom_range(1) ? OP_FILL : OP_COMPARE;
    return l;
  endfunction

  bit        inject     [NUM_REQ];
  line_req_t inject_line[NUM_REQ];

  task automatic drive_requesters();
    for (int p = 0; p < NUM_PORTS; p++) req_backlog[p] = (BUF_W + 1)'(draw_bits(BUF_W + 1));
    for (int r = 0; r < NUM_REQ; r++) begin
      if (req_valid[r]) continue;
      if (inject[r]) begin
        req_line[r]    = inject_line[r];
        req_excl_ok[r] = 1'b1;
        req_valid[r]   = 1'b1;
        inject[r]      = 0;
      end else if (lock_left[r] != 0) begin
        req_line[r]           = new_line(r);
        req_line[r].excl      = 1'b1;
        req_line[r].lock      = lock_left[r] > 1;
        req_line[r].line_addr = req_line[r].line_addr | 1;
        req_excl_ok[r]        = excl_ok_seq[r];
        req_valid[r]          = 1'b1;
        lock_left[r]--;
      end else if (generate_on && $urandom_range(99) < valid_pct[r]) begin
        req_line[r]    = new_line(r);
        req_excl_ok[r] = 1'(draw_bits(1));
        if (r >= REQ_WR && r < REQ_SCRUB && $urandom_range(99) < excl_pct) begin
          excl_ok_seq[r]   = 1'(draw_bits(1));
          req_excl_ok[r]   = excl_ok_seq[r];
          req_line[r].excl = 1'b1;
          req_line[r].op   = OP_WRITE;
          if ($urandom_range(1)) begin
            req_line[r].lock      = 1'b1;
            req_line[r].line_addr = req_line[r].line_addr & ~LINE_ADDR_W'(1);
            lock_left[r]          = 1;
          end
        end
        req_valid[r] = 1'b1;
      end
    end
  endtask

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================
  typedef struct {
    entry_t e;
    int     req;
  } expect_t;

  expect_t                       exp_insert           [        $];
  expect_t                       exp_drop             [        $];
  int                            used                 [  NUM_SRC] [2];
  longint                        granted_lines        [NUM_PORTS];
  int                            lock_owner;

  // Scheduler stand-in
  bit                            sb_busy              [  ENTRIES];
  bit                            sb_wait              [  ENTRIES];
  int                            sb_pred              [  ENTRIES];
  logic        [LINE_ADDR_W-1:0] sb_line              [  ENTRIES];
  logic        [      SRC_W-1:0] sb_src               [  ENTRIES];
  int                            sb_dir               [  ENTRIES];
  longint                        sb_stamp             [  ENTRIES];
  longint                        sb_insert_cycle      [  ENTRIES];
  longint                        stamp = 0;
  int unsigned                   retire_pct           [        2];
  longint                        inserts = 0;
  longint                        drops = 0;
  longint                        discards = 0;
  longint                        chained = 0;
  longint                        offline_drops = 0;
  longint                        profiler_offline = 0;

  // A port's read stream and write stream have their own quota. The scrubber
  // and the profiler have one quota each, kept under direction 0.
  function automatic int dir_of(int s, req_op_e op);
    if (s >= NUM_PORTS) return 0;
    return (op inside {OP_WRITE, OP_PWRITE}) ? 1 : 0;
  endfunction

  function automatic int quota_max_of(int s, int dir);
    if (s == SRC_SCRUB) return 1;
    if (s == SRC_PROF) return cfg.misc.prof_quota;
    return dir ? cfg.port_qos[s].wr_max : cfg.port_qos[s].rd_max;
  endfunction

  function automatic int quota_res_of(int s, int dir);
    if (s >= NUM_PORTS) return 0;
    return dir ? cfg.port_qos[s].wr_res : cfg.port_qos[s].rd_res;
  endfunction

  function automatic int used_total();
    int total;
    total = 0;
    for (int q = 0; q < NUM_SRC; q++) total += used[q][0] + used[q][1];
    return total;
  endfunction

  // Reservations of every port and direction other than the one asking
  function automatic int unused_reservations(int s, int dir);
    int unused;
    unused = 0;
    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int d = 0; d < 2; d++) begin
        if ((q != s || d != dir) && used[q][d] < quota_res_of(q, d))
          unused += quota_res_of(q, d) - used[q][d];
      end
    end
    return unused;
  endfunction

  function automatic void set_quota(int p, int res, int max);
    cfg.port_qos[p].rd_res = 6'(res);
    cfg.port_qos[p].rd_max = 6'(max);
    cfg.port_qos[p].wr_res = 6'(res);
    cfg.port_qos[p].wr_max = 6'(max);
  endfunction

  task automatic reset_model();
    exp_insert.delete();
    exp_drop.delete();
    for (int s = 0; s < NUM_SRC; s++) begin
      used[s][0] = 0;
      used[s][1] = 0;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      sb_busy[e] = 0;
      sb_wait[e] = 0;
    end
    req_valid    = '0;
    retire_valid = '0;
    for (int r = 0; r < NUM_REQ; r++) lock_left[r] = 0;
    lock_owner = -1;
  endtask

  // ==========================================================================
  // Checks at the clock edge
  // ==========================================================================
  bit                     exp_snoop_q = 0;
  logic [LINE_ADDR_W-1:0] exp_snoop_addr_q;
  longint                 snoops = 0;

  task automatic check_accept();
    int accepted;
    int winner;
    accepted = 0;
    winner   = -1;
    for (int r = 0; r < NUM_REQ; r++) begin
      if (req_ready[r] && !req_valid[r]) fail($sformatf("ready without valid on requester %0d", r));
      if (req_valid[r] && req_ready[r]) begin
        accepted++;
        winner = r;
      end
    end
    if (accepted > 1) fail("more than one grant in a cycle");
    if (!rst_n && accepted != 0) fail("request accepted in reset");

    // Lock keeps the grant on one requester
    if (winner >= 0 && lock_owner >= 0 && winner != lock_owner)
      fail($sformatf("requester %0d granted while %0d holds the lock", winner, lock_owner));

    // Snoop of the last cycle's grant, and the expectation for the next
    for (int r = 0; r < 2 * NUM_PORTS; r++) begin
      if (snoop_valid[r] != exp_snoop_q)
        fail($sformatf("snoop_valid %0b on requester %0d", snoop_valid[r], r));
      else if (exp_snoop_q && snoop_line_addr[r] != exp_snoop_addr_q) fail("snoop address");
    end
    if (snoop_valid[REQ_SCRUB] || snoop_valid[REQ_PROF]) fail("snoop on scrubber or profiler");
    exp_snoop_q = 0;
    if (winner >= 0) begin
      line_req_t l;
      bit        discard;
      l                = req_line[winner];
      discard          = winner >= REQ_WR && winner < REQ_SCRUB && l.excl && !req_excl_ok[winner];
      exp_snoop_q      = write_op(l.op) && winner != REQ_SCRUB && !discard;
      exp_snoop_addr_q = l.line_addr;
      if (exp_snoop_q) snoops++;
    end

    if (winner < 0) return;

    begin
      line_req_t l;
      expect_t   x;
      int        s;
      l = req_line[winner];
      lock_owner = l.lock ? winner : -1;
      if (winner >= REQ_WR && winner < REQ_SCRUB && l.excl && !req_excl_ok[winner]) begin
        discards++;
        return;
      end

      // Quota and reservation rules, from the scoreboard counts
      s = src_of(winner);
      begin
        int total;
        int dir;
        dir   = dir_of(s, l.op);
        total = used_total();
        if (used[s][dir] + 1 > quota_max_of(s, dir))
          fail($sformatf("source %0d over its quota maximum, direction %0d", s, dir));
        if (total + 1 > ENTRIES) fail("more lines in flight than entries");
        if (!(s < NUM_PORTS && used[s][dir] < quota_res_of(s, dir)) &&
            int'(ENTRIES) - total <= unused_reservations(s, dir))
          fail($sformatf("source %0d took a reserved entry, direction %0d", s, dir));
        used[s][dir]++;
      end
      if (s < NUM_PORTS) granted_lines[s] += (l.op == OP_PWRITE) ? 2 : 1;

      x.req         = winner;
      x.e           = '0;
      x.e.op        = l.op;
      x.e.src       = s;
      x.e.buf_idx   = l.buf_idx;
      x.e.addr      = ref_map(l.line_addr);
      x.e.line_addr = l.line_addr;
      x.e.attr      = ref_region(l.line_addr, l.op);
      x.e.cls       = ref_class(winner, l.qos);
      if (ref_beyond(l.line_addr)) begin
        x.e.pred = ENTRY_W'(RESP_DECERR);
        exp_drop.push_back(x);
      end else if (cfg.misc.rank_offline[x.e.addr.rank] && s != SRC_PROF) begin
        offline_drops++;
        x.e.pred = ENTRY_W'(RESP_SLVERR);
        exp_drop.push_back(x);
      end else begin
        if (cfg.misc.rank_offline[x.e.addr.rank]) profiler_offline++;
        exp_insert.push_back(x);
      end
    end
  endtask

  task automatic check_responses();
    for (int r = 0; r < NUM_REQ; r++) begin
      expect_t x;
      if (!resp_valid[r]) continue;
      if (exp_drop.size() == 0) begin
        fail($sformatf("unexpected response on requester %0d", r));
        continue;
      end
      x = exp_drop.pop_front();
      drops++;
      if (x.req != r) fail($sformatf("drop answered on requester %0d, expected %0d", r, x.req));
      if (resp_buf_idx[r] != x.e.buf_idx) fail("drop buffer index");
      if (resp_code[r] != axi_resp_e'(x.e.pred[1:0]))
        fail($sformatf("drop code %0d", resp_code[r]));
      if (resp_write[r] != write_op(x.e.op)) fail("drop resp_write");
      used[x.e.src][dir_of(x.e.src, x.e.op)]--;
      note_free(x.e.src, dir_of(x.e.src, x.e.op));
    end
  endtask

  // The expected predecessor is the newest live entry of the same line. An
  // entry retiring in this cycle is no longer live but still occupies its
  // index.
  task automatic check_insert(bit [ENTRIES-1:0] retiring);
    expect_t x;
    int      exp_slot;
    int      exp_pred;
    longint  newest;
    if (!insert_valid) return;
    if (exp_insert.size() == 0) begin
      fail("insert with nothing admitted");
      return;
    end
    x = exp_insert.pop_front();
    inserts++;
    if (insert_entry.op != x.e.op || insert_entry.src != x.e.src || insert_entry.buf_idx != x.e.buf_idx)
      fail($sformatf("insert op/src/buf %p expected %p", insert_entry, x.e));
    if (insert_entry.line_addr != x.e.line_addr) fail("insert line address");
    if (insert_entry.addr != x.e.addr)
      fail($sformatf("map %h expected %h", insert_entry.addr, x.e.addr));
    if (insert_entry.attr != x.e.attr)
      fail($sformatf("region %p expected %p", insert_entry.attr, x.e.attr));
    if (insert_entry.cls != x.e.cls) fail("latency class");

    exp_slot = -1;
    for (int e = 0; e < ENTRIES; e++) begin
      if (!sb_busy[e]) begin
        exp_slot = e;
        break;
      end
    end
    if (exp_slot < 0) fail("insert into a full queue");
    else if (insert_idx != ENTRY_W'(exp_slot))
      fail($sformatf("insert index %0d expected %0d", insert_idx, exp_slot));

    exp_pred = -1;
    newest   = -1;
    for (int e = 0; e < ENTRIES; e++) begin
      if (sb_busy[e] && !retiring[e] && sb_line[e] == x.e.line_addr && sb_stamp[e] > newest) begin
        newest   = sb_stamp[e];
        exp_pred = e;
      end
    end
    if (exp_pred < 0) begin
      if (insert_entry.pred_valid) fail($sformatf("spurious predecessor %0d", insert_entry.pred));
    end else if (!insert_entry.pred_valid || insert_entry.pred != ENTRY_W'(exp_pred)) begin
      fail($sformatf(
           "predecessor %0b/%0d expected %0d", insert_entry.pred_valid, insert_entry.pred, exp_pred
           ));
    end
  endtask

  // ==========================================================================
  // Scheduler stand-in
  // ==========================================================================
  // Entries retire in random order once their predecessor has retired. Chain
  // order is checked on every retire: no older live entry of the same line.
  bit          force_retire;
  int unsigned force_port;
  int unsigned force_idx;

  task automatic drive_retire();
    int candidates[$];
    retire_valid = '0;
    retire_idx   = '0;
    if (!rst_n) return;
    if (force_retire) begin
      retire_valid[force_port] = 1'b1;
      retire_idx[force_port]   = ENTRY_W'(force_idx);
      force_retire             = 0;
      return;
    end
    for (int e = 0; e < ENTRIES; e++)
      if (sb_busy[e] && !sb_wait[e] && sb_insert_cycle[e] < cycle) candidates.push_back(e);
    candidates.shuffle();
    for (int i = 0; i < 2; i++) begin
      if (candidates.size() > i && $urandom_range(99) < retire_pct[i]) begin
        retire_valid[i] = 1'b1;
        retire_idx[i]   = ENTRY_W'(candidates[i]);
      end
    end
  endtask

  task automatic apply_retire_and_insert(bit [ENTRIES-1:0] retiring);
    for (int e = 0; e < ENTRIES; e++) begin
      if (!retiring[e]) continue;
      for (int o = 0; o < ENTRIES; o++) begin
        if (sb_busy[o] && o != e && sb_line[o] == sb_line[e] && sb_stamp[o] < sb_stamp[e])
          fail($sformatf("entry %0d retired before older entry %0d of its line", e, o));
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (!retiring[e]) continue;
      sb_busy[e] = 0;
      used[sb_src[e]][sb_dir[e]]--;
      note_free(sb_src[e], sb_dir[e]);
      for (int o = 0; o < ENTRIES; o++)
      if (sb_busy[o] && sb_wait[o] && sb_pred[o] == e) sb_wait[o] = 0;
    end
    if (insert_valid && insert_idx < ENTRIES && !sb_busy[insert_idx]) begin
      int e;
      e                  = int'(insert_idx);
      sb_busy[e]         = 1;
      sb_wait[e]         = insert_entry.pred_valid;
      sb_pred[e]         = int'(insert_entry.pred);
      sb_line[e]         = insert_entry.line_addr;
      sb_src[e]          = insert_entry.src;
      sb_dir[e]          = dir_of(int'(insert_entry.src), insert_entry.op);
      sb_stamp[e]        = stamp++;
      sb_insert_cycle[e] = cycle;
      if (insert_entry.pred_valid) chained++;
    end
  endtask

  // ==========================================================================
  // Cycle processes
  // ==========================================================================
  longint               accept_count[NUM_REQ];
  bit                   in_reset_q = 0;
  logic   [NUM_REQ-1:0] accept_mask = '0;

  always @(posedge clk) begin
    bit [ENTRIES-1:0] retiring;
    cycle++;
    retiring = '0;
    for (int i = 0; i < 2; i++) if (retire_valid[i]) retiring[retire_idx[i]] = 1'b1;
    if (retire_valid[0] && retire_valid[1] && retire_idx[0] == retire_idx[1])
      fail("stand-in retired twice");
    if (rst_n) begin
      check_responses();
      check_insert(retiring);
      apply_retire_and_insert(retiring);
      if (order_on) check_order();
      check_accept();
    end else begin
      // Registered outputs clear at the first reset edge, and the requesters
      // reset at that same edge.
      if (req_ready != '0) fail("request accepted in reset");
      exp_snoop_q = 0;
      if (in_reset_q && (resp_valid != '0 || insert_valid))
        fail("response or insert after a reset edge");
    end
    order_clock();
    in_reset_q = !rst_n;
    accept_mask = req_valid & req_ready;
    for (int r = 0; r < NUM_REQ; r++) if (accept_mask[r]) accept_count[r]++;
  end

  // Inputs of the design change only at the falling edge, where this process
  // alone draws random numbers. Phases wait for it to finish, so their
  // settings and draws follow it in a fixed order.
  event driven;

  always @(negedge clk) begin
    req_valid   = req_valid & ~accept_mask;
    accept_mask = '0;
    drive_requesters();
    drive_retire();
    drive_hint();
    ->driven;
  end

  task automatic falling_edge();
    @(driven);
  endtask

  // Phases change the configuration and the stimulus settings after a run
  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
    falling_edge();
  endtask

  task automatic drain();
    int waited;
    bit idle;
    generate_on = 0;
    waited      = 0;
    do begin
      falling_edge();
      waited++;
      idle = exp_insert.size() == 0 && exp_drop.size() == 0 && req_valid == '0;
      for (int e = 0; e < ENTRIES; e++) if (sb_busy[e]) idle = 0;
    end while (!idle && waited < WATCHDOG);
    if (!idle)
      fail($sformatf(
           "drain timed out: %0d inserts, %0d drops pending", exp_insert.size(), exp_drop.size()));
    run(8);
  endtask

  task automatic do_reset(int cycles);
    falling_edge();
    rst_n = 1'b0;
    reset_model();
    run(cycles);
    falling_edge();
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Configuration
  // ==========================================================================
  task automatic config_base();
    int unsigned sel[LINE_ADDR_W];
    cfg                = '0;
    cfg.geom.two_ranks = 1'b1;
    cfg.geom.row_w     = 5'd15;
    cfg.geom.col_w     = 4'd10;
    // Pool lines differ only in bits 11 to 0, so rank, bank group and bank
    // take their selects from those bits and the rest is shuffled.
    begin
      int unsigned low[12];
      int unsigned high[LINE_ADDR_W-12];
      for (int k = 0; k < 12; k++) low[k] = k;
      for (int k = 12; k < LINE_ADDR_W; k++) high[k-12] = k;
      low.shuffle();
      high.shuffle();
      for (int k = 0; k < 12; k++) sel[k] = low[k];
      for (int k = 12; k < LINE_ADDR_W; k++) sel[k] = high[k-12];
    end
    cfg.geom.map_rank = MAP_SEL_W'(sel[0]);
    for (int k = 0; k < BG_W; k++) cfg.geom.map_bg[k] = MAP_SEL_W'(sel[1+k]);
    for (int k = 0; k < BA_W; k++) cfg.geom.map_ba[k] = MAP_SEL_W'(sel[3+k]);
    for (int k = 0; k < LCOL_W; k++) cfg.geom.map_col[k] = MAP_SEL_W'(sel[5+k]);
    for (int k = 0; k < ROW_W; k++) cfg.geom.map_row[k] = (k < 15) ? MAP_SEL_W'(sel[12+k]) : 5'd31;
    cfg.geom.bank_hash = 1'(draw_bits(1));
    cfg.def_pol        = cell_pol_e'($urandom_range(1));
    cfg.def_mode       = code_mode_e'($urandom_range(3));
    for (int r = 0; r < NUM_REGIONS; r++) begin
      int base;
      base                 = $urandom_range(40);
      cfg.region[r].enable = $urandom_range(99) < 70;
      cfg.region[r].pol    = cell_pol_e'($urandom_range(1));
      cfg.region[r].mode   = code_mode_e'($urandom_range(3));
      cfg.region[r].base   = PAGE_ADDR_W'(base);
      cfg.region[r].limit  = PAGE_ADDR_W'(base + $urandom_range(6) - 1);
    end
    for (int q = 0; q < 16; q++) cfg.qos_map[q] = CLASS_W'(draw_bits(CLASS_W));
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_qos[p].rate_guar = 9'($urandom_range(16, 96));
      cfg.port_qos[p].rate_max  = 9'($urandom_range(128, 511));
      cfg.port_qos[p].burst     = 8'($urandom_range(1, 16));
      cfg.port_qos[p].rd_res = 6'($urandom_range(0, ENTRIES / 16));
      cfg.port_qos[p].rd_max = 6'($urandom_range(2, ENTRIES / 2));
      cfg.port_qos[p].wr_res = 6'($urandom_range(0, ENTRIES / 16));
      cfg.port_qos[p].wr_max = 6'($urandom_range(2, ENTRIES / 2));
      cfg.port_qos[p].def_class = CLASS_W'(draw_bits(CLASS_W));
    end
    cfg.misc.prof_quota = 6'($urandom_range(1, 4));

    // Line pool: pages 0 to 47, a few lines beyond the 2^27-line capacity
    for (int i = 0; i < POOL; i++) begin
      int unsigned page;
      page    = $urandom_range(47);
      pool[i] = LINE_ADDR_W'((page << 6) | $urandom_range(63));
      if (i % 13 == 12)
        pool[i] = pool[i] | (LINE_ADDR_W'(1) << $urandom_range(27, LINE_ADDR_W - 1));
    end
  endtask

  // Class-3 heads go ahead of full guaranteed buckets, so the share and
  // reservation figures hold only among ports of the lower classes
  task automatic classes_below_top();
    for (int q = 0; q < 16; q++) cfg.qos_map[q] = CLASS_W'($urandom_range(0, CLASS_TOP - 1));
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_qos[p].def_class = CLASS_W'($urandom_range(0, CLASS_TOP - 1));
    end
  endtask

  // ==========================================================================
  // Token bucket share
  // ==========================================================================
  // Port 0 floods its write stream. Ports 1 to 3 ask for more than their
  // guaranteed rate, so each must get at least 95% of it, and no port may
  // exceed its maximum rate by more than one bucket depth. Without rate caps
  // the guaranteed rates add up to one line a cycle, which round robin alone
  // would not deliver to read-only ports.
  task automatic share_phase(string name, int cycles, int guar_other, int max_other,
                             int pct_read_other, int pct_write_other, int pct_pwrite);
    longint start[NUM_PORTS];
    config_base();
    classes_below_top();
    for (int i = 0; i < POOL; i++) pool[i] = pool[i] & LINE_ADDR_W'(24'hffffff);
    cfg.misc.rank_offline = '0;
    cfg.port_qos[0].rate_guar = 9'd16;
    cfg.port_qos[0].rate_max = 9'd511;
    set_quota(0, ENTRIES / 16, ENTRIES / 2);
    for (int p = 1; p < NUM_PORTS; p++) begin
      cfg.port_qos[p].rate_guar = 9'(guar_other);
      cfg.port_qos[p].rate_max  = 9'(max_other);
      cfg.port_qos[p].burst     = 8'd8;
      set_quota(p, ENTRIES / 16, ENTRIES / 4);
    end
    for (int r = 0; r < NUM_REQ; r++) valid_pct[r] = 0;
    valid_pct[REQ_WR] = 100;
    for (int p = 1; p < NUM_PORTS; p++) begin
      valid_pct[p]        = pct_read_other;
      valid_pct[REQ_WR+p] = pct_write_other;
    end
    pwrite_pct  = pct_pwrite;
    excl_pct    = 0;
    // The stand-in serves two entries a cycle, so admission, not the queue,
    // is the bottleneck at every queue size
    retire_pct  = '{100, 100};
    generate_on = 1;
    run(200);
    for (int p = 0; p < NUM_PORTS; p++) start[p] = granted_lines[p];
    run(cycles);
    for (int p = 1; p < NUM_PORTS; p++) begin
      real got;
      real guaranteed;
      real maximum;
      got        = real'(granted_lines[p] - start[p]);
      guaranteed = real'(cycles) * cfg.port_qos[p].rate_guar / 256.0;
      maximum    = real'(cycles) * cfg.port_qos[p].rate_max / 256.0 + cfg.port_qos[p].burst + 2;
      $display("%s: port %0d charged %0.0f lines, guaranteed %0.0f, maximum %0.0f", name, p, got,
               guaranteed, maximum);
      if (got < 0.95 * guaranteed)
        fail($sformatf("%s: port %0d below 95%% of its guaranteed share", name, p));
      if (got > maximum) fail($sformatf("%s: port %0d above its maximum rate", name, p));
    end
    $display("%s: port 0 charged %0d lines", name, granted_lines[0] - start[0]);
    drain();
  endtask

  // ==========================================================================
  // Same-line chain timed against a retire
  // ==========================================================================
  // Line L has one queued entry. A second request to L is admitted and the
  // queued entry retires k cycles after the handshake, on either retire port,
  // while the request is anywhere in the pipeline. A third request to L
  // follows so that the freed index is reused next to the chain.
  task automatic chain_timing_phase();
    logic [LINE_ADDR_W-1:0] line;
    config_base();
    cfg.misc.rank_offline = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_qos[p].rate_guar = 9'd256;
      cfg.port_qos[p].rate_max  = 9'd256;
      cfg.port_qos[p].burst     = 8'd4;
      set_quota(p, 0, ENTRIES / 4);
    end
    line        = pool[0] & LINE_ADDR_W'(24'hffffff);
    generate_on = 0;
    retire_pct  = '{0, 0};
    run(8);
    for (int port = 0; port < 2; port++) begin
      for (int k = 0; k < 7; k++) begin
        int first;

        // First request to L
        inject_line[1]           = new_line(1);
        inject_line[1].line_addr = line;
        inject[1]                = 1;
        run(8);
        first = -1;
        for (int e = 0; e < ENTRIES; e++) if (sb_busy[e] && sb_line[e] == line) first = e;
        if (first < 0) fail("chain phase: first request not queued");

        // Two more requests to L, the first retires k cycles later
        inject_line[REQ_WR+2]           = new_line(REQ_WR + 2);
        inject_line[REQ_WR+2].line_addr = line;
        inject[REQ_WR+2]                = 1;
        inject_line[3]                  = new_line(3);
        inject_line[3].line_addr        = line;
        inject[3]                       = 1;
        run(k);
        force_port   = port;
        force_idx    = first;
        force_retire = 1;
        run(6);
        retire_pct = '{60, 40};
        run(20);
        retire_pct = '{0, 0};
        run(4);
      end
    end
    drain();
  endtask

  // ==========================================================================
  // Scrubber has the lowest class
  // ==========================================================================
  task automatic scrub_phase();
    int scrub_grants;
    config_base();
    for (int i = 0; i < POOL; i++) pool[i] = pool[i] & LINE_ADDR_W'(24'hffffff);
    cfg.misc.rank_offline = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_qos[p].rate_guar = 9'd256;
      cfg.port_qos[p].rate_max  = 9'd256;
      cfg.port_qos[p].burst     = 8'd16;
      set_quota(p, 0, ENTRIES - 1);
    end
    for (int r = 0; r < NUM_REQ; r++) valid_pct[r] = 100;
    valid_pct[REQ_PROF] = 0;
    retire_pct          = '{100, 100};
    excl_pct            = 0;
    pwrite_pct          = 30;
    generate_on         = 1;
    run(50);
    scrub_grants = accept_count[REQ_SCRUB];
    run(1000);
    scrub_grants = accept_count[REQ_SCRUB] - scrub_grants;
    if (scrub_grants != 0)
      fail($sformatf("scrubber granted %0d times while every port requested", scrub_grants));

    // Ports idle: the scrubber must be served
    for (int r = 0; r < REQ_SCRUB; r++) valid_pct[r] = 0;
    scrub_grants = accept_count[REQ_SCRUB];
    run(200);
    scrub_grants = accept_count[REQ_SCRUB] - scrub_grants;
    $display("scrub phase: %0d scrubber grants once the ports were idle", scrub_grants);
    if (scrub_grants < 20) fail("scrubber not served while the ports were idle");
    drain();
  endtask

  // ==========================================================================
  // Reservations under a full queue
  // ==========================================================================
  // Entries retire slowly, so the queue stays full. Port 0 may hold all but
  // two entries and floods. Port 1 has a reservation and must keep getting
  // entries, and port 0 must never take one of them.
  task automatic reservation_phase();
    longint start_count;
    longint port1_grants;
    config_base();
    classes_below_top();
    for (int i = 0; i < POOL; i++) pool[i] = pool[i] & LINE_ADDR_W'(24'hffffff);
    cfg.misc.rank_offline = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_qos[p].rate_guar = 9'd256;
      cfg.port_qos[p].rate_max  = 9'd511;
      cfg.port_qos[p].burst     = 8'd16;
      set_quota(p, 0, ENTRIES / 4);
    end
    // Port 0 may hold all but two entries over both directions
    set_quota(0, 0, ENTRIES / 2 - 1);
    set_quota(1, ENTRIES / 16 + 1, ENTRIES / 4);
    for (int r = 0; r < NUM_REQ; r++) valid_pct[r] = 0;
    valid_pct[0]         = 100;
    valid_pct[REQ_WR]    = 100;
    valid_pct[1]         = 30;
    valid_pct[REQ_WR+1]  = 30;
    valid_pct[REQ_SCRUB] = 50;
    pwrite_pct           = 20;
    excl_pct             = 0;
    retire_pct           = '{25, 0};
    generate_on          = 1;
    start_count          = accept_count[1] + accept_count[REQ_WR+1];
    run(4000);
    port1_grants = accept_count[1] + accept_count[REQ_WR+1] - start_count;
    $display("reservation phase: port 1 granted %0d lines", port1_grants);
    if (port1_grants < 200) fail("port 1 starved below its reservation");
    drain();
  endtask

  // ==========================================================================
  // Back-to-back grants at the reservation edge
  // ==========================================================================
  // Nothing retires. Port 2 has no reservation and fills the queue up to the
  // unused reservations of ports 0 and 1. Port 0 then floods and is granted
  // on consecutive cycles across its reservation. It must stop at exactly
  // its reservation, because every free entry left is reserved for port 1.
  localparam int unsigned EDGE_RES_FLOOD = 4;
  localparam int unsigned EDGE_RES_IDLE = 2;

  task automatic reservation_edge_phase();
    int unsigned fill;
    int unsigned total;
    longint      last_grant;
    longint      count_before;
    int unsigned back_to_back;
    config_base();
    for (int i = 0; i < POOL; i++) pool[i] = pool[i] & LINE_ADDR_W'(24'hffffff);
    cfg.misc.rank_offline = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_qos[p].rate_guar = 9'd256;
      cfg.port_qos[p].rate_max  = 9'd256;
      cfg.port_qos[p].burst     = 8'd16;
      set_quota(p, 0, ENTRIES);
    end
    cfg.port_qos[0].rd_res = 6'(EDGE_RES_FLOOD);
    cfg.port_qos[1].rd_res = 6'(EDGE_RES_IDLE);
    fill = ENTRIES - EDGE_RES_FLOOD - EDGE_RES_IDLE;
    for (int r = 0; r < NUM_REQ; r++) valid_pct[r] = 0;
    excl_pct    = 0;
    pwrite_pct  = 0;
    retire_pct  = '{0, 0};
    generate_on = 1;

    // Fill from port 2
    valid_pct[2] = 100;
    run(2 * ENTRIES + 20);
    valid_pct[2] = 0;
    if (used[2][0] != int'(fill))
      fail($sformatf("edge phase: port 2 holds %0d entries, expected %0d", used[2][0], fill));

    // Port 0 floods across its reservation
    valid_pct[0] = 100;
    last_grant   = -2;
    back_to_back = 0;
    falling_edge();
    count_before = accept_count[0];
    repeat (40) begin
      falling_edge();
      if (accept_count[0] != count_before) begin
        if (last_grant == cycle - 1) back_to_back++;
        last_grant   = cycle;
        count_before = accept_count[0];
      end
    end
    valid_pct[0] = 0;
    if (back_to_back == 0) fail("edge phase: port 0 never granted twice in a row");
    if (used[0][0] != int'(EDGE_RES_FLOOD))
      fail($sformatf(
           "edge phase: port 0 holds %0d entries, expected its reservation of %0d",
           used[0][0],
           EDGE_RES_FLOOD
           ));

    // Port 1 takes its reservation and the queue is full
    valid_pct[1] = 100;
    run(40);
    valid_pct[1] = 0;
    if (used[1][0] != int'(EDGE_RES_IDLE))
      fail($sformatf(
           "edge phase: port 1 holds %0d entries, expected its reservation of %0d",
           used[1][0],
           EDGE_RES_IDLE
           ));
    total = used_total();
    if (total != ENTRIES) fail($sformatf("edge phase: %0d entries in use, expected all", total));

    retire_pct = '{100, 100};
    drain();
  endtask

  // ==========================================================================
  // Token bucket and quota model
  // ==========================================================================
  // Buckets fill at RATE/256 of a line a cycle up to BURST lines and start
  // empty after reset. The model keeps a low and a high bound of each level,
  // because the order of refill and charge in a cycle and the charge of a
  // line that leaves without an entry are not fixed, and it calls a state
  // certain only when it held for the last HIST cycles, so that a registered
  // copy inside the unit reads the same.
  localparam int unsigned HIST = 3;
  localparam int unsigned FREE_LAG = 8;
  localparam int T_NO = 0;
  localparam int T_YES = 1;
  localparam int T_MAYBE = 2;

  longint          g_lo        [NUM_PORTS];
  longint          g_hi        [NUM_PORTS];
  longint          m_lo        [NUM_PORTS];
  longint          m_hi        [NUM_PORTS];
  logic [HIST-1:0] g_tok_yes   [NUM_PORTS];
  logic [HIST-1:0] g_tok_no    [NUM_PORTS];
  logic [HIST-1:0] g_full_yes  [NUM_PORTS];
  logic [HIST-1:0] g_full_no   [NUM_PORTS];
  logic [HIST-1:0] m_tok_yes   [NUM_PORTS];
  logic [HIST-1:0] m_tok_no    [NUM_PORTS];
  longint          free_at     [NUM_SRC][2][$];

  function automatic void note_free(int s, int dir);
    free_at[s][dir].push_back(cycle);
  endfunction

  function automatic int recent_frees(int s, int dir);
    int n;
    n = 0;
    while (free_at[s][dir].size() != 0 && free_at[s][dir][0] + FREE_LAG < cycle)
      void'(free_at[s][dir].pop_front());
    foreach (free_at[s][dir][k]) n++;
    return n;
  endfunction

  function automatic int tri_of(logic [HIST-1:0] yes, logic [HIST-1:0] no);
    if (&yes) return T_YES;
    if (&no) return T_NO;
    return T_MAYBE;
  endfunction

  function automatic longint min2(longint a, longint b);
    return a < b ? a : b;
  endfunction

  function automatic longint max2(longint a, longint b);
    return a > b ? a : b;
  endfunction

  // Refill and charge, both orders. A charge that may not have happened
  // lowers only the low bound.
  task automatic bucket_step(inout longint lo, inout longint hi, input longint rate,
                             input longint cap, input longint cost, input bit sure);
    longint lo_a;
    longint lo_b;
    longint hi_a;
    longint hi_b;
    lo_a = min2(cap, lo + rate) - cost;
    lo_b = min2(cap, lo - cost + rate);
    hi_a = min2(cap, hi + rate) - (sure ? cost : 0);
    hi_b = min2(cap, hi - (sure ? cost : 0) + rate);
    lo   = min2(lo_a, lo_b);
    hi   = max2(0, max2(hi_a, hi_b));
  endtask

  task automatic bucket_clock(int winner);
    for (int p = 0; p < NUM_PORTS; p++) begin
      longint cap;
      longint cost;
      bit     sure;
      bit     g_sure;
      cap    = longint'(cfg.port_qos[p].burst) * 256;
      cost   = 0;
      sure   = 1'b1;
      g_sure = 1'b1;
      if (winner >= 0 && winner < REQ_SCRUB && winner % NUM_PORTS == p) begin
        line_req_t l;
        l = req_line[winner];
        if (!(winner >= REQ_WR && l.excl && !req_excl_ok[winner])) begin
          cost   = (l.op == OP_PWRITE) ? 512 : 256;
          sure   = !(ref_beyond(l.line_addr) || cfg.misc.rank_offline[ref_map(l.line_addr).rank]);
          // A grant on maximum-rate tokens alone may leave the guaranteed
          // bucket uncharged
          g_sure = sure && tri_of(g_tok_yes[p], g_tok_no[p]) == T_YES;
        end
      end
      bucket_step(g_lo[p], g_hi[p], longint'(cfg.port_qos[p].rate_guar), cap, cost, g_sure);
      bucket_step(m_lo[p], m_hi[p], longint'(cfg.port_qos[p].rate_max), cap, cost, sure);
      g_tok_yes[p]  = {g_tok_yes[p][HIST-2:0], g_lo[p] >= 256};
      g_tok_no[p]   = {g_tok_no[p][HIST-2:0], g_hi[p] < 256};
      g_full_yes[p] = {g_full_yes[p][HIST-2:0], cap > 0 && g_lo[p] >= cap};
      g_full_no[p]  = {g_full_no[p][HIST-2:0], cap == 0 || g_hi[p] < cap};
      m_tok_yes[p]  = {m_tok_yes[p][HIST-2:0], m_lo[p] >= 256};
      m_tok_no[p]   = {m_tok_no[p][HIST-2:0], m_hi[p] < 256};
    end
  endtask

  task automatic bucket_reset();
    for (int p = 0; p < NUM_PORTS; p++) begin
      g_lo[p]       = 0;
      g_hi[p]       = 0;
      m_lo[p]       = 0;
      m_hi[p]       = 0;
      g_tok_yes[p]  = '0;
      g_tok_no[p]   = '1;
      g_full_yes[p] = '0;
      g_full_no[p]  = '1;
      m_tok_yes[p]  = '0;
      m_tok_no[p]   = '1;
    end
    for (int s = 0; s < NUM_SRC; s++) begin
      free_at[s][0].delete();
      free_at[s][1].delete();
    end
  endtask

  // Quota test of one source and direction. Entries freed in the last
  // FREE_LAG cycles may still count inside the unit.
  function automatic int quota_state(int s, int dir);
    int own_lo;
    int own_hi;
    int total_lo;
    int total_hi;
    int unused;
    int freed;
    own_lo   = used[s][dir];
    own_hi   = own_lo + recent_frees(s, dir);
    total_lo = used_total();
    freed    = 0;
    for (int q = 0; q < NUM_SRC; q++) freed += recent_frees(q, 0) + recent_frees(q, 1);
    total_hi = total_lo + freed;
    unused   = unused_reservations(s, dir);
    if (own_lo >= quota_max_of(s, dir) || total_lo >= int'(ENTRIES)) return T_NO;
    // The maximum also binds a stream below its reservation, which the
    // random configurations can set above the maximum
    if (own_hi >= quota_max_of(s, dir)) return T_MAYBE;
    if (s < NUM_PORTS && own_hi < quota_res_of(s, dir) && total_hi < int'(ENTRIES)) return T_YES;
    if (int'(ENTRIES) - total_hi > unused + freed) return T_YES;
    return T_MAYBE;
  endfunction

  function automatic int and3(int a, int b);
    if (a == T_NO || b == T_NO) return T_NO;
    if (a == T_YES && b == T_YES) return T_YES;
    return T_MAYBE;
  endfunction

  // ==========================================================================
  // Admission order model
  // ==========================================================================
  // Candidates pass their quota and maximum-rate tests. They are granted by
  // group: top-class head, full guaranteed bucket, head of the current or the
  // next batch (the two take turns), guaranteed tokens, the rest. Within a
  // group they take turns in port order, the profiler last. A port offers a
  // top-class head first, otherwise the head that matches a batch better,
  // among the heads within their quota. The model checks each grant against
  // the candidates whose state is certain, and skips a turn check when any
  // state it depends on is not. Every phase that turns it on starts from a
  // reset.
  localparam int unsigned NUM_CAND = NUM_PORTS + 1;
  localparam int unsigned CAND_PROF = NUM_PORTS;
  localparam int unsigned LEVEL_NONE = 0;
  localparam int unsigned LEVEL_NEXT = 1;
  localparam int unsigned LEVEL_CUR = 2;
  localparam int unsigned TIER_REST = 0;
  localparam int unsigned TIER_GUAR = 1;
  localparam int unsigned TIER_BATCH = 2;
  localparam int unsigned TIER_FULL = 3;
  localparam int unsigned TIER_TOP = 4;
  localparam int unsigned TIERS = 5;

  typedef struct {
    int  ok;
    bit  top;
    int  level;
    int  tier_min;
    int  tier_max;
    bit  offer;
  } head_t;

  bit          order_on;
  batch_hint_t m_hint_q;
  bit          m_mask_ok;
  longint      order_checked;
  longint      tier_grants         [TIERS];
  longint      level_grants        [3];
  int          turn_level;
  int          last_winner         [TIERS*3];
  bit          m_last_wr           [NUM_PORTS];
  int unsigned run_req;
  int unsigned run_len;
  int unsigned run_max;
  int unsigned hint_change;
  int          qos_force           [NUM_REQ];

  // New hints are drawn at random, about hint_change percent of cycles
  task automatic drive_hint();
    if (hint_change != 0 && $urandom_range(99) < hint_change) begin
      batch_hint.cur_write  = 1'(draw_bits(1));
      batch_hint.cur_rank   = RANK_W'(draw_bits(RANK_W));
      batch_hint.next_write = 1'(draw_bits(1));
      batch_hint.next_rank  = RANK_W'(draw_bits(RANK_W));
    end
  endtask

  function automatic int unsigned head_level(int r);
    line_req_t         l;
    logic [RANK_W-1:0] rank;
    bit                write;
    l     = req_line[r];
    rank  = m_mask_ok ? ref_map(l.line_addr).rank : '0;
    write = l.op inside {OP_WRITE, OP_FILL};
    if (rank == m_hint_q.cur_rank && write == m_hint_q.cur_write) return LEVEL_CUR;
    if (rank == m_hint_q.next_rank && write == m_hint_q.next_write) return LEVEL_NEXT;
    return LEVEL_NONE;
  endfunction

  function automatic head_t head_of(int r);
    head_t h;
    int    p;
    int    tok;
    int    full;
    int    guar;
    p       = r % NUM_PORTS;
    h.offer = 1'b0;
    h.ok    = T_NO;
    h.top   = 1'b0;
    h.level = LEVEL_NONE;
    if (!req_valid[r]) return h;
    tok = tri_of(m_tok_yes[p], m_tok_no[p]);
    h.ok    = and3(quota_state(p, r >= REQ_WR), tok);
    h.top   = ref_class(r, req_line[r].qos) == CLASS_TOP;
    h.level = head_level(r);
    full    = tri_of(g_full_yes[p], g_full_no[p]);
    guar    = tri_of(g_tok_yes[p], g_tok_no[p]);
    if (h.top) begin
      h.tier_min = TIER_TOP;
      h.tier_max = TIER_TOP;
    end else begin
      if (h.level != LEVEL_NONE) begin
        h.tier_min = TIER_BATCH;
        h.tier_max = TIER_BATCH;
      end else begin
        h.tier_min = (guar == T_YES) ? TIER_GUAR : TIER_REST;
        h.tier_max = (guar == T_NO) ? TIER_REST : TIER_GUAR;
      end
      if (full == T_YES) h.tier_min = TIER_FULL;
      if (full != T_NO) h.tier_max = TIER_FULL;
    end
    return h;
  endfunction

  // 1 when head a is offered ahead of head b of the same port, 0 on a tie
  function automatic int prefer(head_t a, head_t b);
    if (a.top != b.top) return a.top ? 1 : -1;
    if (a.level != b.level) return a.level > b.level ? 1 : -1;
    return 0;
  endfunction

  // Marks which heads of port p may be offered. Equal heads are offered in
  // turn, the stream not granted last first.
  task automatic offers_of(input int p, output head_t rd, output head_t wr);
    rd = head_of(p);
    wr = head_of(REQ_WR + p);
    rd.offer = rd.ok != T_NO;
    wr.offer = wr.ok != T_NO;
    if (rd.ok == T_YES && wr.ok != T_NO && prefer(rd, wr) > 0) wr.offer = 1'b0;
    if (wr.ok == T_YES && rd.ok != T_NO && prefer(wr, rd) > 0) rd.offer = 1'b0;
    if (rd.ok == T_YES && wr.ok == T_YES && prefer(rd, wr) == 0) begin
      rd.offer = m_last_wr[p];
      wr.offer = !m_last_wr[p];
    end
  endtask

  // The profiler stands with the batch heads when its request matches a
  // batch and with the rest otherwise
  function automatic head_t prof_head();
    head_t h;
    h.offer = 1'b0;
    h.ok    = T_NO;
    h.top   = 1'b0;
    h.level = LEVEL_NONE;
    if (!req_valid[REQ_PROF]) return h;
    h.ok       = quota_state(SRC_PROF, 0);
    h.offer    = h.ok != T_NO;
    h.level    = head_level(REQ_PROF);
    h.tier_min = (h.level != LEVEL_NONE) ? TIER_BATCH : TIER_REST;
    h.tier_max = h.tier_min;
    return h;
  endfunction

  function automatic int head_key(head_t h);
    if (h.tier_min != h.tier_max) return -1;
    return h.tier_min * 3 + (h.tier_min == TIER_BATCH ? h.level : 0);
  endfunction

  // Key of a candidate, -1 when it is not certain
  function automatic int key_of(head_t rd, head_t wr);
    int key;
    key = -1;
    if (rd.offer) begin
      key = head_key(rd);
      if (key < 0) return -1;
    end
    if (wr.offer) begin
      int k;
      k = head_key(wr);
      if (k < 0 || (key >= 0 && k != key)) return -1;
      key = k;
    end
    return key;
  endfunction

  task automatic order_reset_stats();
    order_checked = 0;
    for (int k = 0; k < TIERS; k++) tier_grants[k] = 0;
    for (int k = 0; k < 3; k++) level_grants[k] = 0;
    run_len = 0;
    run_max = 0;
  endtask

  function automatic string describe(head_t rd[NUM_CAND], head_t wr[NUM_CAND], bit certain[NUM_CAND]);
    string text;
    text = "";
    for (int c = 0; c < NUM_CAND; c++) begin
      if (certain[c])
        text = {text, $sformatf("c%0d rd ok%0d tier%0d-%0d wr ok%0d tier%0d-%0d; ", c, rd[c].ok,
                                rd[c].tier_min, rd[c].tier_max, wr[c].ok, wr[c].tier_min,
                                wr[c].tier_max)};
    end
    return text;
  endfunction

  // Called at the clock edge with the requests of the cycle still valid
  task automatic check_order();
    head_t rd        [NUM_CAND];
    head_t wr        [NUM_CAND];
    bit    certain   [NUM_CAND];
    bit    possible  [NUM_CAND];
    int    key       [NUM_CAND];
    int    tmin      [NUM_CAND];
    int    tmax      [NUM_CAND];
    int    best;
    bit    any_cert;
    bit    cur_cert;
    bit    next_cert;
    int    winner;
    int    win_cand;
    int    win_key;
    head_t win;

    best      = -1;
    any_cert  = 0;
    cur_cert  = 0;
    next_cert = 0;
    for (int c = 0; c < NUM_CAND; c++) begin
      if (c == CAND_PROF) begin
        rd[c] = prof_head();
        wr[c] = rd[c];
        wr[c].offer = 1'b0;
        wr[c].ok    = T_NO;
      end else begin
        offers_of(c, rd[c], wr[c]);
      end
      certain[c]  = rd[c].ok == T_YES || wr[c].ok == T_YES;
      possible[c] = rd[c].offer || wr[c].offer;
      key[c]      = key_of(rd[c], wr[c]);
      tmin[c]     = TIERS;
      tmax[c]     = -1;
      if (rd[c].offer) begin
        tmin[c] = rd[c].tier_min;
        tmax[c] = rd[c].tier_max;
      end
      if (wr[c].offer) begin
        if (wr[c].tier_min < tmin[c]) tmin[c] = wr[c].tier_min;
        if (wr[c].tier_max > tmax[c]) tmax[c] = wr[c].tier_max;
      end
      if (certain[c]) begin
        any_cert = 1;
        if (tmin[c] > best) best = tmin[c];
        if (key[c] == TIER_BATCH * 3 + LEVEL_CUR) cur_cert = 1;
        if (key[c] == TIER_BATCH * 3 + LEVEL_NEXT) next_cert = 1;
      end
    end

    winner = -1;
    for (int r = 0; r < NUM_REQ; r++) if (req_valid[r] && req_ready[r]) winner = r;
    order_checked++;

    if (winner < 0) begin
      // The first clock edges after reset may pass without a grant
      if (any_cert && since_reset > 2)
        fail($sformatf("order: no grant while a candidate passed every test (%s)",
                       describe(rd, wr, certain)));
      return;
    end
    if (winner == REQ_SCRUB) begin
      if (any_cert) fail("order: scrubber granted while another requester could be");
      return;
    end

    win_cand = (winner == REQ_PROF) ? CAND_PROF : winner % NUM_PORTS;
    win      = (winner >= REQ_WR && winner < REQ_SCRUB) ? wr[win_cand] : rd[win_cand];
    if (win.ok == T_NO) begin
      fail($sformatf("order: requester %0d granted without quota or tokens", winner));
      return;
    end
    if (!win.offer) begin
      fail($sformatf("order: port %0d offered its %s head instead of the other one", win_cand,
                     winner >= REQ_WR ? "write" : "read"));
    end
    if (win.tier_max < best) begin
      fail($sformatf("order: requester %0d of group tier %0d granted ahead of a tier-%0d candidate",
                     winner, win.tier_max, best));
    end

    // Current and next heads take turns, the turn passing to the other
    // group after every grant of either
    if (win.tier_min == TIER_BATCH && win.tier_max == TIER_BATCH) begin
      if (cur_cert && next_cert && turn_level >= 0 && int'(win.level) != turn_level)
        fail($sformatf("order: %s-batch head granted out of turn",
                       win.level == LEVEL_CUR ? "current" : "next"));
      turn_level = (win.level == LEVEL_CUR) ? LEVEL_NEXT : LEVEL_CUR;
    end else if (win.tier_min <= TIER_BATCH && win.tier_max >= TIER_BATCH) begin
      turn_level = -1;
    end

    // Turns within a group: the first candidate after the group's last winner
    win_key = head_key(win);
    if (win_key < 0) begin
      for (int k = 0; k < TIERS * 3; k++) last_winner[k] = -1;
    end else begin
      bit sure;
      int expected;
      sure = last_winner[win_key] >= 0;
      for (int c = 0; c < NUM_CAND; c++)
        if (possible[c] && !certain[c] && tmin[c] <= win.tier_min && tmax[c] >= win.tier_min)
          sure = 0;
      for (int c = 0; c < NUM_CAND; c++)
        if (certain[c] && key[c] < 0 && tmin[c] <= win.tier_min && tmax[c] >= win.tier_min)
          sure = 0;
      if (sure) begin
        expected = -1;
        for (int step = 1; step <= NUM_CAND && expected < 0; step++) begin
          int c;
          c = (last_winner[win_key] + step) % NUM_CAND;
          if (certain[c] && key[c] == win_key) expected = c;
        end
        if (expected != win_cand)
          fail($sformatf("order: candidate %0d granted in group %0d, its turn was candidate %0d",
                         win_cand, win_key, expected));
      end
      last_winner[win_key] = win_cand;
    end

    if (win_cand != CAND_PROF) m_last_wr[win_cand] = winner >= REQ_WR;
    tier_grants[win.tier_max]++;
    if (win.tier_max <= TIER_BATCH) level_grants[win.level]++;
    if (winner == int'(run_req)) begin
      run_len++;
      if (run_len > run_max) run_max = run_len;
    end else begin
      run_len = 0;
    end
  endtask

  // Registered state that the model follows: the hint and the rank select
  // are sampled a cycle late and clear in reset, and the buckets
  logic [NUM_PORTS-1:0][BUF_W:0] backlog_q;
  int unsigned                   since_reset;
  logic [NUM_PORTS-1:0][    5:0] wr_max_q;

  task automatic order_clock();
    int winner;
    winner = -1;
    for (int r = 0; r < NUM_REQ; r++) if (req_valid[r] && req_ready[r]) winner = r;

    // Held write lines: the backlog of the cycle before, capped at WR_MAX
    if (rst_n && !in_reset_q) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        int expected;
        expected = (backlog_q[p] > wr_max_q[p]) ? int'(wr_max_q[p]) : int'(backlog_q[p]);
        if (int'(wr_held[p]) != expected)
          fail($sformatf("wr_held of port %0d is %0d, expected %0d (backlog %0d, WR_MAX %0d)", p,
                         wr_held[p], expected, backlog_q[p], wr_max_q[p]));
      end
    end
    backlog_q = req_backlog;
    for (int p = 0; p < NUM_PORTS; p++) wr_max_q[p] = cfg.port_qos[p].wr_max;

    if (!rst_n) begin
      // The current batch has the first turn, and the write stream is
      // offered first on a tie
      m_hint_q    = '0;
      m_mask_ok   = 0;
      since_reset = 0;
      turn_level  = LEVEL_CUR;
      for (int k = 0; k < TIERS * 3; k++) last_winner[k] = -1;
      for (int p = 0; p < NUM_PORTS; p++) m_last_wr[p] = 0;
      bucket_reset();
    end else begin
      bucket_clock(winner);
      since_reset++;
      m_hint_q  = batch_hint;
      m_mask_ok = 1;
    end
  endtask

  task automatic order_config(int unsigned guar_rate, int unsigned max_rate);
    config_base();
    for (int i = 0; i < POOL; i++) pool[i] = pool[i] & LINE_ADDR_W'(24'hffffff);
    cfg.misc.rank_offline = '0;
    // Class 0 everywhere unless a phase asks for the top class
    for (int q = 0; q < 16; q++) cfg.qos_map[q] = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_qos[p].rate_guar = 9'(guar_rate);
      cfg.port_qos[p].rate_max  = 9'(max_rate);
      cfg.port_qos[p].burst     = 8'd16;
      cfg.port_qos[p].def_class = '0;
      set_quota(p, 0, ENTRIES / 4);
    end
    for (int r = 0; r < NUM_REQ; r++) begin
      valid_pct[r]  = 0;
      rank_force[r] = -1;
      qos_force[r]  = -1;
    end
    excl_pct    = 0;
    pwrite_pct  = 0;
    retire_pct  = '{100, 100};
    hint_change = 0;
    run_req     = NUM_REQ;
  endtask

  task automatic order_start();
    do_reset(2);
    order_reset_stats();
    order_on    = 1;
    generate_on = 1;
  endtask

  task automatic order_stop(string name);
    drain();
    order_on = 0;
    $display(
        "%s: %0d cycles checked, grants by tier: top %0d, full bucket %0d, batch %0d (current %0d, next %0d), guaranteed %0d, rest %0d",
        name, order_checked, tier_grants[TIER_TOP], tier_grants[TIER_FULL], tier_grants[TIER_BATCH],
        level_grants[LEVEL_CUR], level_grants[LEVEL_NEXT], tier_grants[TIER_GUAR],
        tier_grants[TIER_REST]);
    for (int r = 0; r < NUM_REQ; r++) begin
      rank_force[r] = -1;
      qos_force[r]  = -1;
    end
    hint_change = 0;
  endtask

  // Random hints over random rates, quotas and streams, checked every cycle
  // against the model
  task automatic batch_order_phase();
    config_base();
    for (int i = 0; i < POOL; i++) pool[i] = pool[i] & LINE_ADDR_W'(24'hffffff);
    cfg.misc.rank_offline = '0;
    // Class 3 on two AxQOS values only, so that every group is granted
    for (int q = 0; q < 16; q++) cfg.qos_map[q] = CLASS_W'($urandom_range(0, 2));
    cfg.qos_map[14] = CLASS_TOP;
    cfg.qos_map[15] = CLASS_TOP;
    for (int p = 0; p < NUM_PORTS; p++) cfg.port_qos[p].def_class = CLASS_W'($urandom_range(0, 2));
    for (int r = 0; r < NUM_REQ; r++) begin
      valid_pct[r]  = $urandom_range(30, 100);
      rank_force[r] = -1;
      qos_force[r]  = -1;
    end
    excl_pct    = 0;
    pwrite_pct  = 30;
    retire_pct  = '{60, 40};
    hint_change = 5;
    run_req     = NUM_REQ;
    order_start();
    run(8000);
    order_stop("batch order phase");
    if (level_grants[LEVEL_NONE] == 0 || level_grants[LEVEL_NEXT] == 0 ||
        level_grants[LEVEL_CUR] == 0 || tier_grants[TIER_TOP] == 0)
      fail("batch order phase: a batch level or the top class was never granted");
  endtask

  // Port 1 has guaranteed tokens and heads that never match. Port 2 has only
  // maximum-rate tokens and heads of the current batch, so it wins every cycle
  // in which port 1's bucket is not full. Port 1 must still keep 95% of its
  // guaranteed share, and port 2 takes the rest of the cycles.
  task automatic guaranteed_first_phase();
    longint      start         [NUM_PORTS];
    int unsigned cycles;
    real         guaranteed;
    real         got;
    cycles = 10000;
    order_config(64, 64);
    cfg.port_qos[2].rate_guar = 9'd0;
    cfg.port_qos[2].rate_max  = 9'd511;
    batch_hint                = '{cur_write: 1'b0, cur_rank: 1'b0, next_write: 1'b0, next_rank: 1'b0};
    valid_pct[1]              = 100;
    valid_pct[REQ_WR+1]       = 100;
    rank_force[1]             = 1;
    rank_force[REQ_WR+1]      = 1;
    valid_pct[2]              = 100;
    rank_force[2]             = 0;
    order_start();
    run(200);
    for (int p = 0; p < NUM_PORTS; p++) start[p] = granted_lines[p];
    run(cycles);
    guaranteed = real'(cycles) * 64.0 / 256.0;
    got        = real'(granted_lines[1] - start[1]);
    $display("guaranteed-first phase: port 1 charged %0.0f lines, guaranteed %0.0f, port 2 %0d",
             got, guaranteed, granted_lines[2] - start[2]);
    if (got < 0.95 * guaranteed)
      fail("guaranteed-first phase: port 1 below 95% of its guaranteed share");
    if (ENTRIES >= 16 && real'(granted_lines[2] - start[2]) < 0.95 * (real'(cycles) - got))
      fail("guaranteed-first phase: port 2 did not take the remaining cycles");
    order_stop("guaranteed-first phase");
  endtask

  // Only port 0's read head matches the current batch while every other
  // stream requests, every port without guaranteed tokens. A grant must go
  // out every cycle, and port 0 must be granted back to back as its head
  // changes.
  task automatic sustain_phase();
    longint      grants_before;
    longint      port0_before;
    int unsigned cycles;
    real         grants;
    real         port0;
    if (ENTRIES < 16) begin
      $display("sustain phase: skipped at %0d entries, quotas bound the rate", ENTRIES);
      return;
    end
    cycles = 4000;
    order_config(0, 256);
    cfg.port_qos[0].rd_max = 6'(ENTRIES / 2);
    batch_hint = '{cur_write: 1'b0, cur_rank: 1'b0, next_write: 1'b1, next_rank: 1'b1};
    valid_pct[0]  = 100;
    rank_force[0] = 0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      valid_pct[p]         = 100;
      rank_force[p]        = 1;
      valid_pct[REQ_WR+p]  = 100;
      rank_force[REQ_WR+p] = 0;
    end
    run_req = 0;
    order_start();
    run(300);
    grants_before = 0;
    for (int r = 0; r < NUM_REQ; r++) grants_before += accept_count[r];
    port0_before = accept_count[0];
    run(cycles);
    grants = 0;
    for (int r = 0; r < NUM_REQ; r++) grants += accept_count[r];
    grants = grants - grants_before;
    port0  = real'(accept_count[0] - port0_before);
    $display("sustain phase: %0.0f grants in %0d cycles, port 0 reads %0.0f, longest run %0d",
             grants, cycles, port0, run_max);
    if (grants != cycles) fail("sustain phase: a cycle without a grant");
    if (port0 < 0.8 * cycles) fail("sustain phase: matching head below 80% of the grants");
    if (run_max < 16) fail("sustain phase: matching head not granted back to back");
    order_stop("sustain phase");
  endtask

  // Port 3 offers only writes to a rank outside both batches and has a
  // guaranteed rate. Ports 0 to 2 always match a batch but hold no
  // guaranteed tokens. Port 3 is granted as its bucket fills, so it keeps
  // 95% of its guaranteed share, and the model checks that it goes ahead of
  // the batch heads in every cycle its bucket is certainly full.
  task automatic full_bucket_phase();
    longint      granted;
    int unsigned cycles;
    real         got;
    real         guaranteed;
    cycles = 8000;
    order_config(0, 256);
    cfg.port_qos[3].rate_guar = 9'd32;
    cfg.port_qos[3].burst     = 8'd4;
    batch_hint = '{cur_write: 1'b0, cur_rank: 1'b0, next_write: 1'b1, next_rank: 1'b0};
    for (int p = 0; p < 3; p++) begin
      valid_pct[p]         = 100;
      rank_force[p]        = 0;
      valid_pct[REQ_WR+p]  = 100;
      rank_force[REQ_WR+p] = 0;
    end
    valid_pct[REQ_WR+3]  = 100;
    rank_force[REQ_WR+3] = 1;
    order_start();
    run(300);
    granted = granted_lines[3];
    run(cycles);
    got        = real'(granted_lines[3] - granted);
    guaranteed = real'(cycles) * 32.0 / 256.0;
    $display("full-bucket phase: port 3 charged %0.0f lines, guaranteed %0.0f", got, guaranteed);
    if (got < 0.95 * guaranteed) fail("full-bucket phase: port 3 below 95% of its guaranteed share");
    order_stop("full-bucket phase");
  endtask

  // Port 0 reaches its quota in the direction that matches the current
  // batch. Nothing retires. Its other head must then be offered and granted
  // up to that direction's quota.
  task automatic quota_read_phase();
    for (int write_full = 0; write_full < 2; write_full++) begin
      longint last_full;
      longint first_other;
      string  name;
      name = write_full ? "quota phase, writes at quota" : "quota phase, reads at quota";
      order_config(0, 256);
      set_quota(0, 0, 4);
      batch_hint = '{cur_write: 1'(write_full), cur_rank: 1'b0, next_write: 1'(write_full),
                     next_rank: 1'b1};
      valid_pct[0]         = 100;
      valid_pct[REQ_WR]    = 100;
      rank_force[0]        = write_full ? 1 : 0;
      rank_force[REQ_WR]   = write_full ? 0 : 1;
      retire_pct           = '{0, 0};
      order_start();
      last_full   = -1;
      first_other = -1;
      for (int n = 0; n < 80; n++) begin
        falling_edge();
        if (last_full < 0 && used[0][write_full] == 4) last_full = cycle;
        if (first_other < 0 && used[0][1-write_full] != 0) first_other = cycle;
      end
      $display("%s: matching direction full at cycle %0d, other direction first granted at %0d, %0d reads and %0d writes held",
               name, last_full, first_other, used[0][0], used[0][1]);
      if (used[0][write_full] != 4) fail($sformatf("%s: matching direction not at its quota", name));
      if (used[0][1-write_full] != 4)
        fail($sformatf("%s: other direction locked out, %0d of 4 granted", name, used[0][1-write_full]));
      retire_pct = '{100, 100};
      order_stop(name);
    end
  endtask

  // Port 0 streams current-batch writes and port 1 next-batch reads. Port 2
  // has a current-batch write head and, now and then, a top-class read of a
  // rank and direction of neither batch. The top-class read must be offered
  // and granted in the cycle it appears.
  task automatic top_class_phase();
    longint valid_since;
    longint worst;
    longint accepted;
    int     count;
    order_config(0, 256);
    cfg.qos_map[15] = CLASS_TOP;
    batch_hint = '{cur_write: 1'b1, cur_rank: 1'b0, next_write: 1'b0, next_rank: 1'b0};
    valid_pct[REQ_WR]    = 100;
    rank_force[REQ_WR]   = 0;
    valid_pct[1]         = 100;
    rank_force[1]        = 0;
    valid_pct[REQ_WR+2]  = 100;
    rank_force[REQ_WR+2] = 0;
    valid_pct[2]         = 20;
    rank_force[2]        = 1;
    for (int r = 0; r < NUM_REQ; r++) qos_force[r] = 0;
    qos_force[2] = 15;
    order_start();
    valid_since = -1;
    worst       = 0;
    count       = 0;
    accepted    = accept_count[2];
    // Sampled after the requesters have been driven. A read first seen at
    // negedge n meets its first clock edge in cycle n + 1.
    for (int n = 0; n < 3000; n++) begin
      falling_edge();
      if (accept_count[2] != accepted) begin
        accepted = accept_count[2];
        count++;
        if (valid_since >= 0 && cycle - valid_since - 1 > worst) worst = cycle - valid_since - 1;
        valid_since = -1;
      end
      if (req_valid[2] && valid_since < 0) valid_since = cycle;
    end
    if (valid_since >= 0 && cycle - valid_since - 1 > worst) worst = cycle - valid_since - 1;
    $display("top-class phase: %0d top-class reads, longest wait %0d cycles", count, worst);
    if (count < 50) fail("top-class phase: fewer than 50 top-class reads granted");
    if (worst > 1) fail("top-class phase: a top-class read waited behind batch heads");
    order_stop("top-class phase");
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tdmc_admit_tb: ENTRIES=%0d seed=%0d", ENTRIES, seed);

    req_valid   = '0;
    req_line    = '0;
    req_excl_ok = '0;
    retire_valid = '0;
    retire_idx  = '0;
    for (int p = 0; p < NUM_PORTS; p++) granted_lines[p] = 0;
    for (int r = 0; r < NUM_REQ; r++) begin
      accept_count[r] = 0;
      inject[r]       = 0;
    end
    force_retire = 0;
    order_on     = 0;
    hint_change  = 0;
    batch_hint   = '0;
    req_backlog  = '0;
    for (int r = 0; r < NUM_REQ; r++) begin
      rank_force[r] = -1;
      qos_force[r]  = -1;
    end
    config_base();
    reset_model();
    repeat (4) @(posedge clk);

    // Directed order cases alone, as their own test
    if ($test$plusargs("order")) begin
      quota_read_phase();
      top_class_phase();
      full_bucket_phase();
      if (order_checked == 0) fail("the order model never ran");
      if (errors == 0) $display("TEST PASSED tdmc_admit_tb order ENTRIES=%0d seed=%0d", ENTRIES, seed);
      else
        $display("TEST FAILED tdmc_admit_tb order ENTRIES=%0d seed=%0d: %0d errors", ENTRIES, seed,
                 errors);
      $finish;
    end

    // Access in the first cycle after reset
    falling_edge();
    rst_n = 1'b1;
    req_line[REQ_WR+1] = new_line(REQ_WR + 1);
    req_line[REQ_WR+1].excl = 1'b0;
    req_line[REQ_WR+1].lock = 1'b0;
    req_valid[REQ_WR+1] = 1'b1;
    retire_pct = '{50, 20};
    drain();

    // Random traffic, three configurations
    for (int round = 0; round < 3; round++) begin
      config_base();
      cfg.misc.rank_offline = (round == 1) ? 2'b10 : 2'b00;
      for (int r = 0; r < NUM_REQ; r++) valid_pct[r] = $urandom_range(20, 90);
      pwrite_pct    = 30;
      excl_pct      = 10;
      retire_pct[0] = $urandom_range(30, 90);
      retire_pct[1] = $urandom_range(0, 40);
      generate_on   = 1;
      // The profiler ranks below every port unless its line matches a batch.
      // In the offline round its lines go to the offline rank and the hints
      // change, so that some of them are granted.
      hint_change          = (round == 1) ? 5 : 0;
      rank_force[REQ_PROF] = (round == 1) ? 1 : -1;
      run(3000);
      if (round == 2) begin
        // Core reset in mid-traffic, then traffic from the first cycle
        do_reset($urandom_range(1, 4));
        run(2000);
      end
      drain();
      hint_change          = 0;
      batch_hint           = '0;
      rank_force[REQ_PROF] = -1;
    end

    chain_timing_phase();
    scrub_phase();
    reservation_phase();
    reservation_edge_phase();
    share_phase("share, full writes", 20000, 48, 80, 100, 100, 0);
    share_phase("share, partial-write flood", 20000, 40, 72, 100, 100, 100);
    // The guaranteed rates of this case add up to one line a cycle. A port
    // gets an entry back about seven cycles after its grant even when the
    // entry retires at once, so below 16 entries the quotas cannot carry
    // that rate and the case is skipped.
    if (ENTRIES >= 16) begin
      share_phase("share, partial-write flood, no rate caps", 20000, 80, 511, 100, 0, 100);
    end else begin
      $display(
          "share, partial-write flood, no rate caps: skipped at %0d entries, quotas bound the rate",
          ENTRIES);
    end

    batch_order_phase();
    guaranteed_first_phase();
    sustain_phase();

    $display("tdmc_admit_tb: %0d inserts, %0d drops, %0d exclusive discards, %0d chained", inserts,
             drops, discards, chained);
    $display("tdmc_admit_tb: %0d offline drops, %0d profiler lines to an offline rank, %0d snoops",
             offline_drops, profiler_offline, snoops);
    if (inserts == 0 || drops == 0 || discards == 0 || chained == 0 || offline_drops == 0 ||
        profiler_offline == 0 || snoops == 0)
      fail("a check class never ran");
    if (errors == 0) $display("TEST PASSED tdmc_admit_tb ENTRIES=%0d seed=%0d", ENTRIES, seed);
    else
      $display("TEST FAILED tdmc_admit_tb ENTRIES=%0d seed=%0d: %0d errors", ENTRIES, seed, errors);
    $finish;
  end

endmodule
