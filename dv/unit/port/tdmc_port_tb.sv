// ============================================================================
// tdmc_port_tb.sv : port front end unit testbench
// ============================================================================
module tdmc_port_tb;
  import tdmc_pkg::*;

  localparam int PORT = 1;
  localparam int WINDOW = 8;
  localparam int MAX_OUT = 16;
  localparam int EXCL_IDS = 4;
  localparam int TIMEOUT = 400000;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;
  logic enable;

  always #1.25 clk = ~clk;

  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  awlock;
  logic [           3:0] awqos;
  logic                  awvalid;
  logic                  awready;
  logic [         255:0] wdata;
  logic [          31:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  wready;
  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic                  bready;
  logic [  AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [           7:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  arlock;
  logic [           3:0] arqos;
  logic                  arvalid;
  logic                  arready;
  logic [  AXI_ID_W-1:0] rid;
  logic [         255:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  rready;

  tdmc_cfg_if cfg_bus ();
  tdmc_line_req_if rd_if ();
  tdmc_line_req_if wr_if ();
  tdmc_wdata_if wd_if ();
  tdmc_rd_result_if res_if ();

  assign cfg_bus.cfg = '0;
  assign cfg_bus.cmd = '0;

  tdmc_port #(
      .PORT_INDEX (PORT),
      .DROP_WINDOW(WINDOW)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr           (cfg_bus.unit),
      .enable        (enable),
      .s_axi_awid    (awid),
      .s_axi_awaddr  (awaddr),
      .s_axi_awlen   (awlen),
      .s_axi_awsize  (awsize),
      .s_axi_awburst (awburst),
      .s_axi_awlock  (awlock),
      .s_axi_awcache (4'd0),
      .s_axi_awprot  (3'd0),
      .s_axi_awqos   (awqos),
      .s_axi_awregion(4'd0),
      .s_axi_awvalid (awvalid),
      .s_axi_awready (awready),
      .s_axi_wdata   (wdata),
      .s_axi_wstrb   (wstrb),
      .s_axi_wlast   (wlast),
      .s_axi_wvalid  (wvalid),
      .s_axi_wready  (wready),
      .s_axi_bid     (bid),
      .s_axi_bresp   (bresp),
      .s_axi_bvalid  (bvalid),
      .s_axi_bready  (bready),
      .s_axi_arid    (arid),
      .s_axi_araddr  (araddr),
      .s_axi_arlen   (arlen),
      .s_axi_arsize  (arsize),
      .s_axi_arburst (arburst),
      .s_axi_arlock  (arlock),
      .s_axi_arcache (4'd0),
      .s_axi_arprot  (3'd0),
      .s_axi_arqos   (arqos),
      .s_axi_arregion(4'd0),
      .s_axi_arvalid (arvalid),
      .s_axi_arready (arready),
      .s_axi_rid     (rid),
      .s_axi_rdata   (rdata),
      .s_axi_rresp   (rresp),
      .s_axi_rlast   (rlast),
      .s_axi_rvalid  (rvalid),
      .s_axi_rready  (rready),
      .rd_req        (rd_if.requester),
      .wr_req        (wr_if.requester),
      .wdata         (wd_if.buffer),
      .rd_result     (res_if.sink)
  );

  // ==========================================================================
  // Transactions of the reference model
  // ==========================================================================
  class rd_txn;
    int             id;
    bit     [ 35:0] addr;
    int             len;
    int             size;
    int             burst;
    bit             lock;
    int             qos;
    bit             illegal;
    bit             excl;
    longint         line_addr  [$];
    int             beat_line  [$];
    int             beat_half  [$];
    bit     [511:0] line_data  [$];
    int             line_resp  [$];
    bit             line_known [$];
    int             beats_done;
  endclass

  class wr_txn;
    int             id;
    bit     [ 35:0] addr;
    int             len;
    int             size;
    int             burst;
    bit             lock;
    int             qos;
    bit             illegal;
    bit             excl;
    bit     [255:0] beat_data     [$];
    bit     [ 31:0] beat_strb     [$];
    longint         line_addr     [$];
    bit     [511:0] line_data     [$];
    bit     [ 63:0] line_strb     [$];
    int             line_resp     [$];
    bit             line_complete [$];
    bit             excl_checked;
    bit             excl_fail;
    bit             excl_first_ok;
    int             lines_granted;
  endclass

  class wr_line;
    wr_txn         txn;
    int            k;
    int            buf_idx;
    int            grant_cycle;
    bit            full;
    int            state;
    bit    [511:0] merged;
  endclass

  // ==========================================================================
  // AXI burst arithmetic of the model
  // ==========================================================================
  function automatic bit burst_illegal(bit [35:0] addr, int len, int size, int burst);
    longint nb = longint'(1) << size;
    longint aligned = (longint'(addr) / nb) * nb;
    if (size > 5 || burst == 3) return 1;
    if (burst == 1) return ((aligned + (len + 1) * nb - 1) >> 12) != (longint'(addr) >> 12);
    if (burst == 2)
      return !(len == 1 || len == 3 || len == 7 || len == 15) || (longint'(addr) % nb != 0);
    return 0;
  endfunction

  function automatic bit excl_legal(bit [35:0] addr, int len, int size, int burst, bit lock);
    longint total = longint'(len + 1) << size;
    if (!lock || burst_illegal(addr, len, size, burst)) return 0;
    if (!(len == 0 || len == 1 || len == 3 || len == 7 || len == 15)) return 0;
    return total <= 128 && (longint'(addr) % total == 0);
  endfunction

  function automatic longint beat_addr(bit [35:0] addr, int len, int size, int burst, int n);
    longint nb = longint'(1) << size;
    longint a = longint'(addr);
    longint aligned = (a / nb) * nb;
    longint total = nb * (len + 1);
    longint base;
    if (burst == 0) return a;
    if (burst == 1) return (n == 0) ? a : aligned + n * nb;
    base = (a / total) * total;
    return base + ((aligned - base + n * nb) % total);
  endfunction

  function automatic bit [31:0] beat_lanes(longint a, int size);
    longint nb = longint'(1) << size;
    int lower = int'(a % 32);
    int upper = int'(((a / nb) * nb) % 32 + nb - 1);
    bit [31:0] m = '0;
    for (int i = lower; i <= upper; i++) m[i] = 1'b1;
    return m;
  endfunction

  // Line accesses: a new one at every beat of a FIXED burst and wherever the
  // beat leaves the line of the beat before.
  function automatic void split_read(rd_txn t);
    longint prev = -1;
    int nb = t.len + 1;
    if (t.illegal) return;
    for (int n = 0; n < nb; n++) begin
      longint a = beat_addr(t.addr, t.len, t.size, t.burst, n);
      if (t.burst == 0 || (a >> 6) != prev) begin
        t.line_addr.push_back(a >> 6);
        t.line_data.push_back('0);
        t.line_resp.push_back(0);
        t.line_known.push_back(0);
      end
      prev = a >> 6;
      t.beat_line.push_back(t.line_addr.size() - 1);
      t.beat_half.push_back(int'((a >> 5) & 1));
    end
  endfunction

  function automatic void split_write(wr_txn t);
    longint prev = -1;
    int nb = t.len + 1;
    if (t.illegal) return;
    for (int n = 0; n < nb; n++) begin
      longint a = beat_addr(t.addr, t.len, t.size, t.burst, n);
      bit [31:0] s = t.beat_strb[n] & beat_lanes(a, t.size);
      int k;
      int h = int'((a >> 5) & 1);
      if (t.burst == 0 || (a >> 6) != prev) begin
        t.line_addr.push_back(a >> 6);
        t.line_data.push_back('0);
        t.line_strb.push_back('0);
        t.line_resp.push_back(0);
        t.line_complete.push_back(0);
      end
      prev = a >> 6;
      k = t.line_addr.size() - 1;
      for (int b = 0; b < 32; b++) begin
        if (s[b]) begin
          t.line_strb[k][h*32+b] = 1'b1;
          t.line_data[k][(h*32+b)*8+:8] = t.beat_data[n][b*8+:8];
        end
      end
    end
  endfunction

  // ==========================================================================
  // Model state
  // ==========================================================================
  int     cycle;
  int     errors;
  int     checks;
  int     r_beats;
  int     b_count;
  int     n_excl_pass;
  int     n_excl_fail;
  int     n_drop;
  int     n_merge;
  int     n_cancel;
  int     n_exokay_r;
  int     n_race_wr;
  int     n_race_rd;

  rd_txn  ar_pending     [ $];
  wr_txn  aw_pending     [ $];
  wr_txn  w_pending      [ $];
  int     w_beat;
  rd_txn  rd_by_id       [64] [$];
  wr_txn  wr_by_id       [64] [$];
  int     rd_outstanding;
  int     wr_outstanding;

  rd_txn  exp_rd_txn     [ $];
  int     exp_rd_k       [ $];
  wr_txn  exp_wr_txn     [ $];
  int     exp_wr_k       [ $];

  rd_txn  slot_txn       [32];
  int     slot_k         [32];

  // Read results and drops
  int     res_slot       [ $];
  int     res_due        [ $];
  int     rdrop_slot     [ $];
  int     rdrop_due      [ $];
  int     rdrop_code     [ $];
  int     wdrop_buf      [ $];
  int     wdrop_due      [ $];
  int     wdrop_code     [ $];
  int     wdrop_grant    [ $];

  // Write path stand-in
  wr_line wlines         [ $];
  wr_line read_issued;
  wr_line read_check;
  int     release_q      [ $];

  // Exclusive monitor of the model
  bit     rsv_valid      [64];
  longint rsv_block      [64];

  // Knobs
  int     p_ready;
  int     p_rready;
  int     p_bready;
  int     p_drop;
  int     p_err;
  int     res_delay;
  int     p_foreign;
  int     p_wpath;
  int     p_valid;
  int     p_race;
  bit     w_first;

  // Races of a foreign write with an exclusive head: armed for the next head,
  // and holding the head for the cycle of the foreign write
  bit     race_wr_armed;
  bit     race_rd_armed;
  bit     race_wr_hold;
  bit     race_rd_hold;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // ==========================================================================
  // Transaction factory
  // ==========================================================================
  function automatic void new_read(int id, bit [35:0] addr, int len, int size, int burst, bit lock);
    rd_txn t = new;
    t.id      = id;
    t.addr    = addr;
    t.len     = len;
    t.size    = size;
    t.burst   = burst;
    t.lock    = lock;
    t.qos     = $urandom_range(15);
    t.illegal = burst_illegal(addr, len, size, burst);
    t.excl    = excl_legal(addr, len, size, burst, lock);
    split_read(t);
    ar_pending.push_back(t);
  endfunction

  function automatic void new_write(int id, bit [35:0] addr, int len, int size, int burst, bit lock,
                                    int strb_mode);
    wr_txn t = new;
    t.id      = id;
    t.addr    = addr;
    t.len     = len;
    t.size    = size;
    t.burst   = burst;
    t.lock    = lock;
    t.qos     = $urandom_range(15);
    t.illegal = burst_illegal(addr, len, size, burst);
    t.excl    = excl_legal(addr, len, size, burst, lock);
    for (int n = 0; n <= len; n++) begin
      bit [255:0] d;
      bit [ 31:0] s;
      for (int w = 0; w < 8; w++) d[w*32+:32] = $urandom;
      case (strb_mode)
        0:       s = '1;
        1:       s = '0;
        default: s = ($urandom_range(3) == 0) ? $urandom : '1;
      endcase
      t.beat_data.push_back(d);
      t.beat_strb.push_back(s);
    end
    split_write(t);
    aw_pending.push_back(t);
    w_pending.push_back(t);
  endfunction

  function automatic void random_txn(bit allow_illegal);
    int id    = $urandom_range(7);
    int burst = $urandom_range(2);
    int size  = ($urandom_range(3) == 0) ? $urandom_range(5) : 5;
    int len;
    bit [35:0] addr;
    if (burst == 2) len = (1 << $urandom_range(1, 4)) - 1;
    else if (burst == 0) len = $urandom_range(3);
    else len = ($urandom_range(4) == 0) ? $urandom_range(63) : $urandom_range(3);
    addr = {$urandom_range(3), 20'h0, 4'h0, 12'h0} | 36'($urandom_range(1023) * 64);
    if ($urandom_range(3) == 0) addr[5:0] = 6'($urandom_range(63));
    if (burst == 2 && !allow_illegal) addr = addr & ~((36'd1 << size) - 1);
    if (!allow_illegal && burst == 1 && burst_illegal(addr, len, size, burst)) addr[11:0] = '0;
    if ($urandom_range(1)) new_read(id, addr, len, size, burst, 1'b0);
    else new_write(id, addr, len, size, burst, 1'b0, 2);
  endfunction

  // Exclusive read then exclusive write of one block, with an optional
  // plain write to the block in between
  function automatic void excl_pair(bit interfere);
    int id = $urandom_range(EXCL_IDS - 1);
    int size = $urandom_range(3, 5);
    int len = (size == 5) ? (1 << $urandom_range(2)) - 1 : 0;
    longint total = longint'(len + 1) << size;
    bit [35:0] addr = 36'($urandom_range(
        255
    ) * 128) + 36'(total * $urandom_range(
        int'(128 / total) - 1
    ));
    new_read(id, addr, len, size, 1, 1'b1);
    if (interfere) new_write(7, addr & ~36'h7f, 0, 5, 1, 1'b0, 0);
    if ($urandom_range(3) == 0) id = (id + 1) % EXCL_IDS;
    new_write(id, addr, len, size, 1, 1'b1, $urandom_range(2) == 0 ? 2 : 0);
  endfunction

  // ==========================================================================
  // Reset of the model
  // ==========================================================================
  function automatic void model_reset();
    ar_pending.delete();
    aw_pending.delete();
    w_pending.delete();
    w_beat = 0;
    for (int i = 0; i < 64; i++) begin
      rd_by_id[i].delete();
      wr_by_id[i].delete();
      rsv_valid[i] = 0;
    end
    rd_outstanding = 0;
    wr_outstanding = 0;
    exp_rd_txn.delete();
    exp_rd_k.delete();
    exp_wr_txn.delete();
    exp_wr_k.delete();
    res_slot.delete();
    res_due.delete();
    rdrop_slot.delete();
    rdrop_due.delete();
    rdrop_code.delete();
    wdrop_buf.delete();
    wdrop_due.delete();
    wdrop_code.delete();
    wdrop_grant.delete();
    wlines.delete();
    read_check  = null;
    read_issued = null;
    release_q.delete();
  endfunction

  // ==========================================================================
  // Per-cycle model: sample the handshakes of the cycle that ended, then drive
  // ==========================================================================
  bit snoop_own;
  bit foreign_valid;
  bit [LINE_ADDR_W-1:0] foreign_line;
  bit admit_snoop_valid;
  bit [LINE_ADDR_W-1:0] admit_snoop_line;

  // The model applies each write in the cycle it is admitted, and the port
  // sees it a cycle later, as admission drives its snoop from a register
  assign snoop_own             = wr_if.valid && wr_if.ready && (!wr_if.req.excl || wr_if.excl_ok);
  assign admit_snoop_valid     = snoop_own || foreign_valid;
  assign admit_snoop_line      = snoop_own ? wr_if.req.line_addr : foreign_line;
  assign rd_if.snoop_valid     = wr_if.snoop_valid;
  assign rd_if.snoop_line_addr = wr_if.snoop_line_addr;

  always @(posedge clk) begin
    wr_if.snoop_valid     <= rst_n && admit_snoop_valid;
    wr_if.snoop_line_addr <= admit_snoop_line;
  end

  task automatic step();
    // Readiness outside operation
    if (!rst_n || !enable) begin
      check(!arready && !awready && !wready, "AXI ready high in reset or while disabled");
    end
    if (!rst_n) begin
      check(!rvalid && !bvalid, "RVALID or BVALID high in reset");
      return;
    end

    // Exclusive check before this cycle's monitor updates
    if (wr_if.valid && wr_if.ready) begin
      wr_txn t = exp_wr_txn.size() ? exp_wr_txn[0] : null;
      int k = exp_wr_k.size() ? exp_wr_k[0] : 0;
      if (t == null) begin
        fail("write line request with nothing expected");
      end else begin
        bit first = (t.lines_granted == 0);
        bit exp_ok = first ? (rsv_valid[t.id] && rsv_block[t.id] == (t.line_addr[k] >> 1))
                           : t.excl_first_ok;
        bit exp_lock = 0;
        int remaining = 0;
        for (int j = k + 1; j < t.line_addr.size(); j++) if (t.line_strb[j] != '0) remaining++;
        exp_lock = t.excl && remaining > 0;
        check(wr_if.req.line_addr == t.line_addr[k][29:0], $sformatf(
              "write line address %h expected %h", wr_if.req.line_addr, t.line_addr[k]));
        check(wr_if.req.op == ((t.line_strb[k] == '1) ? OP_WRITE : OP_PWRITE), "write line op");
        check(wr_if.req.axi_id == 6'(t.id) && wr_if.req.qos == 4'(t.qos), "write line id or qos");
        check(wr_if.req.excl == t.excl, "write line excl");
        check(wr_if.req.lock == exp_lock, "write line lock");
        if (t.excl) begin
          check(wr_if.excl_ok == exp_ok, $sformatf("excl_ok %0d expected %0d", wr_if.excl_ok, exp_ok
                ));
          if (first) begin
            t.excl_checked  = 1;
            t.excl_first_ok = exp_ok;
          end
        end
        t.lines_granted++;
        void'(exp_wr_txn.pop_front());
        void'(exp_wr_k.pop_front());
        if (t.excl && first) begin
          if (exp_ok) n_excl_pass++;
          else n_excl_fail++;
        end
        if (t.excl && !exp_ok) begin
          t.excl_fail = 1;
          t.line_complete[k] = 1;
        end else if ($urandom_range(99) < p_drop) begin
          wdrop_buf.push_back(wr_if.req.buf_idx);
          wdrop_due.push_back(cycle + $urandom_range(1, 4));
          wdrop_code.push_back($urandom_range(1) ? RESP_DECERR : RESP_SLVERR);
          wdrop_grant.push_back(cycle);
          n_drop++;
          t.line_resp[k] |= wdrop_code[$];
          t.line_complete[k] = 1;
        end else begin
          wr_line l = new;
          l.txn = t;
          l.k = k;
          l.buf_idx = wr_if.req.buf_idx;
          l.grant_cycle = cycle;
          l.full = t.line_strb[k] == '1;
          l.state = 0;
          wlines.push_back(l);
          if (l.full) t.line_complete[k] = 1;
        end
      end
    end

    // Read line requests
    if (rd_if.valid && rd_if.ready) begin
      rd_txn t = exp_rd_txn.size() ? exp_rd_txn[0] : null;
      int k = exp_rd_k.size() ? exp_rd_k[0] : 0;
      if (t == null) begin
        fail("read line request with nothing expected");
      end else begin
        int s = rd_if.req.buf_idx;
        check(rd_if.req.op == OP_READ, "read line op");
        check(rd_if.req.line_addr == t.line_addr[k][29:0], $sformatf(
              "read line address %h expected %h", rd_if.req.line_addr, t.line_addr[k]));
        check(rd_if.req.axi_id == 6'(t.id) && rd_if.req.qos == 4'(t.qos), "read line id or qos");
        check(rd_if.req.excl == t.excl && !rd_if.req.lock, "read line excl or lock");
        check(slot_txn[s] == null, $sformatf("read slot %0d handed out twice", s));
        slot_txn[s] = t;
        slot_k[s]   = k;
        if (t.excl && k == 0) begin
          rsv_valid[t.id] = 1;
          rsv_block[t.id] = t.line_addr[0] >> 1;
        end
        void'(exp_rd_txn.pop_front());
        void'(exp_rd_k.pop_front());
        if ($urandom_range(99) < p_drop) begin
          rdrop_slot.push_back(s);
          rdrop_due.push_back(cycle + $urandom_range(1, 6));
          rdrop_code.push_back($urandom_range(1) ? RESP_DECERR : RESP_SLVERR);
          n_drop++;
        end else begin
          res_slot.push_back(s);
          res_due.push_back(cycle + $urandom_range(1, res_delay));
        end
      end
    end

    // Admitted writes clear reservations
    if (admit_snoop_valid) begin
      for (int i = 0; i < 64; i++) begin
        if (rsv_valid[i] && rsv_block[i] == (longint'(admit_snoop_line) >> 1))
          rsv_valid[i] = 0;
      end
    end

    // AR, AW and W channels
    if (arvalid && arready) begin
      rd_txn t = ar_pending.pop_front();
      rd_by_id[t.id].push_back(t);
      rd_outstanding++;
      for (int k = 0; k < t.line_addr.size(); k++) begin
        exp_rd_txn.push_back(t);
        exp_rd_k.push_back(k);
      end
    end
    if (awvalid && awready) begin
      wr_txn t = aw_pending.pop_front();
      wr_by_id[t.id].push_back(t);
      wr_outstanding++;
      for (int k = 0; k < t.line_addr.size(); k++) begin
        if (t.line_strb[k] != '0) begin
          exp_wr_txn.push_back(t);
          exp_wr_k.push_back(k);
        end else begin
          t.line_complete[k] = 1;
        end
      end
    end
    if (wvalid && wready) begin
      w_beat++;
      if (w_beat == w_pending[0].len + 1) begin
        void'(w_pending.pop_front());
        w_beat = 0;
      end
    end

    // R beats
    if (rvalid && rready) begin
      rd_txn t = rd_by_id[rid].size() ? rd_by_id[rid][0] : null;
      r_beats++;
      if (t == null) begin
        fail($sformatf("R beat for ID %0d with nothing outstanding", rid));
      end else begin
        int n = t.beats_done;
        int exp_resp;
        bit check_data = 0;
        bit [255:0] exp_data;
        if (t.illegal) begin
          exp_resp = RESP_SLVERR;
        end else begin
          int k = t.beat_line[n];
          check(t.line_known[k], "R beat before its line data arrived");
          exp_resp = t.line_resp[k];
          if (exp_resp == RESP_OKAY) begin
            exp_resp = t.excl ? RESP_EXOKAY : RESP_OKAY;
            if (t.excl) n_exokay_r++;
            check_data = 1;
            exp_data   = t.line_data[k][t.beat_half[n]*256+:256];
          end
        end
        check(rresp == 2'(exp_resp), $sformatf(
              "R resp %0d expected %0d (ID %0d beat %0d)", rresp, exp_resp, rid, n));
        check(rlast == (n == t.len), $sformatf("RLAST %0d on beat %0d of %0d", rlast, n, t.len + 1
              ));
        if (check_data)
          check(rdata == exp_data, $sformatf("R data mismatch ID %0d beat %0d", rid, n));
        t.beats_done++;
        if (t.beats_done == t.len + 1) begin
          void'(rd_by_id[rid].pop_front());
          rd_outstanding--;
        end
      end
    end

    // B responses
    if (bvalid && bready) begin
      wr_txn t = wr_by_id[bid].size() ? wr_by_id[bid][0] : null;
      b_count++;
      if (t == null) begin
        fail($sformatf("B for ID %0d with nothing outstanding", bid));
      end else begin
        int exp_resp = 0;
        bit all_done = 1;
        if (t.illegal) exp_resp = RESP_SLVERR;
        for (int k = 0; k < t.line_addr.size(); k++) begin
          exp_resp |= t.line_resp[k];
          all_done &= t.line_complete[k];
        end
        if (exp_resp == 0 && t.excl && t.excl_checked && !t.excl_fail) exp_resp = RESP_EXOKAY;
        check(all_done, $sformatf("B for ID %0d before every line completed", bid));
        check(bresp == 2'(exp_resp), $sformatf(
              "B resp %0d expected %0d (ID %0d)", bresp, exp_resp, bid));
        void'(wr_by_id[bid].pop_front());
        wr_outstanding--;
      end
    end

    // Write buffer reads issued last cycle
    if (read_check != null) begin
      wr_line l = read_check;
      bit [511:0] exp = l.full ? l.txn.line_data[l.k] : l.merged;
      check(wd_if.rd_strb == '1, $sformatf("write buffer strobes %h", wd_if.rd_strb));
      check(wd_if.rd_data == exp, $sformatf("write buffer line %0d data mismatch", l.buf_idx));
      check(wd_if.rd_ecc == '0, "rd_ecc not zero");
      release_q.push_back(l.buf_idx);
      read_check = null;
    end
    read_check  = read_issued;
    read_issued = null;
  endtask

  // ==========================================================================
  // Drive the next cycle
  // ==========================================================================
  task automatic drive();
    int pick;

    // Admission readiness
    rd_if.ready   <= ($urandom_range(99) < p_ready);
    wr_if.ready   <= ($urandom_range(99) < p_ready);

    // Foreign snoops, sometimes into a reserved block
    foreign_valid <= 1'b0;
    if ($urandom_range(999) < p_foreign) begin
      int i = $urandom_range(EXCL_IDS - 1);
      foreign_valid <= 1'b1;
      foreign_line <= rsv_valid[i] ? LINE_ADDR_W'((rsv_block[i] << 1) | $urandom_range(
          1
      )) : LINE_ADDR_W'($urandom);
    end

    // A head left waiting last cycle is held for one more, while a foreign
    // write to its block is admitted, and accepted as that write's snoop lands.
    // An armed race holds its stream until the exclusive head arrives.
    if (race_wr_armed) wr_if.ready <= 1'b0;
    if (race_rd_armed) rd_if.ready <= 1'b0;
    if (race_wr_hold || race_rd_hold) begin
      wr_if.ready  <= race_wr_hold;
      rd_if.ready  <= race_rd_hold;
      race_wr_hold = 0;
      race_rd_hold = 0;
    end else if (wr_if.valid && !wr_if.ready && wr_if.req.excl && exp_wr_txn.size() != 0 &&
                 exp_wr_txn[0].lines_granted == 0 &&
                 (race_wr_armed || $urandom_range(99) < p_race)) begin
      wr_if.ready   <= 1'b0;
      foreign_valid <= 1'b1;
      foreign_line  <= wr_if.req.line_addr ^ LINE_ADDR_W'($urandom_range(1));
      race_wr_armed = 0;
      race_wr_hold  = 1;
      n_race_wr++;
    end else if (rd_if.valid && !rd_if.ready && rd_if.req.excl && exp_rd_k.size() != 0 &&
                 exp_rd_k[0] == 0 && (race_rd_armed || $urandom_range(99) < p_race)) begin
      rd_if.ready   <= 1'b0;
      wr_if.ready   <= 1'b0;
      foreign_valid <= 1'b1;
      foreign_line  <= rd_if.req.line_addr ^ LINE_ADDR_W'($urandom_range(1));
      race_rd_armed = 0;
      race_rd_hold  = 1;
      n_race_rd++;
    end

    // Read results, out of order
    res_if.valid <= 1'b0;
    pick = -1;
    for (int i = 0; i < res_slot.size(); i++) begin
      if (res_due[i] <= cycle && (pick < 0 || $urandom_range(2) == 0)) pick = i;
    end
    if (pick >= 0) begin
      int s = res_slot[pick];
      rd_txn t = slot_txn[s];
      int k = slot_k[s];
      bit [511:0] d;
      int e = $urandom_range(99);
      rd_status_e st = (e < p_err) ? ((e & 1) ? RD_UNCORR : RD_CONTRA)
                     : ((e < 20) ? RD_CORRECTED : RD_OK);
      for (int w = 0; w < 16; w++) d[w*32+:32] = $urandom;
      res_if.valid <= 1'b1;
      res_if.data <= d;
      res_if.ecc <= '0;
      res_if.info <= '{
          tag: '{
              op: OP_READ,
              src: SRC_W'(PORT),
              buf_idx: BUF_W'(s),
              entry: '0,
              attr: '0,
              line_addr: LINE_ADDR_W'(t.line_addr[k])
          },
          status: st,
          err_beat: '0,
          syndrome: '0
      };
      t.line_data[k] = d;
      t.line_resp[k] = (st == RD_UNCORR || st == RD_CONTRA) ? RESP_SLVERR : RESP_OKAY;
      t.line_known[k] = 1;
      slot_txn[s] = null;
      res_slot.delete(pick);
      res_due.delete(pick);
    end else if ($urandom_range(7) == 0) begin
      // Results for other requesters must be ignored
      res_if.valid <= 1'b1;
      res_if.data <= '1;
      res_if.info <= '{
          tag: '{
              op: ($urandom_range(1) ? OP_PWRITE : OP_READ),
              src: SRC_W'($urandom_range(1) ? 0 : 4),
              buf_idx: BUF_W'($urandom),
              entry: '0,
              attr: '0,
              line_addr: '0
          },
          status: RD_OK,
          err_beat: '0,
          syndrome: '0
      };
    end

    // Drops by admission
    rd_if.resp_valid <= 1'b0;
    wr_if.resp_valid <= 1'b0;
    for (int i = 0; i < rdrop_slot.size(); i++) begin
      if (rdrop_due[i] <= cycle) begin
        int s = rdrop_slot[i];
        rd_txn t = slot_txn[s];
        rd_if.resp_valid   <= 1'b1;
        rd_if.resp_write   <= 1'b0;
        rd_if.resp_buf_idx <= BUF_W'(s);
        rd_if.resp_code    <= axi_resp_e'(rdrop_code[i]);
        t.line_resp[slot_k[s]] = rdrop_code[i];
        t.line_known[slot_k[s]] = 1;
        slot_txn[s] = null;
        rdrop_slot.delete(i);
        rdrop_due.delete(i);
        rdrop_code.delete(i);
        break;
      end
    end
    for (int i = 0; i < wdrop_buf.size(); i++) begin
      if (wdrop_due[i] <= cycle) begin
        if (cycle - wdrop_grant[i] >= WINDOW - 1)
          fail("testbench could not send a write drop in time");
        wr_if.resp_valid   <= 1'b1;
        wr_if.resp_write   <= 1'b1;
        wr_if.resp_buf_idx <= BUF_W'(wdrop_buf[i]);
        wr_if.resp_code    <= axi_resp_e'(wdrop_code[i]);
        wdrop_buf.delete(i);
        wdrop_due.delete(i);
        wdrop_code.delete(i);
        wdrop_grant.delete(i);
        break;
      end
    end

    // Write path stand-in: merge or cancel, read, release
    wd_if.merge_en   <= 1'b0;
    wd_if.cancel_en  <= 1'b0;
    wd_if.rd_en      <= 1'b0;
    wd_if.release_en <= 1'b0;
    for (int i = 0; i < wlines.size(); i++) begin
      wr_line l = wlines[i];
      if (l.state == 0 && !l.full && cycle - l.grant_cycle > 10 && $urandom_range(3) == 0) begin
        if ($urandom_range(99) < 10) begin
          wd_if.cancel_en   <= 1'b1;
          wd_if.cancel_line <= BUF_W'(l.buf_idx);
          l.txn.line_resp[l.k] |= RESP_SLVERR;
          l.txn.line_complete[l.k] = 1;
          wlines.delete(i);
          n_cancel++;
        end else begin
          bit [511:0] old;
          for (int w = 0; w < 16; w++) old[w*32+:32] = $urandom;
          for (int b = 0; b < 64; b++) begin
            old[b*8+:8] = l.txn.line_strb[l.k][b] ? l.txn.line_data[l.k][b*8+:8] : old[b*8+:8];
          end
          l.merged = old;
          for (int b = 0; b < 64; b++) begin
            if (l.txn.line_strb[l.k][b]) old[b*8+:8] = ~old[b*8+:8];
          end
          wd_if.merge_en   <= 1'b1;
          wd_if.merge_line <= BUF_W'(l.buf_idx);
          wd_if.merge_data <= old;
          l.state = 1;
          n_merge++;
          l.grant_cycle = cycle;
          l.txn.line_complete[l.k] = 1;
        end
        break;
      end
    end
    for (int i = 0; i < wlines.size(); i++) begin
      wr_line l = wlines[i];
      if (((l.full && l.state == 0) || l.state == 1) && cycle - l.grant_cycle > 2 && $urandom_range(
              99
          ) < p_wpath) begin
        wd_if.rd_en   <= 1'b1;
        wd_if.rd_line <= BUF_W'(l.buf_idx);
        read_issued = l;
        wlines.delete(i);
        break;
      end
    end
    if (release_q.size() && $urandom_range(99) < p_wpath) begin
      wd_if.release_en   <= 1'b1;
      wd_if.release_line <= BUF_W'(release_q.pop_front());
    end

    // AXI master
    if (!(arvalid && !arready)) begin
      arvalid <= 1'b0;
      if (ar_pending.size() && rd_outstanding < MAX_OUT && $urandom_range(99) < p_valid) begin
        rd_txn t = ar_pending[0];
        arvalid <= 1'b1;
        arid    <= 6'(t.id);
        araddr  <= t.addr;
        arlen   <= 8'(t.len);
        arsize  <= 3'(t.size);
        arburst <= 2'(t.burst);
        arlock  <= t.lock;
        arqos   <= 4'(t.qos);
      end
    end
    if (!(awvalid && !awready)) begin
      awvalid <= 1'b0;
      if (aw_pending.size() && wr_outstanding < MAX_OUT && $urandom_range(99) < p_valid) begin
        wr_txn t = aw_pending[0];
        awvalid <= 1'b1;
        awid    <= 6'(t.id);
        awaddr  <= t.addr;
        awlen   <= 8'(t.len);
        awsize  <= 3'(t.size);
        awburst <= 2'(t.burst);
        awlock  <= t.lock;
        awqos   <= 4'(t.qos);
      end
    end
    if (!(wvalid && !wready)) begin
      wvalid <= 1'b0;
      if (w_pending.size() && $urandom_range(
              99
          ) < p_valid && (w_first || aw_pending.size() == 0 || aw_pending[0] != w_pending[0])) begin
        wr_txn t = w_pending[0];
        wvalid <= 1'b1;
        wdata  <= t.beat_data[w_beat];
        wstrb  <= t.beat_strb[w_beat];
        wlast  <= (w_beat == t.len);
      end
    end
    rready <= ($urandom_range(99) < p_rready);
    bready <= ($urandom_range(99) < p_bready);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    step();
    if (rst_n) drive();
    else idle_drive();
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================
  task automatic idle_drive();
    arvalid          <= 1'b0;
    awvalid          <= 1'b0;
    wvalid           <= 1'b0;
    rready           <= 1'b0;
    bready           <= 1'b0;
    rd_if.ready      <= 1'b0;
    wr_if.ready      <= 1'b0;
    rd_if.resp_valid <= 1'b0;
    wr_if.resp_valid <= 1'b0;
    res_if.valid     <= 1'b0;
    wd_if.merge_en   <= 1'b0;
    wd_if.cancel_en  <= 1'b0;
    wd_if.rd_en      <= 1'b0;
    wd_if.release_en <= 1'b0;
    foreign_valid    <= 1'b0;
    race_wr_hold = 0;
    race_rd_hold = 0;
  endtask

  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    idle_drive();
    repeat (cycles) @(posedge clk);
    model_reset();
    for (int s = 0; s < 32; s++) slot_txn[s] = null;
    rst_n <= 1'b1;
  endtask

  function automatic bit drained();
    return ar_pending.size() == 0 && aw_pending.size() == 0 && w_pending.size() == 0
        && rd_outstanding == 0 && wr_outstanding == 0;
  endfunction

  task automatic wait_drained(string phase);
    int start = cycle;
    while (!drained()) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT / 4) begin
        fail($sformatf(
             "%s did not drain: %0d reads, %0d writes outstanding",
             phase,
             rd_outstanding,
             wr_outstanding
             ));
        return;
      end
    end
    repeat (20) @(posedge clk);
    $display("%s done at cycle %0d", phase, cycle);
  endtask

  task automatic knobs_random();
    p_ready   = 70;
    p_rready  = 75;
    p_bready  = 75;
    p_drop    = 5;
    p_err     = 5;
    res_delay = 40;
    p_foreign = 20;
    p_wpath   = 40;
    p_valid   = 75;
    p_race    = 25;
  endtask

  task automatic directed();
    int passed;
    p_race = 0;

    // Streaming and narrow INCR
    new_read(1, 36'h1_0000_0000, 63, 5, 1, 0);
    new_read(1, 36'h0_0000_1003, 20, 0, 1, 0);
    new_write(2, 36'h0_0000_2000, 63, 5, 1, 0, 0);
    new_write(2, 36'h0_0000_3005, 9, 1, 1, 0, 2);
    // WRAP revisiting its first line, and narrow WRAP
    new_read(3, 36'h0_0000_4060, 3, 5, 2, 0);
    new_read(3, 36'h0_0000_4028, 15, 3, 2, 0);
    new_write(3, 36'h0_0000_5060, 3, 5, 2, 0, 2);
    // FIXED
    new_read(4, 36'h0_0000_6010, 3, 4, 0, 0);
    new_write(4, 36'h0_0000_6010, 3, 4, 0, 0, 2);
    // Illegal: 4 KB crossing, WRAP length 3, WRAP unaligned
    new_read(5, 36'h0_0000_7fc0, 3, 5, 1, 0);
    new_read(5, 36'h0_0000_8000, 2, 5, 2, 0);
    new_write(5, 36'h0_0000_8004, 3, 5, 2, 0, 2);
    new_write(5, 36'h0_0000_7fe0, 1, 5, 1, 0, 0);
    // Lines without strobes, partial lines
    new_write(6, 36'h0_0000_9000, 3, 5, 1, 0, 1);
    new_write(6, 36'h0_0000_a000, 3, 5, 1, 0, 2);
    wait_drained("directed bursts");

    // Exclusive pass, exclusive fail, illegal exclusive
    new_read(0, 36'h0_0001_0040, 1, 5, 1, 1);
    wait_drained("exclusive read");
    new_write(0, 36'h0_0001_0040, 1, 5, 1, 1, 0);
    wait_drained("exclusive write pass");
    new_read(1, 36'h0_0001_0080, 3, 5, 1, 1);
    wait_drained("exclusive read 2");
    new_write(6, 36'h0_0001_00c0, 0, 5, 1, 0, 0);
    new_write(1, 36'h0_0001_0080, 3, 5, 1, 1, 0);
    wait_drained("exclusive write fail");
    new_read(2, 36'h0_0001_0020, 3, 5, 1, 1);
    new_write(2, 36'h0_0001_0020, 3, 5, 1, 1, 0);
    wait_drained("illegal exclusive");

    // Exclusive write of another ID to a reserved block fails
    new_read(3, 36'h0_0001_0100, 1, 5, 1, 1);
    wait_drained("exclusive read 3");
    new_write(2, 36'h0_0001_0100, 1, 5, 1, 1, 0);
    wait_drained("exclusive write of another ID");
    new_write(3, 36'h0_0001_0100, 1, 5, 1, 1, 0);
    wait_drained("exclusive write of the reserving ID");

    // A write to the block admitted the cycle before the exclusive write
    // fails it, and one admitted the cycle before the exclusive read does not
    p_foreign = 0;
    new_read(4, 36'h0_0001_0200, 1, 5, 1, 1);
    wait_drained("exclusive read 4");
    passed = n_excl_pass;
    race_wr_armed = 1;
    new_write(4, 36'h0_0001_0200, 1, 5, 1, 1, 0);
    wait_drained("exclusive write after a foreign write");
    check(n_excl_pass == passed, "exclusive write passed the write admitted the cycle before");
    race_rd_armed = 1;
    new_read(5, 36'h0_0001_0300, 1, 5, 1, 1);
    wait_drained("exclusive read after a foreign write");
    new_write(5, 36'h0_0001_0300, 1, 5, 1, 1, 0);
    wait_drained("exclusive write of a block written before its read");
    check(n_excl_pass == passed + 1, "reservation set as the foreign write's snoop landed was lost");
    check(n_race_wr == 1 && n_race_rd == 1, $sformatf(
          "directed races ran %0d and %0d times", n_race_wr, n_race_rd));
    knobs_random();
  endtask

  task automatic random_traffic(int count, bit with_reset);
    int made = 0;
    int reset_at = with_reset ? count / 2 : -1;
    while (made < count) begin
      @(posedge clk);
      if (ar_pending.size() + aw_pending.size() < 4) begin
        if ($urandom_range(9) == 0) excl_pair($urandom_range(1));
        else random_txn($urandom_range(9) == 0);
        made++;
        if (made == reset_at) begin
          repeat ($urandom_range(20, 80)) @(posedge clk);
          $display("reset in mid-traffic at cycle %0d", cycle);
          apply_reset($urandom_range(1, 4));
        end
      end
      if ($urandom_range(999) == 0) begin
        enable <= 1'b0;
        repeat ($urandom_range(2, 10)) @(posedge clk);
        enable <= 1'b1;
      end
    end
    wait_drained("random traffic");
  endtask

  // Read return latency: from the read result to RVALID on an idle port
  task automatic latency_check();
    int fill_cycle;
    int latency;
    int worst;
    p_ready   = 100;
    p_rready  = 100;
    p_drop    = 0;
    p_err     = 0;
    res_delay = 1;
    p_foreign = 0;
    p_valid   = 100;
    worst     = 0;
    wait_drained("before latency");
    for (int n = 0; n < 8; n++) begin
      new_read(7, 36'h3_0000_0000 + 36'(n * 64 + (n % 2) * 32), 0, 5, 1, 0);
      do
      @(negedge clk);
      while (
          !(res_if.valid && res_if.info.tag.src == SRC_W'(PORT) && res_if.info.tag.op == OP_READ));
      fill_cycle = cycle;
      check(!rvalid, "R beat pending before the latency probe");
      do @(negedge clk); while (!rvalid && cycle - fill_cycle < 16);
      latency = cycle - fill_cycle;
      if (latency > worst) worst = latency;
      wait_drained("latency probe");
    end
    $display("read return latency: %0d cycles from the read result to RVALID", worst);
    check(worst == 2, $sformatf("read return takes %0d cycles, expected 2", worst));
  endtask

  // Full-rate streaming: one R beat and one W beat a cycle
  task automatic stream_check();
    int beats0;
    int wbeats;
    p_ready = 100;
    p_rready = 100;
    p_bready = 100;
    p_drop = 0;
    p_err = 0;
    res_delay = 4;
    p_foreign = 0;
    p_wpath = 100;
    p_valid = 100;
    wait_drained("before streaming");
    for (int i = 0; i < 16; i++) new_read(1, 36'h2_0000_0000 + 36'(i * 2048), 63, 5, 1, 0);
    @(posedge clk);
    while (r_beats == 0 || rd_outstanding == 0) @(posedge clk);
    beats0 = r_beats;
    repeat (500) @(posedge clk);
    $display("read streaming: %0d beats in 500 cycles", r_beats - beats0);
    check(r_beats - beats0 >= 475, "read streaming below 0.95 beats a cycle");
    wait_drained("read streaming");
    w_first = 1;
    for (int i = 0; i < 16; i++) new_write(2, 36'h2_0001_0000 + 36'(i * 2048), 63, 5, 1, 0, 0);
    wbeats = 0;
    repeat (20) @(posedge clk);
    for (int c = 0; c < 500; c++) begin
      @(posedge clk);
      if (wvalid && wready) wbeats++;
    end
    $display("write streaming: %0d beats in 500 cycles", wbeats);
    check(wbeats >= 450, "write streaming below 0.9 beats a cycle");
    wait_drained("write streaming");
    w_first = 0;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle   = 0;
    errors  = 0;
    checks  = 0;
    r_beats = 0;
    b_count = 0;
    w_first = 0;
    rst_n   = 1'b0;
    enable  = 1'b1;
    idle_drive();
    knobs_random();
    model_reset();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    directed();
    random_traffic(600, 1'b0);
    w_first = 1;
    random_traffic(600, 1'b1);
    w_first = 0;
    stream_check();
    latency_check();
    knobs_random();
    random_traffic(300, 1'b1);

    $display(
        "exclusive writes passed %0d failed %0d, EXOKAY R beats %0d, drops %0d, merges %0d, cancels %0d",
        n_excl_pass, n_excl_fail, n_exokay_r, n_drop, n_merge, n_cancel);
    $display("foreign writes the cycle before an exclusive write %0d, before an exclusive read %0d",
             n_race_wr, n_race_rd);
    check(n_race_wr > 1 && n_race_rd > 1, "no random race of a foreign write and an exclusive head");
    $display("port unit test seed %0d: %0d checks, %0d R beats, %0d B, %0d errors", seed, checks,
             r_beats, b_count, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  initial begin
    #(TIMEOUT * 2.5);
    $display("FAIL: watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
