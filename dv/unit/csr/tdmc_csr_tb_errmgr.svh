// ============================================================================
// tdmc_csr_tb_errmgr.svh : error manager model and tests
// ============================================================================

// ==========================================================================
// Error manager model
// ==========================================================================
err_log_t    exp_log;
logic [15:0] exp_corr[NUM_REGION_CNT];
logic [15:0] exp_uncorr[NUM_REGION_CNT];
logic [7:0]  exp_int;
logic [7:0]  int_enable = '0;

function automatic void model_clear();
  exp_log = '0;
  foreach (exp_corr[n]) begin
    exp_corr[n]   = '0;
    exp_uncorr[n] = '0;
  end
  exp_int    = '0;
  int_enable = '0;
endfunction

function automatic void model_result(rd_info_t info);
  int region;
  if (info.status == RD_OK || info.tag.op == OP_COMPARE) return;
  if (!exp_log.valid) begin
    exp_log.valid     = 1'b1;
    exp_log.overflow  = 1'b0;
    exp_log.status    = info.status;
    exp_log.op        = info.tag.op;
    exp_log.src       = info.tag.src;
    exp_log.region    = info.tag.attr.index;
    exp_log.beat      = info.err_beat;
    exp_log.syndrome  = info.syndrome;
    exp_log.line_addr = info.tag.line_addr;
  end else begin
    exp_log.overflow = 1'b1;
  end
  region = int'(info.tag.attr.index);
  if (region < NUM_REGION_CNT) begin
    if (info.status == RD_CORRECTED) begin
      if (exp_corr[region] != 16'hFFFF) exp_corr[region]++;
    end else begin
      if (exp_uncorr[region] != 16'hFFFF) exp_uncorr[region]++;
    end
  end
  case (info.status)
    RD_CORRECTED: exp_int[INT_CORR] = 1'b1;
    RD_UNCORR:    exp_int[INT_UNCORR] = 1'b1;
    RD_CONTRA:    exp_int[INT_CONTRA] = 1'b1;
    default:      ;
  endcase
endfunction

// A core reset clears the model as it clears the design
always @(posedge clk) begin
  if (!rst_n) model_clear();
end

// ==========================================================================
// Read result driver
// ==========================================================================
task automatic rd_result_idle();
  rd_result.valid <= 1'b0;
  rd_result.info  <= '0;
  rd_result.data  <= '0;
  rd_result.ecc   <= '0;
endtask

function automatic rd_info_t random_info();
  rd_info_t info;
  info                = '0;
  info.status         = rd_status_e'($urandom_range(0, 3));
  info.tag.op         = req_op_e'($urandom_range(0, 5));
  info.tag.src        = SRC_W'($urandom_range(0, 5));
  info.tag.buf_idx    = BUF_W'($urandom);
  info.tag.entry      = ENTRY_W'($urandom);
  info.tag.attr.index = REGION_W'($urandom_range(0, NUM_REGION_CNT - 1));
  info.tag.attr.pol   = cell_pol_e'($urandom_range(0, 1));
  info.tag.attr.mode  = code_mode_e'($urandom_range(0, 2));
  info.tag.line_addr  = LINE_ADDR_W'($urandom);
  info.err_beat       = 3'($urandom);
  info.syndrome       = 8'($urandom);
  // The scrubber's own results are sent only by the scrubber test
  if (info.tag.src == SRC_W'(SRC_SCRUB) && info.tag.op == OP_SCRUB) info.tag.op = OP_READ;
  return info;
endfunction

// Presents one result for one cycle; the model takes it if the design did.
// The caller drops valid with result_gap, so that back-to-back results
// never race a clear of valid in the same time step.
task automatic drive_result(rd_info_t info, logic [LINE_W-1:0] data);
  rd_result.valid <= 1'b1;
  rd_result.info  <= info;
  rd_result.data  <= data;
  rd_result.ecc   <= {2{$urandom}};
  @(posedge clk);
  if (rst_n) model_result(info);
endtask

task automatic result_gap(int cycles);
  rd_result.valid <= 1'b0;
  repeat (cycles) @(posedge clk);
endtask

// ==========================================================================
// Checks
// ==========================================================================
task automatic check_errmgr(string what);
  logic irq_expected;
  repeat (4) @(posedge clk);
  `CHECK(err_status.log == exp_log, $sformatf("%s: log 0x%0x, expected 0x%0x", what,
                                              err_status.log, exp_log))
  for (int n = 0; n < NUM_REGION_CNT; n++) begin
    `CHECK(err_status.cnt_corr[n] == exp_corr[n] && err_status.cnt_uncorr[n] == exp_uncorr[n],
           $sformatf(
           "%s: region %0d counters %0d/%0d, expected %0d/%0d",
           what,
           n,
           err_status.cnt_corr[n],
           err_status.cnt_uncorr[n],
           exp_corr[n],
           exp_uncorr[n]
           ))
  end
  `CHECK(int_status == exp_int, $sformatf("%s: interrupt status 0x%02x, expected 0x%02x", what,
                                          int_status, exp_int))
  irq_expected = |(exp_int & int_enable);
  `CHECK(irq == irq_expected, $sformatf("%s: irq %0d, expected %0d", what, irq, irq_expected))
endtask

// Reads the error registers through APB, field by field from the table
function automatic logic [31:0] errmgr_field(string name, int n);
  case (name)
    "ERR_LOG.VALID":     return 32'(exp_log.valid);
    "ERR_LOG.OVERFLOW":  return 32'(exp_log.overflow);
    "ERR_LOG.STATUS":    return 32'(exp_log.status);
    "ERR_LOG.OP":        return 32'(exp_log.op);
    "ERR_LOG.SRC":       return 32'(exp_log.src);
    "ERR_LOG.REGION":    return 32'(exp_log.region);
    "ERR_LOG.BEAT":      return 32'(exp_log.beat);
    "ERR_ADDR.LINE":     return 32'(exp_log.line_addr);
    "ERR_SYND.SYNDROME": return 32'(exp_log.syndrome);
    "ERR_CNT.CORR":      return 32'(exp_corr[n]);
    "ERR_CNT.UNCORR":    return 32'(exp_uncorr[n]);
    "INT_STATUS.STATUS": return 32'(exp_int[6:0]);
    default:             return 32'hDEAD_BEEF;
  endcase
endfunction

task automatic check_errmgr_registers(string what);
  foreach (fields[i]) begin
    field_t        f;
    logic   [31:0] expected;
    logic   [31:0] rdata;
    f = fields[i];
    expected = errmgr_field(field_name(f), f.index);
    if (expected == 32'hDEAD_BEEF) continue;
    apb_read(f.addr, rdata);
    `CHECK(((rdata & field_mask(f.hi, f.lo)) >> f.lo) == expected, $sformatf(
           "%s: %s(%0d) reads 0x%0x, expected 0x%0x",
           what,
           field_name(
               f
           ),
           f.index,
           (rdata & field_mask(
               f.hi, f.lo
           )) >> f.lo,
           expected
           ))
  end
endtask

task automatic set_int_enable(logic [6:0] enable);
  apb_write('h01C, 32'(enable));
  int_enable = {1'b0, enable};
endtask

task automatic clear_interrupts(logic [6:0] mask);
  apb_write('h018, 32'(mask));
  exp_int &= ~{1'b0, mask};
endtask

// ==========================================================================
// Tests
// ==========================================================================
task automatic test_errmgr();
  $display("test: error manager");
  settle();
  check_errmgr("after reset");

  // Random results, back to back and with gaps
  for (int batch = 0; batch < 12; batch++) begin
    @(posedge clk);
    for (int k = 0; k < 40; k++) begin
      drive_result(random_info(), {16{$urandom}});
      if ($urandom_range(0, 3) == 0) result_gap($urandom_range(1, 3));
    end
    result_gap(1);
    check_errmgr($sformatf("batch %0d", batch));
    if (batch % 3 == 0) check_errmgr_registers($sformatf("batch %0d", batch));
    if (batch % 4 == 1) begin
      apb_write('h400, 32'h1);
      exp_log = '0;
    end
    if (batch % 4 == 2) begin
      clear_interrupts(7'($urandom));
    end
    if (batch % 4 == 3) begin
      apb_write('h40C, 32'h1);
      foreach (exp_corr[n]) begin
        exp_corr[n]   = '0;
        exp_uncorr[n] = '0;
      end
    end
    check_errmgr($sformatf("after clear %0d", batch));
  end

  // Compare reads are never logged
  apb_write('h400, 32'h1);
  exp_log = '0;
  begin
    rd_info_t info;
    info = random_info();
    info.status = RD_UNCORR;
    info.tag.op = OP_COMPARE;
    drive_result(info, '0);
    result_gap(1);
  end
  check_errmgr("compare read");

  // Interrupt sources and enables
  clear_interrupts('1);
  set_int_enable(7'h00);
  @(posedge clk);
  init_done_pulse <= 1'b1;
  @(posedge clk);
  init_done_pulse <= 1'b0;
  exp_int[INT_INIT_DONE] = 1'b1;
  @(posedge clk);
  prof_done <= 1'b1;
  @(posedge clk);
  prof_done <= 1'b0;
  exp_int[INT_PROF_DONE] = 1'b1;
  check_errmgr("init and profiler done");
  set_int_enable(7'(1 << INT_PROF_DONE));
  check_errmgr("profiler done enabled");
  clear_interrupts(7'(1 << INT_PROF_DONE));
  check_errmgr("profiler done cleared");
  set_int_enable(7'(1 << INT_PHYMSTR));
  @(posedge clk);
  phymstr_active <= 1'b1;
  exp_int[INT_PHYMSTR] = 1'b1;
  check_errmgr("PHY master granted");
  clear_interrupts(7'(1 << INT_PHYMSTR));
  repeat (10) @(posedge clk);
  check_errmgr("PHY master still granted after clear");
  @(posedge clk);
  phymstr_active <= 1'b0;
  repeat (3) @(posedge clk);
  phymstr_active <= 1'b1;
  exp_int[INT_PHYMSTR] = 1'b1;
  check_errmgr("PHY master granted again");
  @(posedge clk);
  phymstr_active <= 1'b0;
  clear_interrupts('1);
  set_int_enable('1);
  check_errmgr("all enabled");

  // Counter saturation
  begin
    rd_info_t info;
    info = random_info();
    info.tag.op = OP_READ;
    info.tag.attr.index = 5'd5;
    info.status = RD_CORRECTED;
    for (int k = 0; k < 65537; k++) drive_result(info, '0);
    info.tag.attr.index = 5'd16;
    info.status = RD_CONTRA;
    for (int k = 0; k < 65538; k++) drive_result(info, '0);
    result_gap(1);
  end
  check_errmgr("saturation");
  check_errmgr_registers("saturation");

  // Core reset in mid-traffic
  fork
    begin
      for (int k = 0; k < 60; k++) drive_result(random_info(), '0);
      result_gap(1);
    end
    begin
      repeat (25) @(posedge clk);
      core_reset(3);
    end
  join
  settle();
  check_errmgr("reset in mid-traffic");
  check_errmgr_registers("reset in mid-traffic");
endtask
