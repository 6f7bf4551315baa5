// ============================================================================
// tdmc_csr_pkg.sv : register map, register names and reset values
// ============================================================================
package tdmc_csr_pkg;
  import tdmc_pkg::*;

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [31:0] ID_VALUE = 32'h5444_4D43;

  localparam logic [APB_ADDR_W-1:0] A_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] A_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] A_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] A_INIT_CMD = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] A_MR_CMD = 12'h010;
  localparam logic [APB_ADDR_W-1:0] A_RANK_OFFLINE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] A_INT_STATUS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] A_INT_ENABLE = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] A_TIM_LAT = 12'h040;
  localparam logic [APB_ADDR_W-1:0] A_TIM_ACT = 12'h044;
  localparam logic [APB_ADDR_W-1:0] A_TIM_CAS = 12'h048;
  localparam logic [APB_ADDR_W-1:0] A_TIM_RRD = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] A_TIM_TURN = 12'h050;
  localparam logic [APB_ADDR_W-1:0] A_TIM_PWR = 12'h054;
  localparam logic [APB_ADDR_W-1:0] A_TIM_RFC = 12'h058;
  localparam logic [APB_ADDR_W-1:0] A_TIM_XS = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] A_TIM_ZQ = 12'h060;
  localparam logic [APB_ADDR_W-1:0] A_TIM_ZQINIT = 12'h064;
  localparam logic [APB_ADDR_W-1:0] A_TIM_REFI = 12'h068;
  localparam logic [APB_ADDR_W-1:0] A_TIM_CKSR = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] A_GEOM = 12'h080;
  localparam logic [APB_ADDR_W-1:0] A_MAP_RANK_BG = 12'h084;
  localparam logic [APB_ADDR_W-1:0] A_MAP_BA = 12'h088;
  localparam logic [APB_ADDR_W-1:0] A_MAP_ROW = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] A_MAP_COL = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] A_DFI_LAT = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] A_DFI_ODT = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] A_DFI_UPD = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] A_DFI_CTRLUPD = 12'h0CC;
  localparam logic [APB_ADDR_W-1:0] A_PHYMSTR_MAX = 12'h0D0;
  localparam logic [APB_ADDR_W-1:0] A_PHYMSTR_RESP = 12'h0D4;
  localparam logic [APB_ADDR_W-1:0] A_SCHED_ROW = 12'h0FC;
  localparam logic [APB_ADDR_W-1:0] A_SCHED_WM = 12'h100;
  localparam logic [APB_ADDR_W-1:0] A_SCHED_AGE = 12'h104;
  localparam logic [APB_ADDR_W-1:0] A_QOS_MAP = 12'h108;
  localparam logic [APB_ADDR_W-1:0] A_SCHED_BATCH = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] A_PORT_RATE = 12'h110;
  localparam logic [APB_ADDR_W-1:0] A_PORT_QUOTA = 12'h114;
  localparam logic [APB_ADDR_W-1:0] A_PORT_WQUOTA = 12'h130;
  localparam logic [APB_ADDR_W-1:0] A_REF_CTRL = 12'h140;
  localparam logic [APB_ADDR_W-1:0] A_ZQ_INTERVAL = 12'h144;
  localparam logic [APB_ADDR_W-1:0] A_PD_IDLE = 12'h148;
  localparam logic [APB_ADDR_W-1:0] A_SR_IDLE = 12'h14C;
  localparam logic [APB_ADDR_W-1:0] A_ZQ_LIMIT = 12'h150;
  localparam logic [APB_ADDR_W-1:0] A_INIT_RESET = 12'h180;
  localparam logic [APB_ADDR_W-1:0] A_INIT_CKE = 12'h184;
  localparam logic [APB_ADDR_W-1:0] A_MRT_VALUE = 12'h1C0;
  localparam logic [APB_ADDR_W-1:0] A_MRT_WAIT = 12'h1C4;
  localparam logic [APB_ADDR_W-1:0] A_REGION_DEFAULT = 12'h240;
  localparam logic [APB_ADDR_W-1:0] A_REGION_CFG = 12'h280;
  localparam logic [APB_ADDR_W-1:0] A_REGION_LIMIT = 12'h284;
  localparam logic [APB_ADDR_W-1:0] A_SCRUB_INTERVAL = 12'h300;
  localparam logic [APB_ADDR_W-1:0] A_SCRUB_POS = 12'h304;
  localparam logic [APB_ADDR_W-1:0] A_SCRUB_PASSES = 12'h308;
  localparam logic [APB_ADDR_W-1:0] A_PROF_CTRL = 12'h340;
  localparam logic [APB_ADDR_W-1:0] A_PROF_ROW_START = 12'h344;
  localparam logic [APB_ADDR_W-1:0] A_PROF_ROW_END = 12'h348;
  localparam logic [APB_ADDR_W-1:0] A_PROF_SEED = 12'h34C;
  localparam logic [APB_ADDR_W-1:0] A_PROF_HOLD = 12'h350;
  localparam logic [APB_ADDR_W-1:0] A_PROF_STATUS = 12'h354;
  localparam logic [APB_ADDR_W-1:0] A_ERR_LOG = 12'h400;
  localparam logic [APB_ADDR_W-1:0] A_ERR_ADDR = 12'h404;
  localparam logic [APB_ADDR_W-1:0] A_ERR_SYND = 12'h408;
  localparam logic [APB_ADDR_W-1:0] A_CNT_CLEAR = 12'h40C;
  localparam logic [APB_ADDR_W-1:0] A_ERR_CNT = 12'h440;
  localparam logic [APB_ADDR_W-1:0] A_FLIPS_1TO0 = 12'h500;
  localparam logic [APB_ADDR_W-1:0] A_FLIPS_0TO1 = 12'h504;

  localparam int unsigned MAP_ROW_REGS = 5;
  localparam int unsigned MAP_COL_REGS = 2;

  typedef enum logic [6:0] {
    R_NONE,
    R_ID,
    R_CTRL,
    R_STATUS,
    R_INIT_CMD,
    R_MR_CMD,
    R_RANK_OFFLINE,
    R_INT_STATUS,
    R_INT_ENABLE,
    R_TIM_LAT,
    R_TIM_ACT,
    R_TIM_CAS,
    R_TIM_RRD,
    R_TIM_TURN,
    R_TIM_PWR,
    R_TIM_RFC,
    R_TIM_XS,
    R_TIM_ZQ,
    R_TIM_ZQINIT,
    R_TIM_REFI,
    R_TIM_CKSR,
    R_GEOM,
    R_MAP_RANK_BG,
    R_MAP_BA,
    R_MAP_ROW,
    R_MAP_COL,
    R_DFI_LAT,
    R_DFI_ODT,
    R_DFI_UPD,
    R_DFI_CTRLUPD,
    R_PHYMSTR_MAX,
    R_PHYMSTR_RESP,
    R_SCHED_ROW,
    R_SCHED_WM,
    R_SCHED_AGE,
    R_QOS_MAP,
    R_SCHED_BATCH,
    R_PORT_RATE,
    R_PORT_QUOTA,
    R_PORT_WQUOTA,
    R_REF_CTRL,
    R_ZQ_INTERVAL,
    R_PD_IDLE,
    R_SR_IDLE,
    R_ZQ_LIMIT,
    R_INIT_RESET,
    R_INIT_CKE,
    R_MRT_VALUE,
    R_MRT_WAIT,
    R_REGION_DEFAULT,
    R_REGION_CFG,
    R_REGION_LIMIT,
    R_SCRUB_INTERVAL,
    R_SCRUB_POS,
    R_SCRUB_PASSES,
    R_PROF_CTRL,
    R_PROF_ROW_START,
    R_PROF_ROW_END,
    R_PROF_SEED,
    R_PROF_HOLD,
    R_PROF_STATUS,
    R_ERR_LOG,
    R_ERR_ADDR,
    R_ERR_SYND,
    R_CNT_CLEAR,
    R_ERR_CNT,
    R_FLIPS_1TO0,
    R_FLIPS_0TO1
  } reg_e;

  localparam int unsigned INDEX_W = 5;

  // ==========================================================================
  // Reset values
  // ==========================================================================
  function automatic cfg_t cfg_reset_value();
    cfg_t value;
    value                 = '0;

    value.timing.cl       = 6'd22;
    value.timing.cwl      = 6'd16;
    value.timing.al       = 6'd0;
    value.timing.rd_dbi_add = 4'd4;
    value.timing.t_rcd    = 8'd22;
    value.timing.t_rp     = 8'd22;
    value.timing.t_ras    = 8'd52;
    value.timing.t_rc     = 8'd74;
    value.timing.t_rtp    = 8'd12;
    value.timing.t_wr     = 8'd24;
    value.timing.t_ccd_s  = 8'd4;
    value.timing.t_ccd_l  = 8'd8;
    value.timing.t_rrd_s  = 8'd4;
    value.timing.t_rrd_l  = 8'd8;
    value.timing.t_faw    = 8'd34;
    value.timing.t_wtr_s  = 8'd4;
    value.timing.t_wtr_l  = 8'd12;
    value.timing.t_rtw    = 8'd12;
    value.timing.t_rtrs   = 8'd2;
    value.timing.t_cke    = 8'd8;
    value.timing.t_ckesr  = 8'd9;
    value.timing.t_xp     = 8'd10;
    value.timing.t_mod    = 8'd24;
    value.timing.t_mrd    = 8'd8;
    value.timing.t_rfc    = 11'd560;
    value.timing.t_xs     = 11'd576;
    value.timing.t_xsdll  = 11'd1024;
    value.timing.t_xpr    = 11'd576;
    value.timing.t_zqcs   = 10'd128;
    value.timing.t_zqoper = 10'd512;
    value.timing.t_zqinit = 11'd1024;
    value.timing.t_refi   = 16'd12480;
    value.timing.t_cksre  = 8'd16;
    value.timing.t_cksrx  = 8'd16;

    value.geom.two_ranks  = 1'b1;
    value.geom.row_w      = 5'd17;
    value.geom.col_w      = 4'd10;
    value.geom.bank_hash  = 1'b0;
    value.geom.map_rank   = 5'd28;
    value.geom.map_bg[0]  = 5'd0;
    value.geom.map_bg[1]  = 5'd1;
    value.geom.map_ba[0]  = 5'd9;
    value.geom.map_ba[1]  = 5'd10;
    for (int row = 0; row < ROW_W; row++) begin
      value.geom.map_row[row] = MAP_SEL_W'(11 + row);
    end
    for (int col = 0; col < LCOL_W; col++) begin
      value.geom.map_col[col] = MAP_SEL_W'(2 + col);
    end

    for (int port = 0; port < NUM_PORTS; port++) begin
      value.port_qos[port].rate_guar = 9'd64;
      value.port_qos[port].rate_max  = 9'd256;
      value.port_qos[port].burst     = 8'd16;
      value.port_qos[port].rd_res    = 6'd4;
      value.port_qos[port].rd_max    = 6'd16;
      value.port_qos[port].wr_res    = 6'd4;
      value.port_qos[port].wr_max    = 6'd16;
      value.port_qos[port].def_class = '0;
    end
    value.qos_map              = 32'hFFAA_5500;

    value.sched.wm_high        = 6'd44;
    value.sched.wm_low         = 6'd4;
    value.sched.min_batch      = 8'd16;
    value.sched.wr_idle_exit   = 8'd8;
    value.sched.age_thresh     = 12'd1024;
    value.sched.escal_time     = 12'd256;
    value.sched.page_policy    = PAGE_ADAPTIVE;
    value.sched.rank_batch     = 8'd32;
    value.sched.guar_floor     = 8'd32;
    value.sched.sched_phase    = 8'd64;
    value.sched.row_idle       = 8'd16;
    value.sched.row_run        = 8'd32;
    value.sched.page_idle      = 8'd32;

    value.refresh.ref_en       = 1'b1;
    value.refresh.postpone_max = 4'd8;
    value.refresh.pullin_max   = 4'd8;
    value.refresh.zq_en        = 1'b1;
    value.refresh.zq_interval  = 16'd50000;
    value.refresh.pd_en        = 1'b0;
    value.refresh.pd_idle      = 12'd64;
    value.refresh.sr_en        = 1'b0;
    value.refresh.sr_idle      = 16'hFFFF;
    value.refresh.pd_clk_stop  = 1'b0;
    value.refresh.zq_limit     = 16'd4096;
    value.refresh.zq_guard     = 12'd512;

    value.init.reset_cycles    = 20'd80000;
    value.init.cke_cycles      = 20'd200000;

    value.dfi.tphy_wrlat       = 6'd14;
    value.dfi.tphy_wrdata      = 4'd2;
    value.dfi.trddata_en       = 6'd20;
    value.dfi.odt_wr_map       = 4'h9;
    value.dfi.odt_rd_map       = 4'h0;
    value.dfi.phyupd_resp      = 12'd64;
    value.dfi.phymstr_en       = 1'b1;
    value.dfi.ctrlupd_min      = 8'd16;
    value.dfi.ctrlupd_max      = 12'd1023;
    value.dfi.phymstr_max[0]   = 4'd1;
    value.dfi.phymstr_max[1]   = 4'd2;
    value.dfi.phymstr_max[2]   = 4'd4;
    value.dfi.phymstr_max[3]   = 4'd7;
    value.dfi.phymstr_resp     = 16'd4608;

    value.misc.scrub_interval  = 20'd4096;
    value.misc.prof_seed       = 32'h1;
    value.misc.prof_prescale   = 4'd10;
    value.misc.prof_quota      = 6'd8;
    return value;
  endfunction

endpackage
