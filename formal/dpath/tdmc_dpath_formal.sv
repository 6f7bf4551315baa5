// ============================================================================
// tdmc_dpath_formal.sv : write and read data path proof harness
// ============================================================================
module tdmc_dpath_formal
  import tdmc_pkg::*;
#(
    // DFI latencies in nCK, one set a task
    parameter int unsigned WRLAT     = 10,
    parameter int unsigned WRDATA    = 0,
    parameter int unsigned RDDATA_EN = 5,
    parameter int unsigned RDLAT     = 1,
    // Cycles of CAS history kept by the DRAM model
    parameter int unsigned HISTORY   = 7,
    // Depths of the CAS delay rings and the read tag FIFO, above the
    // longest latency and the most reads in flight of these tasks
    parameter int unsigned DEPTH     = 8
) (
    input logic clk,

    // Command issue
    input logic                   cas_valid,
    input logic                   cas_write,
    input req_op_e                cas_op,
    input logic [      SRC_W-1:0] cas_src,
    input logic [      BUF_W-1:0] cas_buf,
    input logic [    ENTRY_W-1:0] cas_entry,
    input logic [LINE_ADDR_W-1:0] cas_line,
    input cell_pol_e              cas_pol,
    input code_mode_e             cas_mode,
    input logic [   REGION_W-1:0] cas_region,

    // Port 0 write buffer, as the port writes it
    input logic                  beat_write,
    input logic [     BUF_W-1:0] beat_line,
    input logic                  beat_half,
    input logic [AXI_DATA_W-1:0] beat_data,
    input logic [AXI_STRB_W-1:0] beat_strb,
    input logic                  strb_write,
    input logic [     BUF_W-1:0] strb_line,
    input logic [LINE_BYTES-1:0] strb_value,

    // Lines of the other buffers, and read data of lines the model does not keep
    input logic [                LINE_W-1:0] port0_data,
    input logic [                LINE_W-1:0] other_data,
    input logic [            ECC_LINE_W-1:0] other_ecc,
    input logic [DFI_PHASES*DFI_DATA_W-1:0] junk_data,
    input logic [DFI_PHASES*DFI_MASK_W-1:0] junk_dbi,

    // Choices fixed after reset
    input logic       [LINE_ADDR_W-1:0] witness_line_in,
    input logic       [      BUF_W-1:0] witness_buf_in,
    input logic       [            2:0] witness_beat_in,
    input cell_pol_e                    witness_pol_in,
    input code_mode_e                   witness_mode_in,
    input logic                         wr_dbi_in,
    input logic                         rd_dbi_in
);

  typedef struct packed {
    logic     valid;
    logic     write;
    logic     witness;
    logic     from_buffer;
    cas_tag_t tag;
  } hist_t;

  // ==========================================================================
  // Reset and fixed choices
  // ==========================================================================
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started;

  // Each choice is taken from its input in the reset cycle and held after
  // it, so that registers following the configuration through reset see the
  // value of the whole run.
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [BUF_W-1:0]       buffer;
    logic [2:0]             beat;
    cell_pol_e              pol;
    code_mode_e             mode;
    logic                   wr_dbi;
    logic                   rd_dbi;
  } choice_t;

  choice_t choice_in;
  choice_t choice_held;
  choice_t choice;

  assign choice_in = '{
          line: witness_line_in,
          buffer: witness_buf_in,
          beat: witness_beat_in,
          pol: witness_pol_in,
          mode: witness_mode_in,
          wr_dbi: wr_dbi_in,
          rd_dbi: rd_dbi_in
      };

  always_ff @(posedge clk) begin
    if (!rst_n) choice_held <= choice_in;
  end

  assign choice = rst_n ? choice_held : choice_in;

  logic       [LINE_ADDR_W-1:0] witness_line;
  logic       [      BUF_W-1:0] witness_buf;
  logic       [            2:0] witness_beat;
  cell_pol_e                    witness_pol;
  code_mode_e                   witness_mode;
  logic                         wr_dbi_en;
  logic                         rd_dbi_en;
  logic       [            5:0] wrlat;
  logic       [            3:0] wrdata;
  logic       [            5:0] rddata_en;
  logic       [            2:0] rdlat;

  assign witness_line = choice.line;
  assign witness_buf  = choice.buffer;
  assign witness_beat = choice.beat;
  assign witness_pol  = choice.pol;
  assign witness_mode = choice.mode;
  assign wr_dbi_en    = choice.wr_dbi;
  assign rd_dbi_en    = choice.rd_dbi;
  assign wrlat        = 6'(WRLAT);
  assign wrdata       = 4'(WRDATA);
  assign rddata_en    = 6'(RDDATA_EN);
  assign rdlat        = 3'(RDLAT);

  // The witness line is coded
  always_comb begin
    assume (witness_mode != CODE_RAW);
  end

  // ==========================================================================
  // Configuration
  // ==========================================================================
  tdmc_cfg_if cfg_bus ();

  always_comb begin
    cfg_bus.cfg                 = '0;
    cfg_bus.cfg.dfi.tphy_wrlat  = wrlat;
    cfg_bus.cfg.dfi.tphy_wrdata = wrdata;
    cfg_bus.cfg.dfi.trddata_en  = rddata_en;
    cfg_bus.cfg.misc.wr_dbi_en  = wr_dbi_en;
    cfg_bus.cfg.misc.rd_dbi_en  = rd_dbi_en;
    cfg_bus.cmd                 = '0;
  end

  // ==========================================================================
  // Command issue
  // ==========================================================================
  tdmc_cmd_if cmd_bus ();
  cas_tag_t   cas_tag;

  always_comb begin
    cas_tag            = '0;
    cas_tag.op         = cas_op;
    cas_tag.src        = cas_src;
    cas_tag.buf_idx    = cas_buf;
    cas_tag.entry      = cas_entry;
    cas_tag.attr.index = cas_region;
    cas_tag.attr.pol   = cas_pol;
    cas_tag.attr.mode  = cas_mode;
    cas_tag.line_addr  = cas_line;

    cmd_bus.act        = '0;
    cmd_bus.pre        = '0;
    cmd_bus.mnt        = '0;
    cmd_bus.cas        = '0;
    cmd_bus.cas.valid  = cas_valid && rst_n;
    cmd_bus.cas.write  = cas_write;
    cmd_bus.cas.tag    = cas_tag;
  end

  // ==========================================================================
  // Units
  // ==========================================================================
  tdmc_wdata_if     port_wdata [NUM_PORTS] ();
  tdmc_wdata_if     scrub_wdata ();
  tdmc_wdata_if     prof_wdata ();
  tdmc_rd_result_if rd_result ();

  // Write buffer shadow of the witness word
  // The witness word is 64-bit word witness_beat of buffer line witness_buf.
  logic [BEAT_DATA_W-1:0] shadow_data;
  logic [            7:0] shadow_strb;
  logic [            7:0] shadow_known;
  logic                   shadow_strb_known;
  logic                   shadow_merged;

  tdmc_wbuf_shadow u_shadow (
      .clk         (clk),
      .rst_n       (rst_n),
      .witness_buf (witness_buf),
      .witness_beat(witness_beat),
      .beat_write  (beat_write),
      .beat_line   (beat_line),
      .beat_half   (beat_half),
      .beat_data   (beat_data),
      .beat_strb   (beat_strb),
      .strb_write  (strb_write),
      .strb_line   (strb_line),
      .strb_value  (strb_value),
      .merge_en    (port_wdata[0].merge_en),
      .merge_line  (port_wdata[0].merge_line),
      .merge_data  (port_wdata[0].merge_data),
      .data        (shadow_data),
      .strb        (shadow_strb),
      .known       (shadow_known),
      .strb_known  (shadow_strb_known),
      .merged      (shadow_merged)
  );

  logic [           DFI_PHASES-1:0] wr_en;
  logic [DFI_PHASES*DFI_DATA_W-1:0] wr_data;
  logic [DFI_PHASES*DFI_MASK_W-1:0] wr_mask;
  logic [ DFI_PHASES*MAX_RANKS-1:0] wr_cs_n;
  logic [           DFI_PHASES-1:0] rd_en;
  logic [ DFI_PHASES*MAX_RANKS-1:0] rd_cs_n;
  logic [DFI_PHASES*DFI_DATA_W-1:0] rddata;
  logic [           DFI_PHASES-1:0] rddata_valid;
  logic [DFI_PHASES*DFI_MASK_W-1:0] rddata_dbi;
  logic                             rpath_idle;

  localparam int unsigned TAG_W = $clog2(DEPTH);

  tdmc_wpath #(
      .DELAY_DEPTH(DEPTH)
  ) u_wpath (
      .clk        (clk),
      .rst_n      (rst_n),
      .csr        (cfg_bus),
      .cmd        (cmd_bus),
      .port_wdata (port_wdata),
      .scrub_wdata(scrub_wdata),
      .prof_wdata (prof_wdata),
      .rd_result  (rd_result),
      .wr_en      (wr_en),
      .wr_data    (wr_data),
      .wr_mask    (wr_mask),
      .wr_cs_n    (wr_cs_n)
  );

  tdmc_rpath #(
      .DELAY_DEPTH(DEPTH),
      .TAG_DEPTH  (DEPTH)
  ) u_rpath (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr             (cfg_bus),
      .cmd             (cmd_bus),
      .rd_en           (rd_en),
      .rd_cs_n         (rd_cs_n),
      .dfi_rddata      (rddata),
      .dfi_rddata_valid(rddata_valid),
      .dfi_rddata_dbi  (rddata_dbi),
      .rd_result       (rd_result),
      .idle            (rpath_idle)
  );

  // Port 0 buffer, as proved of tdmc_port_wbuf in the wbuf tasks: a fetch
  // of the witness line returns the shadow word on its known bytes. Every
  // other bit is free.
  logic fetch_witness;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_witness <= 1'b0;
    end else begin
      fetch_witness <= port_wdata[0].rd_en && (port_wdata[0].rd_line == witness_buf);
    end
  end

  always_comb begin
    port_wdata[0].rd_data = port0_data;
    port_wdata[0].rd_strb = '1;
    for (int b = 0; b < 8; b++) begin
      if (fetch_witness && shadow_known[b]) begin
        port_wdata[0].rd_data[BEAT_DATA_W*witness_beat+8*b+:8] = shadow_data[8*b+:8];
      end
    end
  end

  assign port_wdata[0].rd_ecc = '0;

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_other_port
    assign port_wdata[p].rd_data = other_data;
    assign port_wdata[p].rd_strb = '1;
    assign port_wdata[p].rd_ecc  = '0;
  end

  assign scrub_wdata.rd_data = other_data;
  assign scrub_wdata.rd_strb = '1;
  assign scrub_wdata.rd_ecc  = '0;
  assign prof_wdata.rd_data  = other_data;
  assign prof_wdata.rd_strb  = '1;
  assign prof_wdata.rd_ecc   = other_ecc;

  // ==========================================================================
  // CAS history
  // ==========================================================================
  hist_t                 cas_now;
  hist_t [HISTORY:0]     hist;

  always_comb begin
    cas_now.valid       = cmd_bus.cas.valid;
    cas_now.write       = cas_write;
    cas_now.witness     = (cas_line == witness_line);
    cas_now.from_buffer = (cas_src == '0) && (cas_buf == witness_buf)
                       && ((cas_op == OP_WRITE) || (cas_op == OP_PWRITE));
    cas_now.tag         = cas_tag;
  end

  assign hist[0] = cas_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 1; k <= HISTORY; k++) hist[k].valid <= 1'b0;
    end else begin
      for (int k = 1; k <= HISTORY; k++) hist[k].valid <= hist[k-1].valid;
    end
    for (int k = 1; k <= HISTORY; k++) begin
      hist[k].write       <= hist[k-1].write;
      hist[k].witness     <= hist[k-1].witness;
      hist[k].from_buffer <= hist[k-1].from_buffer;
      hist[k].tag         <= hist[k-1].tag;
    end
  end

  // ==========================================================================
  // Latencies in DRAM clocks from the start of the CAS cycle
  // ==========================================================================
  // A CAS on cmd is on the pins in phase 2 of the next cycle, and every DFI
  // output is registered once, so an event N clocks after the CAS is driven
  // 2 + N clocks after the start of the CAS cycle.
  logic [7:0] wr_en_lead;
  logic [7:0] wr_data_lead;
  logic [7:0] rd_en_lead;
  logic [7:0] rd_ret_lead;
  logic [7:0] fetch_cycles;

  assign wr_en_lead   = 8'd2 + 8'(wrlat);
  assign wr_data_lead = wr_en_lead + 8'(wrdata);
  assign rd_en_lead   = 8'd2 + 8'(rddata_en);
  assign rd_ret_lead  = rd_en_lead + 8'(rdlat);
  assign fetch_cycles = 8'(wr_data_lead[7:2] - 6'd3);

  // Age in cycles of the CAS whose burst covers phase p, and the burst phase
  function automatic int unsigned burst_age(logic [7:0] lead, int unsigned phase);
    return (phase >= lead[1:0]) ? int'(lead[7:2]) : int'(lead[7:2]) + 1;
  endfunction

  function automatic logic [1:0] burst_phase(logic [7:0] lead, int unsigned phase);
    return 2'(phase) - lead[1:0];
  endfunction

  // ==========================================================================
  // Enables expected on the DFI
  // ==========================================================================
  logic  [DFI_PHASES-1:0] exp_wr_en;
  logic  [DFI_PHASES-1:0] exp_rd_en;
  logic  [DFI_PHASES-1:0] exp_ret;
  hist_t [DFI_PHASES-1:0] wr_burst;
  hist_t [DFI_PHASES-1:0] ret_burst;

  always_comb begin
    for (int phase = 0; phase < DFI_PHASES; phase++) begin
      exp_wr_en[phase] = hist[burst_age(wr_en_lead, phase)].valid
                      && hist[burst_age(wr_en_lead, phase)].write;
      exp_rd_en[phase] = hist[burst_age(rd_en_lead, phase)].valid
                      && !hist[burst_age(rd_en_lead, phase)].write;
      wr_burst[phase]  = hist[burst_age(wr_data_lead, phase)];
      ret_burst[phase] = hist[burst_age(rd_ret_lead, phase)];
      exp_ret[phase]   = ret_burst[phase].valid && !ret_burst[phase].write;
    end
  end

  // ==========================================================================
  // Buffer rules of the port
  // ==========================================================================
  // The witness buffer line is held from its RMW read CAS to the merge and
  // from its write CAS to the release, as the port frees a line only on the
  // release or the cancel of its write.
  logic rmw_pending;
  logic write_pending;
  logic witness_rmw_cas;
  logic witness_write_cas;
  logic witness_result;
  logic witness_release;

  assign witness_rmw_cas   = cas_now.valid && cas_now.from_buffer && !cas_write;
  assign witness_write_cas = cas_now.valid && cas_now.from_buffer && cas_write;
  assign witness_result    = rd_result.valid && (rd_result.info.tag.op == OP_PWRITE)
                          && (rd_result.info.tag.src == '0)
                          && (rd_result.info.tag.buf_idx == witness_buf);
  assign witness_release   = port_wdata[0].release_en
                          && (port_wdata[0].release_line == witness_buf);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rmw_pending   <= 1'b0;
      write_pending <= 1'b0;
    end else begin
      if (witness_rmw_cas) rmw_pending <= 1'b1;
      else if (witness_result) rmw_pending <= 1'b0;
      if (witness_write_cas) write_pending <= 1'b1;
      else if (witness_release) write_pending <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!(beat_write && port_wdata[0].merge_en));
      assume (!((rmw_pending || write_pending || witness_rmw_cas || witness_write_cas) &&
                ((beat_write && (beat_line == witness_buf)) ||
                 (strb_write && (strb_line == witness_buf)))));
      assume (!(witness_rmw_cas && (rmw_pending || write_pending || !shadow_strb_known)));
      assume (!(witness_write_cas && (rmw_pending || write_pending)));
      assume (!witness_write_cas || (shadow_strb_known && (shadow_strb == 8'hff) &&
                                     (shadow_known == 8'hff)));
    end
  end

  // One witness write in the CAS history at a time, as the port needs far
  // longer than the history to refill a released line
  always_comb begin
    if (rst_n && witness_write_cas) begin
      for (int k = 1; k <= HISTORY; k++) begin
        assume (!(hist[k].valid && hist[k].write && hist[k].from_buffer));
      end
    end
  end

  // ==========================================================================
  // Command rules
  // ==========================================================================
  // The witness line keeps its region attributes. Only port, RMW and scrub
  // accesses reach it, as the profiler works on an offline rank.
  always_comb begin
    if (rst_n && cas_valid) begin
      assume ((cas_op == OP_READ) || (cas_op == OP_WRITE) || (cas_op == OP_PWRITE) ||
              (cas_op == OP_SCRUB) || (cas_op == OP_FILL) || (cas_op == OP_COMPARE));
      assume ((cas_op == OP_READ) || (cas_op == OP_PWRITE) || (cas_op == OP_SCRUB) ||
              (cas_op == OP_COMPARE) || cas_write);
      assume (!((cas_op == OP_READ) || (cas_op == OP_COMPARE)) || !cas_write);
      assume (!((cas_op == OP_WRITE) || (cas_op == OP_FILL)) || cas_write);
      assume ((cas_op == OP_SCRUB) == (cas_src == SRC_W'(SRC_SCRUB)));
      assume (((cas_op == OP_FILL) || (cas_op == OP_COMPARE)) == (cas_src == SRC_W'(SRC_PROF)));
      assume (cas_src < SRC_W'(NUM_SRC));
      if (cas_line == witness_line) begin
        assume ((cas_pol == witness_pol) && (cas_mode == witness_mode));
        assume ((cas_op != OP_FILL) && (cas_op != OP_COMPARE));
      end
    end
  end

  // ==========================================================================
  // Witness word at the encoder
  // ==========================================================================
  // The path is proved up to the inputs of the encoders and from the outputs
  // of the write DBI to the inputs of the decoders. formal/datapath proves
  // that the decoders return what the encoders were given.
  function automatic code_mode_e coding(req_op_e op, code_mode_e mode);
    if (op == OP_FILL || op == OP_COMPARE) return CODE_RAW;
    return (mode == CODE_RAW) ? CODE_SECDED : mode;
  endfunction

  logic [BEAT_DATA_W-1:0] snapshot;
  int unsigned            enc1_age;
  int unsigned            enc2_age;
  hist_t                  enc1;

  always_ff @(posedge clk) begin
    if (witness_write_cas) snapshot <= shadow_data;
  end

  assign enc1_age = fetch_cycles + 2;
  assign enc2_age = fetch_cycles + 3;
  assign enc1     = hist[enc1_age];

  // ==========================================================================
  // One-line DRAM model
  // ==========================================================================
  // Only the witness word of the witness line is kept. Every other beat and
  // line reads back as free data. The cells start with any content.
  logic [     BEAT_W-1:0] cells;
  logic [            1:0] witness_phase;
  int unsigned            land_phase;
  int unsigned            land_age;
  hist_t                  land;
  logic                   landing;
  logic [     BEAT_W-1:0] land_bus;
  logic [      LANES-1:0] land_dbi_n;
  logic [     BEAT_W-1:0] land_cells;
  logic [     BEAT_W-1:0] enc_bus;
  logic [      LANES-1:0] enc_dbi_n;

  int unsigned            word_phase;

  assign witness_phase = witness_beat[2:1];
  assign word_phase    = int'(2'(witness_phase + rd_ret_lead[1:0]));

  always_comb begin
    land_phase = int'(2'(witness_phase + wr_data_lead[1:0]));
    land_age   = burst_age(wr_data_lead, land_phase);
    land       = wr_burst[land_phase];
    landing    = land.valid && land.write;
    land_bus   = wr_data[DFI_DATA_W*land_phase+BEAT_W*witness_beat[0]+:BEAT_W];
    land_dbi_n = wr_mask[DFI_MASK_W*land_phase+LANES*witness_beat[0]+:LANES];
    for (int lane = 0; lane < LANES; lane++) begin
      land_cells[8*lane+:8] = land_bus[8*lane+:8] ^ {8{wr_dbi_en && !land_dbi_n[lane]}};
    end

    // The encoded beat of the landing CAS, in stage 2 or held for the
    // second part of a split burst
    if (land_age == enc2_age) begin
      enc_bus   = u_wpath.e2_bus[witness_beat];
      enc_dbi_n = u_wpath.e2_dbi_n[witness_beat];
    end else begin
      enc_bus   = u_wpath.e3_bus[witness_beat];
      enc_dbi_n = u_wpath.e3_dbi_n[witness_beat];
    end
  end

  always_ff @(posedge clk) begin
    if (landing && land.witness) cells <= land_cells;
  end

  // Read return, with the device's read DBI on the witness word
  logic [BEAT_W-1:0] ret_bus;
  logic [ LANES-1:0] ret_dbi_n;
  logic [ LANES-1:0] ret_dbi_driven;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_ret_lane
    logic [3:0] ones;

    tdmc_popcount #(
        .WIDTH(8)
    ) u_ones (
        .bits (cells[8*lane+:8]),
        .count(ones)
    );

    assign ret_dbi_n[lane]    = !(rd_dbi_en && (ones < 4'd4));
    assign ret_bus[8*lane+:8] = cells[8*lane+:8] ^ {8{!ret_dbi_n[lane]}};
  end

  // With read DBI off the DBI pins carry free values
  assign ret_dbi_driven = rd_dbi_en ? ret_dbi_n
                                    : junk_dbi[DFI_MASK_W*word_phase+LANES*witness_beat[0]+:LANES];

  always_comb begin
    rddata       = junk_data;
    rddata_dbi   = junk_dbi;
    rddata_valid = exp_ret;
    for (int phase = 0; phase < DFI_PHASES; phase++) begin
      if (exp_ret[phase] && ret_burst[phase].witness &&
          (burst_phase(rd_ret_lead, phase) == witness_phase)) begin
        rddata[DFI_DATA_W*phase+BEAT_W*witness_beat[0]+:BEAT_W] = ret_bus;
        if (rd_dbi_en) begin
          rddata_dbi[DFI_MASK_W*phase+LANES*witness_beat[0]+:LANES] = ret_dbi_n;
        end
      end
    end
  end

  // ==========================================================================
  // Results expected from the read path
  // ==========================================================================
  // A burst completes on its fourth phase, is captured in the next cycle
  // and its result follows two cycles after that. The witness word of a
  // witness burst is checked at the decoder inputs.
  typedef struct packed {
    logic              valid;
    cas_tag_t          tag;
    logic              check;
    logic [BEAT_W-1:0] bus;
    logic [LANES-1:0]  dbi_n;
  } pending_t;

  pending_t          done_now;
  pending_t [2:0]    done_pipe;
  logic              word_out;
  int unsigned       last_phase;
  logic [BEAT_W-1:0] word_bus_hold;
  logic [ LANES-1:0] word_dbi_hold;

  always_comb begin
    word_out   = exp_ret[word_phase] && ret_burst[word_phase].witness;
    last_phase = int'(2'(2'd3 + rd_ret_lead[1:0]));

    done_now.valid = exp_ret[last_phase];
    done_now.tag   = ret_burst[last_phase].tag;
    done_now.check = ret_burst[last_phase].witness;
    if (word_out && (word_phase <= last_phase)) begin
      done_now.bus   = ret_bus;
      done_now.dbi_n = ret_dbi_driven;
    end else begin
      done_now.bus   = word_bus_hold;
      done_now.dbi_n = word_dbi_hold;
    end
  end

  always_ff @(posedge clk) begin
    if (word_out) begin
      word_bus_hold <= ret_bus;
      word_dbi_hold <= ret_dbi_driven;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < 3; s++) done_pipe[s].valid <= 1'b0;
    end else begin
      done_pipe[0].valid <= done_now.valid;
      for (int s = 1; s < 3; s++) done_pipe[s].valid <= done_pipe[s-1].valid;
    end
    done_pipe[0].tag   <= done_now.tag;
    done_pipe[0].check <= done_now.check;
    done_pipe[0].bus   <= done_now.bus;
    done_pipe[0].dbi_n <= done_now.dbi_n;
    for (int s = 1; s < 3; s++) begin
      done_pipe[s].tag   <= done_pipe[s-1].tag;
      done_pipe[s].check <= done_pipe[s-1].check;
      done_pipe[s].bus   <= done_pipe[s-1].bus;
      done_pipe[s].dbi_n <= done_pipe[s-1].dbi_n;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic rmw_ok;
  logic rmw_bad;
  logic [BEAT_W-1:0] cap_bus;
  logic [ LANES-1:0] cap_dbi_n;

  assign rmw_ok  = rd_result.valid && (rd_result.info.tag.op == OP_PWRITE)
                && ((rd_result.info.status == RD_OK) || (rd_result.info.status == RD_CORRECTED));
  assign rmw_bad = rd_result.valid && (rd_result.info.tag.op == OP_PWRITE)
                && ((rd_result.info.status == RD_UNCORR) || (rd_result.info.status == RD_CONTRA));

  assign cap_bus   = u_rpath.cap_data[witness_phase][BEAT_W*witness_beat[0]+:BEAT_W];
  assign cap_dbi_n = u_rpath.cap_dbi[witness_phase][LANES*witness_beat[0]+:LANES];

  always_comb begin
    if (rst_n) begin
      // Alignment
      a_wr_en: assert (wr_en == exp_wr_en);
      a_rd_en: assert (rd_en == exp_rd_en);

      // Encoder inputs: the buffer word and the attributes of its CAS
      a_enc_valid: assert (u_wpath.e1_valid == (enc1.valid && enc1.write));
      a_enc_attr: assert (!(enc1.valid && enc1.write) ||
                          ((u_wpath.e1_mode == coding(enc1.tag.op, enc1.tag.attr.mode)) &&
                           (u_wpath.e1_pol == enc1.tag.attr.pol)));
      a_enc_data: assert (!(enc1.valid && enc1.write && enc1.from_buffer) ||
                          (u_wpath.e1_data[witness_beat] == snapshot));

      // Encoded beat on the bus at its phase
      a_wr_beat: assert (!landing || ((land_bus == enc_bus) && (land_dbi_n == enc_dbi_n)));

      // Results in burst order with their tags
      a_result: assert (rd_result.valid == done_pipe[2].valid);
      a_result_tag: assert (!rd_result.valid || (rd_result.info.tag == done_pipe[2].tag));

      // Decoder inputs: the returned beat and the attributes of its CAS
      a_dec_input: assert (!(done_pipe[0].valid && done_pipe[0].check) ||
                           ((cap_bus == done_pipe[0].bus) &&
                            (!rd_dbi_en || (cap_dbi_n == done_pipe[0].dbi_n)) &&
                            (u_rpath.tag_head == done_pipe[0].tag)));
    end
  end

  // Buffer fetch, release, merge and cancel of each port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    always_comb begin
      if (rst_n) begin
        a_fetch: assert (port_wdata[p].rd_en ==
                         (hist[fetch_cycles].valid && hist[fetch_cycles].write &&
                          (hist[fetch_cycles].tag.src == SRC_W'(p))));
        a_fetch_line: assert (!port_wdata[p].rd_en ||
                              (port_wdata[p].rd_line == hist[fetch_cycles].tag.buf_idx));
        a_release: assert (port_wdata[p].release_en ==
                           (hist[fetch_cycles+1].valid && hist[fetch_cycles+1].write &&
                            (hist[fetch_cycles+1].tag.src == SRC_W'(p))));
        a_release_line: assert (!port_wdata[p].release_en ||
                                (port_wdata[p].release_line == hist[fetch_cycles+1].tag.buf_idx));
        a_merge: assert (port_wdata[p].merge_en == (rmw_ok && (rd_result.info.tag.src == SRC_W'(p))));
        a_merge_line: assert (!port_wdata[p].merge_en ||
                              ((port_wdata[p].merge_line == rd_result.info.tag.buf_idx) &&
                               (port_wdata[p].merge_data == rd_result.data)));
        a_cancel: assert (port_wdata[p].cancel_en == (rmw_bad && (rd_result.info.tag.src == SRC_W'(p))));
        a_cancel_line: assert (!port_wdata[p].cancel_en ||
                               (port_wdata[p].cancel_line == rd_result.info.tag.buf_idx));
      end
    end
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // Read CASes still owed a tag pop, oldest first, against the tag FIFO of
  // the read path, and the phases already captured of a split burst.
  int unsigned       pop_age;
  logic [5:0]        owed;
  logic [1:0]        ret_offset;
  logic [2:0]        split_age;
  logic [1:0]        fill_expected;

  assign pop_age    = burst_age(rd_ret_lead, int'(2'(2'd3 + rd_ret_lead[1:0]))) + 1;
  assign ret_offset = rd_ret_lead[1:0];

  always_comb begin
    owed = '0;
    for (int k = HISTORY; k >= 1; k--) begin
      if ((k <= pop_age) && hist[k].valid && !hist[k].write) begin
        owed = owed + 6'd1;
      end
    end
  end

  assign fill_expected = ((ret_offset != 2'd0) &&
                          hist[int'(rd_ret_lead[7:2])+1].valid &&
                          !hist[int'(rd_ret_lead[7:2])+1].write) ? 2'(3'd4 - 3'(ret_offset)) : 2'd0;

  always_comb begin
    if (rst_n) begin
      a_inv_tag_count: assert (u_rpath.tag_count == (TAG_W + 1)'(owed));
      a_inv_tag_ptr: assert (u_rpath.tag_wr_ptr == TAG_W'(u_rpath.tag_rd_ptr + TAG_W'(owed)));
      a_inv_fill: assert (u_rpath.u_capture.fill == fill_expected);
    end
  end

  // Tags in the FIFO in CAS order
  always_comb begin
    logic [TAG_W-1:0] slot;
    slot = u_rpath.tag_rd_ptr;
    if (rst_n) begin
      for (int k = HISTORY; k >= 1; k--) begin
        if ((k <= pop_age) && hist[k].valid && !hist[k].write) begin
          assert (u_rpath.tag_mem[slot] == hist[k].tag);
          slot = slot + TAG_W'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Covers
  // ==========================================================================
  // Cells written from the witness buffer, and whether that write was of
  // merged RMW data
  logic snapshot_merged;
  logic cells_written;
  logic cells_merged;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snapshot_merged <= 1'b0;
      cells_written   <= 1'b0;
      cells_merged    <= 1'b0;
    end else begin
      if (witness_write_cas) snapshot_merged <= shadow_merged;
      if (landing && land.witness) begin
        cells_written <= land.from_buffer;
        cells_merged  <= land.from_buffer && snapshot_merged;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_written_read: cover (done_pipe[0].valid && done_pipe[0].check && cells_written &&
                             (done_pipe[0].tag.op == OP_READ));
      c_merged_read: cover (done_pipe[0].valid && done_pipe[0].check && cells_merged &&
                            (done_pipe[0].tag.op == OP_READ));
      c_split_burst: cover (done_pipe[0].valid && done_pipe[0].check && cells_written &&
                            (ret_offset != 2'd0) && (wr_data_lead[1:0] != 2'd0));
    end
  end

endmodule
