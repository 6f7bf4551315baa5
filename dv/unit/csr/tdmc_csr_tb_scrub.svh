// ============================================================================
// tdmc_csr_tb_scrub.svh : scrubber model and tests
// ============================================================================

// ==========================================================================
// Admission, read path and write path stand-ins
// ==========================================================================
typedef enum int {
  SLOT_FREE,
  SLOT_READ,
  SLOT_HELD
} slot_state_e;

int                            clk_count = 0;
slot_state_e                   slot_state    [SCRUB_LINES];
int                            slot_due      [SCRUB_LINES];
logic        [     LINE_W-1:0] slot_data     [SCRUB_LINES];
logic        [LINE_ADDR_W-1:0] slot_line     [SCRUB_LINES];

always @(posedge clk) clk_count++;

task automatic scrub_drive_idle();
  scrub_req.ready          <= 1'b0;
  scrub_req.resp_valid     <= 1'b0;
  scrub_req.resp_buf_idx   <= '0;
  scrub_wdata.rd_en        <= 1'b0;
  scrub_wdata.rd_line      <= '0;
  scrub_wdata.rd_line_addr <= '0;
  scrub_wdata.release_en   <= 1'b0;
  scrub_wdata.release_line <= '0;
endtask

task automatic scrub_configure(int row_w, int col_w, int interval);
  set_status(1'b0, '0);
  apb_write('h080, 32'(row_w << 8) | 32'(col_w << 16));
  apb_write('h300, 32'(interval));
  apb_write('h004, reset_word['h004] | 32'h40);
  set_status(1'b1, '0);
endtask

typedef struct {
  int requests;
  int drops;
  int corrected;
  int writebacks;
  int passes;
  int min_gap;
} scrub_stats_t;

// Runs the stand-ins for a number of cycles and checks every step of the
// walk. A core reset can be applied at reset_at (cycle number, -1 for none).
task automatic scrub_run(int cycles, int lines, int interval, int ready_pct, int drop_pct,
                         int reset_at, ref scrub_stats_t stats);
  logic [LINE_ADDR_W-1:0] exp_pos;
  int                     exp_passes;
  int                     last_raise;
  bit                     valid_q;
  int                     fetch_slot;
  int                     release_slot;
  // Read the position between edges, after the last handshake has landed
  @(negedge clk);
  exp_pos      = scrub_pos;
  exp_passes   = int'(scrub_passes);
  last_raise   = -1000;
  valid_q      = 1'b0;
  fetch_slot   = -1;
  release_slot = -1;
  for (int cycle = 0; cycle < cycles; cycle++) begin
    int now;
    bit last;
    @(posedge clk);
    now  = clk_count;
    last = cycle == cycles - 1;

    if (cycle == reset_at) rst_n <= 1'b0;
    if (cycle == reset_at + 3) rst_n <= 1'b1;

    // Sampled state of the cycle that just ended
    if (!rst_n) begin
      foreach (slot_state[s]) slot_state[s] = SLOT_FREE;
      exp_pos      = '0;
      exp_passes   = 0;
      fetch_slot   = -1;
      release_slot = -1;
      valid_q      = 1'b0;
      scrub_drive_idle();
      rd_result.valid <= 1'b0;
      continue;
    end
    `CHECK(scrub_pos == exp_pos, $sformatf("scrub position %0d, expected %0d", scrub_pos, exp_pos))
    `CHECK(int'(scrub_passes) == exp_passes, $sformatf(
           "scrub passes %0d, expected %0d", scrub_passes, exp_passes))

    if (scrub_req.valid && !valid_q) begin
      `CHECK(cycle - last_raise >= interval, $sformatf(
                                                 "scrub requests %0d cycles apart, interval %0d",
                                                 cycle - last_raise, interval))
      if (cycle - last_raise < stats.min_gap) stats.min_gap = cycle - last_raise;
      last_raise = cycle;
    end
    valid_q = scrub_req.valid && !scrub_req.ready;

    // Write-back data, one cycle after the fetch
    if (release_slot >= 0) begin
      `CHECK(scrub_wdata.rd_data == slot_data[release_slot], "scrub write-back data")
      `CHECK(scrub_wdata.rd_strb == '1, "scrub write-back strobe")
      `CHECK(scrub_wdata.rd_ecc == '0, "scrub write-back ECC lane")
      slot_state[release_slot] = SLOT_FREE;
      stats.writebacks++;
    end
    release_slot = fetch_slot;
    fetch_slot   = -1;

    if (scrub_req.valid && scrub_req.ready) begin
      int slot;
      slot = int'(scrub_req.req.buf_idx);
      `CHECK(slot < SCRUB_LINES && slot_state[slot] == SLOT_FREE,
             $sformatf("scrub request uses slot %0d, which is not free", slot))
      `CHECK(scrub_req.req.line_addr == exp_pos, $sformatf(
                                                     "scrub request for line %0d, expected %0d",
                                                     scrub_req.req.line_addr, exp_pos))
      `CHECK(
          scrub_req.req.op == OP_SCRUB && !scrub_req.req.excl && !scrub_req.req.lock && scrub_req.req.qos == '0,
          "scrub request fields")
      if (slot < SCRUB_LINES) begin
        slot_state[slot] = SLOT_READ;
        slot_due[slot]   = now + $urandom_range(2, 14);
        slot_line[slot]  = scrub_req.req.line_addr;
      end
      stats.requests++;
      if (int'(exp_pos) == lines - 1) begin
        exp_pos = '0;
        exp_passes++;
        exp_int[INT_SCRUB] = 1'b1;
        stats.passes++;
      end else begin
        exp_pos++;
      end
    end

    // The last cycle only samples; a line fetched but not released is
    // fetched again by the next run
    if (last) begin
      if (release_slot >= 0) slot_due[release_slot] = now;
      release_slot = -1;
      break;
    end

    // Next cycle's stimulus
    scrub_req.ready        <= ($urandom_range(0, 99) < ready_pct);
    scrub_req.resp_valid   <= 1'b0;
    rd_result.valid        <= 1'b0;
    scrub_wdata.rd_en      <= 1'b0;
    scrub_wdata.release_en <= 1'b0;

    if (release_slot >= 0) begin
      scrub_wdata.release_en   <= 1'b1;
      scrub_wdata.release_line <= BUF_W'(release_slot);
    end

    // One read result or drop a cycle
    foreach (slot_state[s]) begin
      if (slot_state[s] == SLOT_READ && slot_due[s] <= now) begin
        if ($urandom_range(0, 99) < drop_pct) begin
          scrub_req.resp_valid   <= 1'b1;
          scrub_req.resp_buf_idx <= BUF_W'(s);
          slot_state[s] = SLOT_FREE;
          stats.drops++;
        end else begin
          rd_info_t              info;
          logic     [LINE_W-1:0] data;
          info               = random_info();
          info.tag.op        = OP_SCRUB;
          info.tag.src       = SRC_W'(SRC_SCRUB);
          info.tag.buf_idx   = BUF_W'(s);
          info.tag.line_addr = slot_line[s];
          data               = {16{$urandom}};
          rd_result.valid <= 1'b1;
          rd_result.info  <= info;
          rd_result.data  <= data;
          model_result(info);
          if (info.status == RD_CORRECTED) begin
            slot_state[s] = SLOT_HELD;
            slot_data[s]  = data;
            slot_due[s]   = now + $urandom_range(2, 10);
            stats.corrected++;
          end else begin
            slot_state[s] = SLOT_FREE;
          end
        end
        break;
      end
    end

    // One write-back fetch a cycle
    foreach (slot_state[s]) begin
      if (slot_state[s] == SLOT_HELD && slot_due[s] <= now && release_slot != s) begin
        scrub_wdata.rd_en   <= 1'b1;
        scrub_wdata.rd_line <= BUF_W'(s);
        fetch_slot  = s;
        slot_due[s] = now + 1000000;
        break;
      end
    end
  end
  scrub_drive_idle();
  rd_result.valid <= 1'b0;
endtask

// Lets every outstanding scrub line finish with the scrubber disabled
task automatic scrub_drain(int lines, ref scrub_stats_t stats);
  apb_write('h004, reset_word['h004]);
  scrub_run(200, lines, 0, 100, 0, -1, stats);
  foreach (slot_state[s]) begin
    `CHECK(slot_state[s] == SLOT_FREE, $sformatf("scrub slot %0d still in use", s))
  end
  `CHECK(!scrub_req.valid, "scrub request while disabled")
endtask

// ==========================================================================
// Tests
// ==========================================================================
task automatic test_scrub();
  scrub_stats_t stats;
  int           lines;
  $display("test: scrubber");
  stats = '{default: 0};
  foreach (slot_state[s]) slot_state[s] = SLOT_FREE;

  // Disabled, or not initialized: no requests
  set_status(1'b1, '0);
  repeat (50) @(posedge clk);
  `CHECK(!scrub_req.valid, "scrub request with SCRUB_EN clear")
  set_status(1'b0, '0);
  apb_write('h004, reset_word['h004] | 32'h40);
  apb_write('h300, 32'd1);
  repeat (50) @(posedge clk);
  `CHECK(!scrub_req.valid, "scrub request before initialization")
  apb_write('h004, reset_word['h004]);

  // One rank, one row bit, three column bits: 2^(0 + 4 + 1 + 3 - 3) lines
  lines = 32;
  scrub_configure(1, 3, 5);
  scrub_run(600, lines, 5, 100, 0, -1, stats);
  scrub_run(1500, lines, 5, 60, 15, -1, stats);

  // Back to back with a full buffer and backpressure
  apb_write('h300, 32'd0);
  scrub_run(1500, lines, 0, 50, 10, -1, stats);
  scrub_drain(lines, stats);

  // Intervals 0 and 1 give requests in consecutive cycles while a slot is free
  for (int interval = 0; interval < 2; interval++) begin
    apb_write('h300, 32'(interval));
    apb_write('h004, reset_word['h004] | 32'h40);
    stats.min_gap = 1000;
    scrub_run(400, lines, interval, 100, 0, -1, stats);
    `CHECK(stats.min_gap == 1, $sformatf("SCRUB_INTERVAL %0d: requests at least %0d cycles apart",
                                         interval, stats.min_gap))
    scrub_drain(lines, stats);
  end

  // Two ranks double the walk
  set_status(1'b0, '0);
  apb_write('h080, 32'h1 | (1 << 8) | (3 << 16));
  apb_write('h004, reset_word['h004] | 32'h40);
  set_status(1'b1, '0);
  scrub_run(1500, 2 * lines, 1, 80, 10, -1, stats);

  // Core reset with scrub lines in flight
  scrub_run(400, 2 * lines, 1, 80, 10, 200, stats);
  set_status(1'b0, '0);
  settle();
  scrub_configure(1, 3, 2);
  scrub_run(800, lines, 2, 80, 10, -1, stats);
  scrub_drain(lines, stats);

  check_errmgr("after scrubbing");
  $display("  %0d requests, %0d dropped, %0d corrected, %0d written back, %0d passes",
           stats.requests, stats.drops, stats.corrected, stats.writebacks, stats.passes);
  `CHECK(stats.requests > 500 && stats.drops > 20 && stats.writebacks > 50 && stats.passes > 10,
         "scrub traffic too small to mean anything")
endtask
