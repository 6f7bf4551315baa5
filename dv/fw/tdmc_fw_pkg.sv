// ============================================================================
// tdmc_fw_pkg.sv : firmware model over the APB master
// ============================================================================
package tdmc_fw_pkg;
  import tdmc_model_pkg::*;
  import tdmc_tb_pkg::*;

  `include "tdmc_fw_regs.svh"

  localparam int PORTS   = 4;
  localparam int REGIONS = 16;
  localparam int MR_SLOTS = 16;

  // ==========================================================================
  // Settings the firmware programs
  // ==========================================================================
  class tdmc_fw_config;

    tdmc_ddr4_timing timing;

    // Geometry and address map (line-address bit per coordinate bit)
    bit              two_ranks      = 1'b1;
    int              row_w          = 17;
    int              col_w          = 10;
    bit              bank_hash      = 1'b0;
    int              map_rank       = 28;
    int              map_bg[2]      = '{0, 1};
    int              map_ba[2]      = '{9, 10};
    int              map_row[17];
    int              map_col[7];

    // Regions and coding
    bit              region_enable[REGIONS];
    bit              region_anti[REGIONS];
    int              region_mode[REGIONS];
    longint          region_base[REGIONS];
    longint          region_limit[REGIONS];
    bit              default_anti   = 1'b0;
    int              default_mode   = 0;
    bit              wr_dbi         = 1'b0;
    bit              rd_dbi         = 1'b0;

    // Controller
    bit              ref_en         = 1'b1;
    bit              zq_en          = 1'b1;
    bit              pd_en          = 1'b0;
    bit              sr_en          = 1'b0;
    bit              scrub_en       = 1'b0;
    bit              ctrlupd_en     = 1'b0;
    bit              phymstr_en     = 1'b1;
    int              page_policy    = 2;
    bit              pd_clk_stop    = 1'b0;
    bit [1:0]        rank_offline   = 2'b00;
    bit [7:0]        int_enable     = '0;

    // QoS and scheduler
    int              rate_guar[PORTS] = '{64, 64, 64, 64};
    int              rate_max[PORTS]  = '{256, 256, 256, 256};
    int              burst[PORTS]     = '{16, 16, 16, 16};
    int              rd_res[PORTS]    = '{4, 4, 4, 4};
    int              rd_max[PORTS]    = '{16, 16, 16, 16};
    int              wr_res[PORTS]    = '{4, 4, 4, 4};
    int              wr_max[PORTS]    = '{16, 16, 16, 16};
    int              def_class[PORTS] = '{0, 0, 0, 0};
    bit [31:0]       qos_map        = 32'hFFAA_5500;
    int              wm_high        = 44;
    int              wm_low         = 4;
    int              min_batch      = 16;
    int              wr_idle_exit   = 8;
    int              age_thresh     = 1024;
    int              escal_time     = 256;
    int              rank_batch     = 32;
    int              guar_floor     = 32;
    int              sched_phase    = 64;
    int              row_idle       = 16;
    int              row_run        = 32;
    int              page_idle      = 32;

    // Refresh, ZQ and power
    int              postpone_max   = 8;
    int              pullin_max     = 8;
    int              zq_interval    = 50000;
    int              pd_idle        = 64;
    int              sr_idle        = 'hFFFF;
    int              scrub_interval = 4096;
    int              zq_limit       = 4096;
    int              zq_guard       = 512;

    // Initialization. The device figures (200 us and 500 us) are cut to a few
    // hundred cycles in simulation; the rank model does not time them.
    int              reset_cycles   = 200;
    int              cke_cycles     = 200;
    int              mr_wait        = 0;

    // DFI
    int              tphy_wrlat;
    int              tphy_wrdata    = 2;
    int              trddata_en;
    bit [3:0]        odt_wr_map     = 4'h9;
    bit [3:0]        odt_rd_map     = 4'h0;
    int              phyupd_resp    = 64;
    int              ctrlupd_min    = 16;
    int              ctrlupd_max    = 1023;
    int              phymstr_max[4] = '{1, 2, 4, 8};

    // Profiler
    int              prof_rank      = 1;
    int              prof_quota     = 8;
    int              prof_prescale  = 10;
    int              prof_row_start = 0;
    int              prof_row_end   = 0;
    bit [31:0]       prof_seed      = 32'h1;
    int              prof_hold      = 0;

    function new();
      timing = new();
      for (int k = 0; k < 17; k++) map_row[k] = 11 + k;
      for (int k = 0; k < 7; k++) map_col[k] = 2 + k;
      for (int n = 0; n < REGIONS; n++) begin
        region_enable[n] = 1'b0;
        region_anti[n]   = 1'b0;
        region_mode[n]   = 0;
        region_base[n]   = 0;
        region_limit[n]  = 0;
      end
      set_ddr4_3200(1'b0);
    endfunction

    // ========================================================================
    // Recommended scheduler and QoS settings
    // ========================================================================
    // The values of the interface specification's recommended configuration.
    // Rates and latency classes stay as they are.
    function void set_recommended_qos();
      wm_high      = 40;
      wm_low       = 4;
      min_batch    = 16;
      wr_idle_exit = 8;
      rank_batch   = 25;
      guar_floor   = 32;
      age_thresh   = 1024;
      escal_time   = 256;
      for (int p = 0; p < PORTS; p++) begin
        burst[p]  = 32;
        rd_res[p] = 4;
        rd_max[p] = 16;
        wr_res[p] = 4;
        wr_max[p] = 16;
      end
    endfunction

    // ========================================================================
    // Timing sets
    // ========================================================================
    // DDR4-3200 22-22-22, 8 Gb (tRFC 350 ns) or 16 Gb (tRFC 550 ns). CL
    // carries the read DBI adder of 4 when read DBI is on.
    function void set_ddr4_3200(bit gb16);
      timing.set_ddr4_3200(gb16, rd_dbi);
      timing.t_rfc = gb16 ? 880 : 560;
      timing.t_xs  = timing.t_rfc + 16;
      timing.t_xpr = timing.t_rfc + 16;
      derive_dfi();
    endfunction

    // DDR4-3200 core timings with short refresh, ZQ and exit times, so that
    // short tests see refreshes and finish initialization quickly
    function void set_short();
      timing.set_ddr4_3200(1'b0, rd_dbi);
      timing.t_rfc    = 120;
      timing.t_xs     = 136;
      timing.t_xpr    = 136;
      timing.t_zqinit = 256;
      timing.t_zqoper = 256;
      timing.t_zqcs   = 64;
      timing.t_refi   = 3120;
      derive_dfi();
    endfunction

    // Read DBI changes CL, so the DBI choice must come before the timing set
    function void set_dbi(bit write_dbi, bit read_dbi);
      int base_cl = timing.cl - (rd_dbi ? 4 : 0);
      wr_dbi   = write_dbi;
      rd_dbi   = read_dbi;
      timing.cl = base_cl + (rd_dbi ? 4 : 0);
      timing.t_rtw = timing.cl + 4 + 2 - timing.cwl;
      derive_dfi();
    endfunction

    function void derive_dfi();
      tphy_wrlat = timing.wl() - 2;
      trddata_en = timing.rl() - 2;
      timing.postpone_max = postpone_max;
    endfunction

    // ========================================================================
    // Mode registers
    // ========================================================================
    static function bit [4:0] cl_code(int cl);
      case (cl)
        9: return 5'b00000;  10: return 5'b00001; 11: return 5'b00010; 12: return 5'b00011;
        13: return 5'b00100; 14: return 5'b00101; 15: return 5'b00110; 16: return 5'b00111;
        18: return 5'b01000; 20: return 5'b01001; 22: return 5'b01010; 24: return 5'b01011;
        23: return 5'b01100; 17: return 5'b01101; 19: return 5'b01110; 21: return 5'b01111;
        25: return 5'b10000; 26: return 5'b10001; 27: return 5'b10010; 28: return 5'b10011;
        30: return 5'b10101; 31: return 5'b10110; 32: return 5'b10111;
        default: return 5'b01010;
      endcase
    endfunction

    static function bit [3:0] wr_code(int wr);
      case (wr)
        10: return 4'b0000; 12: return 4'b0001; 14: return 4'b0010; 16: return 4'b0011;
        18: return 4'b0100; 20: return 4'b0101; 24: return 4'b0110; 22: return 4'b0111;
        26: return 4'b1000; 28: return 4'b1001;
        default: return 4'b0110;
      endcase
    endfunction

    static function bit [2:0] cwl_code(int cwl);
      case (cwl)
        9: return 3'd0;  10: return 3'd1; 11: return 3'd2; 12: return 3'd3;
        14: return 3'd4; 16: return 3'd5; 18: return 3'd6; 20: return 3'd7;
        default: return 3'd5;
      endcase
    endfunction

    // MR0 holds the CL without the read DBI adder, which the device adds
    // itself once MR5 A12 is set
    function bit [13:0] mr_value(int mr);
      bit [13:0] value = '0;
      case (mr)
        0: begin
          bit [4:0] cl = cl_code(timing.cl - (rd_dbi ? 4 : 0));
          bit [3:0] wr = wr_code(timing.t_wr);
          value[2]     = cl[0];
          value[6:4]   = cl[3:1];
          value[12]    = cl[4];
          value[8]     = 1'b1;
          value[11:9]  = wr[2:0];
          value[13]    = wr[3];
        end
        1: begin
          value[0]   = 1'b1;
          value[4:3] = timing.al == 0 ? 2'd0 : (timing.al == timing.cl - 1 ? 2'd1 : 2'd2);
        end
        2: value[5:3] = cwl_code(timing.cwl);
        5: begin
          value[11] = wr_dbi;
          value[12] = rd_dbi;
        end
        6: value[12:10] = 3'(timing.t_ccd_l - 4);
        default: value = '0;
      endcase
      return value;
    endfunction

    // ========================================================================
    // Address map and regions
    // ========================================================================
    function longint capacity_lines();
      return longint'(1) << (int'(two_ranks) + 4 + row_w + col_w - 3);
    endfunction

    static function int pick(longint line, int select);
      if (select >= 30) return 0;
      return int'((line >> select) & 1);
    endfunction

    function void map_line(longint line, output int rank, output int bg, output int ba,
                           output int row, output int col);
      rank = pick(line, map_rank);
      bg   = pick(line, map_bg[0]) | (pick(line, map_bg[1]) << 1);
      ba   = pick(line, map_ba[0]) | (pick(line, map_ba[1]) << 1);
      row  = 0;
      for (int k = 0; k < 17; k++) row |= pick(line, map_row[k]) << k;
      col = 0;
      for (int k = 0; k < 7; k++) col |= pick(line, map_col[k]) << k;
      if (bank_hash) begin
        bg ^= row & 3;
        ba ^= (row >> 2) & 3;
      end
      col = col * 8;
    endfunction

    // Line of a DRAM location, the inverse of map_line
    static function longint place(int value, int select);
      if (select >= 30) return 0;
      return longint'(value[0]) << select;
    endfunction

    function longint location_line(int rank, int bg, int ba, int row, int col);
      longint line = place(rank, map_rank);
      if (bank_hash) begin
        bg ^= row & 3;
        ba ^= (row >> 2) & 3;
      end
      for (int k = 0; k < 2; k++) line |= place(bg >> k, map_bg[k]) | place(ba >> k, map_ba[k]);
      for (int k = 0; k < 17; k++) line |= place(row >> k, map_row[k]);
      for (int k = 0; k < 7; k++) line |= place((col / 8) >> k, map_col[k]);
      return line;
    endfunction

    function void region_of(longint line, output int index, output bit anti, output int mode);
      longint page = line >> 6;
      for (int n = 0; n < REGIONS; n++) begin
        if (region_enable[n] && region_base[n] <= page && page <= region_limit[n]) begin
          index = n;
          anti  = region_anti[n];
          mode  = region_mode[n] == 3 ? 0 : region_mode[n];
          return;
        end
      end
      index = 16;
      anti  = default_anti;
      mode  = default_mode == 3 ? 0 : default_mode;
    endfunction

    function void set_region(int n, longint base_addr, longint last_addr, bit anti, int mode);
      region_enable[n] = 1'b1;
      region_base[n]   = base_addr >> 12;
      region_limit[n]  = last_addr >> 12;
      region_anti[n]   = anti;
      region_mode[n]   = mode;
    endfunction

  endclass

  // ==========================================================================
  // Firmware
  // ==========================================================================
  class tdmc_fw;

    tdmc_tb_env    env;
    tdmc_fw_config cfg;
    int            error_count;
    longint        init_cycles;

    function new(tdmc_tb_env env);
      this.env = env;
      cfg      = new();
    endfunction

    function void error(string text);
      error_count++;
      env.error($sformatf("firmware: %s", text));
    endfunction

    // ========================================================================
    // Register access
    // ========================================================================
    task write(int addr, bit [31:0] data);
      bit slverr;
      env.apb.write(12'(addr), data, slverr);
      if (slverr) error($sformatf("write of 0x%08h to 0x%03h ended with PSLVERR", data, addr));
    endtask

    task read(int addr, output bit [31:0] data);
      bit slverr;
      env.apb.read(12'(addr), data, slverr);
      if (slverr) error($sformatf("read of 0x%03h ended with PSLVERR", addr));
    endtask

    // ========================================================================
    // Register images
    // ========================================================================
    function bit [31:0] ctrl_value();
      bit [31:0] value = '0;
      value[0]     = cfg.wr_dbi;
      value[1]     = cfg.rd_dbi;
      value[2]     = cfg.ref_en;
      value[3]     = cfg.zq_en;
      value[4]     = cfg.pd_en;
      value[5]     = cfg.sr_en;
      value[6]     = cfg.scrub_en;
      value[7]     = cfg.ctrlupd_en;
      value[8]     = cfg.phymstr_en;
      value[11:10] = 2'(cfg.page_policy);
      value[12]    = cfg.pd_clk_stop;
      return value;
    endfunction

    static function bit [31:0] bytes4(int b3, int b2, int b1, int b0);
      return {8'(b3), 8'(b2), 8'(b1), 8'(b0)};
    endfunction

    // CL, T_RTW and TRDDATA_EN are programmed without the read DBI adder,
    // which the controller adds while read DBI is on
    function int dbi_adder();
      return cfg.rd_dbi ? 4 : 0;
    endfunction

    task program_timing();
      tdmc_ddr4_timing t = cfg.timing;
      write(REG_TIM_LAT, {4'd0, 4'd4, 2'd0, 6'(t.al), 2'd0, 6'(t.cwl), 2'd0,
                          6'(t.cl - dbi_adder())});
      write(REG_TIM_ACT, bytes4(t.t_rc, t.t_ras, t.t_rp, t.t_rcd));
      write(REG_TIM_CAS, bytes4(t.t_ccd_l, t.t_ccd_s, t.t_wr, t.t_rtp));
      write(REG_TIM_RRD, bytes4(t.t_wtr_s, t.t_faw, t.t_rrd_l, t.t_rrd_s));
      write(REG_TIM_TURN, bytes4(t.t_cke, t.t_rtrs, t.t_rtw - dbi_adder(), t.t_wtr_l));
      write(REG_TIM_PWR, bytes4(t.t_mrd, t.t_mod, t.t_xp, t.t_ckesr));
      write(REG_TIM_RFC, {5'd0, 11'(t.t_xs), 5'd0, 11'(t.t_rfc)});
      write(REG_TIM_XS, {5'd0, 11'(t.t_xpr), 5'd0, 11'(t.t_xsdll)});
      write(REG_TIM_ZQ, {6'd0, 10'(t.t_zqoper), 6'd0, 10'(t.t_zqcs)});
      write(REG_TIM_ZQINIT, {21'd0, 11'(t.t_zqinit)});
      write(REG_TIM_REFI, {16'd0, 16'(t.t_refi)});
      write(REG_TIM_CKSR, {16'd0, 8'(t.t_cksrx), 8'(t.t_cksre)});
    endtask

    task program_map();
      bit [31:0] value;
      write(REG_GEOM, {7'd0, cfg.bank_hash, 4'd0, 4'(cfg.col_w), 3'd0, 5'(cfg.row_w), 7'd0,
                       cfg.two_ranks});
      write(REG_MAP_RANK_BG, bytes4(0, cfg.map_bg[1], cfg.map_bg[0], cfg.map_rank));
      write(REG_MAP_BA, bytes4(0, 0, cfg.map_ba[1], cfg.map_ba[0]));
      for (int n = 0; n < 5; n++) begin
        value = '0;
        for (int k = 0; k < 4; k++) if (4 * n + k < 17) value[k*8+:5] = 5'(cfg.map_row[4*n+k]);
        write(REG_MAP_ROW + 4 * n, value);
      end
      for (int n = 0; n < 2; n++) begin
        value = '0;
        for (int k = 0; k < 4; k++) if (4 * n + k < 7) value[k*8+:5] = 5'(cfg.map_col[4*n+k]);
        write(REG_MAP_COL + 4 * n, value);
      end
    endtask

    task program_dfi();
      write(REG_DFI_LAT, {10'd0, 6'(cfg.trddata_en - dbi_adder()), 4'd0, 4'(cfg.tphy_wrdata), 2'd0,
                          6'(cfg.tphy_wrlat)});
      write(REG_DFI_ODT, {20'd0, cfg.odt_rd_map, 4'd0, cfg.odt_wr_map});
      write(REG_DFI_UPD, 32'(cfg.phyupd_resp));
      write(REG_DFI_CTRLUPD, {12'd0, 12'(cfg.ctrlupd_max), 8'(cfg.ctrlupd_min)});
      write(REG_PHYMSTR_MAX, {16'd0, 4'(cfg.phymstr_max[3]), 4'(cfg.phymstr_max[2]),
                              4'(cfg.phymstr_max[1]), 4'(cfg.phymstr_max[0])});
    endtask

    task program_regions();
      write(REG_REGION_DEFAULT, {26'd0, 2'(cfg.default_mode), 3'd0, cfg.default_anti});
      for (int n = 0; n < REGIONS; n++) program_region(n);
    endtask

    task program_region(int n);
      write(REG_REGION_CFG + REG_REGION_STRIDE * n,
            {cfg.region_enable[n], 4'd0, 2'(cfg.region_mode[n]), cfg.region_anti[n],
             24'(cfg.region_base[n])});
      write(REG_REGION_LIMIT + REG_REGION_STRIDE * n, {8'd0, 24'(cfg.region_limit[n])});
    endtask

    task program_qos();
      write(REG_SCHED_WM, bytes4(cfg.wr_idle_exit, cfg.min_batch, cfg.wm_low, cfg.wm_high));
      write(REG_SCHED_AGE, {4'd0, 12'(cfg.escal_time), 4'd0, 12'(cfg.age_thresh)});
      write(REG_SCHED_BATCH, {8'd0, 8'(cfg.sched_phase), 8'(cfg.guar_floor), 8'(cfg.rank_batch)});
      write(REG_SCHED_ROW, {8'd0, 8'(cfg.page_idle), 8'(cfg.row_run), 8'(cfg.row_idle)});
      write(REG_QOS_MAP, cfg.qos_map);
      for (int p = 0; p < PORTS; p++) begin
        write(REG_PORT_RATE + REG_PORT_STRIDE * p, {7'd0, 9'(cfg.rate_max[p]), 7'd0,
                                                    9'(cfg.rate_guar[p])});
        write(REG_PORT_QUOTA + REG_PORT_STRIDE * p, {6'd0, 2'(cfg.def_class[p]), 2'd0,
                                                     6'(cfg.rd_max[p]), 2'd0,
                                                     6'(cfg.rd_res[p]), 8'(cfg.burst[p])});
        write(REG_PORT_WQUOTA + REG_PORT_WQUOTA_STRIDE * p, {10'd0, 6'(cfg.wr_max[p]), 2'd0,
                                                             6'(cfg.wr_res[p]), 8'd0});
      end
    endtask

    task program_maintenance();
      write(REG_REF_CTRL, {24'd0, 4'(cfg.pullin_max), 4'(cfg.postpone_max)});
      write(REG_ZQ_INTERVAL, 32'(cfg.zq_interval));
      write(REG_PD_IDLE, 32'(cfg.pd_idle));
      write(REG_SR_IDLE, 32'(cfg.sr_idle));
      write(REG_SCRUB_INTERVAL, 32'(cfg.scrub_interval));
      write(REG_ZQ_LIMIT, {4'd0, 12'(cfg.zq_guard), 16'(cfg.zq_limit)});
      write(REG_INIT_RESET, 32'(cfg.reset_cycles));
      write(REG_INIT_CKE, 32'(cfg.cke_cycles));
    endtask

    // JEDEC order: MR3, MR6, MR5, MR4, MR2, MR1, MR0
    task program_mr_table();
      int       order[7] = '{3, 6, 5, 4, 2, 1, 0};
      bit [1:0] ranks    = cfg.two_ranks ? 2'b11 : 2'b01;
      for (int n = 0; n < MR_SLOTS; n++) begin
        bit [31:0] value = '0;
        if (n < 7) begin
          value[13:0]  = cfg.mr_value(order[n]);
          value[18:16] = 3'(order[n]);
          value[21:20] = ranks;
          value[31]    = 1'b1;
        end
        write(REG_MRT_VALUE + REG_MRT_STRIDE * n, value);
        write(REG_MRT_WAIT + REG_MRT_STRIDE * n, 32'(cfg.mr_wait));
      end
    endtask

    task program_ctrl();
      write(REG_CTRL, ctrl_value());
      write(REG_RANK_OFFLINE, {30'd0, cfg.rank_offline});
      write(REG_INT_ENABLE, {24'd0, cfg.int_enable});
    endtask

    // ========================================================================
    // Bring-up
    // ========================================================================
    // The PHY and rank models are told the same timing and latencies as the
    // controller, so their checks follow the programmed set
    // The rank model takes CL and T_RTW without the read DBI adder, as they
    // are programmed, and applies the adder while its MR5 enables read DBI
    function void sync_models();
      cfg.derive_dfi();
      env.dram.timing              = cfg.timing.copy();
      env.dram.timing.cl           = cfg.timing.cl - dbi_adder();
      env.dram.timing.t_rtw        = cfg.timing.t_rtw - dbi_adder();
      env.dram.timing.rd_dbi_add   = 4;
      env.dram.timing.postpone_max = cfg.postpone_max;
      env.dram.pd_clock_stop       = cfg.pd_clk_stop;
      env.phy.set_latencies(cfg.tphy_wrlat, cfg.tphy_wrdata, cfg.trddata_en - dbi_adder());
      env.phy.ctrlupd_min          = cfg.ctrlupd_min;
      env.phy.ctrlupd_max          = cfg.ctrlupd_max;
      env.phy.phyupd_resp          = cfg.phyupd_resp;
      env.phy.phymstr_max          = cfg.phymstr_max;
    endfunction

    task program_all();
      bit [31:0] id;
      sync_models();
      read(REG_ID, id);
      if (id != ID_VALUE) error($sformatf("ID reads 0x%08h, expected 0x%08h", id, ID_VALUE));
      program_timing();
      program_map();
      program_dfi();
      program_regions();
      program_qos();
      program_maintenance();
      program_mr_table();
      program_ctrl();
    endtask

    // Returns 1 when STATUS.INIT_DONE rose within the limit
    task run_init(longint limit_cycles = 400000, output bit done);
      bit [31:0] status;
      longint    start = env.cycle();
      done = 1'b0;
      write(REG_INIT_CMD, 32'h1);
      while (env.cycle() - start < limit_cycles) begin
        env.wait_cycles(64);
        read(REG_STATUS, status);
        if (status[STATUS_INIT_ERROR]) begin
          error("STATUS.INIT_ERROR set during initialization");
          return;
        end
        if (status[STATUS_INIT_DONE]) begin
          done        = 1'b1;
          init_cycles = env.cycle() - start;
          return;
        end
      end
      error($sformatf("STATUS.INIT_DONE not set %0d cycles after INIT_CMD.START", limit_cycles));
    endtask

    task bring_up(output bit done);
      program_all();
      run_init(400000, done);
    endtask

    // ========================================================================
    // Run-time changes
    // ========================================================================
    // A DBI enable change is carried out by the controller while STATUS.DBI_BUSY
    // is set. Returns the cycles from the CTRL write to the busy bit clearing,
    // or -1 when it did not clear within the limit.
    task switch_dbi(bit write_dbi, bit read_dbi, output longint cycles, input longint limit = 200000);
      bit [31:0] status;
      longint    start;
      cfg.set_dbi(write_dbi, read_dbi);
      start = env.cycle();
      write(REG_CTRL, ctrl_value());
      cycles = -1;
      do begin
        read(REG_STATUS, status);
        if (!status[STATUS_DBI_BUSY]) begin
          cycles = env.cycle() - start;
          return;
        end
      end while (env.cycle() - start < limit);
      error($sformatf("STATUS.DBI_BUSY still set %0d cycles after the CTRL write", limit));
    endtask

    task set_ctrl();
      write(REG_CTRL, ctrl_value());
    endtask

    task set_offline(bit [1:0] ranks);
      cfg.rank_offline = ranks;
      write(REG_RANK_OFFLINE, {30'd0, ranks});
    endtask

    // ========================================================================
    // Profiler
    // ========================================================================
    task program_profiler();
      write(REG_PROF_ROW_START, 32'(cfg.prof_row_start));
      write(REG_PROF_ROW_END, 32'(cfg.prof_row_end));
      write(REG_PROF_SEED, cfg.prof_seed);
      write(REG_PROF_HOLD, 32'(cfg.prof_hold));
      write(REG_PROF_CTRL, profiler_ctrl(1'b0));
    endtask

    function bit [31:0] profiler_ctrl(bit start);
      return {12'd0, 4'(cfg.prof_prescale), 2'd0, 6'(cfg.prof_quota), 3'd0, 1'(cfg.prof_rank),
              3'd0, start};
    endfunction

    task start_profiler();
      write(REG_PROF_CTRL, profiler_ctrl(1'b1));
    endtask

    task profiler_phase(output int phase, output bit [31:0] status);
      read(REG_PROF_STATUS, status);
      phase = int'(status[PROF_STATUS_PHASE+:3]);
    endtask

    // Polls PROF_STATUS until PHASE leaves the given phase, returning the new
    // phase, or -1 when it stays past the limit
    task wait_profiler_leaves(int phase, longint limit, output int next_phase,
                              output bit [31:0] status);
      longint start = env.cycle();
      next_phase = -1;
      do begin
        int now_phase;
        profiler_phase(now_phase, status);
        if (now_phase != phase) begin
          next_phase = now_phase;
          return;
        end
        env.wait_cycles(16);
      end while (env.cycle() - start < limit);
    endtask

  endclass

endpackage
