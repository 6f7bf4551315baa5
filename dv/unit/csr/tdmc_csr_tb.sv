// ============================================================================
// tdmc_csr_tb.sv : register file, error manager and scrubber testbench
// ============================================================================
module tdmc_csr_tb;
  import tdmc_pkg::*;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  localparam int CLK_HALF = 5;

  int   pclk_half;
  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b0;
  logic presetn = 1'b0;

  initial begin
    if (!$value$plusargs("pclk_half=%d", pclk_half)) pclk_half = 20;
  end

  always #(CLK_HALF) clk = ~clk;
  always #(pclk_half) pclk = ~pclk;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic [  APB_ADDR_W-1:0] paddr;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [  APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [             2:0] pprot;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pready;
  logic                    pslverr;

  tdmc_cfg_if csr_bus ();
  tdmc_line_req_if scrub_req ();
  tdmc_line_req_if prof_req ();
  tdmc_wdata_if scrub_wdata ();
  tdmc_wdata_if prof_wdata ();
  tdmc_rd_result_if rd_result ();

  ctrl_status_t                   ctrl_status;
  prof_status_t                   prof_status;
  err_status_t                    err_status;
  logic         [            7:0] int_status;
  logic                           irq;
  logic                           init_done;
  logic                           init_done_pulse;
  logic                           prof_done;
  logic                           prof_invalid;
  logic                           phymstr_active;
  logic                           scrub_pass_done;
  logic         [LINE_ADDR_W-1:0] scrub_pos;
  logic         [           15:0] scrub_passes;
  logic         [  MAX_RANKS-1:0] prof_hold;
  logic         [  MAX_RANKS-1:0] prof_rank_pending;
  logic         [  MAX_RANKS-1:0] prof_rank_sref = '0;
  prof_status_t                   prof_engine_status;
  logic                           prof_engine_done;
  logic                           wr_dbi_prog;
  logic                           rd_dbi_prog;
  logic         [            5:0] cl_base;
  logic                           wr_dbi_active = 1'b0;
  logic                           rd_dbi_active = 1'b0;
  logic                           lp_suspend = 1'b0;

  assign init_done = ctrl_status.init_done;

  tdmc_csr u_csr (
      .pclk         (pclk),
      .presetn      (presetn),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .clk          (clk),
      .rst_n        (rst_n),
      .csr          (csr_bus.csr),
      .wr_dbi_prog  (wr_dbi_prog),
      .rd_dbi_prog  (rd_dbi_prog),
      .cl_base      (cl_base),
      .wr_dbi_active(wr_dbi_active),
      .rd_dbi_active(rd_dbi_active),
      .lp_suspend   (lp_suspend),
      .ctrl_status  (ctrl_status),
      .err_status   (err_status),
      .prof_status  (prof_status),
      .int_status   (int_status)
  );

  tdmc_errmgr u_errmgr (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr            (csr_bus.unit),
      .rd_result      (rd_result.sink),
      .init_done_pulse(init_done_pulse),
      .scrub_pass_done(scrub_pass_done),
      .prof_done      (prof_done),
      .prof_invalid   (prof_invalid),
      .phymstr_active (phymstr_active),
      .scrub_pos      (scrub_pos),
      .scrub_passes   (scrub_passes),
      .err_status     (err_status),
      .int_status     (int_status),
      .irq            (irq)
  );

  tdmc_scrub u_scrub (
      .clk         (clk),
      .rst_n       (rst_n),
      .csr         (csr_bus.unit),
      .init_done   (init_done),
      .req         (scrub_req.requester),
      .wdata       (scrub_wdata.buffer),
      .rd_result   (rd_result.sink),
      .scrub_pos   (scrub_pos),
      .scrub_passes(scrub_passes),
      .pass_done   (scrub_pass_done)
  );

  tdmc_profiler u_profiler (
      .clk         (clk),
      .rst_n       (rst_n),
      .csr         (csr_bus.unit),
      .req         (prof_req.requester),
      .wdata       (prof_wdata.buffer),
      .rd_result   (rd_result.sink),
      .rank_pending(prof_rank_pending),
      .rank_sref   (prof_rank_sref),
      .hold        (prof_hold),
      .status      (prof_engine_status),
      .done        (prof_engine_done),
      .invalid     (prof_invalid)
  );

  // Fixed profiler inputs
  assign prof_req.resp_code        = RESP_SLVERR;
  assign prof_req.snoop_valid      = 1'b0;
  assign prof_req.snoop_line_addr  = '0;
  assign prof_wdata.merge_en       = 1'b0;
  assign prof_wdata.merge_line     = '0;
  assign prof_wdata.merge_data     = '0;
  assign prof_wdata.release_en     = 1'b0;
  assign prof_wdata.release_line   = '0;
  assign prof_wdata.cancel_en      = 1'b0;
  assign prof_wdata.cancel_line    = '0;

  // Fixed scrubber inputs
  assign scrub_req.resp_write      = 1'b0;
  assign scrub_req.resp_code       = RESP_SLVERR;
  assign scrub_req.snoop_valid     = 1'b0;
  assign scrub_req.snoop_line_addr = '0;
  assign scrub_wdata.merge_en      = 1'b0;
  assign scrub_wdata.merge_line    = '0;
  assign scrub_wdata.merge_data    = '0;
  assign scrub_wdata.cancel_en     = 1'b0;
  assign scrub_wdata.cancel_line   = '0;

  // ==========================================================================
  // Error counting
  // ==========================================================================
  int errors = 0;

  `define CHECK(cond, msg) \
    if (!(cond)) begin \
      errors++; \
      $display("%0t ERROR: %s", $time, msg); \
    end

  // Accesses performed by the register file, for the at-most-once checks
  int  writes_performed = 0;
  time last_write_time = 0;
  time core_reset_end = 0;

  always @(posedge clk) begin
    if (rst_n && u_csr.acc_valid && u_csr.acc_write) begin
      writes_performed++;
      last_write_time = $time;
    end
  end

  // ==========================================================================
  // Register map from the specification table
  // ==========================================================================
  typedef struct {
    string         reg_name;
    string         field;
    int            index;
    int            addr;
    int            hi;
    int            lo;
    string access;
    logic [31:0]   reset;
  } field_t;

  field_t        fields    [$];
  logic   [31:0] reset_word[int];
  logic   [31:0] rw_mask   [int];
  logic   [31:0] wo_mask   [int];
  bit            rwt_reg   [int];

  function automatic logic [31:0] field_mask(int hi, int lo);
    logic [31:0] mask;
    mask = '0;
    for (int b = lo; b <= hi; b++) mask[b] = 1'b1;
    return mask;
  endfunction

  function automatic void split(string line, ref string cols[$]);
    string text;
    text = "";
    cols.delete();
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == ",") begin
        cols.push_back(text);
        text = "";
      end else if (line[i] != "\n" && line[i] != "\r") begin
        text = {text, string'(line[i])};
      end
    end
    cols.push_back(text);
  endfunction

  // Reset values of the form A+Bn depend on the instance n
  function automatic bit instance_term(string text, output int base, output int step);
    int plus;
    plus = -1;
    base = 0;
    step = 0;
    if (text.len() < 4 || text[text.len()-1] != "n") return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == "+") plus = i;
    end
    if (plus < 1) return 1'b0;
    base = text.substr(0, plus - 1).atoi();
    step = text.substr(plus + 1, text.len() - 2).atoi();
    return 1'b1;
  endfunction

  task automatic load_register_map(string path);
    int    fd;
    string line;
    string cols[$];
    int    offset;
    int    count;
    int    stride;
    int    hi;
    int    lo;
    int    base;
    int    step;
    int    got;
    bit    header;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      errors++;
      $display("ERROR: cannot open %s", path);
      return;
    end
    header = 1'b1;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (header) begin
        header = 1'b0;
        continue;
      end
      split(line, cols);
      if (cols.size() < 9) begin
        errors++;
        $display("ERROR: unparsed register line: %s", line);
        continue;
      end
      got = $sscanf(cols[0], "0x%h", offset);
      got += $sscanf(cols[1], "%d", count);
      got += $sscanf(cols[2], "%d", stride);
      if (got != 3) begin
        errors++;
        $display("ERROR: unparsed register line: %s", line);
        continue;
      end
      if ($sscanf(cols[5], "%d:%d", hi, lo) != 2) begin
        void'($sscanf(cols[5], "%d", hi));
        lo = hi;
      end
      for (int n = 0; n < count; n++) begin
        field_t f;
        f.reg_name = cols[3];
        f.field    = cols[4];
        f.index    = n;
        f.addr     = offset + stride * n;
        f.hi       = hi;
        f.lo       = lo;
        f.access   = cols[6];
        if (cols[7].len() > 2 && cols[7].substr(0, 1) == "0x") begin
          void'($sscanf(cols[7], "0x%h", f.reset));
        end else if (instance_term(cols[7], base, step)) begin
          f.reset = 32'(base + step * n);
        end else if ($sscanf(cols[7], "%d", base) == 1) begin
          f.reset = 32'(base);
        end else begin
          errors++;
          $display("ERROR: unparsed reset value: %s", cols[7]);
        end
        fields.push_back(f);
        if (!reset_word.exists(f.addr)) begin
          reset_word[f.addr] = '0;
          rw_mask[f.addr]    = '0;
          wo_mask[f.addr]    = '0;
          rwt_reg[f.addr]    = 1'b0;
        end
        if (f.access != "WO") begin
          reset_word[f.addr] |= (f.reset << lo) & field_mask(hi, lo);
        end
        if (f.access == "RW" || f.access == "RWT") rw_mask[f.addr] |= field_mask(hi, lo);
        if (f.access == "WO") wo_mask[f.addr] |= field_mask(hi, lo);
        if (f.access == "RWT") rwt_reg[f.addr] = 1'b1;
      end
    end
    $fclose(fd);
    $display("register map: %0d field instances, %0d registers", fields.size(), reset_word.num());
  endtask

  // ==========================================================================
  // Field to configuration map
  // ==========================================================================
  // Written from the field names of the specification table, independently
  // of the register file, so a swapped or misplaced field is caught.
  function automatic logic [31:0] dbi_adder(cfg_t c);
    return c.misc.rd_dbi_en ? 32'(c.timing.rd_dbi_add) : 32'd0;
  endfunction

  function automatic logic [31:0] cfg_field(string name, int n);
    cfg_t     c;
    csr_cmd_t m;
    c = csr_bus.cfg;
    m = csr_bus.cmd;
    case (name)
      "CTRL.WR_DBI_EN":        return 32'(wr_dbi_prog);
      "CTRL.RD_DBI_EN":        return 32'(rd_dbi_prog);
      "CTRL.REF_EN":           return 32'(c.refresh.ref_en);
      "CTRL.ZQ_EN":            return 32'(c.refresh.zq_en);
      "CTRL.PD_EN":            return 32'(c.refresh.pd_en);
      "CTRL.SR_EN":            return 32'(c.refresh.sr_en);
      "CTRL.SCRUB_EN":         return 32'(c.misc.scrub_en);
      "CTRL.CTRLUPD_EN":       return 32'(c.dfi.ctrlupd_en);
      "CTRL.PHYMSTR_EN":       return 32'(c.dfi.phymstr_en);
      "CTRL.PAGE_POLICY":      return 32'(c.sched.page_policy);
      "CTRL.PD_CLK_STOP":      return 32'(c.refresh.pd_clk_stop);
      "MR_CMD.VALUE":          return 32'(m.mr_value);
      "MR_CMD.MR":             return 32'(m.mr_num);
      "MR_CMD.RANK_MASK":      return 32'(m.mr_rank_mask);
      "RANK_OFFLINE.OFFLINE":  return 32'(c.misc.rank_offline);
      "INT_ENABLE.ENABLE":     return 32'(c.misc.int_en);
      // Units see CL, T_RTW and TRDDATA_EN with the read DBI adder while
      // read DBI is on
      "TIM_LAT.CL":            return 32'(6'(c.timing.cl - 6'(dbi_adder(c))));
      "TIM_LAT.RD_DBI_ADD":    return 32'(c.timing.rd_dbi_add);
      "TIM_LAT.CWL":           return 32'(c.timing.cwl);
      "TIM_LAT.AL":            return 32'(c.timing.al);
      "TIM_ACT.T_RCD":         return 32'(c.timing.t_rcd);
      "TIM_ACT.T_RP":          return 32'(c.timing.t_rp);
      "TIM_ACT.T_RAS":         return 32'(c.timing.t_ras);
      "TIM_ACT.T_RC":          return 32'(c.timing.t_rc);
      "TIM_CAS.T_RTP":         return 32'(c.timing.t_rtp);
      "TIM_CAS.T_WR":          return 32'(c.timing.t_wr);
      "TIM_CAS.T_CCD_S":       return 32'(c.timing.t_ccd_s);
      "TIM_CAS.T_CCD_L":       return 32'(c.timing.t_ccd_l);
      "TIM_RRD.T_RRD_S":       return 32'(c.timing.t_rrd_s);
      "TIM_RRD.T_RRD_L":       return 32'(c.timing.t_rrd_l);
      "TIM_RRD.T_FAW":         return 32'(c.timing.t_faw);
      "TIM_RRD.T_WTR_S":       return 32'(c.timing.t_wtr_s);
      "TIM_TURN.T_WTR_L":      return 32'(c.timing.t_wtr_l);
      "TIM_TURN.T_RTW":        return 32'(8'(c.timing.t_rtw - 8'(dbi_adder(c))));
      "TIM_TURN.T_RTRS":       return 32'(c.timing.t_rtrs);
      "TIM_TURN.T_CKE":        return 32'(c.timing.t_cke);
      "TIM_PWR.T_CKESR":       return 32'(c.timing.t_ckesr);
      "TIM_PWR.T_XP":          return 32'(c.timing.t_xp);
      "TIM_PWR.T_MOD":         return 32'(c.timing.t_mod);
      "TIM_PWR.T_MRD":         return 32'(c.timing.t_mrd);
      "TIM_RFC.T_RFC":         return 32'(c.timing.t_rfc);
      "TIM_RFC.T_XS":          return 32'(c.timing.t_xs);
      "TIM_XS.T_XSDLL":        return 32'(c.timing.t_xsdll);
      "TIM_XS.T_XPR":          return 32'(c.timing.t_xpr);
      "TIM_ZQ.T_ZQCS":         return 32'(c.timing.t_zqcs);
      "TIM_ZQ.T_ZQOPER":       return 32'(c.timing.t_zqoper);
      "TIM_ZQINIT.T_ZQINIT":   return 32'(c.timing.t_zqinit);
      "TIM_REFI.T_REFI":       return 32'(c.timing.t_refi);
      "TIM_CKSR.T_CKSRE":      return 32'(c.timing.t_cksre);
      "TIM_CKSR.T_CKSRX":      return 32'(c.timing.t_cksrx);
      "GEOM.TWO_RANKS":        return 32'(c.geom.two_ranks);
      "GEOM.ROW_W":            return 32'(c.geom.row_w);
      "GEOM.COL_W":            return 32'(c.geom.col_w);
      "GEOM.BANK_HASH":        return 32'(c.geom.bank_hash);
      "MAP_RANK_BG.RANK":      return 32'(c.geom.map_rank);
      "MAP_RANK_BG.BG0":       return 32'(c.geom.map_bg[0]);
      "MAP_RANK_BG.BG1":       return 32'(c.geom.map_bg[1]);
      "MAP_BA.BA0":            return 32'(c.geom.map_ba[0]);
      "MAP_BA.BA1":            return 32'(c.geom.map_ba[1]);
      "MAP_ROW.ROW_A":         return 32'(c.geom.map_row[4*n]);
      "MAP_ROW.ROW_B":         return 32'(c.geom.map_row[4*n+1]);
      "MAP_ROW.ROW_C":         return 32'(c.geom.map_row[4*n+2]);
      "MAP_ROW.ROW_D":         return 32'(c.geom.map_row[4*n+3]);
      "MAP_COL.COL_A":         return 32'(c.geom.map_col[4*n]);
      "MAP_COL.COL_B":         return 32'(c.geom.map_col[4*n+1]);
      "MAP_COL.COL_C":         return 32'(c.geom.map_col[4*n+2]);
      "MAP_COL.COL_D":         return 32'(c.geom.map_col[4*n+3]);
      "DFI_LAT.TPHY_WRLAT":    return 32'(c.dfi.tphy_wrlat);
      "DFI_LAT.TPHY_WRDATA":   return 32'(c.dfi.tphy_wrdata);
      "DFI_LAT.TRDDATA_EN":    return 32'(6'(c.dfi.trddata_en - 6'(dbi_adder(c))));
      "DFI_ODT.WR_MAP":        return 32'(c.dfi.odt_wr_map);
      "DFI_ODT.RD_MAP":        return 32'(c.dfi.odt_rd_map);
      "DFI_UPD.PHYUPD_RESP":   return 32'(c.dfi.phyupd_resp);
      "DFI_CTRLUPD.MIN":       return 32'(c.dfi.ctrlupd_min);
      "DFI_CTRLUPD.MAX":       return 32'(c.dfi.ctrlupd_max);
      "PHYMSTR_MAX.TYPE0":     return 32'(c.dfi.phymstr_max[0]);
      "PHYMSTR_MAX.TYPE1":     return 32'(c.dfi.phymstr_max[1]);
      "PHYMSTR_MAX.TYPE2":     return 32'(c.dfi.phymstr_max[2]);
      "PHYMSTR_MAX.TYPE3":     return 32'(c.dfi.phymstr_max[3]);
      "PHYMSTR_RESP.RESP":     return 32'(c.dfi.phymstr_resp);
      "SCHED_WM.WM_HIGH":      return 32'(c.sched.wm_high);
      "SCHED_WM.WM_LOW":       return 32'(c.sched.wm_low);
      "SCHED_WM.MIN_BATCH":    return 32'(c.sched.min_batch);
      "SCHED_WM.WR_IDLE_EXIT": return 32'(c.sched.wr_idle_exit);
      "SCHED_AGE.AGE_THRESH":  return 32'(c.sched.age_thresh);
      "SCHED_AGE.ESCAL_TIME":  return 32'(c.sched.escal_time);
      "QOS_MAP.CLASS":         return 32'(c.qos_map);
      "SCHED_BATCH.RANK_BATCH": return 32'(c.sched.rank_batch);
      "SCHED_BATCH.GUAR_FLOOR": return 32'(c.sched.guar_floor);
      "SCHED_BATCH.SCHED_PHASE": return 32'(c.sched.sched_phase);
      "SCHED_ROW.ROW_IDLE":    return 32'(c.sched.row_idle);
      "SCHED_ROW.ROW_RUN":     return 32'(c.sched.row_run);
      "SCHED_ROW.PAGE_IDLE":   return 32'(c.sched.page_idle);
      "PORT_RATE.RATE_GUAR":   return 32'(c.port_qos[n].rate_guar);
      "PORT_RATE.RATE_MAX":    return 32'(c.port_qos[n].rate_max);
      "PORT_QUOTA.BURST":      return 32'(c.port_qos[n].burst);
      "PORT_QUOTA.RD_RES":     return 32'(c.port_qos[n].rd_res);
      "PORT_QUOTA.RD_MAX":     return 32'(c.port_qos[n].rd_max);
      "PORT_WQUOTA.WR_RES":    return 32'(c.port_qos[n].wr_res);
      "PORT_WQUOTA.WR_MAX":    return 32'(c.port_qos[n].wr_max);
      "PORT_QUOTA.DEF_CLASS":  return 32'(c.port_qos[n].def_class);
      "REF_CTRL.POSTPONE_MAX": return 32'(c.refresh.postpone_max);
      "REF_CTRL.PULLIN_MAX":   return 32'(c.refresh.pullin_max);
      "ZQ_INTERVAL.INTERVAL":  return 32'(c.refresh.zq_interval);
      "PD_IDLE.IDLE":          return 32'(c.refresh.pd_idle);
      "SR_IDLE.IDLE":          return 32'(c.refresh.sr_idle);
      "ZQ_LIMIT.LIMIT":        return 32'(c.refresh.zq_limit);
      "ZQ_LIMIT.GUARD":        return 32'(c.refresh.zq_guard);
      "INIT_RESET.CYCLES":     return 32'(c.init.reset_cycles);
      "INIT_CKE.CYCLES":       return 32'(c.init.cke_cycles);
      "MRT_VALUE.VALUE":       return 32'(c.init.mr_table[n].value);
      "MRT_VALUE.MR":          return 32'(c.init.mr_table[n].mr);
      "MRT_VALUE.RANK_MASK":   return 32'(c.init.mr_table[n].rank_mask);
      "MRT_VALUE.VALID":       return 32'(c.init.mr_table[n].valid);
      "MRT_WAIT.WAIT":         return 32'(c.init.mr_table[n].wait_cycles);
      "REGION_DEFAULT.POL":    return 32'(c.def_pol);
      "REGION_DEFAULT.MODE":   return 32'(c.def_mode);
      "REGION_CFG.BASE":       return 32'(c.region[n].base);
      "REGION_CFG.POL":        return 32'(c.region[n].pol);
      "REGION_CFG.MODE":       return 32'(c.region[n].mode);
      "REGION_CFG.ENABLE":     return 32'(c.region[n].enable);
      "REGION_LIMIT.LIMIT":    return 32'(c.region[n].limit);
      "SCRUB_INTERVAL.CYCLES": return 32'(c.misc.scrub_interval);
      "PROF_CTRL.RANK":        return 32'(c.misc.prof_rank);
      "PROF_CTRL.QUOTA":       return 32'(c.misc.prof_quota);
      "PROF_CTRL.PRESCALE":    return 32'(c.misc.prof_prescale);
      "PROF_ROW_START.ROW":    return 32'(c.misc.prof_row_start);
      "PROF_ROW_END.ROW":      return 32'(c.misc.prof_row_end);
      "PROF_SEED.SEED":        return 32'(c.misc.prof_seed);
      "PROF_HOLD.HOLD":        return 32'(c.misc.prof_hold);
      default: begin
        errors++;
        $display("ERROR: no configuration field for %s", name);
        return '0;
      end
    endcase
  endfunction

  // Read-only status fields that the testbench drives
  function automatic logic [31:0] status_field(string name, int n);
    case (name)
      "STATUS.INIT_BUSY":      return 32'(ctrl_status.init_busy);
      "STATUS.INIT_DONE":      return 32'(ctrl_status.init_done);
      "STATUS.INIT_ERROR":     return 32'(ctrl_status.init_error);
      "STATUS.MR_BUSY":        return 32'(ctrl_status.mr_busy);
      "STATUS.PHYMSTR_ACTIVE": return 32'(ctrl_status.phymstr_active);
      "PHYMSTR_RESP.LATE":     return 32'(ctrl_status.phymstr_late);
      "STATUS.RANK_SREF":      return 32'(ctrl_status.rank_sref);
      "STATUS.RANK_PDOWN":     return 32'(ctrl_status.rank_pdown);
      "STATUS.PROF_BUSY":      return 32'(prof_status.busy);
      "STATUS.PROF_DONE":      return 32'(prof_status.done);
      "PROF_STATUS.BUSY":      return 32'(prof_status.busy);
      "PROF_STATUS.DONE":      return 32'(prof_status.done);
      "PROF_STATUS.PHASE":     return 32'(prof_status.phase);
      "FLIPS_1TO0.COUNT":      return prof_status.flips_1to0[n];
      "FLIPS_0TO1.COUNT":      return prof_status.flips_0to1[n];
      "MR_CMD.GO":             return 32'(ctrl_status.mr_busy);
      default:                 return 32'hDEAD_BEEF;
    endcase
  endfunction

  // ==========================================================================
  // APB master
  // ==========================================================================
  localparam int APB_TIMEOUT = 2000;

  typedef enum int {
    APB_OKAY,
    APB_ERROR,
    APB_ABORTED
  } apb_result_e;

  task automatic apb_idle();
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= '0;
    pwdata  <= '0;
    pstrb   <= '0;
    pprot   <= '0;
  endtask

  // Starts at the next pclk edge. An APB reset aborts the transfer.
  task automatic apb_xfer(input bit write, input int addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata,
                          output apb_result_e result, input bit wait_edge = 1'b1);
    int waited;
    if (wait_edge) @(posedge pclk);
    if (wait_edge && !presetn) begin
      result = APB_ABORTED;
      return;
    end
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= APB_ADDR_W'(addr);
    pwdata  <= write ? wdata : $urandom;
    pstrb   <= write ? strb : 4'h0;
    pprot   <= 3'($urandom);
    @(posedge pclk);
    penable <= 1'b1;
    waited = 0;
    forever begin
      @(posedge pclk);
      if (!presetn) begin
        result = APB_ABORTED;
        apb_idle();
        return;
      end
      if (pready) break;
      waited++;
      if (waited > APB_TIMEOUT) begin
        errors++;
        $display("%0t ERROR: APB transfer to 0x%03x never completed", $time, addr);
        result = APB_ABORTED;
        apb_idle();
        return;
      end
    end
    rdata  = prdata;
    result = pslverr ? APB_ERROR : APB_OKAY;
    apb_idle();
  endtask

  task automatic apb_write(int addr, logic [31:0] wdata, logic [3:0] strb = 4'hF,
                           apb_result_e expect_result = APB_OKAY);
    logic [31:0] unused;
    apb_result_e result;
    apb_xfer(1'b1, addr, wdata, strb, unused, result);
    `CHECK(result == expect_result, $sformatf("write 0x%03x: result %s, expected %s", addr,
                                              result.name(), expect_result.name()))
  endtask

  task automatic apb_read(int addr, output logic [31:0] rdata,
                          input apb_result_e expect_result = APB_OKAY);
    apb_result_e result;
    apb_xfer(1'b0, addr, '0, 4'h0, rdata, result);
    `CHECK(result == expect_result, $sformatf("read 0x%03x: result %s, expected %s", addr,
                                              result.name(), expect_result.name()))
  endtask

  task automatic apb_check(int addr, logic [31:0] expected, logic [31:0] mask = '1);
    logic [31:0] rdata;
    apb_read(addr, rdata);
    `CHECK((rdata & mask) == (expected & mask),
           $sformatf("read 0x%03x = 0x%08x, expected 0x%08x (mask 0x%08x)", addr, rdata, expected,
                     mask))
  endtask

  // ==========================================================================
  // Reset helpers
  // ==========================================================================
  task automatic core_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    core_reset_end = $time;
  endtask

  task automatic apb_reset(int cycles);
    @(posedge pclk);
    presetn <= 1'b0;
    repeat (cycles) @(posedge pclk);
    presetn <= 1'b1;
  endtask

  task automatic set_status(bit done, logic [MAX_RANKS-1:0] sref);
    @(posedge clk);
    ctrl_status.init_done <= done;
    ctrl_status.rank_sref <= sref;
    repeat (2) @(posedge clk);
  endtask

  // Lets both reset handshakes finish so that later accesses are normal
  task automatic settle();
    repeat (20) @(posedge pclk);
    repeat (20) @(posedge clk);
  endtask

  `include "tdmc_csr_tb_regs.svh"
  `include "tdmc_csr_tb_resets.svh"
  `include "tdmc_csr_tb_errmgr.svh"
  `include "tdmc_csr_tb_scrub.svh"
  `include "tdmc_csr_tb_prof.svh"

  // ==========================================================================
  // DBI enables and read latency seen by the units
  // ==========================================================================
  // CTRL keeps the programmed enables while the units follow the active ones
  // driven here in place of the switch sequencer. The read DBI adder must
  // move CL, T_RTW and TRDDATA_EN together with the active read enable.
  task automatic test_dbi_presentation();
    localparam int CTRL = 'h004;
    localparam int TIM_LAT = 'h040;
    localparam int TIM_TURN = 'h050;
    localparam int DFI_LAT = 'h0C0;
    cfg_t c;

    $display("test: DBI enables and read latency presentation");
    set_status(1'b0, '0);
    apb_write(TIM_LAT, {4'd0, 4'd3, 2'd0, 6'd0, 2'd0, 6'd16, 2'd0, 6'd20});
    apb_write(TIM_TURN, 32'h0802_0C0C);
    apb_write(DFI_LAT, {10'd0, 6'd18, 4'd0, 4'd2, 2'd0, 6'd14});
    apb_write(CTRL, 32'h0000_083F);
    repeat (4) @(posedge clk);

    `CHECK(wr_dbi_prog && rd_dbi_prog && cl_base == 6'd20, "programmed enables or base CL wrong")
    c = csr_bus.cfg;
    `CHECK(!c.misc.wr_dbi_en && !c.misc.rd_dbi_en, "units see programmed DBI enables")
    `CHECK(c.timing.cl == 6'd20 && c.timing.t_rtw == 8'd12 && c.dfi.trddata_en == 6'd18,
           "read latency carries the adder with read DBI inactive")
    `CHECK(c.refresh.pd_en && c.refresh.sr_en, "power enables lost")

    @(posedge clk);
    wr_dbi_active <= 1'b1;
    @(posedge clk);
    #1;
    c = csr_bus.cfg;
    `CHECK(c.misc.wr_dbi_en && !c.misc.rd_dbi_en && c.timing.cl == 6'd20,
           "write DBI activation moved the read latency")

    @(posedge clk);
    rd_dbi_active <= 1'b1;
    @(posedge clk);
    #1;
    c = csr_bus.cfg;
    `CHECK(
        c.misc.rd_dbi_en && c.timing.cl == 6'd23 && c.timing.t_rtw == 8'd15 && c.dfi.trddata_en == 6'd21,
        $sformatf("read DBI active: CL %0d T_RTW %0d TRDDATA_EN %0d, expected 23 15 21",
                  c.timing.cl, c.timing.t_rtw, c.dfi.trddata_en))
    apb_check(CTRL, 32'h0000_083F);
    apb_check(TIM_LAT, {4'd0, 4'd3, 2'd0, 6'd0, 2'd0, 6'd16, 2'd0, 6'd20});

    @(posedge clk);
    lp_suspend <= 1'b1;
    @(posedge clk);
    #1;
    c = csr_bus.cfg;
    `CHECK(!c.refresh.pd_en && !c.refresh.sr_en && c.refresh.ref_en,
           "power-down and self-refresh not suspended")
    apb_check(CTRL, 32'h0000_083F);

    @(posedge clk);
    lp_suspend    <= 1'b0;
    wr_dbi_active <= 1'b0;
    rd_dbi_active <= 1'b0;
    restore_defaults();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  string csv_path;
  int    seed;

  initial begin
    if (!$value$plusargs("csv=%s", csv_path)) csv_path = "doc/registers.csv";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("pclk half period %0d, clk half period %0d, seed %0d", pclk_half, CLK_HALF, seed);

    apb_idle();
    ctrl_status     = '0;
    prof_status     = '0;
    init_done_pulse = 1'b0;
    prof_done       = 1'b0;
    phymstr_active  = 1'b0;
    scrub_drive_idle();
    prof_drive_idle();
    rd_result_idle();

    load_register_map(csv_path);

    repeat (4) @(posedge pclk);
    presetn <= 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    settle();

    test_reset_values();
    test_read_write();
    test_status_fields();
    test_rwt_lock();
    test_unmapped();
    test_commands();
    test_dbi_presentation();
    test_core_reset_mid_access();
    test_short_core_reset();
    test_apb_reset_mid_access();
    test_access_after_reset();
    test_core_reset_inside_apb_reset();
    test_errmgr();
    test_scrub();
    test_profiler();

    if (errors == 0) begin
      $display("PASS tdmc_csr_tb");
    end else begin
      $display("FAIL tdmc_csr_tb: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #50ms;
    $display("FAIL tdmc_csr_tb: timeout");
    $finish;
  end

endmodule
