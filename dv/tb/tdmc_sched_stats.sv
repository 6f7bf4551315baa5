// ============================================================================
// tdmc_sched_stats.sv : scheduler batch and queue figures over a window
// ============================================================================

// One CAS batch from its first cycle to the cycle batch_end_valid names
class tdmc_sched_batch;

  longint   first;
  longint   last;
  bit       ended;
  bit       write;
  bit       rank;
  bit       announced;
  int       cause;
  longint   cas;
  longint   start_entries;
  longint   start_ready;
  longint   start_hits;

endclass

class tdmc_sched_stats;

  localparam int     PAIRS      = 4;
  localparam int     CAUSES     = 13;
  localparam int     HIST_BINS  = 8;
  localparam int     PICK_DELAY = 1;
  localparam int     BANKS      = tdmc_pkg::NUM_BANKS;
  localparam longint NEVER      = -(longint'(1) << 40);

  typedef enum int {
    IDLE_EMPTY_QUEUE,
    IDLE_NO_ENTRY,
    IDLE_NO_HIT,
    IDLE_HELD,
    IDLE_LEGAL
  } idle_reason_e;

  localparam int IDLE_REASONS = 5;

  // Queue state of one cycle, kept for the pick delay
  typedef struct {
    bit     valid;
    bit     write;
    bit     rank;
    int     queued;
    int     ready;
    int     hits;
    int     legal;
  } pick_state_t;

  local static tdmc_sched_stats only;

  // Set by the bound monitor module
  bit                   bound;
  bit                   owners_bound;

  // Window
  bit                   window_open;
  longint               window_start;
  longint               window_end;

  // Urgent entries summed over the cycles out of reset, always on
  longint               urgent_cycles;

  // Batch tracking, always on
  tdmc_sched_batch      batches [$];
  bit                   have_state;
  bit                   last_write;
  bit                   last_rank;
  bit                   last_next_write;
  bit                   last_next_rank;
  bit                   end_seen;
  pick_state_t          history [PICK_DELAY + 1];

  // Figures of the window
  longint               cycles;
  longint               cas_count;
  longint               cas_outside;
  longint               cas_not_legal;
  longint               act_count;
  longint               pre_count;
  longint               batch_count     [PAIRS];
  longint               batch_cas       [PAIRS];
  longint               batch_cycles    [PAIRS];
  longint               histogram       [HIST_BINS];
  longint               causes          [CAUSES];
  longint               announced;
  longint               start_entries   [PAIRS];
  longint               start_ready     [PAIRS];
  longint               start_hits      [PAIRS];
  longint               starts          [PAIRS];
  longint               start_cur_sum;
  longint               start_next_sum;
  longint               start_other_sum;
  longint               start_samples;
  longint               queue_cur;
  longint               queue_next;
  longint               queue_other;
  longint               ready_cur;
  longint               ready_next;
  longint               hits_cur;
  longint               legal_cur;
  longint               idle            [IDLE_REASONS][PAIRS];
  longint               owned_cur;
  longint               owned_next;
  longint               owned_other;
  longint               owned_held;

  static function tdmc_sched_stats get();
    if (only == null) only = new();
    return only;
  endfunction

  function new();
    clear();
  endfunction

  function void add_urgent(longint count);
    urgent_cycles += count;
  endfunction

  // ==========================================================================
  // Window
  // ==========================================================================
  function void clear();
    cycles          = 0;
    cas_count       = 0;
    cas_outside     = 0;
    cas_not_legal   = 0;
    act_count       = 0;
    pre_count       = 0;
    announced       = 0;
    start_cur_sum   = 0;
    start_next_sum  = 0;
    start_other_sum = 0;
    start_samples   = 0;
    queue_cur       = 0;
    queue_next      = 0;
    queue_other     = 0;
    ready_cur       = 0;
    ready_next      = 0;
    hits_cur        = 0;
    legal_cur       = 0;
    owned_cur       = 0;
    owned_next      = 0;
    owned_other     = 0;
    owned_held      = 0;
    foreach (batch_count[p]) begin
      batch_count[p]   = 0;
      batch_cas[p]     = 0;
      batch_cycles[p]  = 0;
      start_entries[p] = 0;
      start_ready[p]   = 0;
      start_hits[p]    = 0;
      starts[p]        = 0;
    end
    foreach (histogram[b]) histogram[b] = 0;
    foreach (causes[c]) causes[c] = 0;
    foreach (idle[r, p]) idle[r][p] = 0;
  endfunction

  // Cycles [start, finish) of the testbench cycle count
  function void open_window(longint start, longint finish);
    clear();
    window_start = start;
    window_end   = finish;
    window_open  = 1'b1;
  endfunction

  function bit in_window(longint cycle);
    return window_open && cycle >= window_start && cycle < window_end;
  endfunction

  static function int pair_of(bit write, bit rank);
    return 2 * int'(write) + int'(rank);
  endfunction

  static function string pair_name(int pair);
    return $sformatf("%s%0d", pair >= 2 ? "wr" : "rd", pair % 2);
  endfunction

  static function int hist_bin(longint cas);
    if (cas == 0) return 0;
    if (cas <= 4) return 1;
    if (cas <= 8) return 2;
    if (cas <= 16) return 3;
    if (cas <= 24) return 4;
    if (cas <= 32) return 5;
    if (cas <= 48) return 6;
    return 7;
  endfunction

  static function string hist_name(int bin);
    case (bin)
      0: return "0";
      1: return "1_4";
      2: return "5_8";
      3: return "9_16";
      4: return "17_24";
      5: return "25_32";
      6: return "33_48";
      default: return "49_up";
    endcase
  endfunction

  static function string idle_name(int reason);
    case (reason)
      IDLE_EMPTY_QUEUE: return "empty_queue";
      IDLE_NO_ENTRY:    return "no_ready_entry";
      IDLE_NO_HIT:      return "no_ready_hit";
      IDLE_HELD:        return "hits_held";
      default:          return "legal_not_issued";
    endcase
  endfunction

  static function string cause_name(int cause);
    tdmc_pkg::batch_end_e value = tdmc_pkg::batch_end_e'(cause);
    string name = value.name();
    if (name.len() > 10) name = name.substr(10, name.len() - 1);
    return name.tolower();
  endfunction

  // ==========================================================================
  // Sampling, once a clk cycle
  // ==========================================================================
  // The next CAS of each valid entry is a read or a write by its operation.
  // A partial write or scrub that still waits is counted as a read, because
  // the entry does not show whether its read CAS has issued.
  function void sample(longint cycle, bit reset_n, bit [63:0] valid, bit [63:0] in_cur, bit [63:0] in_next,
                       bit [63:0] cas_ready, bit [63:0] cur_legal, bit [63:0] entry_rank,
                       bit [63:0] entry_write, bit mode_write, bit cur_rank, bit next_write,
                       bit next_rank, bit batch_end_valid, int batch_end_cause, bit cas_valid,
                       bit cas_write, bit cas_rank, bit act_valid, bit pre_valid, bit [63:0] owner_valid,
                       bit [63:0] owner_hold,
                       bit [BANKS-1:0][tdmc_pkg::ENTRY_W-1:0] owner_idx);
    bit          counted = in_window(cycle);
    int          cur_pair = pair_of(mode_write, cur_rank);
    int          next_pair = pair_of(next_write, next_rank);
    pick_state_t state;
    pick_state_t picked;

    if (!reset_n) begin
      batches.delete();
      have_state = 1'b0;
      end_seen   = 1'b0;
      foreach (history[d]) history[d].valid = 1'b0;
      return;
    end

    // Batch start
    if (!have_state || end_seen || mode_write != last_write || cur_rank != last_rank)
      start_batch(cycle, mode_write, cur_rank, have_state && pair_of(last_next_write, last_next_rank) ==
                  cur_pair, valid, in_cur, cas_ready, entry_rank, entry_write, next_pair, counted);
    have_state      = 1'b1;
    last_write      = mode_write;
    last_rank       = cur_rank;
    last_next_write = next_write;
    last_next_rank  = next_rank;
    end_seen        = batch_end_valid;
    if (batch_end_valid && batches.size() != 0) begin
      batches[$].ended = 1'b1;
      batches[$].last  = cycle;
      batches[$].cause = batch_end_cause;
    end

    // Pick pipeline
    state.valid = 1'b1;
    state.write = mode_write;
    state.rank  = cur_rank;
    state.queued = $countones(valid);
    state.ready = $countones(in_cur & valid);
    state.hits  = $countones(in_cur & cas_ready & valid);
    state.legal = $countones(cur_legal & valid);
    for (int d = PICK_DELAY; d > 0; d--) history[d] = history[d-1];
    history[0] = state;
    picked = history[PICK_DELAY];

    // CAS
    if (cas_valid) attribute_cas(cycle, cas_write, cas_rank, counted);
    if (cas_valid && counted && picked.valid && picked.legal == 0) cas_not_legal++;
    close_batches(cycle);

    if (!counted) return;
    cycles++;
    if (act_valid) act_count++;
    if (pre_valid) pre_count++;

    // Cycle without a CAS, by the queue state the pick saw
    if (!cas_valid && picked.valid) begin
      int pair = pair_of(picked.write, picked.rank);
      if (picked.queued == 0) idle[IDLE_EMPTY_QUEUE][pair]++;
      else if (picked.ready == 0) idle[IDLE_NO_ENTRY][pair]++;
      else if (picked.hits == 0) idle[IDLE_NO_HIT][pair]++;
      else if (picked.legal == 0) idle[IDLE_HELD][pair]++;
      else idle[IDLE_LEGAL][pair]++;
    end

    // Queue composition
    begin
      longint counts[3];
      composition(valid, in_cur, in_next, entry_rank, entry_write, cur_pair, next_pair, counts);
      queue_cur   += counts[0];
      queue_next  += counts[1];
      queue_other += counts[2];
    end
    ready_cur  += $countones(in_cur & valid);
    ready_next += $countones(in_next & ~in_cur & valid);
    hits_cur   += $countones(in_cur & cas_ready & valid);
    legal_cur  += $countones(cur_legal & valid);

    // Bank owners
    if (owners_bound) begin
      for (int b = 0; b < BANKS; b++) begin
        int e;
        if (!owner_valid[b]) continue;
        e = int'(owner_idx[b]);
        if (owner_hold[b]) owned_held++;
        case (entry_class(e, in_cur, in_next, entry_rank, entry_write, cur_pair, next_pair))
          0: owned_cur++;
          1: owned_next++;
          default: owned_other++;
        endcase
      end
    end
  endfunction

  // 0 for the current pair, 1 for the announced next pair, 2 for any other
  static function int entry_class(int e, bit [63:0] in_cur, bit [63:0] in_next, bit [63:0] entry_rank,
                                  bit [63:0] entry_write, int cur_pair, int next_pair);
    int pair;
    if (in_cur[e]) return 0;
    if (in_next[e]) return 1;
    pair = pair_of(entry_write[e], entry_rank[e]);
    if (pair == cur_pair) return 0;
    if (pair == next_pair) return 1;
    return 2;
  endfunction

  static function void composition(bit [63:0] valid, bit [63:0] in_cur, bit [63:0] in_next,
                                   bit [63:0] entry_rank, bit [63:0] entry_write, int cur_pair,
                                   int next_pair, output longint counts[3]);
    counts = '{0, 0, 0};
    for (int e = 0; e < 64; e++)
      if (valid[e]) counts[entry_class(e, in_cur, in_next, entry_rank, entry_write, cur_pair, next_pair)]++;
  endfunction

  local function void start_batch(longint cycle, bit write, bit rank, bit was_announced, bit [63:0] valid,
                                  bit [63:0] in_cur, bit [63:0] cas_ready, bit [63:0] entry_rank,
                                  bit [63:0] entry_write, int next_pair, bit counted);
    tdmc_sched_batch batch = new();
    int              pair = pair_of(write, rank);
    longint          counts[3];
    if (batches.size() != 0 && !batches[$].ended) begin
      batches[$].ended = 1'b1;
      batches[$].last  = cycle - 1;
      batches[$].cause = int'(tdmc_pkg::BATCH_END_NONE);
    end
    batch.first         = cycle;
    batch.last          = NEVER;
    batch.write         = write;
    batch.rank          = rank;
    batch.announced     = was_announced;
    batch.cas           = 0;
    batch.start_entries = 0;
    for (int e = 0; e < 64; e++)
      if (valid[e] && entry_write[e] == write && entry_rank[e] == rank) batch.start_entries++;
    batch.start_ready = $countones(in_cur & valid);
    batch.start_hits  = $countones(in_cur & cas_ready & valid);
    batches.push_back(batch);
    if (!counted) return;
    composition(valid, in_cur, '0, entry_rank, entry_write, pair, next_pair, counts);
    start_cur_sum   += counts[0];
    start_next_sum  += counts[1];
    start_other_sum += counts[2];
    start_samples++;
  endfunction

  // A CAS is on cas_q PICK_DELAY cycles after the cycle in which it was
  // picked, and belongs to the batch of that cycle. A CAS picked in the
  // cycle a batch ends may already belong to the batch that follows.
  local function void attribute_cas(longint cycle, bit write, bit rank, bit counted);
    longint pick = cycle - longint'(PICK_DELAY);
    bit     found = 1'b0;
    if (counted) cas_count++;
    foreach (batches[i]) begin
      if (batches[i].first <= pick && (!batches[i].ended || pick <= batches[i].last)) begin
        if (batches[i].write == write && batches[i].rank == rank) begin
          batches[i].cas++;
          found = 1'b1;
        end else if (batches[i].ended && pick == batches[i].last && i + 1 < batches.size() &&
                     batches[i+1].write == write && batches[i+1].rank == rank) begin
          batches[i+1].cas++;
          found = 1'b1;
        end
        break;
      end
    end
    if (!found && counted) cas_outside++;
  endfunction

  // A batch is complete once no CAS picked inside it can still appear
  local function void close_batches(longint cycle);
    while (batches.size() != 0 && batches[0].ended && batches[0].last + longint'(PICK_DELAY) <= cycle) begin
      tdmc_sched_batch batch = batches.pop_front();
      int              pair  = pair_of(batch.write, batch.rank);
      if (!in_window(batch.last)) continue;
      batch_count[pair]++;
      batch_cas[pair]    += batch.cas;
      batch_cycles[pair] += batch.last - batch.first + 1;
      histogram[hist_bin(batch.cas)]++;
      causes[batch.cause]++;
      if (batch.announced) announced++;
      starts[pair]++;
      start_entries[pair] += batch.start_entries;
      start_ready[pair]   += batch.start_ready;
      start_hits[pair]    += batch.start_hits;
    end
  endfunction

  // ==========================================================================
  // Report
  // ==========================================================================
  // Every line is "SCHEDMON <window>.<figure> <value>". Returns 0 when no
  // monitor is bound to the scheduler, so that no figure is printed.
  function bit report(string label);
    string  key = window_key(label);
    longint total_batches = 0;
    longint total_cas = 0;
    longint total_cycles = 0;
    longint idle_total;
    if (!bound) begin
      $display("SCHEDMON %s.bound 0", key);
      return 1'b0;
    end
    foreach (batch_count[p]) begin
      total_batches += batch_count[p];
      total_cas     += batch_cas[p];
      total_cycles  += batch_cycles[p];
    end
    line(key, "cycles", $sformatf("%0d", cycles));
    line(key, "cas", $sformatf("%0d", cas_count));
    line(key, "cas_outside_batch", $sformatf("%0d", cas_outside));
    line(key, "cas_not_legal", $sformatf("%0d", cas_not_legal));
    line(key, "act", $sformatf("%0d", act_count));
    line(key, "pre", $sformatf("%0d", pre_count));

    // Batches
    line(key, "batches", $sformatf("%0d", total_batches));
    line(key, "batch_cas_mean", mean(total_cas, total_batches));
    line(key, "batch_cycles_mean", mean(total_cycles, total_batches));
    for (int p = 0; p < PAIRS; p++) begin
      line(key, {"batches_", pair_name(p)}, $sformatf("%0d", batch_count[p]));
      line(key, {"batch_cas_mean_", pair_name(p)}, mean(batch_cas[p], batch_count[p]));
    end
    for (int b = 0; b < HIST_BINS; b++) line(key, {"batch_hist_", hist_name(b)}, $sformatf("%0d", histogram[b]));
    for (int c = 0; c < CAUSES; c++) line(key, {"end_", cause_name(c)}, $sformatf("%0d", causes[c]));
    line(key, "batch_announced", $sformatf("%0d", announced));
    line(key, "batch_renamed", $sformatf("%0d", total_batches - announced));

    // Queue over the window and at batch starts
    line(key, "queue_cur_mean", mean(queue_cur, cycles));
    line(key, "queue_next_mean", mean(queue_next, cycles));
    line(key, "queue_other_mean", mean(queue_other, cycles));
    line(key, "ready_cur_mean", mean(ready_cur, cycles));
    line(key, "ready_next_mean", mean(ready_next, cycles));
    line(key, "hits_cur_mean", mean(hits_cur, cycles));
    line(key, "legal_cur_mean", mean(legal_cur, cycles));
    line(key, "start_queue_cur_mean", mean(start_cur_sum, start_samples));
    line(key, "start_queue_next_mean", mean(start_next_sum, start_samples));
    line(key, "start_queue_other_mean", mean(start_other_sum, start_samples));
    for (int p = 0; p < PAIRS; p++) begin
      line(key, {"start_entries_mean_", pair_name(p)}, mean(start_entries[p], starts[p]));
      line(key, {"start_ready_mean_", pair_name(p)}, mean(start_ready[p], starts[p]));
      line(key, {"start_hits_mean_", pair_name(p)}, mean(start_hits[p], starts[p]));
    end

    // Cycles without a CAS
    for (int r = 0; r < IDLE_REASONS; r++) begin
      idle_total = 0;
      for (int p = 0; p < PAIRS; p++) idle_total += idle[r][p];
      line(key, {"nocas_", idle_name(r)}, $sformatf("%0d", idle_total));
      for (int p = 0; p < PAIRS; p++)
        line(key, {"nocas_", idle_name(r), "_", pair_name(p)}, $sformatf("%0d", idle[r][p]));
    end

    // Bank owners
    if (owners_bound) begin
      line(key, "owned_cur_mean", mean(owned_cur, cycles));
      line(key, "owned_next_mean", mean(owned_next, cycles));
      line(key, "owned_other_mean", mean(owned_other, cycles));
      line(key, "owned_held_mean", mean(owned_held, cycles));
    end
    window_open = 1'b0;
    return 1'b1;
  endfunction

  // "perf_stream  8 Gb" becomes perf_stream_8gb
  static function string window_key(string label);
    string key = "";
    bit    gap = 1'b0;
    for (int i = 0; i < label.len(); i++) begin
      byte c = label[i];
      if (c == " ") gap = 1'b1;
      else begin
        if (gap && key.len() != 0 && !(c inside {["A":"Z"]})) key = {key, "_"};
        key = {key, string'(c)};
        gap = 1'b0;
      end
    end
    return key.tolower();
  endfunction

  static function string mean(longint sum, longint count);
    if (count == 0) return "none";
    return $sformatf("%0.2f", real'(sum) / real'(count));
  endfunction

  static function void line(string key, string name, string value);
    $display("SCHEDMON %s.%s %s", key, name, value);
  endfunction

endclass
