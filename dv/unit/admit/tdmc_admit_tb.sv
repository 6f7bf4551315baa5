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

  batch_hint_t batch_hint;

  tdmc_admit_harness #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .batch_hint     (batch_hint),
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
  longint      cycle = 0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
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
    l.buf_idx   = BUF_W'($urandom);
    l.axi_id    = AXI_ID_W'($urandom);
    l.qos       = 4'($urandom);
    if (r < REQ_WR) l.op = OP_READ;
    else if (r < REQ_SCRUB) l.op = ($urandom_range(99) < pwrite_pct) ? OP_PWRITE : OP_WRITE;
    else if (r == REQ_SCRUB) l.op = OP_SCRUB;
    else l.op = $urandom_range(1) ? OP_FILL : OP_COMPARE;
    return l;
  endfunction

  bit        inject     [NUM_REQ];
  line_req_t inject_line[NUM_REQ];

  task automatic drive_requesters();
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
        req_excl_ok[r] = 1'($urandom);
        if (r >= REQ_WR && r < REQ_SCRUB && $urandom_range(99) < excl_pct) begin
          excl_ok_seq[r]   = 1'($urandom);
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
  int                            used                 [  NUM_SRC];
  longint                        granted_lines        [NUM_PORTS];
  int                            lock_owner;

  // Scheduler stand-in
  bit                            sb_busy              [  ENTRIES];
  bit                            sb_wait              [  ENTRIES];
  int                            sb_pred              [  ENTRIES];
  logic        [LINE_ADDR_W-1:0] sb_line              [  ENTRIES];
  logic        [      SRC_W-1:0] sb_src               [  ENTRIES];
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

  function automatic int quota_max_of(int s);
    if (s == SRC_SCRUB) return 1;
    if (s == SRC_PROF) return cfg.misc.prof_quota;
    return cfg.port_qos[s].rd_max;
  endfunction

  task automatic reset_model();
    exp_insert.delete();
    exp_drop.delete();
    for (int s = 0; s < NUM_SRC; s++) used[s] = 0;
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

    // Snoop expectation for this cycle
    begin
      bit                     exp_snoop;
      logic [LINE_ADDR_W-1:0] addr;
      exp_snoop = 0;
      addr      = '0;
      if (winner >= 0) begin
        line_req_t l;
        bit        discard;
        l         = req_line[winner];
        discard   = winner >= REQ_WR && winner < REQ_SCRUB && l.excl && !req_excl_ok[winner];
        exp_snoop = write_op(l.op) && winner != REQ_SCRUB && !discard;
        addr      = l.line_addr;
      end
      for (int r = 0; r < 2 * NUM_PORTS; r++) begin
        if (snoop_valid[r] != exp_snoop)
          fail($sformatf("snoop_valid %0b on requester %0d", snoop_valid[r], r));
        else if (exp_snoop && snoop_line_addr[r] != addr) fail("snoop address");
      end
      if (snoop_valid[REQ_SCRUB] || snoop_valid[REQ_PROF]) fail("snoop on scrubber or profiler");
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
        int unused;
        total  = 0;
        unused = 0;
        for (int q = 0; q < NUM_SRC; q++) total += used[q];
        for (int q = 0; q < NUM_PORTS; q++)
        if (used[q] < cfg.port_qos[q].rd_res) unused += cfg.port_qos[q].rd_res - used[q];
        if (used[s] + 1 > quota_max_of(s)) fail($sformatf("source %0d over its quota maximum", s));
        if (total + 1 > ENTRIES) fail("more lines in flight than entries");
        if (!(s < NUM_PORTS && used[s] < cfg.port_qos[s].rd_res) && ENTRIES - total <= unused)
          fail($sformatf("source %0d took a reserved entry", s));
      end
      used[s]++;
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
      used[x.e.src]--;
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
      used[sb_src[e]]--;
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
      sb_stamp[e]        = stamp++;
      sb_insert_cycle[e] = cycle;
      if (insert_entry.pred_valid) chained++;
    end
  endtask

  // ==========================================================================
  // Cycle processes
  // ==========================================================================
  longint accept_count   [NUM_REQ];
  bit     in_reset_q = 0;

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
      if (in_reset_q && (resp_valid != '0 || insert_valid))
        fail("response or insert after a reset edge");
    end
    order_clock();
    in_reset_q = !rst_n;
    for (int r = 0; r < NUM_REQ; r++) begin
      if (req_valid[r] && req_ready[r]) begin
        req_valid[r] = 1'b0;
        accept_count[r]++;
      end
    end
  end

  always @(negedge clk) begin
    drive_requesters();
    drive_retire();
    drive_hint();
  end

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    int waited;
    bit idle;
    generate_on = 0;
    waited      = 0;
    do begin
      @(posedge clk);
      #0;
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
    @(negedge clk);
    rst_n = 1'b0;
    reset_model();
    run(cycles);
    @(negedge clk);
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
    cfg.geom.bank_hash = 1'($urandom);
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
    for (int q = 0; q < 16; q++) cfg.qos_map[q] = CLASS_W'($urandom);
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_qos[p].rate_guar = 9'($urandom_range(16, 96));
      cfg.port_qos[p].rate_max  = 9'($urandom_range(128, 511));
      cfg.port_qos[p].burst     = 8'($urandom_range(1, 16));
      cfg.port_qos[p].rd_res = 6'($urandom_range(0, ENTRIES / 8));
      cfg.port_qos[p].rd_max = 6'($urandom_range(2, ENTRIES / 2));
      cfg.port_qos[p].def_class = CLASS_W'($urandom);
    end
    cfg.misc.prof_quota = 6'($urandom_range(1, 4));

    // Line pool: pages 0 to 47, a few lines beyond the 2^27-line capacity
    for (int i = 0; i < POOL; i++) begin
      pool[i] = LINE_ADDR_W'(($urandom_range(47) << 6) | $urandom_range(63));
      if (i % 13 == 12)
        pool[i] = pool[i] | (LINE_ADDR_W'(1) << $urandom_range(27, LINE_ADDR_W - 1));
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
    for (int i = 0; i < POOL; i++) pool[i] = pool[i] & LINE_ADDR_W'(24'hffffff);
    cfg.misc.rank_offline = '0;
    cfg.port_qos[0].rate_guar = 9'd16;
    cfg.port_qos[0].rate_max = 9'd511;
    cfg.port_qos[0].rd_res = 6'(ENTRIES / 8);
    cfg.port_qos[0].rd_max = 6'(ENTRIES / 2);
    for (int p = 1; p < NUM_PORTS; p++) begin
      cfg.port_qos[p].rate_guar = 9'(guar_other);
      cfg.port_qos[p].rate_max  = 9'(max_other);
      cfg.port_qos[p].burst     = 8'd8;
      cfg.port_qos[p].rd_res = 6'(ENTRIES / 8);
      cfg.port_qos[p].rd_max = 6'(ENTRIES / 4);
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
      cfg.port_qos[p].rd_res = '0;
      cfg.port_qos[p].rd_max = 6'(ENTRIES / 4);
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
      cfg.port_qos[p].rd_res = '0;
      cfg.port_qos[p].rd_max = 6'(ENTRIES - 1);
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
    for (int i = 0; i < POOL; i++) pool[i] = pool[i] & LINE_ADDR_W'(24'hffffff);
    cfg.misc.rank_offline = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_qos[p].rate_guar = 9'd256;
      cfg.port_qos[p].rate_max  = 9'd511;
      cfg.port_qos[p].burst     = 8'd16;
      cfg.port_qos[p].rd_res = '0;
      cfg.port_qos[p].rd_max = 6'(ENTRIES / 4);
    end
    cfg.port_qos[0].rd_max = 6'(ENTRIES - 2);
    cfg.port_qos[1].rd_res = 6'(ENTRIES / 8 + 1);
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
      cfg.port_qos[p].rd_res = '0;
      cfg.port_qos[p].rd_max = 6'(ENTRIES);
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
    if (used[2] != int'(fill))
      fail($sformatf("edge phase: port 2 holds %0d entries, expected %0d", used[2], fill));

    // Port 0 floods across its reservation
    valid_pct[0] = 100;
    last_grant   = -2;
    back_to_back = 0;
    @(negedge clk);
    count_before = accept_count[0];
    repeat (40) begin
      @(negedge clk);
      if (accept_count[0] != count_before) begin
        if (last_grant == cycle - 1) back_to_back++;
        last_grant   = cycle;
        count_before = accept_count[0];
      end
    end
    valid_pct[0] = 0;
    if (back_to_back == 0) fail("edge phase: port 0 never granted twice in a row");
    if (used[0] != int'(EDGE_RES_FLOOD))
      fail($sformatf(
           "edge phase: port 0 holds %0d entries, expected its reservation of %0d",
           used[0],
           EDGE_RES_FLOOD
           ));

    // Port 1 takes its reservation and the queue is full
    valid_pct[1] = 100;
    run(40);
    valid_pct[1] = 0;
    if (used[1] != int'(EDGE_RES_IDLE))
      fail($sformatf(
           "edge phase: port 1 holds %0d entries, expected its reservation of %0d",
           used[1],
           EDGE_RES_IDLE
           ));
    total = 0;
    for (int s = 0; s < NUM_SRC; s++) total += used[s];
    if (total != ENTRIES) fail($sformatf("edge phase: %0d entries in use, expected all", total));

    retire_pct = '{100, 100};
    drain();
  endtask

  // ==========================================================================
  // Batch preference model
  // ==========================================================================
  // The order is modelled from the specification: standing (guaranteed
  // tokens first), then for the guaranteed standing the ports not yet granted
  // in the round, then batch level (raised, current, next, none), then turns
  // kept per key. Token and quota eligibility is read from the
  // unit, because the share and reservation phases check those rules. Every
  // phase that turns the model on starts from a reset.
  localparam int unsigned NUM_CAND = NUM_PORTS + 1;
  localparam int unsigned CAND_PROF = NUM_PORTS;
  localparam int unsigned PASS_LIMIT = 16;
  localparam int unsigned LEVEL_NONE = 0;
  localparam int unsigned LEVEL_NEXT = 1;
  localparam int unsigned LEVEL_CUR = 2;
  localparam int unsigned LEVEL_RAISED = 3;
  localparam int unsigned LEVELS = 4;
  localparam int unsigned KEYS = 4 * LEVELS;

  bit          order_on;
  batch_hint_t m_hint_q;
  bit          m_mask_ok;
  bit          m_last_wr           [NUM_PORTS];
  int unsigned m_passed            [ NUM_CAND];
  bit          m_served            [ NUM_CAND];
  bit          m_after_last        [     KEYS] [NUM_CAND];
  longint      order_checked;
  longint      level_grants        [   LEVELS];
  int          watch_cand;
  int unsigned watch_gap;
  int unsigned watch_gap_max;
  int unsigned run_req;
  int unsigned run_len;
  int unsigned run_max;
  int unsigned hint_change;

  // New hints are drawn at random, about hint_change percent of cycles
  task automatic drive_hint();
    if (hint_change != 0 && $urandom_range(99) < hint_change) begin
      batch_hint.cur_write  = 1'($urandom);
      batch_hint.cur_rank   = RANK_W'($urandom);
      batch_hint.next_write = 1'($urandom);
      batch_hint.next_rank  = RANK_W'($urandom);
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

  task automatic order_reset_stats();
    order_checked = 0;
    for (int k = 0; k < LEVELS; k++) level_grants[k] = 0;
    watch_gap     = 0;
    watch_gap_max = 0;
    run_len       = 0;
    run_max       = 0;
  endtask

  // Called at the clock edge with the requests of the cycle still valid
  task automatic check_order();
    bit          elig   [NUM_CAND];
    bit          guar   [NUM_CAND];
    int unsigned level  [NUM_CAND];
    int unsigned key    [NUM_CAND];
    bit          pick_wr[NUM_PORTS];
    int          top_key;
    int          exp_cand;
    int          exp_req;
    int          winner;

    for (int p = 0; p < NUM_PORTS; p++) begin
      bit          rd_valid;
      bit          wr_valid;
      int unsigned rd_level;
      int unsigned wr_level;
      rd_valid = req_valid[p];
      wr_valid = req_valid[REQ_WR+p];
      rd_level = head_level(p);
      wr_level = head_level(REQ_WR + p);
      if (!rd_valid || !wr_valid) pick_wr[p] = wr_valid;
      else if (rd_level != wr_level) pick_wr[p] = wr_level > rd_level;
      else pick_wr[p] = !m_last_wr[p];
      level[p] = pick_wr[p] ? wr_level : rd_level;
      guar[p]  = u_dut.u_admit.tokens_guar[p];
      elig[p]  = (rd_valid || wr_valid) && u_dut.u_admit.quota_ok[p] &&
          (u_dut.u_admit.tokens_guar[p] || u_dut.u_admit.tokens_max[p]);
    end
    level[CAND_PROF] = head_level(REQ_PROF);
    guar[CAND_PROF]  = 0;
    elig[CAND_PROF]  = req_valid[REQ_PROF] && u_dut.u_admit.quota_ok[SRC_PROF];

    top_key = -1;
    for (int c = 0; c < NUM_CAND; c++) begin
      if (m_passed[c] == PASS_LIMIT) level[c] = LEVEL_RAISED;
      key[c] = (guar[c] ? 2 * LEVELS : 0) + ((guar[c] && m_served[c]) ? 0 : LEVELS) + level[c];
      if (elig[c] && int'(key[c]) > top_key) top_key = key[c];
    end

    exp_cand = -1;
    if (top_key >= 0) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        if (exp_cand < 0 && elig[c] && key[c] == top_key && m_after_last[top_key][c]) exp_cand = c;
      end
      for (int c = 0; c < NUM_CAND; c++) begin
        if (exp_cand < 0 && elig[c] && key[c] == top_key) exp_cand = c;
      end
    end

    if (exp_cand < 0) exp_req = (req_valid[REQ_SCRUB] && u_dut.u_admit.quota_ok[SRC_SCRUB]) ? REQ_SCRUB : -1;
    else if (exp_cand == CAND_PROF) exp_req = REQ_PROF;
    else exp_req = pick_wr[exp_cand] ? REQ_WR + exp_cand : exp_cand;

    winner = -1;
    for (int r = 0; r < NUM_REQ; r++) if (req_valid[r] && req_ready[r]) winner = r;
    order_checked++;
    if (winner != exp_req) begin
      fail($sformatf("order: requester %0d granted, model expects %0d (key %0d)", winner, exp_req,
                     top_key));
    end

    // A candidate with guaranteed tokens never loses to one without
    if (winner >= 0 && winner != REQ_SCRUB) begin
      int win_cand;
      win_cand = (winner == REQ_PROF) ? CAND_PROF : winner % NUM_PORTS;
      for (int c = 0; c < NUM_CAND; c++) begin
        if (elig[c] && guar[c] && !guar[win_cand])
          fail($sformatf("order: candidate %0d with guaranteed tokens lost to %0d", c, win_cand));
      end
    end

    if (exp_cand >= 0) begin
      level_grants[level[exp_cand]]++;
      if (watch_cand >= 0 && elig[watch_cand]) begin
        if (exp_cand == watch_cand) watch_gap = 0;
        else watch_gap++;
        if (watch_gap > watch_gap_max) watch_gap_max = watch_gap;
      end
      if (guar[exp_cand]) begin
        bit left;
        left = 0;
        for (int c = 0; c < NUM_CAND; c++)
          if (c != exp_cand && elig[c] && guar[c] && !m_served[c]) left = 1;
        for (int c = 0; c < NUM_CAND; c++)
          m_served[c] = left ? (m_served[c] || c == exp_cand) : 0;
      end
      for (int c = 0; c < NUM_CAND; c++) begin
        if (c == exp_cand) m_passed[c] = 0;
        else if (elig[c] && m_passed[c] < PASS_LIMIT && !guar[c] && !guar[exp_cand] &&
                 key[c] < top_key)
          m_passed[c]++;
        m_after_last[top_key][c] = c > exp_cand;
      end
    end
    if (winner == int'(run_req)) begin
      run_len++;
      if (run_len > run_max) run_max = run_len;
    end else begin
      run_len = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (exp_req == p) m_last_wr[p] = 0;
      if (exp_req == REQ_WR + p) m_last_wr[p] = 1;
    end
  endtask

  // Registered state of the unit that the model follows: the hint and the
  // rank select are sampled a cycle late and clear in reset
  task automatic order_clock();
    if (!rst_n) begin
      m_hint_q  = '0;
      m_mask_ok = 0;
      for (int p = 0; p < NUM_PORTS; p++) m_last_wr[p] = 0;
      for (int c = 0; c < NUM_CAND; c++) begin
        m_passed[c] = 0;
        m_served[c] = 0;
        for (int k = 0; k < KEYS; k++) m_after_last[k][c] = 1;
      end
    end else begin
      m_hint_q  = batch_hint;
      m_mask_ok = 1;
    end
  endtask

  task automatic order_config(int unsigned guar_rate, int unsigned max_rate);
    config_base();
    for (int i = 0; i < POOL; i++) pool[i] = pool[i] & LINE_ADDR_W'(24'hffffff);
    cfg.misc.rank_offline = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_qos[p].rate_guar = 9'(guar_rate);
      cfg.port_qos[p].rate_max  = 9'(max_rate);
      cfg.port_qos[p].burst     = 8'd16;
      cfg.port_qos[p].rd_res = '0;
      cfg.port_qos[p].rd_max = 6'(ENTRIES / 4);
    end
    for (int r = 0; r < NUM_REQ; r++) begin
      valid_pct[r]  = 0;
      rank_force[r] = -1;
    end
    excl_pct    = 0;
    pwrite_pct  = 0;
    retire_pct  = '{100, 100};
    hint_change = 0;
    watch_cand  = -1;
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
    $display("%s: %0d cycles checked, grants by level: none %0d, next %0d, current %0d, raised %0d",
             name, order_checked, level_grants[LEVEL_NONE], level_grants[LEVEL_NEXT],
             level_grants[LEVEL_CUR], level_grants[LEVEL_RAISED]);
    for (int r = 0; r < NUM_REQ; r++) rank_force[r] = -1;
    hint_change = 0;
    watch_cand  = -1;
  endtask

  // Random hints over random rates, quotas and streams, checked every cycle
  // against the model
  task automatic batch_order_phase();
    config_base();
    for (int i = 0; i < POOL; i++) pool[i] = pool[i] & LINE_ADDR_W'(24'hffffff);
    cfg.misc.rank_offline = '0;
    for (int r = 0; r < NUM_REQ; r++) begin
      valid_pct[r]  = $urandom_range(30, 100);
      rank_force[r] = -1;
    end
    excl_pct    = 0;
    pwrite_pct  = 30;
    retire_pct  = '{60, 40};
    hint_change = 5;
    watch_cand  = -1;
    run_req     = NUM_REQ;
    order_start();
    run(8000);
    order_stop("batch order phase");
    if (level_grants[LEVEL_NONE] == 0 || level_grants[LEVEL_NEXT] == 0 ||
        level_grants[LEVEL_CUR] == 0)
      fail("batch order phase: a batch level was never granted");
  endtask

  // Port 1 has guaranteed tokens and heads that never match. Port 2 has only
  // maximum-rate tokens and heads of the current batch. Port 1 must keep 95%
  // of its guaranteed share, and port 2 takes the rest of the cycles.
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
  // stream requests, every port at the maximum-rate standing. A grant must
  // go out every cycle, port 0 must be granted back to back as its head
  // changes, and the other ports are raised after PASS_LIMIT lost grants.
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
    if (run_max < PASS_LIMIT) fail("sustain phase: matching head not granted back to back");
    order_stop("sustain phase");
  endtask

  // Port 3 offers only writes to a rank outside both batches while ports 0
  // to 2 always match. Port 3 may lose at most its pass limit in grants and
  // then take a turn among the raised candidates. With guaranteed tokens the
  // rounds give port 3 one grant in four.
  task automatic guard_phase(string name, int unsigned guar_rate, int unsigned limit,
                             real min_share);
    longint      port3_before;
    longint      grants_before;
    int unsigned cycles;
    real         grants;
    real         port3;
    cycles = 4000;
    order_config(guar_rate, 256);
    batch_hint = '{cur_write: 1'b0, cur_rank: 1'b0, next_write: 1'b1, next_rank: 1'b0};
    for (int p = 0; p < 3; p++) begin
      valid_pct[p]         = 100;
      rank_force[p]        = 0;
      valid_pct[REQ_WR+p]  = 100;
      rank_force[REQ_WR+p] = 0;
    end
    valid_pct[REQ_WR+3]  = 100;
    rank_force[REQ_WR+3] = 1;
    watch_cand           = 3;
    order_start();
    run(300);
    grants_before = 0;
    for (int r = 0; r < NUM_REQ; r++) grants_before += accept_count[r];
    port3_before = accept_count[REQ_WR+3];
    run(cycles);
    grants = 0;
    for (int r = 0; r < NUM_REQ; r++) grants += accept_count[r];
    grants = grants - grants_before;
    port3  = real'(accept_count[REQ_WR+3] - port3_before);
    $display("%s: port 3 granted %0.0f of %0.0f lines, longest wait %0d grants", name, port3,
             grants, watch_gap_max);
    if (watch_gap_max > limit + NUM_CAND - 1)
      fail($sformatf("%s: port 3 waited beyond its pass limit", name));
    if (port3 < min_share * grants) fail($sformatf("%s: port 3 below its share", name));
    order_stop(name);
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
    for (int r = 0; r < NUM_REQ; r++) rank_force[r] = -1;
    config_base();
    reset_model();
    repeat (4) @(posedge clk);

    // Access in the first cycle after reset
    @(negedge clk);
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
      run(3000);
      if (round == 2) begin
        // Core reset in mid-traffic, then traffic from the first cycle
        do_reset($urandom_range(1, 4));
        run(2000);
      end
      drain();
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
    guard_phase("guard phase, maximum-rate standing", 0, PASS_LIMIT, 1.0 / (PASS_LIMIT + NUM_CAND));
    guard_phase("guard phase, guaranteed standing", 256, 0, 0.95 / NUM_PORTS);

    $display("tdmc_admit_tb: %0d inserts, %0d drops, %0d exclusive discards, %0d chained", inserts,
             drops, discards, chained);
    $display("tdmc_admit_tb: %0d offline drops, %0d profiler lines to an offline rank",
             offline_drops, profiler_offline);
    if (inserts == 0 || drops == 0 || discards == 0 || chained == 0 || offline_drops == 0 ||
        profiler_offline == 0)
      fail("a check class never ran");
    if (errors == 0) $display("TEST PASSED tdmc_admit_tb ENTRIES=%0d seed=%0d", ENTRIES, seed);
    else
      $display("TEST FAILED tdmc_admit_tb ENTRIES=%0d seed=%0d: %0d errors", ENTRIES, seed, errors);
    $finish;
  end

endmodule
