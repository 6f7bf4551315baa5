// ============================================================================
// tdmc_axi_master.sv : AXI4 master bus-functional model
// ============================================================================

typedef enum int {
  AXI_READ,
  AXI_WRITE
} tdmc_axi_kind_e;

// When W starts relative to AW
typedef enum int {
  W_AFTER_AW,
  W_WITH_AW,
  W_BEFORE_AW,
  W_AFTER_READ
} tdmc_axi_wmode_e;

localparam bit [1:0] AXI_FIXED = 2'd0;
localparam bit [1:0] AXI_INCR  = 2'd1;
localparam bit [1:0] AXI_WRAP  = 2'd2;

localparam int AXI_BUS_BYTES = tdmc_pkg::AXI_DATA_W / 8;
localparam int AXI_LANE_W    = $clog2(AXI_BUS_BYTES);
localparam int AXI_IDS       = 1 << tdmc_pkg::AXI_ID_W;

// ============================================================================
// Transaction
// ============================================================================
class tdmc_axi_txn;

  static int                         next_serial = 0;

  // Request
  int                                serial;
  int                                port;
  tdmc_axi_kind_e                    kind;
  bit [tdmc_pkg::AXI_ID_W-1:0]       id;
  bit [tdmc_pkg::AXI_ADDR_W-1:0]     addr;
  bit [7:0]                          len;
  bit [2:0]                          size;
  bit [1:0]                          burst;
  bit                                lock;
  bit [3:0]                          cache;
  bit [2:0]                          prot;
  bit [3:0]                          qos;
  bit [3:0]                          region;
  tdmc_axi_wmode_e                   wmode;
  int                                wdelay;
  tdmc_axi_txn                       source;

  // Data and responses, one entry a beat (B uses resp[0])
  logic [tdmc_pkg::AXI_DATA_W-1:0]   data[];
  logic [tdmc_pkg::AXI_STRB_W-1:0]   strb[];
  bit [1:0]                          resp[];

  // Progress
  bit                                done;
  bit                                aborted;
  bit                                addr_sent;
  bit                                addr_done;
  bit                                w_started;
  int                                w_sent;
  int                                r_received;

  // Timestamps in clk cycles, -1 until the event
  longint                            t_queued;
  longint                            t_addr_valid;
  longint                            t_addr_done;
  longint                            t_w_valid;
  longint                            t_w_first;
  longint                            t_w_done;
  longint                            t_first_resp;
  longint                            t_done;

  function new(tdmc_axi_kind_e direction, bit [tdmc_pkg::AXI_ID_W-1:0] axi_id,
               bit [tdmc_pkg::AXI_ADDR_W-1:0] start, int length, int beat_size,
               bit [1:0] burst_type = AXI_INCR);
    kind         = direction;
    id           = axi_id;
    addr         = start;
    len          = 8'(length);
    size         = 3'(beat_size);
    burst        = burst_type;
    lock         = 1'b0;
    cache        = 4'b0011;
    prot         = 3'b000;
    qos          = 4'd0;
    region       = 4'd0;
    wmode        = W_AFTER_AW;
    wdelay       = 0;
    serial       = next_serial++;
    t_queued     = -1;
    t_addr_valid = -1;
    t_addr_done  = -1;
    t_w_valid    = -1;
    t_w_first    = -1;
    t_w_done     = -1;
    t_first_resp = -1;
    t_done       = -1;
    data         = new[beats()];
    strb         = new[beats()];
    resp         = new[kind == AXI_WRITE ? 1 : beats()];
    foreach (data[i]) data[i] = '0;
    default_strobes();
  endfunction

  function int beats();
    return int'(len) + 1;
  endfunction

  function int bytes_per_beat();
    return 1 << size;
  endfunction

  // ==========================================================================
  // Beat addresses and byte lanes
  // ==========================================================================
  function bit [tdmc_pkg::AXI_ADDR_W-1:0] aligned_addr();
    return addr & ~((tdmc_pkg::AXI_ADDR_W)'(bytes_per_beat() - 1));
  endfunction

  function bit [tdmc_pkg::AXI_ADDR_W-1:0] beat_addr(int n);
    bit [tdmc_pkg::AXI_ADDR_W-1:0] total;
    bit [tdmc_pkg::AXI_ADDR_W-1:0] boundary;
    bit [tdmc_pkg::AXI_ADDR_W-1:0] result;
    if (burst == AXI_FIXED || n == 0) return addr;
    result = aligned_addr() + (tdmc_pkg::AXI_ADDR_W)'(n * bytes_per_beat());
    if (burst == AXI_WRAP) begin
      total    = (tdmc_pkg::AXI_ADDR_W)'(bytes_per_beat() * beats());
      boundary = (addr / total) * total;
      if (result >= boundary + total) result -= total;
    end
    return result;
  endfunction

  function void lanes(int n, output int lower, output int upper);
    bit [tdmc_pkg::AXI_ADDR_W-1:0] address = beat_addr(n);
    bit [tdmc_pkg::AXI_ADDR_W-1:0] aligned = aligned_addr();
    lower = int'(address[AXI_LANE_W-1:0]);
    if (burst == AXI_FIXED || n == 0)
      upper = int'(aligned[AXI_LANE_W-1:0]) + bytes_per_beat() - 1;
    else upper = lower + bytes_per_beat() - 1;
  endfunction

  function void default_strobes();
    foreach (strb[i]) begin
      int lower;
      int upper;
      lanes(i, lower, upper);
      strb[i] = '0;
      for (int b = lower; b <= upper; b++) strb[i][b] = 1'b1;
    end
  endfunction

  // Fill the active lanes of every beat in order and set their strobes
  function void set_bytes(byte unsigned values[$]);
    int next = 0;
    default_strobes();
    foreach (data[i]) begin
      int lower;
      int upper;
      lanes(i, lower, upper);
      for (int b = lower; b <= upper; b++) begin
        data[i][b*8+:8] = next < values.size() ? values[next] : 8'h00;
        next++;
      end
    end
  endfunction

  // Active lanes of every beat in order
  function void get_bytes(ref byte unsigned values[$]);
    values.delete();
    foreach (data[i]) begin
      int lower;
      int upper;
      lanes(i, lower, upper);
      for (int b = lower; b <= upper; b++) values.push_back(data[i][b*8+:8]);
    end
  endfunction

  // AXI4 burst rules that the controller checks
  function bit legal();
    bit [tdmc_pkg::AXI_ADDR_W-1:0] last;
    if (bytes_per_beat() > AXI_BUS_BYTES) return 1'b0;
    case (burst)
      AXI_FIXED: return beats() <= 16;
      AXI_WRAP: begin
        if (!(beats() inside {2, 4, 8, 16})) return 1'b0;
        return addr == aligned_addr();
      end
      AXI_INCR: begin
        last = aligned_addr() + (tdmc_pkg::AXI_ADDR_W)'(beats() * bytes_per_beat() - 1);
        return last[tdmc_pkg::AXI_ADDR_W-1:12] == addr[tdmc_pkg::AXI_ADDR_W-1:12];
      end
      default: return 1'b0;
    endcase
  endfunction

  function bit [1:0] worst_resp();
    bit [1:0] result = 2'b00;
    foreach (resp[i]) begin
      if (resp[i] == 2'b11 || (resp[i] == 2'b10 && result != 2'b11)) result = resp[i];
      else if (resp[i] == 2'b01 && result == 2'b00) result = resp[i];
    end
    return result;
  endfunction

  function string sprint();
    string text = $sformatf("#%0d port %0d id %0d addr 0x%0h len %0d size %0d burst %0d", serial,
                            port, id, addr, len, size, burst);
    if (kind == AXI_WRITE) text = {"write ", text};
    else text = {"read ", text};
    if (lock) text = {text, " exclusive"};
    if (aborted) text = {text, " aborted"};
    return text;
  endfunction

endclass

// ============================================================================
// Callback
// ============================================================================
// Extend and register with a master. completed is also called for a
// transaction dropped by a core reset, with aborted set.
class tdmc_axi_callback;

  function new();
  endfunction

  virtual function void addr_accepted(tdmc_axi_txn txn);
  endfunction

  virtual function void completed(tdmc_axi_txn txn);
  endfunction

endclass

// ============================================================================
// Master
// ============================================================================
class tdmc_axi_master;

  virtual tdmc_axi_if        vif;
  int                        port;
  tdmc_rng                   rng;

  // ==========================================================================
  // Settings
  // ==========================================================================
  int                        max_reads       = 16;
  int                        max_writes      = 16;
  int                        rready_percent  = 100;
  int                        bready_percent  = 100;
  int                        w_gap_percent   = 0;
  int                        addr_gap_percent = 0;
  bit                        report_as_error = 1'b1;
  bit                        keep_completed  = 1'b1;

  // ==========================================================================
  // Results
  // ==========================================================================
  mailbox #(tdmc_axi_txn)    completed;
  tdmc_axi_callback          callbacks[$];
  int                        error_count;
  longint                    cycle;
  int                        reads_inflight;
  int                        writes_inflight;

  // ==========================================================================
  // Channel state
  // ==========================================================================
  local tdmc_axi_txn         aw_queue[$];
  local tdmc_axi_txn         w_queue[$];
  local tdmc_axi_txn         ar_queue[$];
  local tdmc_axi_txn         wr_by_id[AXI_IDS][$];
  local tdmc_axi_txn         rd_by_id[AXI_IDS][$];
  local tdmc_axi_txn         aw_cur;
  local tdmc_axi_txn         w_cur;
  local tdmc_axi_txn         ar_cur;
  local bit                  wvalid_q;
  local bit                  bready_q;
  local bit                  rready_q;
  local bit                  in_reset;

  function new(virtual tdmc_axi_if bus, int port_index, int unsigned seed);
    vif       = bus;
    port      = port_index;
    rng       = new({32'(seed), 32'(port_index + 1)});
    completed = new();
    in_reset  = 1'b1;
  endfunction

  // ==========================================================================
  // Requests
  // ==========================================================================
  function tdmc_axi_txn new_write(bit [tdmc_pkg::AXI_ADDR_W-1:0] addr, int len, int size,
                                  bit [1:0] burst = AXI_INCR, int id = 0);
    tdmc_axi_txn txn = new(AXI_WRITE, (tdmc_pkg::AXI_ID_W)'(id), addr, len, size, burst);
    return txn;
  endfunction

  function tdmc_axi_txn new_read(bit [tdmc_pkg::AXI_ADDR_W-1:0] addr, int len, int size,
                                 bit [1:0] burst = AXI_INCR, int id = 0);
    tdmc_axi_txn txn = new(AXI_READ, (tdmc_pkg::AXI_ID_W)'(id), addr, len, size, burst);
    return txn;
  endfunction

  // Queue a transaction. Channels present it in issue order.
  function void issue(tdmc_axi_txn txn);
    txn.port     = port;
    txn.t_queued = cycle;
    if (txn.kind == AXI_WRITE) begin
      aw_queue.push_back(txn);
      w_queue.push_back(txn);
    end else ar_queue.push_back(txn);
  endfunction

  // AW for the destination, then AR for the source, and W only once every R
  // beat is in; the write carries the bytes read
  function void copy(bit [tdmc_pkg::AXI_ADDR_W-1:0] source_addr,
                     bit [tdmc_pkg::AXI_ADDR_W-1:0] dest_addr, int len, int size, int read_id,
                     int write_id, output tdmc_axi_txn read_txn, output tdmc_axi_txn write_txn);
    read_txn         = new_read(source_addr, len, size, AXI_INCR, read_id);
    write_txn        = new_write(dest_addr, len, size, AXI_INCR, write_id);
    write_txn.wmode  = W_AFTER_READ;
    write_txn.source = read_txn;
    read_txn.source  = write_txn;
    issue(write_txn);
    issue(read_txn);
  endfunction

  task wait_done(tdmc_axi_txn txn);
    while (!txn.done && !txn.aborted) @(vif.master_cb);
  endtask

  function int outstanding();
    return aw_queue.size() + w_queue.size() + ar_queue.size() + reads_inflight + writes_inflight;
  endfunction

  task wait_idle();
    while (outstanding() != 0) @(vif.master_cb);
  endtask

  // Blocking helpers
  task write(bit [tdmc_pkg::AXI_ADDR_W-1:0] addr, byte unsigned values[$], output tdmc_axi_txn txn,
             input int size = 5, input bit [1:0] burst = AXI_INCR, input int id = 0);
    int per_beat = 1 << size;
    int first    = int'(addr[AXI_LANE_W-1:0]) % per_beat;
    int count    = (values.size() + first + per_beat - 1) / per_beat;
    txn = new_write(addr, count - 1, size, burst, id);
    txn.set_bytes(values);
    issue(txn);
    wait_done(txn);
  endtask

  task read(bit [tdmc_pkg::AXI_ADDR_W-1:0] addr, int len, output tdmc_axi_txn txn,
            input int size = 5, input bit [1:0] burst = AXI_INCR, input int id = 0);
    txn = new_read(addr, len, size, burst, id);
    issue(txn);
    wait_done(txn);
  endtask

  function void error(string text);
    error_count++;
    if (report_as_error) $error("AXI port %0d: %s", port, text);
    else $display("[%0t] AXI port %0d: %s", $time, port, text);
  endfunction

  // ==========================================================================
  // Main loop
  // ==========================================================================
  task run();
    drive_idle();
    forever begin
      @(vif.master_cb);
      step();
    end
  endtask

  local function void drive_idle();
    vif.master_cb.awvalid <= 1'b0;
    vif.master_cb.wvalid  <= 1'b0;
    vif.master_cb.arvalid <= 1'b0;
    vif.master_cb.bready  <= 1'b0;
    vif.master_cb.rready  <= 1'b0;
    wvalid_q = 1'b0;
    bready_q = 1'b0;
    rready_q = 1'b0;
  endfunction

  local function void step();
    cycle = longint'(vif.master_cb.cycle);

    // A core reset drops everything the port has seen
    if (!vif.master_cb.rst_n) begin
      if (!in_reset) abort_inflight();
      in_reset = 1'b1;
      drive_idle();
      aw_cur = null;
      ar_cur = null;
      return;
    end
    in_reset = 1'b0;

    // Handshakes in the sampled cycle
    if (aw_cur != null && vif.master_cb.awready) begin
      aw_cur.addr_done   = 1'b1;
      aw_cur.t_addr_done = cycle;
      wr_by_id[aw_cur.id].push_back(aw_cur);
      foreach (callbacks[i]) callbacks[i].addr_accepted(aw_cur);
      aw_cur = null;
    end
    if (w_cur != null && wvalid_q && vif.master_cb.wready) begin
      if (w_cur.w_sent == 0) w_cur.t_w_first = cycle;
      wvalid_q = 1'b0;
      w_cur.w_sent++;
      if (w_cur.w_sent == w_cur.beats()) begin
        w_cur.t_w_done = cycle;
        w_cur          = null;
      end
    end
    if (ar_cur != null && vif.master_cb.arready) begin
      ar_cur.addr_done   = 1'b1;
      ar_cur.t_addr_done = cycle;
      rd_by_id[ar_cur.id].push_back(ar_cur);
      foreach (callbacks[i]) callbacks[i].addr_accepted(ar_cur);
      ar_cur = null;
    end
    if (bready_q && vif.master_cb.bvalid) take_b(vif.master_cb.bid, vif.master_cb.bresp);
    if (rready_q && vif.master_cb.rvalid)
      take_r(vif.master_cb.rid, vif.master_cb.rdata, vif.master_cb.rresp, vif.master_cb.rlast);

    drive_aw();
    drive_w();
    drive_ar();
    bready_q = rng.percent(bready_percent);
    rready_q = rng.percent(rready_percent);
    vif.master_cb.bready <= bready_q;
    vif.master_cb.rready <= rready_q;
  endfunction

  // ==========================================================================
  // Address channels
  // ==========================================================================
  local function bit aw_may_start(tdmc_axi_txn txn);
    if (writes_inflight >= max_writes) return 1'b0;
    case (txn.wmode)
      W_WITH_AW:   return w_cur == null && w_queue.size() != 0 && w_queue[0] == txn;
      W_BEFORE_AW: return txn.w_started && cycle >= txn.t_w_valid + longint'(txn.wdelay);
      default:     return 1'b1;
    endcase
  endfunction

  local function void drive_aw();
    if (aw_cur == null && aw_queue.size() != 0 && aw_may_start(aw_queue[0]) &&
        !rng.percent(addr_gap_percent)) begin
      aw_cur              = aw_queue.pop_front();
      aw_cur.addr_sent    = 1'b1;
      aw_cur.t_addr_valid = cycle + 1;
      writes_inflight++;
      vif.master_cb.awid     <= aw_cur.id;
      vif.master_cb.awaddr   <= aw_cur.addr;
      vif.master_cb.awlen    <= aw_cur.len;
      vif.master_cb.awsize   <= aw_cur.size;
      vif.master_cb.awburst  <= aw_cur.burst;
      vif.master_cb.awlock   <= aw_cur.lock;
      vif.master_cb.awcache  <= aw_cur.cache;
      vif.master_cb.awprot   <= aw_cur.prot;
      vif.master_cb.awqos    <= aw_cur.qos;
      vif.master_cb.awregion <= aw_cur.region;
    end
    vif.master_cb.awvalid <= aw_cur != null;
  endfunction

  local function bit ar_may_start(tdmc_axi_txn txn);
    if (reads_inflight >= max_reads) return 1'b0;
    if (txn.source != null && !txn.source.addr_sent) return 1'b0;
    return 1'b1;
  endfunction

  local function void drive_ar();
    if (ar_cur == null && ar_queue.size() != 0 && ar_may_start(ar_queue[0]) &&
        !rng.percent(addr_gap_percent)) begin
      ar_cur              = ar_queue.pop_front();
      ar_cur.addr_sent    = 1'b1;
      ar_cur.t_addr_valid = cycle + 1;
      reads_inflight++;
      vif.master_cb.arid     <= ar_cur.id;
      vif.master_cb.araddr   <= ar_cur.addr;
      vif.master_cb.arlen    <= ar_cur.len;
      vif.master_cb.arsize   <= ar_cur.size;
      vif.master_cb.arburst  <= ar_cur.burst;
      vif.master_cb.arlock   <= ar_cur.lock;
      vif.master_cb.arcache  <= ar_cur.cache;
      vif.master_cb.arprot   <= ar_cur.prot;
      vif.master_cb.arqos    <= ar_cur.qos;
      vif.master_cb.arregion <= ar_cur.region;
    end
    vif.master_cb.arvalid <= ar_cur != null;
  endfunction

  // ==========================================================================
  // Write data
  // ==========================================================================
  local function bit w_may_start(tdmc_axi_txn txn);
    case (txn.wmode)
      W_AFTER_AW:   return txn.addr_done && cycle >= txn.t_addr_done + longint'(txn.wdelay);
      W_WITH_AW:    return txn.addr_sent;
      W_BEFORE_AW:  return 1'b1;
      W_AFTER_READ: begin
        if (!txn.addr_done || !txn.source.done) return 1'b0;
        fill_copy(txn);
        return 1'b1;
      end
      default:      return 1'b0;
    endcase
  endfunction

  local function void fill_copy(tdmc_axi_txn txn);
    byte unsigned values[$];
    txn.source.get_bytes(values);
    txn.set_bytes(values);
  endfunction

  local function void drive_w();
    // A presented beat stays until accepted
    if (wvalid_q && w_cur != null) begin
      vif.master_cb.wvalid <= 1'b1;
      return;
    end
    if (w_cur == null && w_queue.size() != 0) begin
      tdmc_axi_txn head = w_queue[0];
      if (head.wmode == W_AFTER_READ && head.source.aborted) begin
        void'(w_queue.pop_front());
        abort(head);
      end else if (w_may_start(head)) begin
        w_cur = w_queue.pop_front();
        if (!w_cur.w_started) begin
          w_cur.w_started = 1'b1;
          w_cur.t_w_valid = cycle + 1;
        end
      end
    end
    wvalid_q = w_cur != null && !rng.percent(w_gap_percent);
    if (wvalid_q) begin
      vif.master_cb.wdata <= w_cur.data[w_cur.w_sent];
      vif.master_cb.wstrb <= w_cur.strb[w_cur.w_sent];
      vif.master_cb.wlast <= w_cur.w_sent == w_cur.beats() - 1;
    end
    vif.master_cb.wvalid <= wvalid_q;
  endfunction

  // ==========================================================================
  // Responses
  // ==========================================================================
  local function void take_b(bit [tdmc_pkg::AXI_ID_W-1:0] id, bit [1:0] resp);
    tdmc_axi_txn txn;
    if (wr_by_id[id].size() == 0) begin
      error($sformatf("B for ID %0d with no write outstanding", id));
      return;
    end
    txn = wr_by_id[id].pop_front();
    if (txn.w_sent != txn.beats())
      error($sformatf("B for %s after %0d of %0d W beats", txn.sprint(), txn.w_sent, txn.beats()));
    txn.resp[0]      = resp;
    txn.t_first_resp = cycle;
    writes_inflight--;
    finish(txn);
  endfunction

  local function void take_r(bit [tdmc_pkg::AXI_ID_W-1:0] id, logic [tdmc_pkg::AXI_DATA_W-1:0] data,
                             bit [1:0] resp, bit last);
    tdmc_axi_txn txn;
    int          n;
    if (rd_by_id[id].size() == 0) begin
      error($sformatf("R for ID %0d with no read outstanding", id));
      return;
    end
    txn = rd_by_id[id][0];
    n   = txn.r_received;
    if (n == 0) txn.t_first_resp = cycle;
    txn.data[n] = data;
    txn.resp[n] = resp;
    txn.r_received++;
    if (last != (txn.r_received == txn.beats()))
      error($sformatf("RLAST %0d on beat %0d of %s", last, n, txn.sprint()));
    if (last || txn.r_received == txn.beats()) begin
      void'(rd_by_id[id].pop_front());
      reads_inflight--;
      finish(txn);
    end
  endfunction

  local function void finish(tdmc_axi_txn txn);
    txn.done   = 1'b1;
    txn.t_done = cycle;
    if (keep_completed) void'(completed.try_put(txn));
    foreach (callbacks[i]) callbacks[i].completed(txn);
  endfunction

  local function void abort(tdmc_axi_txn txn);
    if (txn.aborted || txn.done) return;
    txn.aborted = 1'b1;
    txn.t_done  = cycle;
    if (keep_completed) void'(completed.try_put(txn));
    foreach (callbacks[i]) callbacks[i].completed(txn);
  endfunction

  // Transactions the port has seen are dropped; the rest stay queued
  local function void abort_inflight();
    tdmc_axi_txn waiting[$];
    if (aw_cur != null) abort(aw_cur);
    if (ar_cur != null) abort(ar_cur);
    for (int i = 0; i < AXI_IDS; i++) begin
      for (int k = 0; k < wr_by_id[i].size(); k++) abort(wr_by_id[i][k]);
      for (int k = 0; k < rd_by_id[i].size(); k++) abort(rd_by_id[i][k]);
      wr_by_id[i].delete();
      rd_by_id[i].delete();
    end
    foreach (w_queue[i]) begin
      if (w_queue[i].aborted) continue;
      if (w_queue[i].addr_sent || w_queue[i].w_started) abort(w_queue[i]);
      else waiting.push_back(w_queue[i]);
    end
    if (w_cur != null && !w_cur.aborted) abort(w_cur);
    w_queue = waiting;
    waiting.delete();
    foreach (aw_queue[i]) if (!aw_queue[i].aborted) waiting.push_back(aw_queue[i]);
    aw_queue        = waiting;
    w_cur           = null;
    reads_inflight  = 0;
    writes_inflight = 0;
  endfunction

endclass
