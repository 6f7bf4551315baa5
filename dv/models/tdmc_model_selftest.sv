// ============================================================================
// tdmc_model_selftest.sv : scripted check of the PHY and rank models
// ============================================================================
module tdmc_model_selftest;
  import tdmc_pkg::*;
  import tdmc_model_pkg::*;

  localparam int WRLAT   = 14;
  localparam int WRDATA  = 2;
  localparam int RDEN    = 20;
  localparam int RDLAT   = 12;
  localparam int REFI    = 2000;

  // Test bytes for DBI: bus byte and write DBI_n per lane, then the byte the
  // device stores and the read bus byte and DBI_n it returns with read DBI on
  localparam logic [71:0] BUS_BYTES   = 72'h55_fe_80_00_3c_e7_01_ff_f0;
  localparam logic [8:0]  BUS_DBI     = 9'b1_0001_1100;
  localparam logic [71:0] STORED      = 72'h55_01_7f_ff_3c_e7_01_00_0f;
  localparam logic [71:0] READ_BYTES  = 72'h55_fe_7f_ff_3c_e7_fe_ff_0f;
  localparam logic [8:0]  READ_DBI    = 9'b1_0111_1001;

  // Same bus bytes stored without write DBI and read back with read DBI on
  localparam logic [71:0] RAW_READ    = 72'h55_fe_7f_ff_3c_e7_fe_ff_f0;
  localparam logic [8:0]  RAW_DBI     = 9'b1_1001_1011;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  tdmc_dfi_if dfi (
      .clk   (clk),
      .rst_n (rst_n)
  );

  tdmc_ddr4_rank_model dram;
  tdmc_dfi_phy_model   phy;
  int                  failures;

  // ==========================================================================
  // Scripted controller
  // ==========================================================================
  // Pins are scheduled by nCK. Values driven after edge k reach the PHY at
  // edge k + 1, which it counts as cycle k + 1.
  int                edges = 0;
  logic [1:0]        sched_cs_n   [int];
  logic              sched_act_n  [int];
  logic [17:0]       sched_addr   [int];
  logic [1:0]        sched_bg     [int];
  logic [1:0]        sched_ba     [int];
  logic [1:0]        sched_cke    [int];
  logic              sched_reset  [int];
  logic              sched_wren   [int];
  logic [143:0]      sched_wrdata [int];
  logic [17:0]       sched_mask   [int];
  logic              sched_rden   [int];
  logic              sched_clkoff [int];
  bit                read_dbi_on  [2];
  logic [1:0]        cke_level   = 2'b00;
  logic              reset_level = 1'b0;

  initial forever begin
    logic [DFI_PHASES*DFI_ADDR_W-1:0] address;
    logic [DFI_PHASES*2-1:0]          bank;
    logic [DFI_PHASES*2-1:0]          bg;
    logic [DFI_PHASES-1:0]            act_n;
    logic [DFI_PHASES*2-1:0]          cs_n;
    logic [DFI_PHASES*2-1:0]          cke;
    logic [DFI_PHASES-1:0]            reset_n;
    logic [DFI_PHASES-1:0]            wrdata_en;
    logic [DFI_PHASES*DFI_DATA_W-1:0] wrdata;
    logic [DFI_PHASES*DFI_MASK_W-1:0] wrdata_mask;
    logic [DFI_PHASES-1:0]            rddata_en;
    logic [DFI_PHASES-1:0]            clk_disable;

    @(posedge clk);
    for (int p = 0; p < DFI_PHASES; p++) begin
      int nck;
      nck = (edges + 1) * 4 + p;
      if (sched_cke.exists(nck)) cke_level = sched_cke[nck];
      if (sched_reset.exists(nck)) reset_level = sched_reset[nck];
      cs_n[p*2+:2]                   = sched_cs_n.exists(nck) ? sched_cs_n[nck] : 2'b11;
      act_n[p]                       = sched_act_n.exists(nck) ? sched_act_n[nck] : 1'b1;
      address[p*DFI_ADDR_W+:DFI_ADDR_W] = sched_addr.exists(nck) ? sched_addr[nck] : '0;
      bg[p*2+:2]                     = sched_bg.exists(nck) ? sched_bg[nck] : '0;
      bank[p*2+:2]                   = sched_ba.exists(nck) ? sched_ba[nck] : '0;
      cke[p*2+:2]                    = rst_n ? cke_level : 2'b00;
      reset_n[p]                     = rst_n ? reset_level : 1'b0;
      wrdata_en[p]                   = sched_wren.exists(nck);
      wrdata[p*DFI_DATA_W+:DFI_DATA_W] = sched_wrdata.exists(nck) ? sched_wrdata[nck] : '0;
      wrdata_mask[p*DFI_MASK_W+:DFI_MASK_W] = sched_mask.exists(nck) ? sched_mask[nck] : '1;
      rddata_en[p]                   = sched_rden.exists(nck);
      clk_disable[p]                 = sched_clkoff.exists(nck);
    end
    if (!rst_n) cs_n = '1;

    dfi.address          <= address;
    dfi.bank             <= bank;
    dfi.bg               <= bg;
    dfi.act_n            <= act_n;
    dfi.cs_n             <= cs_n;
    dfi.cke              <= cke;
    dfi.odt              <= '0;
    dfi.reset_n          <= reset_n;
    dfi.dram_clk_disable <= clk_disable;
    dfi.wrdata_en        <= wrdata_en;
    dfi.wrdata           <= wrdata;
    dfi.wrdata_mask      <= wrdata_mask;
    dfi.wrdata_cs_n      <= '1;
    dfi.rddata_en        <= rddata_en;
    dfi.rddata_cs_n      <= '1;
    dfi.init_start       <= 1'b0;
    dfi.phymstr_ack      <= 1'b0;
    dfi.phyupd_ack       <= 1'b0;
    dfi.ctrlupd_req      <= 1'b0;
    edges                <= edges + 1;
  end

  // ==========================================================================
  // Command helpers
  // ==========================================================================
  function automatic int now_nck();
    return (edges + 2) * 4;
  endfunction

  // First nCK at or after earliest that falls in the given phase
  function automatic int at(int earliest, int phase);
    int result = earliest + ((phase - earliest % 4) + 4) % 4;
    return result;
  endfunction

  function automatic logic [17:0] cmd_bits(logic [2:0] ras_cas_we, logic a10, int low);
    logic [17:0] bits = '0;
    bits[16:14] = ras_cas_we;
    bits[12]    = 1'b1;
    bits[10]    = a10;
    bits[9:0]   = 10'(low);
    return bits;
  endfunction

  function automatic void put(int nck, int rank, logic act_n, logic [17:0] bits, int bg, int ba);
    sched_cs_n[nck]  = ~(2'b01 << rank);
    sched_act_n[nck] = act_n;
    sched_addr[nck]  = bits;
    sched_bg[nck]    = 2'(bg);
    sched_ba[nck]    = 2'(ba);
  endfunction

  function automatic void act(int nck, int rank, int bg, int ba, int row);
    put(nck, rank, 1'b0, 18'(row), bg, ba);
  endfunction

  function automatic void pre(int nck, int rank, int bg, int ba);
    put(nck, rank, 1'b1, cmd_bits(3'b010, 1'b0, 0), bg, ba);
  endfunction

  function automatic void prea(int nck, int rank);
    put(nck, rank, 1'b1, cmd_bits(3'b010, 1'b1, 0), 0, 0);
  endfunction

  function automatic void ref_cmd(int nck, int rank);
    put(nck, rank, 1'b1, cmd_bits(3'b001, 1'b0, 0), 0, 0);
  endfunction

  function automatic void zqcl(int nck, int rank);
    put(nck, rank, 1'b1, cmd_bits(3'b110, 1'b1, 0), 0, 0);
  endfunction

  function automatic void mrs(int nck, int rank, int mr, logic [13:0] value);
    logic [17:0] bits = '0;
    bits[13:0] = value;
    put(nck, rank, 1'b1, bits, mr / 4, mr % 4);
    if (mr == 5) read_dbi_on[rank] = value[12];
  endfunction

  function automatic void wr(int nck, int rank, int bg, int ba, int col, logic [71:0] beat[8],
                             logic [8:0] dbi_n[8]);
    put(nck, rank, 1'b1, cmd_bits(3'b100, 1'b0, col), bg, ba);
    for (int k = 0; k < 4; k++) begin
      sched_wren[nck+WRLAT+k]          = 1'b1;
      sched_wrdata[nck+WRLAT+WRDATA+k] = {beat[2*k+1], beat[2*k]};
      sched_mask[nck+WRLAT+WRDATA+k]   = {dbi_n[2*k+1], dbi_n[2*k]};
    end
  endfunction

  function automatic void rd(int nck, int rank, int bg, int ba, int col);
    int enable = nck + RDEN + (read_dbi_on[rank] ? 4 : 0);
    put(nck, rank, 1'b1, cmd_bits(3'b101, 1'b0, col), bg, ba);
    for (int k = 0; k < 4; k++) sched_rden[enable+k] = 1'b1;
  endfunction

  task automatic wait_nck(int nck);
    while ((edges - 1) * 4 <= nck) @(posedge clk);
  endtask

  // ==========================================================================
  // Read data collection
  // ==========================================================================
  tdmc_dram_burst received[$];
  tdmc_dram_burst partial;
  int             partial_beats = 0;

  initial forever begin
    @(negedge clk);
    for (int p = 0; p < DFI_PHASES; p++) begin
      if (dfi.rddata_valid[p]) begin
        if (partial == null) partial = new();
        partial.beat[partial_beats]    = dfi.rddata[p*DFI_DATA_W+:BEAT_W];
        partial.beat[partial_beats+1]  = dfi.rddata[p*DFI_DATA_W+BEAT_W+:BEAT_W];
        partial.dbi_n[partial_beats]   = dfi.rddata_dbi[p*DFI_MASK_W+:LANES];
        partial.dbi_n[partial_beats+1] = dfi.rddata_dbi[p*DFI_MASK_W+LANES+:LANES];
        partial_beats += 2;
        if (partial_beats == 8) begin
          received.push_back(partial);
          partial       = null;
          partial_beats = 0;
        end
      end
    end
  end

  task automatic next_read(output tdmc_dram_burst burst);
    int waited = 0;
    while (received.size() == 0 && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (received.size() == 0) begin
      check(1'b0, "read burst never returned");
      burst = new();
    end else burst = received.pop_front();
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  function automatic void check(bit ok, string what);
    if (ok) return;
    failures++;
    $display("SELFTEST FAIL: %s", what);
  endfunction

  // Lane l of beat i takes lane (l + i) mod 9 of the reference bytes
  function automatic logic [71:0] rotate(logic [71:0] bytes, int i);
    logic [71:0] result;
    for (int l = 0; l < LANES; l++) result[l*8+:8] = bytes[((l+i)%LANES)*8+:8];
    return result;
  endfunction

  function automatic logic [8:0] rotate_bits(logic [8:0] bits, int i);
    logic [8:0] result;
    for (int l = 0; l < LANES; l++) result[l] = bits[(l+i)%LANES];
    return result;
  endfunction

  function automatic void check_burst(tdmc_dram_burst burst, logic [71:0] bytes, logic [8:0] dbi,
                                      string what);
    for (int i = 0; i < 8; i++) begin
      check(burst.beat[i] === rotate(bytes, i),
            $sformatf("%s beat %0d data %h, expected %h", what, i, burst.beat[i], rotate(bytes, i)));
      check(burst.dbi_n[i] === rotate_bits(dbi, i),
            $sformatf("%s beat %0d DBI_n %b, expected %b", what, i, burst.dbi_n[i], rotate_bits(dbi, i)));
    end
  endfunction

  // Expected violations as "name rank bank"
  string expected[$];

  function automatic void expect_violation(string name, int rank, int bank);
    expected.push_back($sformatf("%s %0d %0d", name, rank, bank));
  endfunction

  function automatic void compare_violations();
    string reported[$];
    foreach (dram.violations[i])
      reported.push_back($sformatf("%s %0d %0d", dram.violations[i].name, dram.violations[i].rank,
                                   dram.violations[i].bank));
    foreach (expected[i]) begin
      int found[$] = reported.find_first_index(item) with (item == expected[i]);
      check(found.size() != 0, $sformatf("planted violation not reported: %s", expected[i]));
      if (found.size() != 0) reported.delete(found[0]);
    end
    foreach (reported[i]) check(1'b0, $sformatf("unexpected violation: %s", reported[i]));
  endfunction

  // Anti cells in bank group 3 bank 1 of rank 1
  class selftest_polarity extends tdmc_cell_polarity;
    function new();
      super.new();
    endfunction

    virtual function bit anti_cell(int rank, int bg, int ba, int row, int col, int bit_index);
      return rank == 1 && bg == 3 && ba == 1;
    endfunction
  endclass

  // ==========================================================================
  // Script
  // ==========================================================================
  initial begin
    selftest_polarity polarity;
    logic [71:0]      beat      [8];
    logic [8:0]       dbi_n     [8];
    tdmc_dram_burst   burst;
    int               t;
    int               t0;
    int               flips;
    int               flip_base;
    int               weak_ref;
    int               stop;

    dram                 = new(7);
    phy                  = new(dfi, dram);
    polarity             = new();
    dram.polarity        = polarity;
    dram.report_as_error = 1'b0;
    phy.report_as_error  = 1'b0;
    dram.timing.set_ddr4_3200();
    dram.timing.t_refi   = REFI;
    phy.set_latencies(WRLAT, WRDATA, RDEN);
    phy.rd_latency       = RDLAT;
    failures             = 0;

    rst_n = 1'b0;
    fork
      phy.run();
    join_none
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // ------------------------------------------------------------------------
    // Power-up, MR5 and ZQCL
    // ------------------------------------------------------------------------
    t                  = now_nck() + 16;
    sched_reset[t]     = 1'b1;
    t                  = at(t + 200, 3);
    sched_cke[t]       = 2'b11;
    t                  = at(t + dram.timing.t_xpr, 3);
    mrs(t, 0, 5, 14'h1800);
    mrs(t + 4, 1, 5, 14'h0000);
    t                  = at(t + 4 + dram.timing.t_mod, 3);
    zqcl(t, 0);
    zqcl(t + 4, 1);
    t0                 = at(t + 4 + dram.timing.t_zqinit, 0);

    // ------------------------------------------------------------------------
    // Legal traffic on both ranks
    // ------------------------------------------------------------------------
    for (int i = 0; i < 8; i++) begin
      beat[i]  = rotate(BUS_BYTES, i);
      dbi_n[i] = rotate_bits(BUS_DBI, i);
    end
    act(t0, 0, 0, 0, 'h123);
    act(t0 + 4, 1, 1, 2, 'h45);
    wr(t0 + 22, 0, 0, 0, 'h40, beat, dbi_n);
    wr(t0 + 30, 1, 1, 2, 'h00, beat, dbi_n);
    rd(t0 + 54, 0, 0, 0, 'h40);
    rd(t0 + 62, 1, 1, 2, 'h00);
    pre(t0 + 69, 0, 0, 0);
    pre(t0 + 77, 1, 1, 2);
    ref_cmd(t0 + 99, 0);
    ref_cmd(t0 + 103, 1);

    // Read DBI on rank 1 alone, then a read of the same line
    t = at(t0 + 103 + dram.timing.t_rfc, 3);
    mrs(t, 1, 5, 14'h1000);
    act(at(t + dram.timing.t_mod, 0), 1, 1, 2, 'h45);
    t = at(t + dram.timing.t_mod, 0);
    rd(t + 22, 1, 1, 2, 'h00);
    pre(at(t + 52, 1), 1, 1, 2);
    t = at(t + 52 + dram.timing.t_rp, 3);
    mrs(t, 1, 5, 14'h0000);

    next_read(burst);
    check_burst(burst, READ_BYTES, READ_DBI, "rank 0 read with DBI");
    next_read(burst);
    check_burst(burst, BUS_BYTES, 9'h1ff, "rank 1 read without DBI");
    next_read(burst);
    check_burst(burst, RAW_READ, RAW_DBI, "rank 1 raw data read with DBI");
    for (int i = 0; i < 8; i++) begin
      check(dram.peek(0, 0, 0, 'h123, 'h40 + i) === rotate(STORED, i),
            $sformatf("rank 0 stored beat %0d %h, expected %h", i, dram.peek(0, 0, 0, 'h123, 'h40 + i),
                      rotate(STORED, i)));
      check(dram.peek(1, 1, 2, 'h45, i) === rotate(BUS_BYTES, i), $sformatf("rank 1 stored beat %0d", i));
    end

    // ------------------------------------------------------------------------
    // Back-to-back reads for utilization
    // ------------------------------------------------------------------------
    t = at(t + dram.timing.t_mod, 0);
    for (int g = 0; g < 4; g++) act(t + 4 * g, 0, g, 1, 'h300);
    wait_nck(t - 8);
    dram.util_clear();
    for (int i = 0; i < 8; i++) rd(t + 34 + 4 * i, 0, i % 4, 1, 'h80);
    t = t + 34 + 4 * 8;
    prea(at(t + dram.timing.t_rtp, 1), 0);
    wait_nck(t);
    check(dram.util_read_bursts == 8, $sformatf("utilization counted %0d read bursts, expected 8",
                                                dram.util_read_bursts));
    check(dram.util_write_bursts == 0, "utilization counted a write burst");
    for (int i = 0; i < 8; i++) begin
      next_read(burst);
      check_burst(burst, {9{8'hff}}, 9'h000, $sformatf("unwritten read %0d", i));
    end
    check(dram.violation_count == 0, "violations during legal traffic");
    check(phy.error_count == 0, "PHY errors during legal traffic");
    t = at(at(t + dram.timing.t_rtp, 1) + dram.timing.t_rp, 3);
    ref_cmd(t, 0);
    ref_cmd(t + 4, 1);
    t = at(t + 4 + dram.timing.t_rfc, 0);

    // ------------------------------------------------------------------------
    // Retention flips with cell polarity
    // ------------------------------------------------------------------------
    for (int c = 0; c < 8; c++) begin
      dram.poke(1, 3, 0, 9, c, {72{1'b1}});
      dram.poke(1, 3, 1, 9, c, {72{1'b0}});
    end
    flip_base = dram.flip_log.size();
    flips     = dram.inject_retention_flips(20, 1);
    check(flips == 20, $sformatf("injected %0d retention flips, asked for 20", flips));
    check(dram.flips_1to0 + dram.flips_0to1 == 20, "flip counters disagree with injected count");
    for (int i = flip_base; i < dram.flip_log.size(); i++) begin
      tdmc_dram_flip item;
      bit            anti;
      logic [71:0]   word;
      item = dram.flip_log[i];
      anti = polarity.anti_cell(item.rank, item.bg, item.ba, item.row, item.col, item.bit_index);
      word = dram.peek(item.rank, item.bg, item.ba, item.row, item.col);
      check(item.from_value == !anti, $sformatf("retention flip from %0d in a %s cell", item.from_value,
                                                anti ? "anti" : "true"));
      check(word[item.bit_index] == !item.from_value, "flipped bit not visible in the array");
    end
    flips = dram.inject_retention_probability(0.01, 1);
    check(int'(dram.flips_1to0 + dram.flips_0to1) == 20 + flips, "probability flips not counted");
    check(dram.flip_log.size() == flip_base + 20 + flips, "flip log size");

    // Read back the anti-cell line through the DFI
    act(t, 1, 3, 1, 9);
    rd(t + 22, 1, 3, 1, 0);
    pre(at(t + 52, 1), 1, 3, 1);
    t = at(t + 52 + dram.timing.t_rp, 0);
    begin
      logic [71:0] image [8];
      for (int c = 0; c < 8; c++) image[c] = '0;
      foreach (dram.flip_log[i]) begin
        tdmc_dram_flip item;
        item = dram.flip_log[i];
        if (item.rank == 1 && item.bg == 3 && item.ba == 1 && item.row == 9 && item.col < 8)
          image[item.col][item.bit_index] = ~image[item.col][item.bit_index];
      end
      next_read(burst);
      for (int c = 0; c < 8; c++)
        check(burst.beat[c] === image[c], $sformatf("anti-cell line beat %0d %h, expected %h", c,
                                                    burst.beat[c], image[c]));
    end

    // ------------------------------------------------------------------------
    // Weak cell against refresh
    // ------------------------------------------------------------------------
    for (int i = 0; i < 8; i++) begin
      beat[i]  = {72{1'b1}};
      dbi_n[i] = 9'h1ff;
    end
    act(t, 0, 2, 3, 'h77);
    wr(t + 22, 0, 2, 3, 'h10, beat, dbi_n);
    pre(at(t + 22 + 20 + dram.timing.t_wr, 1), 0, 2, 3);
    t = at(t + 22 + 20 + dram.timing.t_wr + dram.timing.t_rp, 3);
    wait_nck(t);
    dram.add_weak_cell(0, 2, 3, 'h77, 'h13, 5, 3000);
    dram.poke(0, 2, 3, 'h77, 'h18, '0);
    dram.add_weak_cell(0, 2, 3, 'h77, 'h18, 3, 3000);
    for (int i = 0; i < 3; i++) begin
      ref_cmd(t + 2000 * i, 0);
      ref_cmd(t + 2000 * i + 4, 1);
    end
    wait_nck(t + 4004 + dram.timing.t_rfc);
    check(dram.weak_cells[0].losses == 0, "weak cell lost data under refresh");
    dram.refresh_check[0] = 1'b0;
    weak_ref = t + 4000 + 3200;
    ref_cmd(t + 8000, 1);
    ref_cmd(weak_ref, 0);
    wait_nck(weak_ref + 8);
    dram.refresh_check[0] = 1'b1;
    check(dram.weak_cells[0].losses == 1, $sformatf("weak cell losses %0d after a long hold, expected 1",
                                                    dram.weak_cells[0].losses));
    check(dram.peek(0, 2, 3, 'h77, 'h13) === {{66{1'b1}}, 1'b0, {5{1'b1}}}, "weak cell bit not cleared");
    check(dram.weak_cells[1].losses == 0, "weak cell without charge lost data");
    check(dram.peek(0, 2, 3, 'h77, 'h18) === '0, "uncharged weak cell changed");
    check(dram.flip_log[$].cause == "weak cell", "weak cell flip cause");
    t = at(weak_ref + dram.timing.t_rfc, 0);

    // ------------------------------------------------------------------------
    // Clock stop in self-refresh, legal on rank 0 and late restart on rank 1
    // ------------------------------------------------------------------------
    t = at(t + 300 + dram.timing.t_rfc, 3);
    sched_cke[t] = 2'b00;
    put(t, 0, 1'b1, cmd_bits(3'b001, 1'b0, 0), 0, 0);
    sched_cs_n[t] = 2'b00;
    stop = at(t + dram.timing.t_cksre, 0);
    for (int n = stop; n < stop + 40; n++) sched_clkoff[n] = 1'b1;
    sched_cke[at(stop + 40 + dram.timing.t_cksrx, 3)] = 2'b01;
    sched_cke[at(stop + 44 + dram.timing.t_cksrx, 3)] = 2'b11;
    t = at(stop + 44 + dram.timing.t_cksrx + dram.timing.t_xsdll, 0);
    wait_nck(t);
    check(dram.clock_stops_sref == 1, $sformatf("%0d clock stops in self-refresh counted, expected 1",
                                                dram.clock_stops_sref));
    check(dram.violation_count == 0, "violations around a legal clock stop");
    t = t + 32;
    sched_cke[t + 3] = 2'b00;
    put(t + 3, 0, 1'b1, cmd_bits(3'b001, 1'b0, 0), 0, 0);
    sched_cs_n[t + 3] = 2'b00;
    stop = at(t + 3 + dram.timing.t_cksre, 0);
    for (int n = stop; n < stop + 40; n++) sched_clkoff[n] = 1'b1;
    sched_cke[at(stop + 40, 3)] = 2'b11;
    expect_violation("tCKSRX", 0, -1);
    expect_violation("tCKSRX", 1, -1);
    t = at(t + 3 + dram.timing.t_cksre + 44 + dram.timing.t_xsdll, 0);
    for (int n = t; n < t + 8; n++) sched_clkoff[n] = 1'b1;
    expect_violation("clock stop", 0, -1);
    expect_violation("clock stop", 1, -1);
    t = at(t + 16, 0);

    // ------------------------------------------------------------------------
    // Planted violations
    // ------------------------------------------------------------------------
    act(t, 0, 0, 1, 5);
    rd(t + 10, 0, 0, 1, 0);
    expect_violation("tRCD", 0, 1);
    act(t + 16, 0, 0, 1, 6);
    expect_violation("ACT to open bank", 0, 1);
    expect_violation("tRC", 0, 1);
    pre(t + 25, 0, 0, 1);
    expect_violation("tRAS", 0, 1);

    t = t + 48;
    act(t, 0, 0, 2, 7);
    act(t + 8, 0, 1, 0, 7);
    act(t + 16, 0, 2, 0, 7);
    act(t + 24, 0, 3, 0, 7);
    act(t + 32, 0, 1, 1, 7);
    expect_violation("tFAW", 0, 5);

    for (int i = 0; i < 8; i++) beat[i] = {9{8'(i)}};
    wr(t + 38, 0, 1, 0, 'h20, beat, dbi_n);
    rd(t + 58, 0, 1, 0, 'h20);
    expect_violation("tWTR_L", 0, 4);

    t = at(t + 58 + 24, 3);
    ref_cmd(t, 0);
    expect_violation("REF with bank open", 0, 2);

    // Spurious read enable, then an ACT outside its phase
    sched_rden[at(t + 100, 1)] = 1'b1;
    act(at(t + 1000, 1), 1, 0, 0, 3);

    // Rank 1 goes without refresh past its limit, rank 0 is excused
    wait_nck(t + 200);
    dram.refresh_check[0] = 1'b0;
    expect_violation("tREFI", 1, -1);
    wait_nck(t + (dram.timing.postpone_max + 1) * REFI + 2000);

    // ------------------------------------------------------------------------
    // Results
    // ------------------------------------------------------------------------
    compare_violations();
    check(phy.error_count == 2, $sformatf("PHY reported %0d errors, expected 2", phy.error_count));
    if (phy.error_count == 2) begin
      check(phy.error_log[0].substr(0, 13) == "dfi_rddata_en ", $sformatf("PHY error text: %s", phy.error_log[0]));
      check(phy.error_log[1].substr(0, 25) == "DRAM_ACT to rank 1 in phas",
            $sformatf("PHY error text: %s", phy.error_log[1]));
    end
    check(received.size() == 2, $sformatf("%0d read bursts left over, expected 2", received.size()));

    $display("SELFTEST: %0d violations reported, %0d flips (%0d 1-to-0, %0d 0-to-1), %0d PHY errors",
             dram.violation_count, dram.flip_log.size(), dram.flips_1to0, dram.flips_0to1, phy.error_count);
    if (failures != 0) $fatal(1, "TEST FAILED: model_selftest, %0d checks failed", failures);
    $display("TEST PASSED: model_selftest");
    $finish;
  end

endmodule
