// ============================================================================
// tdmc_ref_pkg.sv : transaction-level reference model and scoreboard
// ============================================================================
package tdmc_ref_pkg;
  import tdmc_model_pkg::*;
  import tdmc_tb_pkg::*;
  import tdmc_fw_pkg::*;
  import tdmc_ref_codec_pkg::*;

  localparam longint FOREVER_CYCLE = 64'h3fff_ffff_ffff_ffff;
  localparam longint BEFORE_TIME   = -64'h3fff_ffff_ffff_ffff;
  localparam bit [1:0] OKAY   = 2'b00;
  localparam bit [1:0] EXOKAY = 2'b01;
  localparam bit [1:0] SLVERR = 2'b10;
  localparam bit [1:0] DECERR = 2'b11;

  // Admission of a request lies between its address handshake and its last
  // response; the window is widened by this many cycles on each side
  localparam longint SLACK = 2;

  function automatic longint line_of(bit [35:0] address);
    return longint'({28'd0, address}) >> 6;
  endfunction

  // ==========================================================================
  // One write line as seen by the model
  // ==========================================================================
  class tdmc_ref_write;
    tdmc_axi_txn txn;
    longint      line;
    int          beat;
    longint      start;
    longint      finish;
    int          performed;
    bit          frozen;
    bit [63:0]   mask;
    bit [511:0]  data;

    // A FIXED burst is one line request a beat, so each beat is its own
    // write and its intermediate values can be read
    function new(tdmc_axi_txn txn, longint line, int beat = -1);
      this.txn  = txn;
      this.line = line;
      this.beat = beat;
      start     = txn.t_addr_done - SLACK;
      finish    = FOREVER_CYCLE;
      performed = -1;
      refresh();
    endfunction

    // Beats are applied in order, so the last FIXED beat wins
    function void refresh();
      if (frozen) return;
      mask = '0;
      data = '0;
      for (int n = 0; n < txn.beats(); n++) begin
        bit [35:0] address = txn.beat_addr(n);
        int        lower;
        int        upper;
        if (line_of(address) != line || (beat >= 0 && n != beat)) continue;
        txn.lanes(n, lower, upper);
        for (int k = lower; k <= upper; k++) begin
          int offset = int'(address[5]) * 32 + k;
          if (!txn.strb[n][k]) continue;
          mask[offset]          = 1'b1;
          data[offset*8+:8]     = txn.data[n][k*8+:8];
        end
      end
    endfunction

    function bit partial();
      return mask != '0 && mask != '1;
    endfunction
  endclass

  // ==========================================================================
  // One line: its first content and the writes that may still matter
  // ==========================================================================
  class tdmc_ref_line;
    longint        line;
    bit [575:0]    base_stored;
    longint        base_time;
    tdmc_ref_write writes[$];
    tdmc_ref_write history[$];

    function new(longint line);
      this.line = line;
      base_time = BEFORE_TIME;
    endfunction
  endclass

  // ==========================================================================
  // Reference model
  // ==========================================================================
  class tdmc_ref_model extends tdmc_axi_callback;

    tdmc_tb_env    env;
    tdmc_fw_config cfg;

    tdmc_ref_line  lines[longint];
    longint        read_start[int];

    // Results
    int            checked;
    int            mismatches;
    int            aborted;
    int            completed_count;
    int            report_limit = 20;
    longint        lat_min[4];
    longint        lat_max[4];
    longint        lat_sum[4];
    int            lat_count[4];
    bit            record_latency = 1'b1;

    function new(tdmc_tb_env env, tdmc_fw_config cfg);
      super.new();
      this.env = env;
      this.cfg = cfg;
      for (int p = 0; p < 4; p++) begin
        env.axi[p].callbacks.push_back(this);
        lat_min[p]   = FOREVER_CYCLE;
        lat_max[p]   = 0;
        lat_sum[p]   = 0;
        lat_count[p] = 0;
      end
    endfunction

    function void mismatch(string text);
      mismatches++;
      if (mismatches <= report_limit) $display("[%0t] REF MISMATCH: %s", $time, text);
    endfunction

    // ========================================================================
    // Response rules
    // ========================================================================
    function bit in_capacity(longint line);
      return line < cfg.capacity_lines();
    endfunction

    function bit offline(longint line);
      int rank, bg, ba, row, col;
      cfg.map_line(line, rank, bg, ba, row, col);
      return cfg.rank_offline[rank];
    endfunction

    // INCR crossing 4 KB, WRAP length or alignment
    static function bit burst_legal(tdmc_axi_txn txn);
      longint first = longint'(txn.addr);
      longint bytes = longint'(1) << txn.size;
      longint last;
      case (txn.burst)
        2'd1: begin
          last = (first & ~(bytes - 1)) + bytes * txn.beats() - 1;
          return (last >> 12) == (first >> 12);
        end
        2'd2: return txn.beats() inside {2, 4, 8, 16} && (first % bytes) == 0;
        default: return 1'b1;
      endcase
    endfunction

    static function bit exclusive_legal(tdmc_axi_txn txn);
      longint total = (longint'(1) << txn.size) * txn.beats();
      if (!txn.lock) return 1'b0;
      if (txn.beats() > 16 || total > 128) return 1'b0;
      if ((total & (total - 1)) != 0) return 1'b0;
      return (longint'(txn.addr) % total) == 0;
    endfunction

    // ========================================================================
    // Lines
    // ========================================================================
    function tdmc_ref_line get_line(longint line);
      if (!lines.exists(line)) begin
        tdmc_ref_line entry = new(line);
        int rank, bg, ba, row, col;
        cfg.map_line(line, rank, bg, ba, row, col);
        for (int b = 0; b < 8; b++)
          entry.base_stored[b*72+:72] =
              env.dram.fill_word(tdmc_ddr4_rank_model::key(rank, bg, ba, row, col + b));
        lines[line] = entry;
      end
      return lines[line];
    endfunction

    function line_result_t base_read(tdmc_ref_line entry);
      int index, mode;
      bit anti;
      cfg.region_of(entry.line, index, anti, mode);
      return read_line(mode, anti, entry.base_stored, cfg.rd_dbi);
    endfunction

    // A write can be the last one admitted before a read admitted in
    // [start, finish] when nothing performed surely lies between them
    function bit candidate(tdmc_ref_line entry, tdmc_ref_write rec, int offset, longint start,
                           longint finish, tdmc_ref_write self = null);
      if (rec == self || rec.performed == 0 || !rec.mask[offset]) return 1'b0;
      if (rec.start > finish) return 1'b0;
      foreach (entry.writes[i]) begin
        tdmc_ref_write other = entry.writes[i];
        if (other == rec || other == self || other.performed != 1 || !other.mask[offset]) continue;
        if (other.start > rec.finish && other.finish < start) return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit base_candidate(tdmc_ref_line entry, int offset, longint start,
                                tdmc_ref_write self = null);
      foreach (entry.writes[i]) begin
        tdmc_ref_write other = entry.writes[i];
        if (other == self || other.performed != 1 || !other.mask[offset]) continue;
        if (other.start > entry.base_time && other.finish < start) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Good values a byte may read, and whether a bad base may show through
    function void byte_options(tdmc_ref_line entry, int offset, longint start, longint finish,
                               ref byte unsigned values[$], output bit bad_possible,
                               input tdmc_ref_write self = null);
      line_result_t base = base_read(entry);
      values.delete();
      bad_possible = 1'b0;
      foreach (entry.writes[i]) begin
        entry.writes[i].refresh();
        if (candidate(entry, entry.writes[i], offset, start, finish, self))
          values.push_back(entry.writes[i].data[offset*8+:8]);
      end
      if (base_candidate(entry, offset, start, self)) begin
        if (base.status >= ST_UNCORR) bad_possible = 1'b1;
        else values.push_back(base.data[offset*8+:8]);
      end
    endfunction

    // ========================================================================
    // Callbacks from the masters
    // ========================================================================
    virtual function void addr_accepted(tdmc_axi_txn txn);
      if (txn.kind == AXI_READ) begin
        read_start[txn.serial] = txn.t_addr_done - SLACK;
        return;
      end
      if (!burst_legal(txn)) return;
      for (int n = 0; n < txn.beats(); n++) begin
        longint        line = line_of(txn.beat_addr(n));
        tdmc_ref_line  entry;
        tdmc_ref_write rec;
        bit            seen = 1'b0;
        if (!in_capacity(line)) continue;
        entry = get_line(line);
        foreach (entry.writes[i]) if (entry.writes[i].txn == txn && txn.burst != AXI_FIXED) seen = 1'b1;
        if (seen) continue;
        rec = new(txn, line, txn.burst == AXI_FIXED ? n : -1);
        if (rec.mask == '0 && txn.wmode != W_AFTER_READ) continue;
        entry.writes.push_back(rec);
        entry.history.push_back(rec);
      end
    endfunction

    virtual function void completed(tdmc_axi_txn txn);
      completed_count++;
      if (txn.kind == AXI_READ && read_start.exists(txn.serial)) read_start.delete(txn.serial);
      if (txn.aborted) begin
        aborted++;
        if (txn.kind == AXI_WRITE) abandon(txn);
        return;
      end
      checked++;
      if (txn.kind == AXI_WRITE) check_write(txn);
      else check_read(txn);
    endfunction

    // A write dropped by a core reset may or may not have reached memory
    function void abandon(tdmc_axi_txn txn);
      foreach (lines[line]) begin
        foreach (lines[line].writes[i]) begin
          if (lines[line].writes[i].txn == txn) begin
            lines[line].writes[i].finish = txn.t_done + SLACK;
            lines[line].writes[i].frozen = 1'b1;
          end
        end
      end
    endfunction

    function void writes_of(tdmc_axi_txn txn, ref tdmc_ref_write result[$]);
      result.delete();
      for (int n = 0; n < txn.beats(); n++) begin
        longint line = line_of(txn.beat_addr(n));
        if (!lines.exists(line)) continue;
        foreach (lines[line].writes[i]) begin
          bit seen = 1'b0;
          if (lines[line].writes[i].txn != txn) continue;
          foreach (result[k]) if (result[k] == lines[line].writes[i]) seen = 1'b1;
          if (!seen) result.push_back(lines[line].writes[i]);
        end
      end
    endfunction

    // ========================================================================
    // Write response
    // ========================================================================
    function void check_write(tdmc_axi_txn txn);
      tdmc_ref_write recs[$];
      bit            merge_bad[$];
      bit            merge_good[$];
      bit            decerr      = 1'b0;
      bit            sure_slverr = 1'b0;
      bit            may_slverr  = 1'b0;
      bit            exclusive   = exclusive_legal(txn);
      bit [1:0]      seen        = txn.resp[0];
      bit            ok;

      if (!burst_legal(txn)) begin
        if (seen != SLVERR) mismatch($sformatf("%s: B %0d, illegal burst expects SLVERR", txn.sprint(), seen));
        return;
      end

      // Lines beyond capacity and on offline ranks
      for (int n = 0; n < txn.beats(); n++) begin
        longint line = line_of(txn.beat_addr(n));
        if (txn.strb[n] == '0) continue;
        if (!in_capacity(line)) decerr = 1'b1;
        else if (offline(line)) sure_slverr = 1'b1;
      end

      // Partial lines whose merge read may be bad
      writes_of(txn, recs);
      foreach (recs[i]) begin
        tdmc_ref_line entry = lines[recs[i].line];
        recs[i].finish = txn.t_done + SLACK;
        recs[i].refresh();
        recs[i].frozen = 1'b1;
        merge_bad.push_back(1'b0);
        merge_good.push_back(1'b1);
        if (recs[i].partial()) begin
          bit all_good = 1'b1;
          for (int k = 0; k < 64; k++) begin
            byte unsigned values[$];
            bit           bad;
            byte_options(entry, k, recs[i].start, recs[i].finish, values, bad, recs[i]);
            if (bad) merge_bad[i] = 1'b1;
            if (values.size() == 0) all_good = 1'b0;
          end
          merge_good[i] = all_good;
          if (merge_bad[i]) may_slverr = 1'b1;
          if (!all_good) sure_slverr = 1'b1;
        end
      end

      if (decerr) ok = seen == DECERR;
      else if (sure_slverr) ok = seen == SLVERR;
      else if (exclusive) ok = seen == EXOKAY || seen == OKAY || (may_slverr && seen == SLVERR);
      else ok = seen == OKAY || (may_slverr && seen == SLVERR);
      if (!ok)
        mismatch($sformatf("%s: B %0d, expected %s", txn.sprint(), seen,
                           decerr ? "DECERR" : sure_slverr ? "SLVERR" :
                           exclusive ? "EXOKAY or OKAY" : may_slverr ? "OKAY or SLVERR" : "OKAY"));

      // Which lines took effect. A cancelled merge leaves the line as it was.
      foreach (recs[i]) begin
        int performed = 1;
        if (offline(recs[i].line)) performed = 0;
        else if (exclusive && seen != EXOKAY) performed = 0;
        else if (recs[i].partial() && seen == SLVERR && !merge_good[i]) performed = 0;
        else if (recs[i].partial() && seen == SLVERR && merge_bad[i]) performed = -1;
        recs[i].performed = performed;
        if (performed == 1 && recs[i].partial()) recode_base(lines[recs[i].line]);
      end
      prune(recs);
    endfunction

    // A performed merge rewrites the whole line, so the bytes it took from the
    // base are coded afresh. Recode a clean base, because an unwritten
    // anti-cell line in per-byte inversion reads clean with read DBI off and
    // contradicted with it on.
    function void recode_base(tdmc_ref_line entry);
      line_result_t base = base_read(entry);
      int           index, mode;
      bit           anti;
      if (base.status != ST_OK) return;
      cfg.region_of(entry.line, index, anti, mode);
      entry.base_stored = encode_line(mode, anti, base.data);
    endfunction

    // ========================================================================
    // Read data
    // ========================================================================
    function void check_read(tdmc_axi_txn txn);
      longint start  = txn.t_addr_done - SLACK;
      longint finish = txn.t_done + SLACK;
      bit     legal  = burst_legal(txn);
      bit     excl   = exclusive_legal(txn);

      if (record_latency && txn.t_first_resp >= 0) begin
        longint latency = txn.t_first_resp - txn.t_addr_valid;
        int     p       = txn.port;
        if (latency < lat_min[p]) lat_min[p] = latency;
        if (latency > lat_max[p]) lat_max[p] = latency;
        lat_sum[p] += latency;
        lat_count[p]++;
      end

      for (int n = 0; n < txn.beats(); n++) begin
        bit [35:0]    address = txn.beat_addr(n);
        longint       line    = line_of(address);
        bit [1:0]     seen    = txn.resp[n];
        string        where   = $sformatf("%s beat %0d (line 0x%0h)", txn.sprint(), n, line);
        tdmc_ref_line entry;
        bit           okay_possible = 1'b1;
        bit           bad_possible  = 1'b0;
        int           lower;
        int           upper;
        string        wrong = "";
        int           wrong_byte = 0;

        if (!legal) begin
          if (seen != SLVERR) mismatch($sformatf("%s: resp %0d, illegal burst expects SLVERR", where, seen));
          continue;
        end
        if (!in_capacity(line)) begin
          if (seen != DECERR) mismatch($sformatf("%s: resp %0d, expected DECERR", where, seen));
          continue;
        end
        if (offline(line)) begin
          if (seen != SLVERR) mismatch($sformatf("%s: resp %0d, expected SLVERR (rank offline)", where, seen));
          continue;
        end

        entry = get_line(line);
        txn.lanes(n, lower, upper);
        for (int k = 0; k < 64; k++) begin
          byte unsigned values[$];
          bit           bad;
          int           lane = k - int'(address[5]) * 32;
          byte_options(entry, k, start, finish, values, bad);
          if (bad) bad_possible = 1'b1;
          if (lane < lower || lane > upper) continue;
          if (values.size() == 0) okay_possible = 1'b0;
          else if (!(txn.data[n][lane*8+:8] inside {values})) begin
            okay_possible = 1'b0;
            if (wrong == "") wrong_byte = k;
            if (wrong == "")
              wrong = $sformatf("byte %0d read 0x%02h, legal values %p", k, txn.data[n][lane*8+:8],
                                values);
          end
        end

        if (seen == SLVERR && bad_possible) continue;
        if (seen == (excl ? EXOKAY : OKAY) && okay_possible) continue;
        if (seen == SLVERR) mismatch($sformatf("%s: SLVERR on a line that reads clean", where));
        else if (seen != (excl ? EXOKAY : OKAY))
          mismatch($sformatf("%s: resp %0d, expected %s", where, seen,
                             bad_possible ? "SLVERR" : excl ? "EXOKAY" : "OKAY"));
        else if (wrong != "") begin
          mismatch($sformatf("%s: %s", where, wrong));
          if (mismatches <= report_limit) dump_history(entry, wrong_byte);
        end
        else mismatch($sformatf("%s: OKAY on a line that can only read uncorrectable", where));
      end
    endfunction

    // Every write the line has seen that touched the byte
    function void dump_history(tdmc_ref_line entry, int offset);
      line_result_t base = base_read(entry);
      $display("  line 0x%0h byte %0d base 0x%02h (%s) since %0d", entry.line, offset,
               base.data[offset*8+:8], status_name(base.status), entry.base_time);
      foreach (entry.history[i]) begin
        tdmc_ref_write rec = entry.history[i];
        if (!rec.mask[offset]) continue;
        $display("  %s%s: 0x%02h admitted in [%0d, %0d], performed %0d", rec.txn.sprint(),
                 rec.partial() ? " partial" : "", rec.data[offset*8+:8], rec.start, rec.finish,
                 rec.performed);
      end
    endfunction

    // ========================================================================
    // Housekeeping
    // ========================================================================
    function longint oldest_read();
      longint result = env.cycle() - SLACK;
      foreach (read_start[serial]) if (read_start[serial] < result) result = read_start[serial];
      return result;
    endfunction

    // Drop writes that every present and future read sees overwritten. A
    // response visits only the lines of its own write, because walking every
    // line each time grows with the square of the lines touched.
    function void prune_line(longint line, longint horizon);
      tdmc_ref_write keep[$];
      foreach (lines[line].writes[i]) begin
        tdmc_ref_write rec  = lines[line].writes[i];
        bit            gone = 1'b0;
        foreach (lines[line].writes[k]) begin
          tdmc_ref_write other = lines[line].writes[k];
          if (other == rec || other.performed != 1) continue;
          if ((rec.mask & ~other.mask) == '0 && other.start > rec.finish && other.finish < horizon)
            gone = 1'b1;
        end
        if (!gone) keep.push_back(rec);
      end
      lines[line].writes = keep;
    endfunction

    function void prune(tdmc_ref_write recs[$]);
      longint horizon = oldest_read();
      foreach (recs[r]) prune_line(recs[r].line, horizon);
    endfunction

    function void prune_all();
      longint horizon = oldest_read();
      foreach (lines[line]) prune_line(line, horizon);
    endfunction

    // A core reset empties the queue, so a write answered at admission may
    // never have reached the cells
    function void core_reset();
      foreach (lines[line]) begin
        foreach (lines[line].writes[i]) begin
          if (lines[line].writes[i].performed == 1) lines[line].writes[i].performed = -1;
          lines[line].writes[i].frozen = 1'b1;
          if (lines[line].writes[i].finish == FOREVER_CYCLE)
            lines[line].writes[i].finish = env.cycle() + SLACK;
        end
      end
    endfunction

    // ========================================================================
    // Settled content and stored bits
    // ========================================================================
    // Returns 1 when every byte of the line has one possible value now, with
    // the data and the stored bits its encoding gives
    function bit settled(longint line, output bit [511:0] data, output bit [575:0] stored,
                         output int status);
      tdmc_ref_line entry = get_line(line);
      line_result_t base  = base_read(entry);
      bit           any_write = 1'b0;
      longint       now   = env.cycle() + SLACK;
      int           index, mode;
      bit           anti;
      cfg.region_of(line, index, anti, mode);
      data   = '0;
      status = ST_OK;
      foreach (entry.writes[i]) if (entry.writes[i].performed == -1) return 1'b0;
      for (int k = 0; k < 64; k++) begin
        byte unsigned values[$];
        bit           bad;
        int           from_write = 0;
        byte_options(entry, k, now, now, values, bad);
        foreach (entry.writes[i]) if (candidate(entry, entry.writes[i], k, now, now)) from_write++;
        if (from_write != 0) any_write = 1'b1;
        if (bad && values.size() == 0) status = base.status;
        else if (values.size() != 1 || bad) return 1'b0;
        else data[k*8+:8] = values[0];
      end
      if (any_write) begin
        if (status != ST_OK) return 1'b0;
        stored = encode_line(mode, anti, data);
      end else begin
        stored = entry.base_stored;
        status = base.status;
        data   = base.data;
      end
      return 1'b1;
    endfunction

    function bit [575:0] dram_line(longint line);
      bit [575:0] result;
      int rank, bg, ba, row, col;
      cfg.map_line(line, rank, bg, ba, row, col);
      for (int b = 0; b < 8; b++) result[b*72+:72] = env.dram.peek(rank, bg, ba, row, col + b);
      return result;
    endfunction

    // Compares the rank model's cells with the encoding of every settled line
    function int check_stored_lines();
      int checked_lines = 0;
      prune_all();
      foreach (lines[line]) begin
        bit [511:0] data;
        bit [575:0] stored;
        bit [575:0] actual;
        int         status;
        if (lines[line].writes.size() == 0) continue;
        if (!in_capacity(line) || offline(line)) continue;
        if (!settled(line, data, stored, status)) continue;
        actual = dram_line(line);
        checked_lines++;
        if (actual != stored) begin
          for (int b = 0; b < 8; b++) begin
            if (actual[b*72+:72] != stored[b*72+:72]) begin
              mismatch($sformatf("line 0x%0h beat %0d stored 0x%018h, expected 0x%018h", line, b,
                                 actual[b*72+:72], stored[b*72+:72]));
              if (mismatches <= report_limit) dump_history(lines[line], b * 8);
              break;
            end
          end
        end
      end
      return checked_lines;
    endfunction

    // ========================================================================
    // Injected flips
    // ========================================================================
    // The line must be settled. The model keeps the flipped cells as the
    // line's new base, so later reads and merges are predicted from them.
    function bit inject_flip(longint line, int beat, int bit_index);
      bit [511:0] data;
      bit [575:0] stored;
      int         status;
      int rank, bg, ba, row, col;
      tdmc_ref_line entry = get_line(line);
      if (!settled(line, data, stored, status)) begin
        mismatch($sformatf("flip injected into line 0x%0h whose content is not settled", line));
        return 1'b0;
      end
      cfg.map_line(line, rank, bg, ba, row, col);
      env.dram.flip_bit(rank, bg, ba, row, col + beat, bit_index);
      stored[beat*72+bit_index] = ~stored[beat*72+bit_index];
      entry.base_stored = stored;
      entry.base_time   = env.cycle() + SLACK;
      entry.writes.delete();
      return 1'b1;
    endfunction

    // A line has landed when its content is settled and the cells hold the
    // encoding of it
    function bit landed(longint line);
      bit [511:0] data;
      bit [575:0] stored;
      int         status;
      if (!settled(line, data, stored, status)) return 1'b0;
      return dram_line(line) == stored;
    endfunction

    // A scrub rewrites a corrected line with no write since its flip. When the
    // cells hold the encoding of the corrected data, they become the base.
    function bit adopt_scrub(longint line);
      tdmc_ref_line entry = get_line(line);
      line_result_t base  = base_read(entry);
      bit [575:0]   cells = dram_line(line);
      int           index, mode;
      bit           anti;
      if (base.status != ST_CORRECTED) return 1'b0;
      foreach (entry.writes[i]) if (entry.writes[i].performed != 0) return 1'b0;
      cfg.region_of(line, index, anti, mode);
      if (cells != encode_line(mode, anti, base.data)) return 1'b0;
      entry.base_stored = cells;
      entry.base_time   = env.cycle() + SLACK;
      return 1'b1;
    endfunction

    // Asymmetric retention flips into a landed line, with the flipped cells
    // kept as the line's new base
    function bit inject_retention(longint line, real weak_rate, real strong_ratio,
                                  output int charged, output int flips);
      tdmc_ref_line entry = get_line(line);
      int rank, bg, ba, row, col;
      charged = 0;
      flips   = 0;
      if (!landed(line)) begin
        mismatch($sformatf("retention flips into line 0x%0h whose cells are not settled", line));
        return 1'b0;
      end
      cfg.map_line(line, rank, bg, ba, row, col);
      flips = env.dram.inject_retention_burst(rank, bg, ba, row, col, weak_rate, strong_ratio,
                                              charged);
      entry.base_stored = dram_line(line);
      entry.base_time   = env.cycle() + SLACK;
      entry.writes.delete();
      return 1'b1;
    endfunction

    function line_result_t predict(longint line);
      return base_read(get_line(line));
    endfunction

    // ========================================================================
    // Report
    // ========================================================================
    function void report_latency();
      for (int p = 0; p < 4; p++) begin
        if (lat_count[p] == 0) continue;
        $display("read latency port %0d: min %0d mean %0.1f max %0d cycles over %0d reads", p,
                 lat_min[p], real'(lat_sum[p]) / real'(lat_count[p]), lat_max[p], lat_count[p]);
      end
    endfunction

    function void clear_latency();
      for (int p = 0; p < 4; p++) begin
        lat_min[p]   = FOREVER_CYCLE;
        lat_max[p]   = 0;
        lat_sum[p]   = 0;
        lat_count[p] = 0;
      end
    endfunction

  endclass

endpackage
