// ============================================================================
// tdmc_datapath_tb.sv : write path and read path loopback testbench
// ============================================================================
module tdmc_datapath_tb;
  import tdmc_pkg::*;

  // ==========================================================================
  // Test settings
  // ==========================================================================
  localparam int unsigned POOL_LINES = 48;
  localparam int unsigned RAND_CYCLES = 700;
  localparam int unsigned RESULT_LAT = 3;
  localparam int unsigned MIN_DATA_LAT = 10;

  typedef struct {
    int unsigned wrlat;
    int unsigned wrdata;
    int unsigned rddata_en;
    int unsigned phy_rdlat;
    bit          wr_dbi;
    bit          rd_dbi;
    bit          mid_reset;
  } tb_cfg_t;

  // tphy_wrlat, tphy_wrdata, trddata_en, PHY read latency (nCK), write DBI,
  // read DBI, reset in mid-traffic
  tb_cfg_t configs[$] = '{
      '{14, 0, 14, 4, 1'b1, 1'b1, 1'b0},
      '{14, 2, 18, 9, 1'b1, 1'b0, 1'b1},
      '{10, 0, 0, 2, 1'b0, 1'b1, 1'b0},
      '{11, 1, 1, 7, 1'b0, 1'b0, 1'b1},
      '{17, 3, 23, 13, 1'b1, 1'b1, 1'b1},
      '{9, 1, 5, 3, 1'b1, 1'b1, 1'b0},
      '{21, 0, 30, 6, 1'b0, 1'b1, 1'b0},
      '{13, 2, 11, 1, 1'b1, 1'b0, 1'b0}
  };

  // ==========================================================================
  // Clock, reset and DUTs
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  tdmc_cfg_if csr_bus ();
  tdmc_cmd_if cmd ();
  tdmc_wdata_if port_wdata[NUM_PORTS] ();
  tdmc_wdata_if scrub_wdata ();
  tdmc_wdata_if prof_wdata ();
  tdmc_rd_result_if rd_result ();

  logic [           DFI_PHASES-1:0] wr_en;
  logic [DFI_PHASES*DFI_DATA_W-1:0] wr_data;
  logic [DFI_PHASES*DFI_MASK_W-1:0] wr_mask;
  logic [ DFI_PHASES*MAX_RANKS-1:0] wr_cs_n;
  logic [           DFI_PHASES-1:0] rd_en;
  logic [ DFI_PHASES*MAX_RANKS-1:0] rd_cs_n;
  logic [DFI_PHASES*DFI_DATA_W-1:0] dfi_rddata;
  logic [           DFI_PHASES-1:0] dfi_rddata_valid;
  logic [DFI_PHASES*DFI_MASK_W-1:0] dfi_rddata_dbi;

  tdmc_wpath u_wpath (
      .clk        (clk),
      .rst_n      (rst_n),
      .csr        (csr_bus.unit),
      .cmd        (cmd.sink),
      .port_wdata (port_wdata),
      .scrub_wdata(scrub_wdata.wpath),
      .prof_wdata (prof_wdata.wpath),
      .rd_result  (rd_result.sink),
      .wr_en      (wr_en),
      .wr_data    (wr_data),
      .wr_mask    (wr_mask),
      .wr_cs_n    (wr_cs_n)
  );

  tdmc_rpath u_rpath (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr             (csr_bus.unit),
      .cmd             (cmd.sink),
      .rd_en           (rd_en),
      .rd_cs_n         (rd_cs_n),
      .dfi_rddata      (dfi_rddata),
      .dfi_rddata_valid(dfi_rddata_valid),
      .dfi_rddata_dbi  (dfi_rddata_dbi),
      .rd_result       (rd_result.source)
  );

  // ==========================================================================
  // Reference coding, written from the coding rules
  // ==========================================================================
  function automatic logic [7:0] ref_hsiao(logic [63:0] d);
    logic [7:0] c = '0;
    for (int j = 0; j < 64; j++) if (d[j]) c ^= HSIAO_COL[j];
    return c;
  endfunction

  function automatic logic [6:0] ref_sec(logic [63:0] s, logic f);
    logic [6:0] c = f ? SEC_COL[0] : 7'd0;
    for (int j = 0; j < 64; j++) if (s[j]) c ^= SEC_COL[j+1];
    return c;
  endfunction

  function automatic code_mode_e ref_mode(req_op_e op, code_mode_e mode);
    if (op == OP_FILL || op == OP_COMPARE) return CODE_RAW;
    if (mode == CODE_RAW) return CODE_SECDED;
    return mode;
  endfunction

  function automatic int weak_count(logic [63:0] d, int width, cell_pol_e pol);
    int ones = 0;
    for (int i = 0; i < width; i++) ones += d[i];
    return (pol == POL_TRUE) ? ones : width - ones;
  endfunction

  function automatic logic [71:0] ref_encode(logic [63:0] d, logic [7:0] raw_ecc, code_mode_e m,
                                             cell_pol_e pol);
    logic [71:0] s;
    logic [ 7:0] f;
    logic        fw;
    case (m)
      CODE_BYTEINV: begin
        for (int i = 0; i < 8; i++) begin
          f[i]      = weak_count(64'(d[8*i+:8]), 8, pol) > 4;
          s[8*i+:8] = f[i] ? ~d[8*i+:8] : d[8*i+:8];
        end
        s[71:64] = f;
      end
      CODE_WORDINV: begin
        fw       = weak_count(d, 64, pol) > 32;
        s[63:0]  = fw ? ~d : d;
        s[64]    = fw;
        s[71:65] = ref_sec(s[63:0], fw);
      end
      CODE_RAW: s = {raw_ecc, d};
      default:  s = {ref_hsiao(d), d};
    endcase
    return s;
  endfunction

  function automatic logic [8:0] ref_wr_dbi(logic [71:0] s, code_mode_e m, cell_pol_e pol, bit en);
    logic [8:0] dbi;
    for (int lane = 0; lane < 9; lane++) begin
      if (!en) dbi[lane] = 1'b1;
      else if (lane < 8 && (m == CODE_BYTEINV || m == CODE_WORDINV)) dbi[lane] = (pol == POL_ANTI);
      else dbi[lane] = !($countones(s[8*lane+:8]) < 4);
    end
    return dbi;
  endfunction

  // Device read: drive ~S with dbi_n 0 when S has more than four zeros
  function automatic void device_read(logic [71:0] s, bit en, output logic [71:0] r,
                                      output logic [8:0] dbi);
    for (int lane = 0; lane < 9; lane++) begin
      if (en && (8 - $countones(s[8*lane+:8])) > 4) begin
        r[8*lane+:8] = ~s[8*lane+:8];
        dbi[lane]    = 1'b0;
      end else begin
        r[8*lane+:8] = s[8*lane+:8];
        dbi[lane]    = en ? 1'b1 : 1'($urandom);
      end
    end
  endfunction

  function automatic void ref_decode(logic [71:0] r, logic [8:0] dbi, code_mode_e m, cell_pol_e pol,
                                     bit en, output logic [63:0] d, output logic [7:0] ecc,
                                     output rd_status_e st, output logic [7:0] syn);
    logic [71:0] s;
    logic [ 7:0] hs;
    logic [ 6:0] ss;
    logic [ 7:0] contra;
    logic [ 7:0] rb;
    logic        db;
    for (int lane = 0; lane < 9; lane++)
    s[8*lane+:8] = (en && !dbi[lane]) ? ~r[8*lane+:8] : r[8*lane+:8];
    ecc = s[71:64];
    st  = RD_OK;
    syn = '0;
    d   = s[63:0];
    case (m)
      CODE_SECDED: begin
        hs  = ref_hsiao(s[63:0]) ^ s[71:64];
        syn = hs;
        if (hs != 0) begin
          st = RD_UNCORR;
          if ($countones(hs) == 1) st = RD_CORRECTED;
          for (int j = 0; j < 64; j++) begin
            if (HSIAO_COL[j] == hs) begin
              d[j] = ~d[j];
              st   = RD_CORRECTED;
            end
          end
        end
      end
      CODE_BYTEINV: begin
        for (int i = 0; i < 8; i++) begin
          if (en) begin
            rb = r[8*i+:8];
            db = dbi[i];
          end else begin
            rb = (pol == POL_TRUE) ? ~s[8*i+:8] : s[8*i+:8];
            db = (pol == POL_ANTI);
          end
          d[8*i+:8] = (s[64+i] ^ db) ? rb : ~rb;
          if (pol == POL_TRUE) contra[i] = en && dbi[i] && ($countones(r[8*i+:8]) > 4);
          else contra[i] = en && !dbi[i];
        end
        syn = contra;
        if (contra != 0) st = RD_CONTRA;
      end
      CODE_WORDINV: begin
        logic [64:0] info;
        info = s[64:0];
        ss   = ref_sec(s[63:0], s[64]) ^ s[71:65];
        syn  = {1'b0, ss};
        if (ss != 0) begin
          st = RD_UNCORR;
          if ($countones(ss) == 1) st = RD_CORRECTED;
          if (ss == SEC_COL[0]) begin
            info[64] = ~info[64];
            st       = RD_CORRECTED;
          end
          for (int j = 0; j < 64; j++) begin
            if (SEC_COL[j+1] == ss) begin
              info[j] = ~info[j];
              st      = RD_CORRECTED;
            end
          end
        end
        d = info[63:0] ^ {64{info[64]}};
      end
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // Line sources
  // ==========================================================================
  logic [LINE_W-1:0] port_line [  NUM_PORTS] [PORT_LINES];
  bit                port_busy [  NUM_PORTS] [PORT_LINES];
  logic [LINE_W-1:0] scrub_line[SCRUB_LINES];
  bit                scrub_busy[SCRUB_LINES];

  // Profiler pattern, a function of the line address only
  function automatic logic [RAW_LINE_W-1:0] prof_pattern(longint addr);
    logic [RAW_LINE_W-1:0] p;
    logic [          31:0] x = 32'(addr) * 32'h9e3779b9 + 32'h7f4a7c15;
    for (int i = 0; i < RAW_LINE_W / 32; i++) begin
      x ^= x << 13;
      x ^= x >> 17;
      x ^= x << 5;
      p[32*i+:32] = x;
    end
    return p;
  endfunction

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_buf
    assign port_wdata[p].rd_ecc  = '0;
    assign port_wdata[p].rd_strb = '1;
    always @(posedge clk) begin
      if (port_wdata[p].rd_en) port_wdata[p].rd_data <= port_line[p][port_wdata[p].rd_line];
      else port_wdata[p].rd_data <= 'x;
    end
  end

  assign scrub_wdata.rd_ecc  = '0;
  assign scrub_wdata.rd_strb = '1;
  assign prof_wdata.rd_strb  = '1;

  always @(posedge clk) begin
    if (scrub_wdata.rd_en) scrub_wdata.rd_data <= scrub_line[scrub_wdata.rd_line%SCRUB_LINES];
    else scrub_wdata.rd_data <= 'x;
    if (prof_wdata.rd_en) begin
      {prof_wdata.rd_ecc, prof_wdata.rd_data} <= prof_pattern(longint'(prof_wdata.rd_line_addr));
    end else begin
      {prof_wdata.rd_ecc, prof_wdata.rd_data} <= 'x;
    end
  end

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================
  typedef struct {
    longint                 addr;
    int                     rank;
    int                     src;
    int                     buf_idx;
    code_mode_e             mode;
    cell_pol_e              pol;
    logic [RAW_LINE_W-1:0]  stored;
    logic [BEATS*LANES-1:0] dbi;
    longint                 data_nck;
    int                     got;
    logic [RAW_LINE_W-1:0]  bus;
    logic [BEATS*LANES-1:0] mask;
  } wr_burst_t;

  typedef struct {
    longint                addr;
    cas_tag_t              tag;
    code_mode_e            mode;
    logic [RAW_LINE_W-1:0] flip;
    int                    nflips;
    int                    want;
  } rd_cmd_t;

  typedef struct {
    cas_tag_t              tag;
    logic [LINE_W-1:0]     data;
    logic [ECC_LINE_W-1:0] ecc;
    rd_status_e            status;
    logic [2:0]            err_beat;
    logic [7:0]            syndrome;
    longint                due_cycle;
    int                    want;
  } rd_expect_t;

  // Directed accesses fix the mode, polarity, data and flips
  typedef struct {
    bit         on;
    code_mode_e mode;
    cell_pol_e  pol;
    int         flip_kind;
  } directed_t;

  directed_t directed = '{on: 1'b0, mode: CODE_SECDED, pol: POL_TRUE, flip_kind: 0};

  typedef struct {
    logic [LINE_W-1:0]     data;
    logic [ECC_LINE_W-1:0] raw_ecc;
    code_mode_e            attr_mode;
    cell_pol_e             pol;
    bit                    raw;
  } golden_t;

  tb_cfg_t                                cfg_now;
  longint                                 cycle = 0;
  logic                                   rst_n_q = 1'b1;
  int                                     errors;
  logic       [           RAW_LINE_W-1:0] mem            [longint];
  golden_t                                golden         [longint];
  bit                                     line_busy      [longint];
  wr_burst_t                              wr_q           [$];
  int                                     exp_wr_en      [longint];
  int                                     exp_rd_en      [longint];
  int                                     rd_en_phases;
  rd_cmd_t                                phy_q          [$];
  rd_expect_t                             exp_q          [$];
  logic       [DFI_DATA_W+DFI_MASK_W-1:0] rd_sched       [longint];
  int                                     release_due    [longint] [$];

  // Coverage of the cases that must occur
  int                                     seen_status    [4]       [4];
  int                                     seen_merge;
  int                                     seen_directed;
  int                                     seen_cancel;
  int                                     seen_four_ones;
  int                                     seen_b2b_write;
  int                                     seen_b2b_read;
  int                                     seen_rd_split;
  int                                     lines_written;
  int                                     lines_read;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // Port buffer signals as plain arrays, for indexing by a variable
  logic [NUM_PORTS-1:0]             port_rd_en;
  logic [NUM_PORTS-1:0][ BUF_W-1:0] port_rd_line;
  logic [NUM_PORTS-1:0]             port_release_en;
  logic [NUM_PORTS-1:0][ BUF_W-1:0] port_release_line;
  logic [NUM_PORTS-1:0]             port_merge_en;
  logic [NUM_PORTS-1:0][ BUF_W-1:0] port_merge_line;
  logic [NUM_PORTS-1:0][LINE_W-1:0] port_merge_data;
  logic [NUM_PORTS-1:0]             port_cancel_en;
  logic [NUM_PORTS-1:0][ BUF_W-1:0] port_cancel_line;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_sig
    assign port_rd_en[p]        = port_wdata[p].rd_en;
    assign port_rd_line[p]      = port_wdata[p].rd_line;
    assign port_release_en[p]   = port_wdata[p].release_en;
    assign port_release_line[p] = port_wdata[p].release_line;
    assign port_merge_en[p]     = port_wdata[p].merge_en;
    assign port_merge_line[p]   = port_wdata[p].merge_line;
    assign port_merge_data[p]   = port_wdata[p].merge_data;
    assign port_cancel_en[p]    = port_wdata[p].cancel_en;
    assign port_cancel_line[p]  = port_wdata[p].cancel_line;
  end

  // ==========================================================================
  // DFI-side monitor and memory model
  // ==========================================================================
  // Outputs driven in cycle u reach the pins in cycle u + 1, so phase p is
  // nCK 4(u + 1) + p. A CAS on cmd in cycle t is at nCK 4(t + 1) + 2.
  always @(posedge clk) begin
    // A synchronous reset clears the outputs from its second cycle on
    if (rst_n) monitor_cycle();
    else if (!rst_n_q && (wr_en != '0 || rd_en != '0 || rd_result.valid || port_rd_en != '0 ||
                          port_merge_en != '0 || port_cancel_en != '0 || port_release_en != '0))
      fail("activity during reset");
    rst_n_q <= rst_n;
    drive_phy();
    cycle <= cycle + 1;
  end

  task automatic monitor_cycle();
    begin
      // Write CAS
      if (cmd.cas.valid && cmd.cas.write) begin
        wr_burst_t                  b;
        longint                     c = 4 * (cycle + 1) + 2;
        logic      [    LINE_W-1:0] d;
        logic      [ECC_LINE_W-1:0] e = '0;
        b.addr    = longint'(cmd.cas.tag.line_addr);
        b.rank    = int'(cmd.cas.rank);
        b.src     = int'(cmd.cas.tag.src);
        b.buf_idx = int'(cmd.cas.tag.buf_idx);
        b.mode    = ref_mode(cmd.cas.tag.op, cmd.cas.tag.attr.mode);
        b.pol     = cmd.cas.tag.attr.pol;
        if (b.src < NUM_PORTS) d = port_line[b.src][b.buf_idx];
        else if (b.src == SRC_SCRUB) d = scrub_line[b.buf_idx%SCRUB_LINES];
        else {e, d} = prof_pattern(b.addr);
        for (int beat = 0; beat < BEATS; beat++) begin
          b.stored[72*beat+:72] = ref_encode(d[64*beat+:64], e[8*beat+:8], b.mode, b.pol);
          b.dbi[9*beat+:9]      = ref_wr_dbi(b.stored[72*beat+:72], b.mode, b.pol, cfg_now.wr_dbi);
          if (b.mode == CODE_BYTEINV)
            for (int i = 0; i < 8; i++) if ($countones(d[64*beat+8*i+:8]) == 4) seen_four_ones++;
        end
        b.data_nck = c + cfg_now.wrlat + cfg_now.wrdata;
        b.got      = 0;
        for (int k = 0; k < 4; k++) begin
          if (exp_wr_en.exists(c + cfg_now.wrlat + k)) fail("overlapping write enables");
          exp_wr_en[c+cfg_now.wrlat+k] = b.rank;
        end
        wr_q.push_back(b);
        golden[b.addr].data      = d;
        golden[b.addr].raw_ecc   = e;
        golden[b.addr].attr_mode = cmd.cas.tag.attr.mode;
        golden[b.addr].pol       = b.pol;
        golden[b.addr].raw       = (b.mode == CODE_RAW);
      end

      // Read CAS
      if (cmd.cas.valid && !cmd.cas.write) begin
        longint c = 4 * (cycle + 1) + 2;
        for (int k = 0; k < 4; k++) exp_rd_en[c+cfg_now.rddata_en+k] = int'(cmd.cas.rank);
      end

      for (int p = 0; p < DFI_PHASES; p++) begin
        longint n = 4 * (cycle + 1) + p;

        // Write enable and rank
        if (exp_wr_en.exists(n)) begin
          if (!wr_en[p]) fail($sformatf("wr_en missing at nCK %0d", n));
          if (wr_cs_n[2*p+:2] != ~(2'b01 << exp_wr_en[n])) fail("wr_cs_n wrong rank");
          exp_wr_en.delete(n);
        end else if (wr_en[p]) begin
          fail($sformatf("unexpected wr_en at nCK %0d", n));
        end

        // Write data
        if (wr_q.size() > 0 && n >= wr_q[0].data_nck) begin
          int k = wr_q[0].got;
          if (n != wr_q[0].data_nck + k) fail("write data phase out of order");
          wr_q[0].bus[144*k+:144] = wr_data[DFI_DATA_W*p+:DFI_DATA_W];
          wr_q[0].mask[18*k+:18]  = wr_mask[DFI_MASK_W*p+:DFI_MASK_W];
          wr_q[0].got++;
          if (wr_q[0].got == 4) begin
            wr_burst_t b = wr_q.pop_front();
            logic [RAW_LINE_W-1:0] cells;
            for (int lane = 0; lane < BEATS * LANES; lane++) begin
              cells[8*lane+:8] = b.mask[lane] ? b.bus[8*lane+:8] : ~b.bus[8*lane+:8];
            end
            if (cells != b.stored)
              fail($sformatf("stored line %0d differs from reference", b.addr));
            if (b.mask != b.dbi)
              fail($sformatf("write dbi_n of line %0d %h, expected %h", b.addr, b.mask, b.dbi));
            for (int beat = 0; beat < BEATS; beat++) begin
              if (b.mode == CODE_WORDINV && weak_count(cells[72*beat+:64], 64, b.pol) > 32)
                fail("beat weak majority");
              if (b.mode == CODE_BYTEINV)
                for (int i = 0; i < 8; i++)
                if (weak_count(64'(cells[72*beat+8*i+:8]), 8, b.pol) > 4)
                  fail("byte weak majority");
            end
            mem[b.addr] = cells;
            line_busy.delete(b.addr);
            lines_written++;
          end
        end

        // Read enable, and the PHY returning the burst after its latency
        if (exp_rd_en.exists(n)) begin
          if (!rd_en[p]) fail($sformatf("rd_en missing at nCK %0d", n));
          if (rd_cs_n[2*p+:2] != ~(2'b01 << exp_rd_en[n])) fail("rd_cs_n wrong rank");
          exp_rd_en.delete(n);
        end else if (rd_en[p]) begin
          fail($sformatf("unexpected rd_en at nCK %0d", n));
        end
        if (rd_en[p]) begin
          if (rd_en_phases == 0) phy_read(n + cfg_now.phy_rdlat);
          rd_en_phases = (rd_en_phases + 1) % 4;
        end
      end

      // Write buffer release, one cycle after the fetch
      if (release_due.exists(cycle)) begin
        foreach (release_due[cycle][i]) begin
          int key = release_due[cycle][i];
          int src = key / 64;
          int line = key % 64;
          logic en;
          logic [BUF_W-1:0] rl;
          en = (src < NUM_PORTS) ? port_release_en[src] : (src == SRC_SCRUB) ?
              scrub_wdata.release_en : prof_wdata.release_en;
          rl = (src < NUM_PORTS) ? port_release_line[src] : (src == SRC_SCRUB) ?
              scrub_wdata.release_line : prof_wdata.release_line;
          if (!en || int'(rl) != line)
            fail($sformatf("missing release of src %0d line %0d", src, line));
          if (src < NUM_PORTS) port_busy[src][line] = 0;
          else if (src == SRC_SCRUB) scrub_busy[line%SCRUB_LINES] = 0;
        end
        release_due.delete(cycle);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_rd_en[p]) release_due[cycle+1].push_back(p * 64 + int'(port_rd_line[p]));
      end
      if (scrub_wdata.rd_en)
        release_due[cycle+1].push_back(SRC_SCRUB * 64 + int'(scrub_wdata.rd_line));
      if (prof_wdata.rd_en)
        release_due[cycle+1].push_back(SRC_PROF * 64 + int'(prof_wdata.rd_line));

      // Read results, merge and cancel
      check_result();
    end
  endtask

  // Stored line with injected flips, through the device read DBI rule
  function automatic void phy_read(longint start);
    rd_cmd_t                     rc;
    rd_expect_t                  ex;
    logic       [RAW_LINE_W-1:0] cells;
    rd_status_e                  worst = RD_OK;
    logic       [           7:0] beat_syn      [BEATS];
    rd_status_e                  beat_st       [BEATS];
    if (phy_q.size() == 0) begin
      fail("rd_en without a read command");
      return;
    end
    rc    = phy_q.pop_front();
    cells = mem[rc.addr] ^ rc.flip;
    ex.tag  = rc.tag;
    ex.want = rc.want;
    for (int beat = 0; beat < BEATS; beat++) begin
      logic [71:0] r;
      logic [ 8:0] dbi;
      logic [63:0] d;
      logic [ 7:0] ecc;
      device_read(cells[72*beat+:72], cfg_now.rd_dbi, r, dbi);
      ref_decode(r, dbi, rc.mode, rc.tag.attr.pol, cfg_now.rd_dbi, d, ecc, beat_st[beat],
                 beat_syn[beat]);
      ex.data[64*beat+:64] = d;
      ex.ecc[8*beat+:8]    = ecc;
      if (beat_st[beat] > worst) worst = beat_st[beat];
      rd_sched[start+beat/2][72*(beat%2)+:72]          = r;
      rd_sched[start+beat/2][DFI_DATA_W+9*(beat%2)+:9] = dbi;
    end
    ex.status   = worst;
    ex.err_beat = 0;
    for (int beat = BEATS - 1; beat >= 0; beat--)
    if (beat_st[beat] == worst) ex.err_beat = 3'(beat);
    ex.syndrome  = beat_syn[ex.err_beat];
    ex.due_cycle = (start + 3) / 4 + RESULT_LAT;
    if ((start % 4) != 0) seen_rd_split++;

    // Identity against the written data, independent of the reference decoder
    if (rc.nflips == 0 && ex.data != golden[rc.addr].data)
      fail("reference decode is not the identity");
    if (rc.nflips == 1 && rc.mode inside {CODE_SECDED, CODE_WORDINV} &&
        (ex.data != golden[rc.addr].data || ex.status != RD_CORRECTED))
      fail("reference single-bit correction");
    exp_q.push_back(ex);
  endfunction

  task automatic check_result();
    bit pwrite_ok = 0;
    bit pwrite_bad = 0;
    rd_expect_t ex;
    if (rd_result.valid) begin
      if (exp_q.size() == 0) begin
        fail("unexpected read result");
      end else begin
        ex = exp_q.pop_front();
        if (cycle != ex.due_cycle)
          fail($sformatf("result at cycle %0d, expected %0d", cycle, ex.due_cycle));
        if (rd_result.info.tag != ex.tag) fail("result tag");
        seen_directed += (ex.want >= 0);
        if (ex.want >= 0 && int'(rd_result.info.status) != ex.want)
          fail($sformatf(
               "directed read: status %s, case needs %0d", rd_result.info.status.name(), ex.want));
        if (rd_result.info.status != ex.status)
          fail($sformatf(
               "status %s expected %s line %0d",
               rd_result.info.status.name(),
               ex.status.name(),
               ex.tag.line_addr
               ));
        if (rd_result.data != ex.data) fail($sformatf("result data line %0d", ex.tag.line_addr));
        if (rd_result.ecc != ex.ecc) fail("result ecc");
        if (rd_result.info.err_beat != ex.err_beat) fail("result err_beat");
        if (rd_result.info.syndrome != ex.syndrome) fail("result syndrome");
        seen_status[ref_mode(ex.tag.op, ex.tag.attr.mode)][ex.status]++;
        pwrite_ok  = (ex.tag.op == OP_PWRITE) && (ex.status inside {RD_OK, RD_CORRECTED});
        pwrite_bad = (ex.tag.op == OP_PWRITE) && (ex.status inside {RD_UNCORR, RD_CONTRA});
        seen_merge += pwrite_ok;
        seen_cancel += pwrite_bad;
        line_busy.delete(longint'(ex.tag.line_addr));
        lines_read++;
      end
    end else if (exp_q.size() > 0 && cycle > exp_q[0].due_cycle) begin
      fail("read result missing");
      void'(exp_q.pop_front());
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit mine = (pwrite_ok || pwrite_bad) && (int'(ex.tag.src) == p);
      if (port_merge_en[p] != (pwrite_ok && mine)) fail($sformatf("merge_en port %0d", p));
      if (port_cancel_en[p] != (pwrite_bad && mine)) fail($sformatf("cancel_en port %0d", p));
      if (port_merge_en[p] && (port_merge_line[p] != ex.tag.buf_idx ||
                               port_merge_data[p] != ex.data))
        fail("merge line or data");
      if (port_cancel_en[p] && port_cancel_line[p] != ex.tag.buf_idx) fail("cancel line");
    end
    if (scrub_wdata.merge_en || scrub_wdata.cancel_en || prof_wdata.merge_en || prof_wdata.cancel_en)
      fail("merge or cancel to a non-port source");
  endtask

  // PHY read data for the next cycle, after this cycle has scheduled its own
  task automatic drive_phy();
    for (int p = 0; p < DFI_PHASES; p++) begin
      longint n = 4 * (cycle + 1) + p;
      if (rst_n && rd_sched.exists(n)) begin
        dfi_rddata_valid[p] <= 1'b1;
        {dfi_rddata_dbi[DFI_MASK_W*p+:DFI_MASK_W],
         dfi_rddata[DFI_DATA_W*p+:DFI_DATA_W]}       <= rd_sched[n];
        rd_sched.delete(n);
      end else begin
        dfi_rddata_valid[p]                      <= 1'b0;
        dfi_rddata[DFI_DATA_W*p+:DFI_DATA_W]     <= {DFI_DATA_W{1'($urandom)}};
        dfi_rddata_dbi[DFI_MASK_W*p+:DFI_MASK_W] <= {DFI_MASK_W{1'($urandom)}};
      end
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic logic [63:0] pattern_word(int kind);
    logic [63:0] w;
    case (kind)
      0: w = {$urandom, $urandom};
      1: begin
        // every byte has exactly four ones
        for (int i = 0; i < 8; i++) begin
          logic [7:0] b = 8'h0f;
          for (int k = 0; k < 8; k++) begin
            int   j = $urandom_range(7, 0);
            logic t = b[k];
            b[k] = b[j];
            b[j] = t;
          end
          w[8*i+:8] = b;
        end
      end
      2: w = 64'(signed'(16'($urandom_range(65535, 0)) >>> $urandom_range(12, 0)));
      3: w = ($urandom_range(1, 0) != 0) ? 64'hffff_ffff_0000_0000 : 64'h0000_ffff_ffff_0000;
      4: w = ($urandom_range(1, 0) != 0) ? '0 : '1;
      default: w = {$urandom, $urandom} & {$urandom, $urandom};
    endcase
    return w;
  endfunction

  function automatic logic [LINE_W-1:0] pattern_line();
    logic [LINE_W-1:0] l;
    int kind = $urandom_range(5, 0);
    for (int beat = 0; beat < BEATS; beat++) begin
      l[64*beat+:64] = pattern_word(($urandom_range(3, 0) == 0) ? $urandom_range(5, 0) : kind);
    end
    return l;
  endfunction

  // Four-ones bytes, all zeros, all ones, a half-ones word, small negative
  // numbers and a beat one past the inversion threshold
  function automatic logic [LINE_W-1:0] directed_line();
    logic [LINE_W-1:0] l;
    l[63:0]    = pattern_word(1);
    l[127:64]  = '0;
    l[191:128] = '1;
    l[255:192] = 64'h0000_0000_ffff_ffff;
    l[319:256] = 64'h0f0f_0f0f_f0f0_f0f0;
    l[383:320] = -64'sd3;
    l[447:384] = 64'h0000_0001_ffff_ffff;
    l[511:448] = {$urandom, $urandom};
    return l;
  endfunction

  // Status each directed case must give, from the code properties alone
  function automatic int directed_status(code_mode_e mode, int flip_kind);
    case (flip_kind)
      0: return int'(RD_OK);
      5: return (mode == CODE_BYTEINV) ? -1 : int'(RD_CORRECTED);
      7: return (mode == CODE_SECDED) ? int'(RD_UNCORR) : -1;
      default: begin
        if (mode != CODE_BYTEINV) return int'(RD_OK);
        return cfg_now.rd_dbi ? int'(RD_CONTRA) : int'(RD_OK);
      end
    endcase
  endfunction

  // Wait until the line has been stored or its read result checked
  task automatic wait_line(longint addr);
    int guard = 0;
    while (line_busy.exists(
        addr
    ) && guard < 200) begin
      @(negedge clk);
      guard++;
    end
    if (guard == 200) fail($sformatf("line %0d never completed", addr));
  endtask

  // Every mode and polarity with no flip, one flip, two flips in a beat and
  // a contradicting flip of a four-ones byte, each read as a partial write
  task automatic run_directed();
    longint     addr = 1000;
    code_mode_e modes       [3] = '{CODE_SECDED, CODE_BYTEINV, CODE_WORDINV};
    int         kinds       [4] = '{0, 5, 7, 8};
    for (int m = 0; m < 3; m++) begin
      for (int p = 0; p < 2; p++) begin
        foreach (kinds[k]) begin
          cas_cmd_t cas;
          directed = '{on: 1'b1, mode: modes[m], pol: cell_pol_e'(p), flip_kind: kinds[k]};
          @(negedge clk);
          if (!make_write(addr, cas)) fail("directed write not issued");
          cmd.cas = cas;
          @(negedge clk);
          idle_cmd();
          wait_line(addr);
          if (!make_read(addr, cas)) fail("directed read not issued");
          cmd.cas = cas;
          @(negedge clk);
          idle_cmd();
          wait_line(addr);
          addr++;
        end
      end
    end
    directed.on = 1'b0;
    repeat (10) @(negedge clk);
  endtask

  task automatic idle_cmd();
    cmd.act = '0;
    cmd.pre = '0;
    cmd.mnt = '0;
    cmd.cas = '0;
  endtask

  // Issue one write CAS for a free pool line, or return 0
  function automatic bit make_write(longint addr, ref cas_cmd_t cas);
    int src;
    int idx = -1;
    if (line_busy.exists(addr)) return 0;
    case ($urandom_range(
        9, 0
    ))
      0, 1, 2, 3, 4, 5: src = $urandom_range(NUM_PORTS - 1, 0);
      6, 7: src = SRC_SCRUB;
      default: src = SRC_PROF;
    endcase
    if (directed.on) src = $urandom_range(NUM_PORTS - 1, 0);
    if (src < NUM_PORTS) begin
      for (int k = 0; k < PORT_LINES; k++) begin
        int j = (k + $urandom_range(PORT_LINES - 1, 0)) % PORT_LINES;
        if (!port_busy[src][j]) idx = j;
      end
      if (idx < 0) return 0;
      port_busy[src][idx] = 1;
      port_line[src][idx] = directed.on ? directed_line() : pattern_line();
    end else if (src == SRC_SCRUB) begin
      idx = $urandom_range(SCRUB_LINES - 1, 0);
      if (scrub_busy[idx]) return 0;
      scrub_busy[idx] = 1;
      scrub_line[idx] = pattern_line();
    end else begin
      idx = $urandom_range(PORT_LINES - 1, 0);
    end
    cas                = '0;
    cas.valid          = 1'b1;
    cas.write          = 1'b1;
    cas.rank           = RANK_W'($urandom);
    cas.tag.src        = SRC_W'(src);
    cas.tag.buf_idx    = BUF_W'(idx);
    cas.tag.entry      = ENTRY_W'($urandom);
    cas.tag.line_addr  = LINE_ADDR_W'(addr);
    cas.tag.attr.index = REGION_W'($urandom_range(16, 0));
    cas.tag.attr.pol   = cell_pol_e'($urandom);
    cas.tag.attr.mode  = code_mode_e'($urandom);
    if (directed.on) begin
      cas.tag.attr.pol  = directed.pol;
      cas.tag.attr.mode = directed.mode;
    end
    if (src == SRC_SCRUB) cas.tag.op = OP_SCRUB;
    else if (src == SRC_PROF) cas.tag.op = OP_FILL;
    else cas.tag.op = ($urandom_range(3, 0) == 0) ? OP_PWRITE : OP_WRITE;
    line_busy[addr] = 1;
    return 1;
  endfunction

  // Flips of the stored line: none, one, two in one beat, or a directed
  // region-contradiction flip of a byte with four ones
  function automatic void choose_flips(longint addr, code_mode_e mode, cell_pol_e pol,
                                       ref rd_cmd_t rc);
    int kind = directed.on ? directed.flip_kind : $urandom_range(9, 0);
    int beat = directed.on ? 0 : $urandom_range(BEATS - 1, 0);
    rc.flip   = '0;
    rc.nflips = 0;
    if (kind >= 5 && kind <= 6) begin
      rc.flip[$urandom_range(RAW_LINE_W-1, 0)] = 1'b1;
      rc.nflips = 1;
    end else if (kind == 7) begin
      int a = $urandom_range(71, 0);
      int b = (a + $urandom_range(70, 1)) % 72;
      rc.flip[72*beat+a] = 1'b1;
      rc.flip[72*beat+b] = 1'b1;
      rc.nflips = 2;
    end else if (kind >= 8 && mode == CODE_BYTEINV) begin
      // a 0-to-1 flip in true cells or 1-to-0 in anti cells of a four-ones byte
      for (int i = 0; i < 8; i++) begin
        logic [7:0] s = mem[addr][72*beat+8*i+:8];
        if ($countones(s) == 4 && rc.nflips == 0) begin
          for (int k = 0; k < 8; k++) begin
            if (rc.nflips == 0 && s[k] == (pol == POL_ANTI)) begin
              rc.flip[72*beat+8*i+k] = 1'b1;
              rc.nflips = 1;
            end
          end
        end
      end
    end
  endfunction

  function automatic bit make_read(longint addr, ref cas_cmd_t cas);
    rd_cmd_t rc;
    if (line_busy.exists(addr) || !golden.exists(addr) || !mem.exists(addr)) return 0;
    cas                = '0;
    cas.valid          = 1'b1;
    cas.write          = 1'b0;
    cas.rank           = RANK_W'($urandom);
    cas.tag.entry      = ENTRY_W'($urandom);
    cas.tag.line_addr  = LINE_ADDR_W'(addr);
    cas.tag.buf_idx    = BUF_W'($urandom);
    cas.tag.attr.index = REGION_W'($urandom_range(16, 0));
    cas.tag.attr.pol   = golden[addr].pol;
    cas.tag.attr.mode  = golden[addr].attr_mode;
    if (golden[addr].raw) begin
      cas.tag.op = OP_COMPARE;
      cas.tag.src = SRC_W'(SRC_PROF);
      cas.tag.attr.mode = CODE_RAW;
    end else begin
      case ($urandom_range(
          3, 0
      ))
        0: begin
          cas.tag.op  = OP_PWRITE;
          cas.tag.src = SRC_W'($urandom_range(NUM_PORTS - 1, 0));
        end
        1: begin
          cas.tag.op  = OP_SCRUB;
          cas.tag.src = SRC_W'(SRC_SCRUB);
        end
        default: begin
          cas.tag.op  = OP_READ;
          cas.tag.src = SRC_W'($urandom_range(NUM_PORTS - 1, 0));
        end
      endcase
    end
    if (directed.on) begin
      cas.tag.op  = OP_PWRITE;
      cas.tag.src = SRC_W'($urandom_range(NUM_PORTS - 1, 0));
    end
    rc.addr = addr;
    rc.tag  = cas.tag;
    rc.mode = ref_mode(cas.tag.op, cas.tag.attr.mode);
    choose_flips(addr, rc.mode, cas.tag.attr.pol, rc);
    rc.want = directed.on ? directed_status(rc.mode, directed.flip_kind) : -1;
    phy_q.push_back(rc);
    line_busy[addr] = 1;
    return 1;
  endfunction

  task automatic apply_cfg(tb_cfg_t c);
    cfg_now                     = c;
    csr_bus.cfg                 = '0;
    csr_bus.cmd                 = '0;
    csr_bus.cfg.dfi.tphy_wrlat  = 6'(c.wrlat);
    csr_bus.cfg.dfi.tphy_wrdata = 4'(c.wrdata);
    csr_bus.cfg.dfi.trddata_en  = 6'(c.rddata_en);
    csr_bus.cfg.misc.wr_dbi_en  = c.wr_dbi;
    csr_bus.cfg.misc.rd_dbi_en  = c.rd_dbi;
  endtask

  // Drop everything in flight, as a core reset does
  task automatic flush_scoreboard();
    foreach (wr_q[i]) begin
      golden.delete(wr_q[i].addr);
      mem.delete(wr_q[i].addr);
    end
    wr_q.delete();
    exp_wr_en.delete();
    exp_rd_en.delete();
    phy_q.delete();
    exp_q.delete();
    rd_sched.delete();
    release_due.delete();
    line_busy.delete();
    rd_en_phases = 0;
    foreach (port_busy[p, i]) port_busy[p][i] = 0;
    foreach (scrub_busy[i]) scrub_busy[i] = 0;
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    idle_cmd();
    flush_scoreboard();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Random traffic: back-to-back and spaced CAS, writes and reads mixed
  task automatic run_traffic(int cycles, int reset_at);
    bit last_write = 0;
    bit last_read = 0;
    for (int i = 0; i < cycles; i++) begin
      cas_cmd_t cas;
      bit       issued = 0;
      @(negedge clk);
      // Reset in mid-traffic, then a CAS in the first cycle out of reset
      if (i == reset_at) begin
        rst_n = 1'b0;
        idle_cmd();
        flush_scoreboard();
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        last_write = 0;
        last_read = 0;
      end
      cas = '0;
      if ($urandom_range(9, 0) < 7) begin
        longint addr = $urandom_range(POOL_LINES - 1, 0);
        if ($urandom_range(1, 0) == 0 || !mem.exists(addr)) issued = make_write(addr, cas);
        else issued = make_read(addr, cas);
      end
      cmd.cas = cas;
      if (issued && cas.write && last_write) seen_b2b_write++;
      if (issued && !cas.write && last_read) seen_b2b_read++;
      last_write = issued && cas.write;
      last_read  = issued && !cas.write;
    end
    @(negedge clk);
    idle_cmd();
    repeat (60) @(negedge clk);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    errors         = 0;
    seen_merge     = 0;
    seen_directed  = 0;
    seen_cancel    = 0;
    seen_four_ones = 0;
    seen_b2b_write = 0;
    seen_b2b_read  = 0;
    seen_rd_split  = 0;
    lines_written  = 0;
    lines_read     = 0;
    rd_en_phases   = 0;
    foreach (seen_status[m, s]) seen_status[m][s] = 0;
    idle_cmd();

    foreach (configs[k]) begin
      if (configs[k].wrlat + configs[k].wrdata < MIN_DATA_LAT)
        $fatal(1, "config %0d is below the write path minimum", k);
      apply_cfg(configs[k]);
      reset_dut(4);
      run_directed();
      run_traffic(RAND_CYCLES, configs[k].mid_reset ? RAND_CYCLES / 2 : -1);
      if (wr_q.size() != 0 || exp_q.size() != 0 || phy_q.size() != 0)
        fail($sformatf("config %0d: traffic left in flight", k));
      $display(
          "config %0d wrlat %0d wrdata %0d rddata_en %0d phy %0d wdbi %0d rdbi %0d: %0d errors", k,
          configs[k].wrlat, configs[k].wrdata, configs[k].rddata_en, configs[k].phy_rdlat,
          configs[k].wr_dbi, configs[k].rd_dbi, errors);
    end

    // The run must have reached every case it is meant to check
    if (seen_status[CODE_SECDED][RD_CORRECTED] == 0) fail("no SEC/DED correction seen");
    if (seen_status[CODE_SECDED][RD_UNCORR] == 0) fail("no SEC/DED double error seen");
    if (seen_status[CODE_WORDINV][RD_CORRECTED] == 0) fail("no 64-bit SEC correction seen");
    if (seen_status[CODE_BYTEINV][RD_CONTRA] == 0) fail("no region contradiction seen");
    if (seen_status[CODE_BYTEINV][RD_OK] == 0) fail("no clean per-byte read seen");
    if (seen_status[CODE_RAW][RD_OK] == 0) fail("no raw compare seen");
    if (seen_merge == 0 || seen_cancel == 0) fail("merge or cancel not seen");
    if (seen_directed < 100) fail($sformatf("only %0d directed reads checked", seen_directed));
    if (seen_four_ones == 0) fail("no byte with four ones written");
    if (seen_b2b_write == 0 || seen_b2b_read == 0) fail("no back-to-back CAS");
    if (seen_rd_split == 0) fail("no read burst split over two cycles");

    $display("lines written %0d, read %0d, merges %0d, cancels %0d, directed %0d", lines_written,
             lines_read, seen_merge, seen_cancel, seen_directed);
    foreach (seen_status[m]) begin
      $display("mode %0d: ok %0d corrected %0d uncorr %0d contra %0d", m, seen_status[m][0],
               seen_status[m][1], seen_status[m][2], seen_status[m][3]);
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
