// ============================================================================
// tdmc_pkg.sv : shared sizes, types and coding tables
// ============================================================================
package tdmc_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned NUM_SRC = 6;
  localparam int unsigned SRC_W = 3;
  localparam int unsigned SRC_SCRUB = 4;
  localparam int unsigned SRC_PROF = 5;

  localparam int unsigned AXI_ADDR_W = 36;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = 32;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_LEN_W = 8;

  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_W = 512;
  localparam int unsigned LINE_OFS_W = 6;
  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFS_W;
  localparam int unsigned PAGE_ADDR_W = AXI_ADDR_W - 12;
  localparam int unsigned MAP_SEL_W = 5;

  localparam int unsigned NUM_ENTRIES = 48;
  localparam int unsigned ENTRY_W = 6;
  localparam int unsigned MAX_RANKS = 2;
  localparam int unsigned RANK_W = 1;
  localparam int unsigned BG_W = 2;
  localparam int unsigned BA_W = 2;
  localparam int unsigned BANK_W = BG_W + BA_W;
  localparam int unsigned BANKS_PER_RANK = 16;
  localparam int unsigned NUM_BANKS = MAX_RANKS * BANKS_PER_RANK;
  localparam int unsigned FLAT_BANK_W = RANK_W + BANK_W;
  localparam int unsigned ROW_W = 17;
  localparam int unsigned COL_W = 10;
  localparam int unsigned LCOL_W = COL_W - 3;

  localparam int unsigned NUM_REGIONS = 16;
  localparam int unsigned REGION_W = 5;
  localparam int unsigned REGION_DEFAULT = 16;
  localparam int unsigned NUM_REGION_CNT = NUM_REGIONS + 1;

  localparam int unsigned PORT_LINES = 32;
  localparam int unsigned BUF_W = 5;
  localparam int unsigned PORT_OUTSTANDING = 16;
  localparam int unsigned SCRUB_LINES = 2;

  localparam int unsigned CLASS_W = 2;
  localparam int unsigned CLASS_TOP = 3;

  // Longest PHY mastership in T_REFI that the refresh pull-in covers
  localparam logic [3:0] PHYMSTR_LIMIT = 4'd7;

  localparam int unsigned BEATS = 8;
  localparam int unsigned BEAT_W = 72;
  localparam int unsigned BEAT_DATA_W = 64;
  localparam int unsigned LANES = 9;
  localparam int unsigned ECC_LINE_W = BEATS * 8;
  localparam int unsigned RAW_LINE_W = BEATS * BEAT_W;

  localparam int unsigned DFI_PHASES = 4;
  localparam int unsigned DFI_ADDR_W = 18;
  localparam int unsigned DFI_DATA_W = 2 * BEAT_W;
  localparam int unsigned DFI_MASK_W = 2 * LANES;

  localparam int unsigned MR_TABLE_DEPTH = 16;
  localparam int unsigned MR_VALUE_W = 14;

  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // DFI phase of each command slot
  localparam int unsigned PHASE_ACT = 0;
  localparam int unsigned PHASE_PRE = 1;
  localparam int unsigned PHASE_CAS = 2;
  localparam int unsigned PHASE_MNT = 3;

  // ==========================================================================
  // Enumerations
  // ==========================================================================
  typedef enum logic [1:0] {
    CODE_SECDED  = 2'd0,
    CODE_BYTEINV = 2'd1,
    CODE_WORDINV = 2'd2,
    CODE_RAW     = 2'd3
  } code_mode_e;

  typedef enum logic {
    POL_TRUE = 1'b0,
    POL_ANTI = 1'b1
  } cell_pol_e;

  typedef enum logic [2:0] {
    OP_READ    = 3'd0,
    OP_WRITE   = 3'd1,
    OP_PWRITE  = 3'd2,
    OP_SCRUB   = 3'd3,
    OP_FILL    = 3'd4,
    OP_COMPARE = 3'd5
  } req_op_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  typedef enum logic [1:0] {
    RD_OK        = 2'd0,
    RD_CORRECTED = 2'd1,
    RD_UNCORR    = 2'd2,
    RD_CONTRA    = 2'd3
  } rd_status_e;

  typedef enum logic [3:0] {
    MNT_NOP  = 4'd0,
    MNT_REF  = 4'd1,
    MNT_MRS  = 4'd2,
    MNT_ZQCS = 4'd3,
    MNT_ZQCL = 4'd4,
    MNT_SRE  = 4'd5,
    MNT_SRX  = 4'd6,
    MNT_PDE  = 4'd7,
    MNT_PDX  = 4'd8,
    MNT_CKE  = 4'd9
  } mnt_op_e;

  typedef enum logic [1:0] {
    PAGE_OPEN     = 2'd0,
    PAGE_CLOSED   = 2'd1,
    PAGE_ADAPTIVE = 2'd2
  } page_policy_e;

  // Why the scheduler's CAS batch ended, for coverage and the lost-slot trace
  typedef enum logic [3:0] {
    BATCH_END_NONE        = 4'd0,
    BATCH_END_WM_HIGH     = 4'd1,
    BATCH_END_NO_READ     = 4'd2,
    BATCH_END_WR_URGENT   = 4'd3,
    BATCH_END_WR_BLOCKING = 4'd4,
    BATCH_END_WM_LOW      = 4'd5,
    BATCH_END_WR_IDLE     = 4'd6,
    BATCH_END_PRESSING    = 4'd7,
    BATCH_END_LENGTH      = 4'd8,
    BATCH_END_IDLE        = 4'd9,
    BATCH_END_GUAR        = 4'd10,
    BATCH_END_EMPTY       = 4'd11,
    BATCH_END_PHASE       = 4'd12
  } batch_end_e;

  // ==========================================================================
  // Request, entry and command types
  // ==========================================================================
  typedef struct packed {
    logic [REGION_W-1:0] index;
    cell_pol_e           pol;
    code_mode_e          mode;
  } region_attr_t;

  typedef struct packed {
    req_op_e                op;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [BUF_W-1:0]       buf_idx;
    logic [AXI_ID_W-1:0]    axi_id;
    logic [3:0]             qos;
    logic                   excl;
    logic                   lock;
  } line_req_t;

  typedef struct packed {
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BA_W-1:0]   ba;
    logic [ROW_W-1:0]  row;
    logic [LCOL_W-1:0] col;
  } dram_addr_t;

  // Carried from the CAS to the write path and the read path
  typedef struct packed {
    req_op_e                op;
    logic [SRC_W-1:0]       src;
    logic [BUF_W-1:0]       buf_idx;
    logic [ENTRY_W-1:0]     entry;
    region_attr_t           attr;
    logic [LINE_ADDR_W-1:0] line_addr;
  } cas_tag_t;

  typedef struct packed {
    req_op_e                op;
    logic [SRC_W-1:0]       src;
    logic [BUF_W-1:0]       buf_idx;
    dram_addr_t             addr;
    logic [LINE_ADDR_W-1:0] line_addr;
    region_attr_t           attr;
    logic [CLASS_W-1:0]     cls;
    logic                   pred_valid;
    logic [ENTRY_W-1:0]     pred;
  } entry_t;

  // Current and next CAS batch, from the scheduler to admission
  typedef struct packed {
    logic              cur_write;
    logic [RANK_W-1:0] cur_rank;
    logic              next_write;
    logic [RANK_W-1:0] next_rank;
  } batch_hint_t;

  typedef struct packed {
    logic              valid;
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BA_W-1:0]   ba;
    logic [ROW_W-1:0]  row;
  } act_cmd_t;

  typedef struct packed {
    logic              valid;
    logic              all;
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BA_W-1:0]   ba;
  } pre_cmd_t;

  typedef struct packed {
    logic              valid;
    logic              write;
    logic              ap;
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BA_W-1:0]   ba;
    logic [LCOL_W-1:0] col;
    cas_tag_t          tag;
  } cas_cmd_t;

  typedef struct packed {
    logic                  valid;
    mnt_op_e               op;
    logic [MAX_RANKS-1:0]  rank_mask;
    logic [2:0]            mr;
    logic [MR_VALUE_W-1:0] value;
  } mnt_cmd_t;

  typedef struct packed {
    cas_tag_t   tag;
    rd_status_e status;
    logic [2:0] err_beat;
    logic [7:0] syndrome;
  } rd_info_t;

  // ==========================================================================
  // Run-time configuration
  // ==========================================================================
  // Every DRAM timing is in nCK
  typedef struct packed {
    logic [5:0]  cl;
    logic [5:0]  cwl;
    logic [5:0]  al;
    logic [3:0]  rd_dbi_add;
    logic [7:0]  t_rcd;
    logic [7:0]  t_rp;
    logic [7:0]  t_ras;
    logic [7:0]  t_rc;
    logic [7:0]  t_rtp;
    logic [7:0]  t_wr;
    logic [7:0]  t_ccd_s;
    logic [7:0]  t_ccd_l;
    logic [7:0]  t_rrd_s;
    logic [7:0]  t_rrd_l;
    logic [7:0]  t_faw;
    logic [7:0]  t_wtr_s;
    logic [7:0]  t_wtr_l;
    logic [7:0]  t_rtw;
    logic [7:0]  t_rtrs;
    logic [7:0]  t_cke;
    logic [7:0]  t_ckesr;
    logic [7:0]  t_xp;
    logic [7:0]  t_mod;
    logic [7:0]  t_mrd;
    logic [10:0] t_rfc;
    logic [10:0] t_xs;
    logic [10:0] t_xsdll;
    logic [10:0] t_xpr;
    logic [9:0]  t_zqcs;
    logic [9:0]  t_zqoper;
    logic [10:0] t_zqinit;
    logic [15:0] t_refi;
    logic [7:0]  t_cksre;
    logic [7:0]  t_cksrx;
  } timing_cfg_t;

  typedef struct packed {
    logic                             two_ranks;
    logic [4:0]                       row_w;
    logic [3:0]                       col_w;
    logic                             bank_hash;
    logic [MAP_SEL_W-1:0]             map_rank;
    logic [BG_W-1:0][MAP_SEL_W-1:0]   map_bg;
    logic [BA_W-1:0][MAP_SEL_W-1:0]   map_ba;
    logic [ROW_W-1:0][MAP_SEL_W-1:0]  map_row;
    logic [LCOL_W-1:0][MAP_SEL_W-1:0] map_col;
  } geom_cfg_t;

  typedef struct packed {
    logic                   enable;
    cell_pol_e              pol;
    code_mode_e             mode;
    logic [PAGE_ADDR_W-1:0] base;
    logic [PAGE_ADDR_W-1:0] limit;
  } region_cfg_t;

  typedef struct packed {
    logic [8:0]         rate_guar;
    logic [8:0]         rate_max;
    logic [7:0]         burst;
    logic [5:0]         rd_res;
    logic [5:0]         rd_max;
    logic [5:0]         wr_res;
    logic [5:0]         wr_max;
    logic [CLASS_W-1:0] def_class;
  } port_qos_cfg_t;

  typedef struct packed {
    logic [5:0]   wm_high;
    logic [5:0]   wm_low;
    logic [7:0]   min_batch;
    logic [7:0]   wr_idle_exit;
    logic [11:0]  age_thresh;
    logic [11:0]  escal_time;
    page_policy_e page_policy;
    logic [7:0]   rank_batch;
    logic [7:0]   guar_floor;
    logic [7:0]   sched_phase;
    logic [7:0]   row_idle;
    logic [7:0]   row_run;
    logic [7:0]   page_idle;
  } sched_cfg_t;

  typedef struct packed {
    logic        ref_en;
    logic [3:0]  postpone_max;
    logic [3:0]  pullin_max;
    logic        zq_en;
    logic [15:0] zq_interval;
    logic        pd_en;
    logic [11:0] pd_idle;
    logic        sr_en;
    logic [15:0] sr_idle;
    logic        pd_clk_stop;
    logic [15:0] zq_limit;
    logic [11:0] zq_guard;
  } refresh_cfg_t;

  typedef struct packed {
    logic                  valid;
    logic [MAX_RANKS-1:0]  rank_mask;
    logic [2:0]            mr;
    logic [MR_VALUE_W-1:0] value;
    logic [11:0]           wait_cycles;
  } mr_entry_t;

  typedef struct packed {
    logic [19:0]                    reset_cycles;
    logic [19:0]                    cke_cycles;
    mr_entry_t [MR_TABLE_DEPTH-1:0] mr_table;
  } init_cfg_t;

  typedef struct packed {
    logic [5:0]                          tphy_wrlat;
    logic [3:0]                          tphy_wrdata;
    logic [5:0]                          trddata_en;
    logic [MAX_RANKS-1:0][MAX_RANKS-1:0] odt_wr_map;
    logic [MAX_RANKS-1:0][MAX_RANKS-1:0] odt_rd_map;
    logic [11:0]                         phyupd_resp;
    logic                                ctrlupd_en;
    logic                                phymstr_en;
    logic [7:0]                          ctrlupd_min;
    logic [11:0]                         ctrlupd_max;
    logic [3:0][3:0]                     phymstr_max;
    logic                                phymstr_clamped;
    logic [15:0]                         phymstr_resp;
  } dfi_cfg_t;

  typedef struct packed {
    logic                 scrub_en;
    logic [19:0]          scrub_interval;
    logic                 wr_dbi_en;
    logic                 rd_dbi_en;
    logic [7:0]           int_en;
    logic [MAX_RANKS-1:0] rank_offline;
    logic [RANK_W-1:0]    prof_rank;
    logic [ROW_W-1:0]     prof_row_start;
    logic [ROW_W-1:0]     prof_row_end;
    logic [31:0]          prof_seed;
    logic [23:0]          prof_hold;
    logic [3:0]           prof_prescale;
    logic [5:0]           prof_quota;
  } misc_cfg_t;

  typedef struct packed {
    timing_cfg_t                   timing;
    geom_cfg_t                     geom;
    region_cfg_t [NUM_REGIONS-1:0] region;
    cell_pol_e                     def_pol;
    code_mode_e                    def_mode;
    port_qos_cfg_t [NUM_PORTS-1:0] port_qos;
    logic [15:0][CLASS_W-1:0]      qos_map;
    sched_cfg_t                    sched;
    refresh_cfg_t                  refresh;
    init_cfg_t                     init;
    dfi_cfg_t                      dfi;
    misc_cfg_t                     misc;
  } cfg_t;

  // One-cycle commands from the register file
  typedef struct packed {
    logic                  init_start;
    logic                  mr_go;
    logic [MAX_RANKS-1:0]  mr_rank_mask;
    logic [2:0]            mr_num;
    logic [MR_VALUE_W-1:0] mr_value;
    logic                  prof_start;
    logic                  err_clear;
    logic                  cnt_clear;
    logic [7:0]            int_clear;
  } csr_cmd_t;

  // ==========================================================================
  // Status toward the register file
  // ==========================================================================
  typedef struct packed {
    logic                 init_busy;
    logic                 init_done;
    logic                 init_error;
    logic                 mr_busy;
    logic [MAX_RANKS-1:0] rank_sref;
    logic [MAX_RANKS-1:0] rank_pdown;
    logic                 phymstr_active;
    logic                 phymstr_late;
    logic                 dbi_busy;
  } ctrl_status_t;

  typedef struct packed {
    logic                   valid;
    logic                   overflow;
    rd_status_e             status;
    req_op_e                op;
    logic [SRC_W-1:0]       src;
    logic [REGION_W-1:0]    region;
    logic [2:0]             beat;
    logic [7:0]             syndrome;
    logic [LINE_ADDR_W-1:0] line_addr;
  } err_log_t;

  typedef struct packed {
    err_log_t                        log;
    logic [NUM_REGION_CNT-1:0][15:0] cnt_corr;
    logic [NUM_REGION_CNT-1:0][15:0] cnt_uncorr;
    logic [LINE_ADDR_W-1:0]          scrub_pos;
    logic [15:0]                     scrub_passes;
  } err_status_t;

  typedef struct packed {
    logic                            busy;
    logic                            done;
    logic                            invalid;
    logic [2:0]                      phase;
    logic [NUM_REGION_CNT-1:0][31:0] flips_1to0;
    logic [NUM_REGION_CNT-1:0][31:0] flips_0to1;
  } prof_status_t;

  // Interrupt sources, bit positions in INT_STATUS and INT_ENABLE
  localparam int unsigned INT_CORR = 0;
  localparam int unsigned INT_UNCORR = 1;
  localparam int unsigned INT_CONTRA = 2;
  localparam int unsigned INT_PROF_DONE = 3;
  localparam int unsigned INT_INIT_DONE = 4;
  localparam int unsigned INT_SCRUB = 5;
  localparam int unsigned INT_PHYMSTR = 6;
  localparam int unsigned INT_PROF_INVALID = 7;

  // ==========================================================================
  // Coding tables
  // ==========================================================================
  // Hsiao (72,64): check bit r is the parity of data bits j with HSIAO_COL[j][r]
  // set, so syndrome value HSIAO_COL[j] names data bit j and 1 << r names
  // check bit r. Data columns are the 56 weight-3 columns in lexicographic
  // order of their set bit positions, lowest bit first, followed by the
  // eight rotations of 8'h1f, which balances every row at 26.
  // verilog_format: off
  localparam logic [7:0] HSIAO_COL[BEAT_DATA_W] = '{
    8'h07, 8'h0b, 8'h13, 8'h23, 8'h43, 8'h83, 8'h0d, 8'h15,
    8'h25, 8'h45, 8'h85, 8'h19, 8'h29, 8'h49, 8'h89, 8'h31,
    8'h51, 8'h91, 8'h61, 8'ha1, 8'hc1, 8'h0e, 8'h16, 8'h26,
    8'h46, 8'h86, 8'h1a, 8'h2a, 8'h4a, 8'h8a, 8'h32, 8'h52,
    8'h92, 8'h62, 8'ha2, 8'hc2, 8'h1c, 8'h2c, 8'h4c, 8'h8c,
    8'h34, 8'h54, 8'h94, 8'h64, 8'ha4, 8'hc4, 8'h38, 8'h58,
    8'h98, 8'h68, 8'ha8, 8'hc8, 8'h70, 8'hb0, 8'hd0, 8'he0,
    8'h1f, 8'h3e, 8'h7c, 8'hf8, 8'hf1, 8'he3, 8'hc7, 8'h8f
  };
  // verilog_format: on

  // SEC Hamming (72,65): information bit 0 is the beat flag F and bit 1 + j is
  // stored data bit j. Columns are the weight-2, weight-3 and first weight-4
  // 7-bit values, each group in lexicographic order of their set bit
  // positions, lowest bit first. The ECC lane carries F in bit 0 and check
  // bit r in bit 1 + r.
  localparam int unsigned SEC_INFO_W = BEAT_DATA_W + 1;
  // verilog_format: off
  localparam logic [6:0] SEC_COL[SEC_INFO_W] = '{
    7'h03, 7'h05, 7'h09, 7'h11, 7'h21, 7'h41, 7'h06, 7'h0a,
    7'h12, 7'h22, 7'h42, 7'h0c, 7'h14, 7'h24, 7'h44, 7'h18,
    7'h28, 7'h48, 7'h30, 7'h50, 7'h60, 7'h07, 7'h0b, 7'h13,
    7'h23, 7'h43, 7'h0d, 7'h15, 7'h25, 7'h45, 7'h19, 7'h29,
    7'h49, 7'h31, 7'h51, 7'h61, 7'h0e, 7'h16, 7'h26, 7'h46,
    7'h1a, 7'h2a, 7'h4a, 7'h32, 7'h52, 7'h62, 7'h1c, 7'h2c,
    7'h4c, 7'h34, 7'h54, 7'h64, 7'h38, 7'h58, 7'h68, 7'h70,
    7'h0f, 7'h17, 7'h27, 7'h47, 7'h1b, 7'h2b, 7'h4b, 7'h33,
    7'h53
  };
  // verilog_format: on

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Rank 0 always, rank 1 when built and GEOM.TWO_RANKS is set
  function automatic logic [MAX_RANKS-1:0] configured_ranks(int unsigned ranks, logic two_ranks);
    logic [MAX_RANKS-1:0] mask;
    for (int r = 0; r < MAX_RANKS; r++) begin
      mask[r] = (r < ranks) && ((r == 0) || two_ranks);
    end
    return mask;
  endfunction

  // Address map select. A select at or above the line address width picks no
  // bit and reads as zero.
  function automatic logic [LINE_ADDR_W-1:0] map_select(logic [MAP_SEL_W-1:0] sel);
    logic [LINE_ADDR_W-1:0] mask;
    for (int unsigned k = 0; k < LINE_ADDR_W; k++) begin
      mask[k] = sel == MAP_SEL_W'(k);
    end
    return mask;
  endfunction

  function automatic logic map_pick(logic [LINE_ADDR_W-1:0] line_addr,
                                    logic [LINE_ADDR_W-1:0] mask);
    return |(line_addr & mask);
  endfunction

  // The rank bit is never hashed
  function automatic logic [RANK_W-1:0] map_rank(logic [LINE_ADDR_W-1:0] line_addr,
                                                 logic [LINE_ADDR_W-1:0] rank_mask);
    return RANK_W'(map_pick(line_addr, rank_mask));
  endfunction

  function automatic logic [FLAT_BANK_W-1:0] flat_bank(logic [RANK_W-1:0] rank, logic [BG_W-1:0] bg,
                                                       logic [BA_W-1:0] ba);
    return {rank, bg, ba};
  endfunction

endpackage
