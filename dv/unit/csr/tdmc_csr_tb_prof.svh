// ============================================================================
// tdmc_csr_tb_prof.svh : retention profiler model and tests
// ============================================================================

// ==========================================================================
// Reference pattern and address map
// ==========================================================================
// Serial form of the pattern: bit i is the low state bit after i steps of
// the Galois LFSR x^32 + x^22 + x^2 + x + 1 from seed xor line address.
localparam logic [31:0] PROF_TAPS = 32'h8020_0003;

function automatic logic [RAW_LINE_W-1:0] ref_pattern(logic [31:0] seed,
                                                      logic [LINE_ADDR_W-1:0] line_addr);
  logic [          31:0] state;
  logic [RAW_LINE_W-1:0] bits;
  state = seed ^ 32'(line_addr);
  if (state == 0) state = 32'h1;
  for (int i = 0; i < RAW_LINE_W; i++) begin
    bits[i] = state[0];
    state   = (state >> 1) ^ (state[0] ? PROF_TAPS : 32'h0);
  end
  return bits;
endfunction

// Forward map, as the address map applies it
function automatic dram_addr_t ref_decode(geom_cfg_t g, logic [LINE_ADDR_W-1:0] addr);
  dram_addr_t d;
  d.rank = addr[g.map_rank];
  for (int k = 0; k < BG_W; k++) d.bg[k] = addr[g.map_bg[k]];
  for (int k = 0; k < BA_W; k++) d.ba[k] = addr[g.map_ba[k]];
  for (int k = 0; k < ROW_W; k++) d.row[k] = addr[g.map_row[k]];
  for (int k = 0; k < LCOL_W; k++) d.col[k] = addr[g.map_col[k]];
  if (g.bank_hash) begin
    d.bg ^= d.row[1:0];
    d.ba ^= d.row[3:2];
  end
  return d;
endfunction

// ==========================================================================
// Admission, write path and read path stand-ins
// ==========================================================================
task automatic prof_drive_idle();
  prof_req.ready          <= 1'b0;
  prof_req.resp_valid     <= 1'b0;
  prof_req.resp_write     <= 1'b0;
  prof_req.resp_buf_idx   <= '0;
  prof_wdata.rd_en        <= 1'b0;
  prof_wdata.rd_line      <= '0;
  prof_wdata.rd_line_addr <= '0;
  prof_rank_pending       <= '0;
endtask

typedef struct {
  int lines;
  int fills;
  int compares;
  int drops;
  int hold_cycles;
} prof_stats_t;

// Runs one profile of rank 1 and checks every line, the hold and the counts.
// A core reset can be applied at reset_at (cycle, -1 for none).
// A rank enters self-refresh for sref_len cycles from hold cycle sref_at
// (-1 for never): rank 1, the profiled one, or rank 0 when sref_other is set.
// With reset_after_flip the reset instead follows the first compare line with
// a 1-to-0 flip, and no further line is returned, so the count pipeline holds
// a non-zero count when the reset arrives.
task automatic prof_run(int row_start, int row_end, int col_w, bit bank_hash, int hold,
                        int prescale, int reset_at, ref prof_stats_t stats, input int sref_at = -1,
                        input int sref_len = 0, input bit sref_other = 1'b0,
                        input bit reset_after_flip = 1'b0);
  geom_cfg_t                   geom;
  logic      [           31:0] seed;
  logic      [ RAW_LINE_W-1:0] stored       [logic            [LINE_ADDR_W-1:0]];
  bit                          filled       [logic            [LINE_ADDR_W-1:0]];
  bit                          compared     [logic            [LINE_ADDR_W-1:0]];
  logic      [LINE_ADDR_W-1:0] fetch_queue  [             $];
  int                          fetch_due    [             $];
  logic      [LINE_ADDR_W-1:0] read_queue   [             $];
  int                          read_due     [             $];
  logic      [LINE_ADDR_W-1:0] check_addr;
  logic      [LINE_ADDR_W-1:0] fetch_addr;
  bit                          check_fill;
  bit                          fetched;
  longint                      exp_fell     [NUM_REGION_CNT];
  longint                      exp_rose     [NUM_REGION_CNT];
  int                          lines;
  int                          pending_hold;
  int                          hold_seen;
  int                          cycle;
  bit                          finished;
  bit                          was_reset;
  int                          invalid_pulses;
  bit                          exp_invalid;

  // Configuration, written before initialization
  seed = $urandom;
  set_status(1'b0, '0);
  apb_write('h080, 32'h1 | 32'(17 << 8) | 32'(col_w << 16) | (bank_hash ? 32'h0100_0000 : 0));
  apb_write('h014, 32'h2);
  apb_write('h344, 32'(row_start));
  apb_write('h348, 32'(row_end));
  apb_write('h34C, seed);
  apb_write('h350, 32'(hold));
  apb_write('h340, 32'h10 | 32'(8 << 8) | 32'(prescale << 16));
  repeat (4) @(posedge clk);
  geom  = csr_bus.cfg.geom;
  lines = NUM_BANKS / MAX_RANKS * (row_end - row_start + 1) * (1 << (col_w - 3));
  foreach (exp_fell[n]) begin
    exp_fell[n] = 0;
    exp_rose[n] = 0;
  end

  // Start, with the rank still busy for a while
  prof_rank_pending <= 2'b11;
  apb_write('h340, 32'h11 | 32'(8 << 8) | 32'(prescale << 16));
  pending_hold = 40;
  hold_seen    = 0;
  invalid_pulses = 0;
  exp_invalid  = 1'b0;
  check_fill   = 1'b0;
  fetched      = 1'b0;
  finished     = 1'b0;
  was_reset    = 1'b0;

  for (cycle = 0; cycle < 200000 && !finished; cycle++) begin
    int phase;
    @(posedge clk);
    phase = int'(prof_engine_status.phase);

    if (cycle == reset_at) rst_n <= 1'b0;
    if (cycle == reset_at + 3) rst_n <= 1'b1;
    if (!rst_n) begin
      was_reset = 1'b1;
      prof_drive_idle();
      rd_result.valid <= 1'b0;
      continue;
    end
    if (was_reset) begin
      `CHECK(prof_engine_status == '0 && !prof_req.valid && prof_hold == '0,
             "profiler not idle after a core reset")
      if (cycle > reset_at + 40) finished = 1'b1;
      continue;
    end

    // Fill data, one cycle after the fetch
    if (check_fill) begin
      logic [RAW_LINE_W-1:0] expected;
      expected = ref_pattern(seed, check_addr);
      `CHECK({prof_wdata.rd_ecc, prof_wdata.rd_data} == expected,
             $sformatf("fill data of line 0x%0x", check_addr))
      `CHECK(prof_wdata.rd_strb == '1, "fill strobe")
      stored[check_addr] = expected;
    end
    check_fill = fetched;
    check_addr = fetch_addr;
    fetched    = 1'b0;

    // Hold of rank 1 only, for the programmed time, with no requests
    if (prof_hold != '0) begin
      `CHECK(prof_hold == 2'b10 && phase == 3, "refresh hold outside the hold phase")
      `CHECK(!prof_req.valid, "profiler request during the hold")
      hold_seen++;
    end

    // Self-refresh of the profiled rank in the hold invalidates the run once
    if (prof_invalid) invalid_pulses++;
    if (prof_rank_sref[1] && phase == 3) exp_invalid = 1'b1;
    if (sref_at >= 0 && phase == 3 && hold_seen == sref_at) prof_rank_sref <= sref_other ? 2'b01 : 2'b10;
    if (sref_at >= 0 && hold_seen == sref_at + sref_len) prof_rank_sref <= '0;

    if (prof_engine_done) begin
      `CHECK(phase == 5, "done pulse outside the done phase")
      finished = 1'b1;
    end

    if (prof_req.valid && prof_req.ready) begin
      dram_addr_t d;
      logic [LINE_ADDR_W-1:0] addr;
      addr = prof_req.req.line_addr;
      d    = ref_decode(geom, addr);
      `CHECK(
          d.rank == 1'b1 && int'(d.row) >= row_start && int'(d.row) <= row_end && int'(d.col) < (1 << (col_w - 3)) && !prof_req.req.excl && !prof_req.req.lock,
          $sformatf("profiler line 0x%0x decodes to rank %0d row %0d col %0d", addr, d.rank, d.row,
                    d.col))
      if (prof_req.req.op == OP_FILL) begin
        `CHECK(phase == 2, "fill outside the fill phase")
        `CHECK(!filled.exists(addr), $sformatf("line 0x%0x filled twice", addr))
        filled[addr] = 1'b1;
        fetch_queue.push_back(addr);
        fetch_due.push_back(cycle + $urandom_range(3, 12));
        stats.fills++;
      end else begin
        `CHECK(prof_req.req.op == OP_COMPARE && phase == 4, "compare outside the compare phase")
        `CHECK(filled.exists(addr), $sformatf("line 0x%0x compared but never filled", addr))
        `CHECK(!compared.exists(addr), $sformatf("line 0x%0x compared twice", addr))
        compared[addr] = 1'b1;
        read_queue.push_back(addr);
        read_due.push_back(cycle + $urandom_range(4, 20));
        stats.compares++;
      end
    end

    // Next cycle's stimulus
    prof_req.ready      <= $urandom_range(0, 99) < 70;
    prof_req.resp_valid <= 1'b0;
    prof_wdata.rd_en    <= 1'b0;
    rd_result.valid     <= 1'b0;

    // The rank stays busy at the start and while fills are queued
    if (pending_hold > 0) pending_hold--;
    prof_rank_pending <= {pending_hold > 0 || fetch_queue.size() > 0 || fetched, 1'b1};

    if (fetch_queue.size() > 0 && fetch_due[0] <= cycle) begin
      prof_wdata.rd_en        <= 1'b1;
      prof_wdata.rd_line_addr <= fetch_queue[0];
      prof_wdata.rd_line      <= BUF_W'($urandom);
      fetch_addr = fetch_queue.pop_front();
      void'(fetch_due.pop_front());
      fetched = 1'b1;
    end

    if (read_queue.size() > 0 && read_due[0] <= cycle && !(reset_after_flip && reset_at >= 0)) begin
      logic [LINE_ADDR_W-1:0] addr;
      addr = read_queue.pop_front();
      void'(read_due.pop_front());
      if ($urandom_range(0, 99) < 5) begin
        prof_req.resp_valid <= 1'b1;
        stats.drops++;
      end else begin
        rd_info_t                  info;
        logic     [RAW_LINE_W-1:0] line;
        logic     [RAW_LINE_W-1:0] flips;
        int                        region;
        line  = stored.exists(addr) ? stored[addr] : '0;
        flips = '0;
        repeat ($urandom_range(0, 4)) flips[$urandom_range(0, RAW_LINE_W-1)] = 1'b1;
        region = int'(32'(addr) % NUM_REGION_CNT);
        if (reset_after_flip && reset_at < 0 && (flips & line) != '0) reset_at = cycle + 8;
        for (int b = 0; b < RAW_LINE_W; b++) begin
          if (flips[b] && line[b]) exp_fell[region]++;
          if (flips[b] && !line[b]) exp_rose[region]++;
        end
        info                = random_info();
        info.status         = RD_OK;
        info.tag.op         = OP_COMPARE;
        info.tag.src        = SRC_W'(SRC_PROF);
        info.tag.line_addr  = addr;
        info.tag.attr.index = REGION_W'(region);
        info.tag.attr.mode  = CODE_RAW;
        rd_result.valid <= 1'b1;
        rd_result.info  <= info;
        line = line ^ flips;
        rd_result.data <= line[LINE_W-1:0];
        rd_result.ecc  <= line[RAW_LINE_W-1:LINE_W];
      end
    end
  end
  prof_drive_idle();
  rd_result.valid <= 1'b0;
  repeat (4) @(posedge clk);

  if (reset_at >= 0) begin
    `CHECK(was_reset, "profiler reset test ended before the reset")
    return;
  end
  `CHECK(finished, "profiler never finished")
  `CHECK(filled.num() == lines && compared.num() == lines,
         $sformatf("profiler filled %0d and compared %0d lines, expected %0d", filled.num(),
                   compared.num(), lines))
  `CHECK(hold_seen >= hold * (1 << prescale) && hold_seen <= hold * (1 << prescale) + 2,
         $sformatf("refresh held %0d cycles, programmed %0d", hold_seen, hold * (1 << prescale)))
  `CHECK(prof_engine_status.done && !prof_engine_status.busy && prof_engine_status.phase == 5,
         "profiler status after the run")
  `CHECK(prof_engine_status.invalid == exp_invalid && invalid_pulses == int'(exp_invalid),
         $sformatf("run validity %0d with %0d invalid pulses, expected %0d",
                   prof_engine_status.invalid, invalid_pulses, exp_invalid))
  if (exp_invalid) `CHECK(int_status[INT_PROF_INVALID], "no PROF_INVALID interrupt")
  for (int n = 0; n < NUM_REGION_CNT; n++) begin
    `CHECK(
        prof_engine_status.flips_1to0[n] == 32'(exp_fell[n]) &&
             prof_engine_status.flips_0to1[n] == 32'(exp_rose[n]),
        $sformatf(
        "region %0d flips %0d/%0d, expected %0d/%0d",
        n,
        prof_engine_status.flips_1to0[n],
        prof_engine_status.flips_0to1[n],
        exp_fell[n],
        exp_rose[n]
        ))
  end
  stats.lines += lines;
  stats.hold_cycles += hold_seen;
endtask

// ==========================================================================
// Tests
// ==========================================================================
task automatic test_profiler();
  prof_stats_t stats;
  $display("test: retention profiler");
  stats = '{default: 0};

  // The start is ignored unless the rank is offline
  set_status(1'b0, '0);
  apb_write('h014, 32'h0);
  apb_write('h340, 32'h11);
  repeat (40) @(posedge clk);
  `CHECK(prof_engine_status.phase == 0 && !prof_req.valid, "profiler started on an online rank")

  prof_run(5, 7, 4, 1'b0, 50, 2, -1, stats);
  prof_run(100, 101, 5, 1'b1, 3, 4, -1, stats);
  prof_run(3, 3, 4, 1'b0, 0, 0, -1, stats);

  // Self-refresh in the hold: of the profiled rank, then of the other rank
  prof_run(5, 6, 4, 1'b0, 40, 2, -1, stats, 30, 50);
  `CHECK(prof_engine_status.invalid, "run not marked invalid")
  prof_run(5, 6, 4, 1'b0, 40, 2, -1, stats, 30, 50, 1'b1);
  `CHECK(!prof_engine_status.invalid, "invalid mark kept into the next run")

  // Core reset in the middle of a profile, and right after a counted flip
  prof_run(5, 9, 5, 1'b1, 10, 2, 400, stats);
  settle();
  prof_run(5, 6, 4, 1'b0, 10, 2, -1, stats, -1, 0, 1'b0, 1'b1);
  settle();
  prof_run(5, 6, 4, 1'b1, 20, 1, -1, stats);
  $display("  %0d lines, %0d fills, %0d compares, %0d dropped, %0d hold cycles", stats.lines,
           stats.fills, stats.compares, stats.drops, stats.hold_cycles);
endtask
