// ============================================================================
// tdmc_csr_tb_regs.svh : register map tests
// ============================================================================

// ==========================================================================
// Command pulse monitor
// ==========================================================================
int       init_start_count = 0;
int       mr_go_count = 0;
int       prof_start_count = 0;
int       err_clear_count = 0;
int       cnt_clear_count = 0;
int       int_clear_count = 0;
csr_cmd_t last_cmd;

always @(posedge clk) begin
  if (rst_n) begin
    if (csr_bus.cmd.init_start) init_start_count++;
    if (csr_bus.cmd.mr_go) mr_go_count++;
    if (csr_bus.cmd.prof_start) prof_start_count++;
    if (csr_bus.cmd.err_clear) err_clear_count++;
    if (csr_bus.cmd.cnt_clear) cnt_clear_count++;
    if (csr_bus.cmd.int_clear != '0) int_clear_count++;
    if (csr_bus.cmd.mr_go || csr_bus.cmd.int_clear != '0) last_cmd = csr_bus.cmd;
  end
end

function automatic int pulse_total();
  return init_start_count + mr_go_count + prof_start_count + err_clear_count +
           cnt_clear_count + int_clear_count;
endfunction

function automatic string field_name(field_t f);
  return {f.reg_name, ".", f.field};
endfunction

function automatic logic [31:0] strobe_mask(logic [3:0] strb);
  return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
endfunction

// Contents of the read/write fields, as the testbench expects them
logic [31:0] shadow[int];

// PHYMSTR_MAX holds at most 7 in each type field and flags a clamped write
// in bit 16
function automatic logic [31:0] phymstr_clamp(logic [31:0] word);
  logic [31:0] result;
  result = word & 32'h0000_FFFF;
  for (int t = 0; t < 4; t++) begin
    if (word[4*t+:4] > 4'd7) begin
      result[4*t+:4] = 4'd7;
      result[16]     = 1'b1;
    end
  end
  return result;
endfunction

task automatic check_cfg_fields(string what);
  foreach (fields[i]) begin
    field_t        f;
    logic   [31:0] expected;
    logic   [31:0] actual;
    f = fields[i];
    if (f.access != "RW" && f.access != "RWT") continue;
    expected = (shadow[f.addr] & field_mask(f.hi, f.lo)) >> f.lo;
    actual   = cfg_field(field_name(f), f.index);
    `CHECK(actual == expected, $sformatf(
           "%s: %s(%0d) = 0x%0x in the configuration, expected 0x%0x",
           what,
           field_name(
               f
           ),
           f.index,
           actual,
           expected
           ))
  end
endtask

// ==========================================================================
// Reset values
// ==========================================================================
task automatic test_reset_values();
  $display("test: reset values");
  foreach (reset_word[addr]) begin
    apb_check(addr, reset_word[addr]);
    shadow[addr] = reset_word[addr] & rw_mask[addr];
  end
  check_cfg_fields("reset");
endtask

// ==========================================================================
// Write and read back
// ==========================================================================
task automatic test_read_write();
  $display("test: write and read back");
  set_status(1'b0, '0);
  for (int round = 0; round < 3; round++) begin
    foreach (rw_mask[addr]) begin
      logic [31:0] value;
      logic [ 3:0] strb;
      if (rw_mask[addr] == '0) continue;
      value = $urandom;
      strb  = (round == 0) ? 4'hF : 4'($urandom);
      // Command bits stay clear so that no command is started here
      value &= ~wo_mask[addr];
      if (addr == 'h010) value[31] = 1'b0;
      apb_write(addr, value, strb);
      shadow[addr] = (shadow[addr] & ~(strobe_mask(strb) & rw_mask[addr])) |
          (value & strobe_mask(strb) & rw_mask[addr]);
      if (addr == 'h0D0) shadow[addr] = phymstr_clamp(shadow[addr]);
    end
    foreach (rw_mask[addr]) begin
      if (rw_mask[addr] == '0) continue;
      apb_check(addr, shadow[addr]);
    end
    check_cfg_fields($sformatf("read/write round %0d", round));
  end
  restore_defaults();
endtask

task automatic restore_defaults();
  set_status(1'b0, '0);
  foreach (rw_mask[addr]) begin
    if (rw_mask[addr] == '0) continue;
    apb_write(addr, reset_word[addr] & rw_mask[addr]);
    shadow[addr] = reset_word[addr] & rw_mask[addr];
  end
endtask

// ==========================================================================
// Read-only status fields
// ==========================================================================
task automatic test_status_fields();
  $display("test: status fields");
  for (int round = 0; round < 3; round++) begin
    @(posedge clk);
    ctrl_status.init_busy      <= 1'($urandom);
    ctrl_status.init_error     <= 1'($urandom);
    ctrl_status.mr_busy        <= 1'($urandom);
    ctrl_status.phymstr_active <= 1'($urandom);
    ctrl_status.phymstr_late   <= 1'($urandom);
    ctrl_status.rank_pdown     <= 2'($urandom);
    ctrl_status.rank_sref      <= 2'($urandom);
    prof_status.busy           <= 1'($urandom);
    prof_status.done           <= 1'($urandom);
    prof_status.phase          <= 3'($urandom);
    for (int n = 0; n < NUM_REGION_CNT; n++) begin
      prof_status.flips_1to0[n] <= $urandom;
      prof_status.flips_0to1[n] <= $urandom;
    end
    @(posedge clk);
    foreach (fields[i]) begin
      field_t        f;
      logic   [31:0] rdata;
      logic   [31:0] expected;
      f = fields[i];
      expected = status_field(field_name(f), f.index);
      if (expected == 32'hDEAD_BEEF) continue;
      apb_read(f.addr, rdata);
      `CHECK(((rdata & field_mask(f.hi, f.lo)) >> f.lo) == expected, $sformatf(
             "%s(%0d) reads 0x%0x, expected 0x%0x",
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
  end
  @(posedge clk);
  ctrl_status <= '0;
  prof_status <= '0;
  @(posedge clk);
endtask

// ==========================================================================
// RWT registers after initialization
// ==========================================================================
task automatic rwt_pass(apb_result_e expected, string what);
  cfg_t cfg_before;
  cfg_before = csr_bus.cfg;
  foreach (rwt_reg[addr]) begin
    logic [31:0] value;
    if (!rwt_reg[addr]) continue;
    value = ~shadow[addr] & rw_mask[addr];
    // The rank count decides the lock itself, so it is kept
    if (addr == 'h080) value[0] = shadow[addr][0];
    apb_write(addr, value, 4'hF, expected);
    if (expected == APB_OKAY) begin
      shadow[addr] = value;
    end
    apb_check(addr, shadow[addr]);
  end
  if (expected == APB_ERROR) begin
    `CHECK(csr_bus.cfg == cfg_before, $sformatf("%s: rejected RWT write changed the configuration",
                                                what))
  end
  check_cfg_fields(what);
endtask

task automatic test_rwt_lock();
  $display("test: RWT lock");
  set_status(1'b1, 2'b00);
  rwt_pass(APB_ERROR, "initialized, no rank in self-refresh");

  // RW registers stay writable
  apb_write('h300, 32'd777);
  shadow['h300] = 32'd777;
  apb_check('h300, 32'd777);

  set_status(1'b1, 2'b01);
  rwt_pass(APB_ERROR, "two ranks, one in self-refresh");
  set_status(1'b1, 2'b11);
  rwt_pass(APB_OKAY, "two ranks, both in self-refresh");
  rwt_pass(APB_OKAY, "two ranks, both in self-refresh, again");

  // One configured rank: rank 0 in self-refresh is enough
  apb_write('h080, shadow['h080] & ~32'h1);
  shadow['h080] &= ~32'h1;
  set_status(1'b1, 2'b01);
  rwt_pass(APB_OKAY, "one rank in self-refresh");
  set_status(1'b1, 2'b10);
  rwt_pass(APB_ERROR, "one rank, the other one in self-refresh");
  set_status(1'b0, 2'b00);
  restore_defaults();
endtask

// ==========================================================================
// Unmapped addresses
// ==========================================================================
task automatic test_unmapped();
  cfg_t        cfg_before;
  int          pulses;
  int          writes;
  int          tested;
  logic [31:0] rdata;
  $display("test: unmapped addresses");
  cfg_before = csr_bus.cfg;
  pulses = pulse_total();
  writes = writes_performed;
  tested = 0;
  for (int addr = 0; addr < (1 << APB_ADDR_W); addr += 4) begin
    if (reset_word.exists(addr)) continue;
    apb_read(addr, rdata, APB_ERROR);
    apb_write(addr, '1, 4'hF, APB_ERROR);
    tested++;
  end
  // Byte addresses inside a mapped word decode to that word
  apb_check('h302, shadow['h300]);
  repeat (4) @(posedge clk);
  `CHECK(csr_bus.cfg == cfg_before, "unmapped write changed the configuration")
  `CHECK(pulse_total() == pulses, "unmapped write started a command")
  $display("  %0d unmapped words, %0d writes reached the register file", tested,
           writes_performed - writes);
endtask

// ==========================================================================
// Command fields
// ==========================================================================
task automatic expect_pulse(ref int counter, input int count_before, input string name);
  repeat (4) @(posedge clk);
  `CHECK(counter == count_before + 1, $sformatf("%s: %0d pulses, expected 1", name,
                                                counter - count_before))
endtask

task automatic test_commands();
  int count_before;
  int total;
  $display("test: command fields");

  count_before = init_start_count;
  apb_write('h00C, 32'h1);
  expect_pulse(init_start_count, count_before, "INIT_CMD.START");
  apb_check('h00C, 32'h0);

  count_before = mr_go_count;
  apb_write('h010, 32'h8025_1234);
  expect_pulse(mr_go_count, count_before, "MR_CMD.GO");
  `CHECK(last_cmd.mr_value == 14'h1234 && last_cmd.mr_num == 3'd5 && last_cmd.mr_rank_mask == 2'b10,
         "MR_CMD fields do not follow the GO pulse")
  apb_check('h010, 32'h0025_1234);

  count_before = prof_start_count;
  apb_write('h340, 32'h1 | (shadow['h340]));
  expect_pulse(prof_start_count, count_before, "PROF_CTRL.START");

  count_before = err_clear_count;
  apb_write('h400, 32'h1);
  expect_pulse(err_clear_count, count_before, "ERR_LOG.VALID");

  count_before = cnt_clear_count;
  apb_write('h40C, 32'h1);
  expect_pulse(cnt_clear_count, count_before, "CNT_CLEAR.CLEAR");
  apb_check('h40C, 32'h0);

  count_before = int_clear_count;
  apb_write('h018, 32'h55);
  expect_pulse(int_clear_count, count_before, "INT_STATUS");
  `CHECK(last_cmd.int_clear == 8'h55, "INT_STATUS clear mask")

  // Strobes select the bytes that carry a command bit
  total = pulse_total();
  apb_write('h010, 32'h8000_0000, 4'h7);
  apb_write('h00C, 32'h1, 4'hE);
  apb_write('h018, 32'h7F, 4'h0);
  apb_write('h40C, 32'h1, 4'h0);
  repeat (4) @(posedge clk);
  `CHECK(pulse_total() == total, "a write without the strobe of a command bit started it")
  shadow['h010] = '0;
  apb_check('h010, 32'h0);
endtask
