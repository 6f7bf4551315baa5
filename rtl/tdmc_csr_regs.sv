// ============================================================================
// tdmc_csr_regs.sv : core-side register file
// ============================================================================
module tdmc_csr_regs
  import tdmc_pkg::*;
  import tdmc_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Access from the bridge, answered one cycle later
    input  logic                    acc_valid,
    input  logic                    acc_write,
    input  logic [  APB_ADDR_W-1:0] acc_addr,
    input  logic [  APB_DATA_W-1:0] acc_wdata,
    input  logic [APB_DATA_W/8-1:0] acc_strb,
    output logic                    rsp_valid,
    output logic [  APB_DATA_W-1:0] rsp_rdata,
    output logic                    rsp_err,

    // Configuration and commands
    output cfg_t     cfg,
    output csr_cmd_t cmd,

    // DBI switch
    output logic       wr_dbi_prog,
    output logic       rd_dbi_prog,
    output logic [5:0] cl_base,
    input  logic       wr_dbi_active,
    input  logic       rd_dbi_active,
    input  logic       lp_suspend,

    // Status
    input ctrl_status_t       ctrl_status,
    input err_status_t        err_status,
    input prof_status_t       prof_status,
    input logic         [7:0] int_status
);

  // ==========================================================================
  // Decode
  // ==========================================================================
  reg_e               sel;
  logic [INDEX_W-1:0] idx;
  logic               sel_rwt;

  tdmc_csr_decode u_decode (
      .addr   (acc_addr),
      .sel    (sel),
      .idx    (idx),
      .sel_rwt(sel_rwt)
  );

  // ==========================================================================
  // Read data
  // ==========================================================================
  cfg_t                  cfg_q;
  logic [ MAX_RANKS-1:0] mr_rank_mask_q;
  logic [           2:0] mr_num_q;
  logic [MR_VALUE_W-1:0] mr_value_q;
  logic [          31:0] rd_word;

  always_comb begin
    rd_word = '0;
    unique case (sel)
      R_ID: rd_word = ID_VALUE;
      R_CTRL: begin
        rd_word[0]     = cfg_q.misc.wr_dbi_en;
        rd_word[1]     = cfg_q.misc.rd_dbi_en;
        rd_word[2]     = cfg_q.refresh.ref_en;
        rd_word[3]     = cfg_q.refresh.zq_en;
        rd_word[4]     = cfg_q.refresh.pd_en;
        rd_word[5]     = cfg_q.refresh.sr_en;
        rd_word[6]     = cfg_q.misc.scrub_en;
        rd_word[7]     = cfg_q.dfi.ctrlupd_en;
        rd_word[8]     = cfg_q.dfi.phymstr_en;
        rd_word[11:10] = cfg_q.sched.page_policy;
        rd_word[12]    = cfg_q.refresh.pd_clk_stop;
      end
      R_STATUS: begin
        rd_word[0]     = ctrl_status.init_busy;
        rd_word[1]     = ctrl_status.init_done;
        rd_word[2]     = ctrl_status.init_error;
        rd_word[3]     = ctrl_status.mr_busy;
        rd_word[4]     = ctrl_status.phymstr_active;
        rd_word[5]     = ctrl_status.dbi_busy;
        rd_word[9:8]   = ctrl_status.rank_sref;
        rd_word[11:10] = ctrl_status.rank_pdown;
        rd_word[12]    = prof_status.busy;
        rd_word[13]    = prof_status.done;
      end
      R_MR_CMD: begin
        rd_word[13:0]  = mr_value_q;
        rd_word[18:16] = mr_num_q;
        rd_word[21:20] = mr_rank_mask_q;
        rd_word[31]    = ctrl_status.mr_busy;
      end
      R_RANK_OFFLINE: rd_word[1:0] = cfg_q.misc.rank_offline;
      R_INT_STATUS: rd_word[7:0] = int_status;
      R_INT_ENABLE: rd_word[7:0] = cfg_q.misc.int_en;
      R_TIM_LAT: begin
        rd_word[5:0]   = cfg_q.timing.cl;
        rd_word[13:8]  = cfg_q.timing.cwl;
        rd_word[21:16] = cfg_q.timing.al;
        rd_word[27:24] = cfg_q.timing.rd_dbi_add;
      end
      R_TIM_ACT:
      rd_word = {cfg_q.timing.t_rc, cfg_q.timing.t_ras, cfg_q.timing.t_rp, cfg_q.timing.t_rcd};
      R_TIM_CAS:
      rd_word = {cfg_q.timing.t_ccd_l, cfg_q.timing.t_ccd_s, cfg_q.timing.t_wr, cfg_q.timing.t_rtp};
      R_TIM_RRD:
      rd_word = {
        cfg_q.timing.t_wtr_s, cfg_q.timing.t_faw, cfg_q.timing.t_rrd_l, cfg_q.timing.t_rrd_s
      };
      R_TIM_TURN:
      rd_word = {cfg_q.timing.t_cke, cfg_q.timing.t_rtrs, cfg_q.timing.t_rtw, cfg_q.timing.t_wtr_l};
      R_TIM_PWR:
      rd_word = {cfg_q.timing.t_mrd, cfg_q.timing.t_mod, cfg_q.timing.t_xp, cfg_q.timing.t_ckesr};
      R_TIM_RFC: begin
        rd_word[10:0]  = cfg_q.timing.t_rfc;
        rd_word[26:16] = cfg_q.timing.t_xs;
      end
      R_TIM_XS: begin
        rd_word[10:0]  = cfg_q.timing.t_xsdll;
        rd_word[26:16] = cfg_q.timing.t_xpr;
      end
      R_TIM_ZQ: begin
        rd_word[9:0]   = cfg_q.timing.t_zqcs;
        rd_word[25:16] = cfg_q.timing.t_zqoper;
      end
      R_TIM_ZQINIT: rd_word[10:0] = cfg_q.timing.t_zqinit;
      R_TIM_REFI: rd_word[15:0] = cfg_q.timing.t_refi;
      R_TIM_CKSR: begin
        rd_word[7:0]  = cfg_q.timing.t_cksre;
        rd_word[15:8] = cfg_q.timing.t_cksrx;
      end
      R_GEOM: begin
        rd_word[0]     = cfg_q.geom.two_ranks;
        rd_word[12:8]  = cfg_q.geom.row_w;
        rd_word[19:16] = cfg_q.geom.col_w;
        rd_word[24]    = cfg_q.geom.bank_hash;
      end
      R_MAP_RANK_BG: begin
        rd_word[4:0]   = cfg_q.geom.map_rank;
        rd_word[12:8]  = cfg_q.geom.map_bg[0];
        rd_word[20:16] = cfg_q.geom.map_bg[1];
      end
      R_MAP_BA: begin
        rd_word[4:0]  = cfg_q.geom.map_ba[0];
        rd_word[12:8] = cfg_q.geom.map_ba[1];
      end
      R_MAP_ROW: begin
        for (int k = 0; k < 4; k++) begin
          if (4 * idx + k < ROW_W) begin
            rd_word[8*k+:MAP_SEL_W] = cfg_q.geom.map_row[4*idx+k];
          end
        end
      end
      R_MAP_COL: begin
        for (int k = 0; k < 4; k++) begin
          if (4 * idx + k < LCOL_W) begin
            rd_word[8*k+:MAP_SEL_W] = cfg_q.geom.map_col[4*idx+k];
          end
        end
      end
      R_DFI_LAT: begin
        rd_word[5:0]   = cfg_q.dfi.tphy_wrlat;
        rd_word[11:8]  = cfg_q.dfi.tphy_wrdata;
        rd_word[21:16] = cfg_q.dfi.trddata_en;
      end
      R_DFI_ODT: begin
        rd_word[3:0]  = cfg_q.dfi.odt_wr_map;
        rd_word[11:8] = cfg_q.dfi.odt_rd_map;
      end
      R_DFI_UPD: rd_word[11:0] = cfg_q.dfi.phyupd_resp;
      R_DFI_CTRLUPD: begin
        rd_word[7:0]  = cfg_q.dfi.ctrlupd_min;
        rd_word[19:8] = cfg_q.dfi.ctrlupd_max;
      end
      R_PHYMSTR_MAX: begin
        rd_word[15:0] = cfg_q.dfi.phymstr_max;
        rd_word[16]   = cfg_q.dfi.phymstr_clamped;
      end
      R_PHYMSTR_RESP: begin
        rd_word[15:0] = cfg_q.dfi.phymstr_resp;
        rd_word[31]   = ctrl_status.phymstr_late;
      end
      R_SCHED_ROW: begin
        rd_word[7:0]   = cfg_q.sched.row_idle;
        rd_word[15:8]  = cfg_q.sched.row_run;
        rd_word[23:16] = cfg_q.sched.page_idle;
      end
      R_SCHED_WM: begin
        rd_word[5:0]   = cfg_q.sched.wm_high;
        rd_word[13:8]  = cfg_q.sched.wm_low;
        rd_word[23:16] = cfg_q.sched.min_batch;
        rd_word[31:24] = cfg_q.sched.wr_idle_exit;
      end
      R_SCHED_AGE: begin
        rd_word[11:0]  = cfg_q.sched.age_thresh;
        rd_word[27:16] = cfg_q.sched.escal_time;
      end
      R_QOS_MAP: rd_word = cfg_q.qos_map;
      R_SCHED_BATCH: begin
        rd_word[7:0]   = cfg_q.sched.rank_batch;
        rd_word[15:8]  = cfg_q.sched.guar_floor;
        rd_word[23:16] = cfg_q.sched.sched_phase;
      end
      R_PORT_RATE: begin
        rd_word[8:0]   = cfg_q.port_qos[idx[1:0]].rate_guar;
        rd_word[24:16] = cfg_q.port_qos[idx[1:0]].rate_max;
      end
      R_PORT_QUOTA: begin
        rd_word[7:0]   = cfg_q.port_qos[idx[1:0]].burst;
        rd_word[13:8]  = cfg_q.port_qos[idx[1:0]].rd_res;
        rd_word[21:16] = cfg_q.port_qos[idx[1:0]].rd_max;
        rd_word[25:24] = cfg_q.port_qos[idx[1:0]].def_class;
      end
      R_PORT_WQUOTA: begin
        rd_word[13:8]  = cfg_q.port_qos[idx[1:0]].wr_res;
        rd_word[21:16] = cfg_q.port_qos[idx[1:0]].wr_max;
      end
      R_REF_CTRL: begin
        rd_word[3:0] = cfg_q.refresh.postpone_max;
        rd_word[7:4] = cfg_q.refresh.pullin_max;
      end
      R_ZQ_INTERVAL: rd_word[15:0] = cfg_q.refresh.zq_interval;
      R_PD_IDLE: rd_word[11:0] = cfg_q.refresh.pd_idle;
      R_SR_IDLE: rd_word[15:0] = cfg_q.refresh.sr_idle;
      R_ZQ_LIMIT: begin
        rd_word[15:0]  = cfg_q.refresh.zq_limit;
        rd_word[27:16] = cfg_q.refresh.zq_guard;
      end
      R_INIT_RESET: rd_word[19:0] = cfg_q.init.reset_cycles;
      R_INIT_CKE: rd_word[19:0] = cfg_q.init.cke_cycles;
      R_MRT_VALUE: begin
        rd_word[13:0]  = cfg_q.init.mr_table[idx[3:0]].value;
        rd_word[18:16] = cfg_q.init.mr_table[idx[3:0]].mr;
        rd_word[21:20] = cfg_q.init.mr_table[idx[3:0]].rank_mask;
        rd_word[31]    = cfg_q.init.mr_table[idx[3:0]].valid;
      end
      R_MRT_WAIT: rd_word[11:0] = cfg_q.init.mr_table[idx[3:0]].wait_cycles;
      R_REGION_DEFAULT: begin
        rd_word[0]   = cfg_q.def_pol;
        rd_word[5:4] = cfg_q.def_mode;
      end
      R_REGION_CFG: begin
        rd_word[23:0]  = cfg_q.region[idx[3:0]].base;
        rd_word[24]    = cfg_q.region[idx[3:0]].pol;
        rd_word[26:25] = cfg_q.region[idx[3:0]].mode;
        rd_word[31]    = cfg_q.region[idx[3:0]].enable;
      end
      R_REGION_LIMIT: rd_word[23:0] = cfg_q.region[idx[3:0]].limit;
      R_SCRUB_INTERVAL: rd_word[19:0] = cfg_q.misc.scrub_interval;
      R_SCRUB_POS: rd_word[29:0] = err_status.scrub_pos;
      R_SCRUB_PASSES: rd_word[15:0] = err_status.scrub_passes;
      R_PROF_CTRL: begin
        rd_word[4]     = cfg_q.misc.prof_rank;
        rd_word[13:8]  = cfg_q.misc.prof_quota;
        rd_word[19:16] = cfg_q.misc.prof_prescale;
      end
      R_PROF_ROW_START: rd_word[16:0] = cfg_q.misc.prof_row_start;
      R_PROF_ROW_END: rd_word[16:0] = cfg_q.misc.prof_row_end;
      R_PROF_SEED: rd_word = cfg_q.misc.prof_seed;
      R_PROF_HOLD: rd_word[23:0] = cfg_q.misc.prof_hold;
      R_PROF_STATUS: begin
        rd_word[0]   = prof_status.busy;
        rd_word[1]   = prof_status.done;
        rd_word[2]   = prof_status.invalid;
        rd_word[6:4] = prof_status.phase;
      end
      R_ERR_LOG: begin
        rd_word[0]     = err_status.log.valid;
        rd_word[1]     = err_status.log.overflow;
        rd_word[5:4]   = err_status.log.status;
        rd_word[10:8]  = err_status.log.op;
        rd_word[14:12] = err_status.log.src;
        rd_word[20:16] = err_status.log.region;
        rd_word[26:24] = err_status.log.beat;
      end
      R_ERR_ADDR: rd_word[29:0] = err_status.log.line_addr;
      R_ERR_SYND: rd_word[7:0] = err_status.log.syndrome;
      R_ERR_CNT: begin
        rd_word[15:0]  = err_status.cnt_corr[idx];
        rd_word[31:16] = err_status.cnt_uncorr[idx];
      end
      R_FLIPS_1TO0: rd_word = prof_status.flips_1to0[idx];
      R_FLIPS_0TO1: rd_word = prof_status.flips_0to1[idx];
      default: rd_word = '0;
    endcase
  end

  // ==========================================================================
  // Write
  // ==========================================================================
  logic [31:0] byte_mask;
  logic [31:0] wr_word;
  logic [31:0] wr_set;
  logic        locked;
  logic        acc_err;
  logic        do_write;

  // The unused interrupt bit and command-free write bits are ignored
  logic        unused_inputs;
  assign unused_inputs = ^{int_status[7], wr_set[30:7]};

  for (genvar b = 0; b < APB_DATA_W / 8; b++) begin : g_byte_mask
    assign byte_mask[8*b+:8] = {8{acc_strb[b]}};
  end

  // Merged word for RW fields, written bits for W1S, W1C and WO fields
  assign wr_word = (rd_word & ~byte_mask) | (acc_wdata & byte_mask);
  assign wr_set = acc_wdata & byte_mask;

  // RWT registers are writable before initialization or with every
  // configured rank in self-refresh
  assign locked = ctrl_status.init_done &&
                  !(&(ctrl_status.rank_sref | {!cfg_q.geom.two_ranks, 1'b0}));

  assign acc_err = (sel == R_NONE) || (acc_write && sel_rwt && locked);
  assign do_write = acc_valid && acc_write && !acc_err;

  cfg_t cfg_d;

  always_comb begin
    cfg_d = cfg_q;
    if (do_write) begin
      unique case (sel)
        R_CTRL: begin
          cfg_d.misc.wr_dbi_en      = wr_word[0];
          cfg_d.misc.rd_dbi_en      = wr_word[1];
          cfg_d.refresh.ref_en      = wr_word[2];
          cfg_d.refresh.zq_en       = wr_word[3];
          cfg_d.refresh.pd_en       = wr_word[4];
          cfg_d.refresh.sr_en       = wr_word[5];
          cfg_d.misc.scrub_en       = wr_word[6];
          cfg_d.dfi.ctrlupd_en      = wr_word[7];
          cfg_d.dfi.phymstr_en      = wr_word[8];
          cfg_d.sched.page_policy   = page_policy_e'(wr_word[11:10]);
          cfg_d.refresh.pd_clk_stop = wr_word[12];
        end
        R_RANK_OFFLINE:   cfg_d.misc.rank_offline = wr_word[1:0];
        R_INT_ENABLE:     cfg_d.misc.int_en = wr_word[7:0];
        R_TIM_LAT: begin
          cfg_d.timing.cl = wr_word[5:0];
          cfg_d.timing.cwl = wr_word[13:8];
          cfg_d.timing.al = wr_word[21:16];
          cfg_d.timing.rd_dbi_add = wr_word[27:24];
        end
        R_TIM_ACT: begin
          cfg_d.timing.t_rcd = wr_word[7:0];
          cfg_d.timing.t_rp  = wr_word[15:8];
          cfg_d.timing.t_ras = wr_word[23:16];
          cfg_d.timing.t_rc  = wr_word[31:24];
        end
        R_TIM_CAS: begin
          cfg_d.timing.t_rtp   = wr_word[7:0];
          cfg_d.timing.t_wr    = wr_word[15:8];
          cfg_d.timing.t_ccd_s = wr_word[23:16];
          cfg_d.timing.t_ccd_l = wr_word[31:24];
        end
        R_TIM_RRD: begin
          cfg_d.timing.t_rrd_s = wr_word[7:0];
          cfg_d.timing.t_rrd_l = wr_word[15:8];
          cfg_d.timing.t_faw   = wr_word[23:16];
          cfg_d.timing.t_wtr_s = wr_word[31:24];
        end
        R_TIM_TURN: begin
          cfg_d.timing.t_wtr_l = wr_word[7:0];
          cfg_d.timing.t_rtw   = wr_word[15:8];
          cfg_d.timing.t_rtrs  = wr_word[23:16];
          cfg_d.timing.t_cke   = wr_word[31:24];
        end
        R_TIM_PWR: begin
          cfg_d.timing.t_ckesr = wr_word[7:0];
          cfg_d.timing.t_xp    = wr_word[15:8];
          cfg_d.timing.t_mod   = wr_word[23:16];
          cfg_d.timing.t_mrd   = wr_word[31:24];
        end
        R_TIM_RFC: begin
          cfg_d.timing.t_rfc = wr_word[10:0];
          cfg_d.timing.t_xs  = wr_word[26:16];
        end
        R_TIM_XS: begin
          cfg_d.timing.t_xsdll = wr_word[10:0];
          cfg_d.timing.t_xpr   = wr_word[26:16];
        end
        R_TIM_ZQ: begin
          cfg_d.timing.t_zqcs   = wr_word[9:0];
          cfg_d.timing.t_zqoper = wr_word[25:16];
        end
        R_TIM_ZQINIT:     cfg_d.timing.t_zqinit = wr_word[10:0];
        R_TIM_REFI:       cfg_d.timing.t_refi = wr_word[15:0];
        R_TIM_CKSR: begin
          cfg_d.timing.t_cksre = wr_word[7:0];
          cfg_d.timing.t_cksrx = wr_word[15:8];
        end
        R_GEOM: begin
          cfg_d.geom.two_ranks = wr_word[0];
          cfg_d.geom.row_w     = wr_word[12:8];
          cfg_d.geom.col_w     = wr_word[19:16];
          cfg_d.geom.bank_hash = wr_word[24];
        end
        R_MAP_RANK_BG: begin
          cfg_d.geom.map_rank  = wr_word[4:0];
          cfg_d.geom.map_bg[0] = wr_word[12:8];
          cfg_d.geom.map_bg[1] = wr_word[20:16];
        end
        R_MAP_BA: begin
          cfg_d.geom.map_ba[0] = wr_word[4:0];
          cfg_d.geom.map_ba[1] = wr_word[12:8];
        end
        R_MAP_ROW: begin
          for (int k = 0; k < 4; k++) begin
            if (4 * idx + k < ROW_W) begin
              cfg_d.geom.map_row[4*idx+k] = wr_word[8*k+:MAP_SEL_W];
            end
          end
        end
        R_MAP_COL: begin
          for (int k = 0; k < 4; k++) begin
            if (4 * idx + k < LCOL_W) begin
              cfg_d.geom.map_col[4*idx+k] = wr_word[8*k+:MAP_SEL_W];
            end
          end
        end
        R_DFI_LAT: begin
          cfg_d.dfi.tphy_wrlat  = wr_word[5:0];
          cfg_d.dfi.tphy_wrdata = wr_word[11:8];
          cfg_d.dfi.trddata_en  = wr_word[21:16];
        end
        R_DFI_ODT: begin
          cfg_d.dfi.odt_wr_map = wr_word[3:0];
          cfg_d.dfi.odt_rd_map = wr_word[11:8];
        end
        R_DFI_UPD:        cfg_d.dfi.phyupd_resp = wr_word[11:0];
        R_DFI_CTRLUPD: begin
          cfg_d.dfi.ctrlupd_min = wr_word[7:0];
          cfg_d.dfi.ctrlupd_max = wr_word[19:8];
        end
        R_PHYMSTR_MAX: begin
          // The pull-in covers seven T_REFI, so a longer mastership is clamped
          cfg_d.dfi.phymstr_clamped = 1'b0;
          for (int t = 0; t < 4; t++) begin
            cfg_d.dfi.phymstr_max[t] = wr_word[4*t+:4];
            if (wr_word[4*t+:4] > PHYMSTR_LIMIT) begin
              cfg_d.dfi.phymstr_max[t]  = PHYMSTR_LIMIT;
              cfg_d.dfi.phymstr_clamped = 1'b1;
            end
          end
        end
        R_PHYMSTR_RESP:   cfg_d.dfi.phymstr_resp = wr_word[15:0];
        R_SCHED_ROW: begin
          cfg_d.sched.row_idle  = wr_word[7:0];
          cfg_d.sched.row_run   = wr_word[15:8];
          cfg_d.sched.page_idle = wr_word[23:16];
        end
        R_SCHED_WM: begin
          cfg_d.sched.wm_high      = wr_word[5:0];
          cfg_d.sched.wm_low       = wr_word[13:8];
          cfg_d.sched.min_batch    = wr_word[23:16];
          cfg_d.sched.wr_idle_exit = wr_word[31:24];
        end
        R_SCHED_AGE: begin
          cfg_d.sched.age_thresh = wr_word[11:0];
          cfg_d.sched.escal_time = wr_word[27:16];
        end
        R_QOS_MAP:        cfg_d.qos_map = wr_word;
        R_SCHED_BATCH: begin
          cfg_d.sched.rank_batch  = wr_word[7:0];
          cfg_d.sched.guar_floor  = wr_word[15:8];
          cfg_d.sched.sched_phase = wr_word[23:16];
        end
        R_PORT_RATE: begin
          cfg_d.port_qos[idx[1:0]].rate_guar = wr_word[8:0];
          cfg_d.port_qos[idx[1:0]].rate_max  = wr_word[24:16];
        end
        R_PORT_QUOTA: begin
          cfg_d.port_qos[idx[1:0]].burst     = wr_word[7:0];
          cfg_d.port_qos[idx[1:0]].rd_res    = wr_word[13:8];
          cfg_d.port_qos[idx[1:0]].rd_max    = wr_word[21:16];
          cfg_d.port_qos[idx[1:0]].def_class = wr_word[25:24];
        end
        R_PORT_WQUOTA: begin
          cfg_d.port_qos[idx[1:0]].wr_res = wr_word[13:8];
          cfg_d.port_qos[idx[1:0]].wr_max = wr_word[21:16];
        end
        R_REF_CTRL: begin
          cfg_d.refresh.postpone_max = wr_word[3:0];
          cfg_d.refresh.pullin_max   = wr_word[7:4];
        end
        R_ZQ_INTERVAL:    cfg_d.refresh.zq_interval = wr_word[15:0];
        R_PD_IDLE:        cfg_d.refresh.pd_idle = wr_word[11:0];
        R_SR_IDLE:        cfg_d.refresh.sr_idle = wr_word[15:0];
        R_ZQ_LIMIT: begin
          cfg_d.refresh.zq_limit = wr_word[15:0];
          cfg_d.refresh.zq_guard = wr_word[27:16];
        end
        R_INIT_RESET:     cfg_d.init.reset_cycles = wr_word[19:0];
        R_INIT_CKE:       cfg_d.init.cke_cycles = wr_word[19:0];
        R_MRT_VALUE: begin
          cfg_d.init.mr_table[idx[3:0]].value     = wr_word[13:0];
          cfg_d.init.mr_table[idx[3:0]].mr        = wr_word[18:16];
          cfg_d.init.mr_table[idx[3:0]].rank_mask = wr_word[21:20];
          cfg_d.init.mr_table[idx[3:0]].valid     = wr_word[31];
        end
        R_MRT_WAIT:       cfg_d.init.mr_table[idx[3:0]].wait_cycles = wr_word[11:0];
        R_REGION_DEFAULT: begin
          cfg_d.def_pol  = cell_pol_e'(wr_word[0]);
          cfg_d.def_mode = code_mode_e'(wr_word[5:4]);
        end
        R_REGION_CFG: begin
          cfg_d.region[idx[3:0]].base   = wr_word[23:0];
          cfg_d.region[idx[3:0]].pol    = cell_pol_e'(wr_word[24]);
          cfg_d.region[idx[3:0]].mode   = code_mode_e'(wr_word[26:25]);
          cfg_d.region[idx[3:0]].enable = wr_word[31];
        end
        R_REGION_LIMIT:   cfg_d.region[idx[3:0]].limit = wr_word[23:0];
        R_SCRUB_INTERVAL: cfg_d.misc.scrub_interval = wr_word[19:0];
        R_PROF_CTRL: begin
          cfg_d.misc.prof_rank     = wr_word[4];
          cfg_d.misc.prof_quota    = wr_word[13:8];
          cfg_d.misc.prof_prescale = wr_word[19:16];
        end
        R_PROF_ROW_START: cfg_d.misc.prof_row_start = wr_word[16:0];
        R_PROF_ROW_END:   cfg_d.misc.prof_row_end = wr_word[16:0];
        R_PROF_SEED:      cfg_d.misc.prof_seed = wr_word;
        R_PROF_HOLD:      cfg_d.misc.prof_hold = wr_word[23:0];
        default:          ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q <= cfg_reset_value();
    end else begin
      cfg_q <= cfg_d;
    end
  end

  // ==========================================================================
  // Configuration seen by the units
  // ==========================================================================
  // CTRL holds the programmed DBI enables and the units see the active ones.
  // CL, T_RTW and TRDDATA_EN are programmed for read DBI off and carry the
  // adder while read DBI is active, so every read-latency constraint moves in
  // the cycle the active enable does. Power-down and self-refresh are
  // suspended while a switch runs, which wakes a sleeping rank for its MRS.
  assign wr_dbi_prog = cfg_q.misc.wr_dbi_en;
  assign rd_dbi_prog = cfg_q.misc.rd_dbi_en;
  assign cl_base     = cfg_q.timing.cl;

  always_comb begin
    cfg                = cfg_q;
    cfg.misc.wr_dbi_en = wr_dbi_active;
    cfg.misc.rd_dbi_en = rd_dbi_active;
    if (rd_dbi_active) begin
      cfg.timing.cl      = cfg_q.timing.cl + 6'(cfg_q.timing.rd_dbi_add);
      cfg.timing.t_rtw   = cfg_q.timing.t_rtw + 8'(cfg_q.timing.rd_dbi_add);
      cfg.dfi.trddata_en = cfg_q.dfi.trddata_en + 6'(cfg_q.timing.rd_dbi_add);
    end
    if (lp_suspend) begin
      cfg.refresh.pd_en = 1'b0;
      cfg.refresh.sr_en = 1'b0;
    end
  end

  // ==========================================================================
  // Commands
  // ==========================================================================
  csr_cmd_t cmd_d;

  always_comb begin
    cmd_d              = '0;
    cmd_d.mr_rank_mask = mr_rank_mask_q;
    cmd_d.mr_num       = mr_num_q;
    cmd_d.mr_value     = mr_value_q;
    if (do_write) begin
      unique case (sel)
        R_INIT_CMD:   cmd_d.init_start = wr_set[0];
        R_MR_CMD: begin
          cmd_d.mr_go        = wr_set[31];
          cmd_d.mr_rank_mask = wr_word[21:20];
          cmd_d.mr_num       = wr_word[18:16];
          cmd_d.mr_value     = wr_word[13:0];
        end
        R_INT_STATUS: cmd_d.int_clear = wr_set[7:0];
        R_PROF_CTRL:  cmd_d.prof_start = wr_set[0];
        R_ERR_LOG:    cmd_d.err_clear = wr_set[0];
        R_CNT_CLEAR:  cmd_d.cnt_clear = wr_set[0];
        default:      ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd            <= '0;
      mr_rank_mask_q <= '0;
      mr_num_q       <= '0;
      mr_value_q     <= '0;
    end else begin
      cmd            <= cmd_d;
      mr_rank_mask_q <= cmd_d.mr_rank_mask;
      mr_num_q       <= cmd_d.mr_num;
      mr_value_q     <= cmd_d.mr_value;
    end
  end

  // ==========================================================================
  // Response
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp_rdata <= '0;
      rsp_err   <= 1'b0;
    end else begin
      rsp_valid <= acc_valid;
      if (acc_valid) begin
        rsp_rdata <= (acc_write || acc_err) ? '0 : rd_word;
        rsp_err   <= acc_err;
      end
    end
  end

endmodule
