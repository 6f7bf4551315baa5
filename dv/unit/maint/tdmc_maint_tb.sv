// ============================================================================
// tdmc_maint_tb.sv : refresh, init and DFI unit testbench
// ============================================================================
`timescale 1ns / 1ps

module tdmc_maint_tb;
  import tdmc_pkg::*;

  localparam int RANKS = 2;

  // ==========================================================================
  // Stand-in timings, controller cycles
  // ==========================================================================
  localparam int T_RCD = 6;
  localparam int T_RAS = 13;
  localparam int T_WREC = 11;
  localparam int T_RTP = 3;
  localparam int T_RP = 6;
  localparam int T_RFC = 40;
  localparam int T_MOD = 6;
  localparam int T_ZQCS = 32;
  localparam int T_XP = 3;
  localparam int T_XS = 45;
  localparam int T_CKE = 2;
  localparam int BURST_IDLE = 8;

  // Longest spacing of two REFs in one window: the joining rank is closed
  // after tRAS, precharged after tRP and then arbitrated
  localparam int PAIR_SPAN = 32;

  // A legal REF reaches the pins within this time, including a turn of the
  // request slot taken by the other rank
  localparam int READY_SPAN = 16;

  // Programmed values
  localparam int REFI_NCK = 1200;
  localparam int REFI_CYC = REFI_NCK / 4;
  localparam int POSTPONE = 4;
  localparam int PULLIN = 2;
  localparam int ZQ_GAP = 256;

  // Lead before the tREFI deadline by which a forced refresh block must start
  localparam int LEAD_SPEC = (52 + 22 + 10 + 128 + 2 * 160) / 4 + 16;

  // Cycles before the last moment of a forced refresh at which a controller
  // update gives way, for the PHY to drop its acknowledge
  localparam int UPD_MARGIN = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  int cyc = 0;
  int errors = 0;
  always @(posedge clk) cyc <= cyc + 1;

  `define CHECK(cond, msg) \
    if (!(cond)) begin \
      errors++; \
      if (errors <= 40) $display("ERROR [%0d] %s", cyc, msg); \
    end

  // ==========================================================================
  // DUT
  // ==========================================================================
  tdmc_cfg_if csr_bus ();
  tdmc_cmd_if cmd ();
  tdmc_maint_if maint_ref ();
  tdmc_maint_if maint_init ();

  cfg_t     cfg;
  csr_cmd_t ccmd;
  assign csr_bus.cfg = cfg;
  assign csr_bus.cmd = ccmd;

  logic [            MAX_RANKS-1:0] prof_hold;
  logic [            MAX_RANKS-1:0] rank_sref;
  logic [            MAX_RANKS-1:0] rank_pdown;
  logic                             zq_done;
  logic                             bus_idle;
  logic                             dram_reset_n;
  logic                             init_done;
  logic                             init_done_pulse;
  logic                             init_busy;
  logic                             init_error;
  logic                             mr_busy;
  logic                             phymstr_active;
  logic                             dfi_init_start;
  logic                             dfi_init_complete;
  logic                             dfi_phymstr_req;
  logic [            MAX_RANKS-1:0] dfi_phymstr_cs_state;
  logic                             dfi_phymstr_state_sel;
  logic [                      1:0] dfi_phymstr_type;
  logic                             mstr_active;
  logic                             mstr_prep;
  logic [            MAX_RANKS-1:0] mstr_sr;
  logic [                      1:0] mstr_type;
  logic                             mstr_ready;
  logic [            MAX_RANKS-1:0] clk_stop_ok;
  logic                             clk_ready;
  logic                             dfi_phymstr_ack;
  logic                             dfi_phyupd_req;
  logic                             dfi_phyupd_ack;
  logic                             dfi_ctrlupd_req;
  logic                             dfi_ctrlupd_ack;
  logic                             ctrlupd_req;
  logic                             phymstr_late;
  logic                             upd_defer;
  logic                             upd_stop;
  logic [            MAX_RANKS-1:0] ref_forced;
  logic                             insert_valid;
  entry_t                           insert_entry;
  logic [            NUM_BANKS-1:0] bank_open;
  logic [NUM_BANKS-1:0][ROW_W-1:0]  bank_open_row;

  logic [           DFI_PHASES-1:0] wr_en;
  logic [DFI_PHASES*DFI_DATA_W-1:0] wr_data;
  logic [DFI_PHASES*DFI_MASK_W-1:0] wr_mask;
  logic [ DFI_PHASES*MAX_RANKS-1:0] wr_cs_n;
  logic [           DFI_PHASES-1:0] rd_en;
  logic [ DFI_PHASES*MAX_RANKS-1:0] rd_cs_n;

  logic [DFI_PHASES*DFI_ADDR_W-1:0] dfi_address;
  logic [      DFI_PHASES*BA_W-1:0] dfi_bank;
  logic [      DFI_PHASES*BG_W-1:0] dfi_bg;
  logic [           DFI_PHASES-1:0] dfi_act_n;
  logic [ DFI_PHASES*MAX_RANKS-1:0] dfi_cs_n;
  logic [ DFI_PHASES*MAX_RANKS-1:0] dfi_cke;
  logic [ DFI_PHASES*MAX_RANKS-1:0] dfi_odt;
  logic [           DFI_PHASES-1:0] dfi_reset_n;
  logic [           DFI_PHASES-1:0] dfi_dram_clk_disable;
  logic [           DFI_PHASES-1:0] dfi_wrdata_en;
  logic [DFI_PHASES*DFI_DATA_W-1:0] dfi_wrdata;
  logic [DFI_PHASES*DFI_MASK_W-1:0] dfi_wrdata_mask;
  logic [ DFI_PHASES*MAX_RANKS-1:0] dfi_wrdata_cs_n;
  logic [           DFI_PHASES-1:0] dfi_rddata_en;
  logic [ DFI_PHASES*MAX_RANKS-1:0] dfi_rddata_cs_n;

  tdmc_refresh #(
      .RANKS(RANKS)
  ) u_refresh (
      .clk       (clk),
      .rst_n     (rst_n),
      .csr       (csr_bus.unit),
      .cmd       (cmd.sink),
      .maint     (maint_ref.source),
      .init_done (init_done),
      .prof_hold (prof_hold),
      .rank_sref (rank_sref),
      .rank_pdown (rank_pdown),
      .zq_done    (zq_done),
      .mstr_active(mstr_active),
      .mstr_prep  (mstr_prep),
      .mstr_sr    (mstr_sr),
      .mstr_type  (mstr_type),
      .mstr_ready (mstr_ready),
      .clk_ready  (clk_ready),
      .clk_stop_ok(clk_stop_ok),
      .insert_valid (insert_valid),
      .insert_entry (insert_entry),
      .bank_open    (bank_open),
      .bank_open_row(bank_open_row),
      .upd_defer    (upd_defer),
      .upd_stop     (upd_stop),
      .ref_forced   (ref_forced)
  );

  tdmc_init #(
      .RANKS(RANKS)
  ) u_init (
      .clk                  (clk),
      .rst_n                (rst_n),
      .csr                  (csr_bus.unit),
      .maint                (maint_init.source),
      .bus_idle             (bus_idle),
      .zq_done              (zq_done),
      .dram_reset_n         (dram_reset_n),
      .init_done            (init_done),
      .init_done_pulse      (init_done_pulse),
      .init_busy            (init_busy),
      .init_error           (init_error),
      .mr_busy              (mr_busy),
      .phymstr_active       (phymstr_active),
      .phymstr_late         (phymstr_late),
      .upd_defer            (upd_defer),
      .upd_stop             (upd_stop),
      .ref_forced           (ref_forced),
      .wr_dbi_prog          (csr_bus.cfg.misc.wr_dbi_en),
      .rd_dbi_prog          (csr_bus.cfg.misc.rd_dbi_en),
      .cl_base              (csr_bus.cfg.timing.cl),
      .rank_pending         (maint_init.pending),
      .rd_idle              (1'b1),
      .rank_sref            (rank_sref),
      .rank_pdown           (rank_pdown),
      .wr_dbi_active        (),
      .rd_dbi_active        (),
      .admit_hold           (),
      .lp_suspend           (),
      .dbi_busy             (),
      .mstr_active          (mstr_active),
      .mstr_prep            (mstr_prep),
      .mstr_sr              (mstr_sr),
      .mstr_type            (mstr_type),
      .mstr_ready           (mstr_ready),
      .dfi_init_start       (dfi_init_start),
      .dfi_init_complete    (dfi_init_complete),
      .dfi_phymstr_req      (dfi_phymstr_req),
      .dfi_phymstr_cs_state (dfi_phymstr_cs_state),
      .dfi_phymstr_state_sel(dfi_phymstr_state_sel),
      .dfi_phymstr_type     (dfi_phymstr_type),
      .dfi_phymstr_ack      (dfi_phymstr_ack),
      .dfi_phyupd_req       (dfi_phyupd_req),
      .dfi_phyupd_type      (2'd0),
      .dfi_phyupd_ack       (dfi_phyupd_ack),
      .ctrlupd_req          (ctrlupd_req),
      .dfi_ctrlupd_ack      (dfi_ctrlupd_ack)
  );

  tdmc_dfi #(
      .RANKS(RANKS)
  ) u_dfi (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr                 (csr_bus.unit),
      .cmd                 (cmd.sink),
      .dram_reset_n        (dram_reset_n),
      .ctrlupd_req         (ctrlupd_req),
      .dfi_ctrlupd_req     (dfi_ctrlupd_req),
      .dfi_ctrlupd_ack     (dfi_ctrlupd_ack),
      .hs_hold             (maint_init.hold),
      .clk_stop_ok         (clk_stop_ok),
      .clk_ready           (clk_ready),
      .wr_en               (wr_en),
      .wr_data             (wr_data),
      .wr_mask             (wr_mask),
      .wr_cs_n             (wr_cs_n),
      .rd_en               (rd_en),
      .rd_cs_n             (rd_cs_n),
      .dfi_address         (dfi_address),
      .dfi_bank            (dfi_bank),
      .dfi_bg              (dfi_bg),
      .dfi_act_n           (dfi_act_n),
      .dfi_cs_n            (dfi_cs_n),
      .dfi_cke             (dfi_cke),
      .dfi_odt             (dfi_odt),
      .dfi_reset_n         (dfi_reset_n),
      .dfi_dram_clk_disable(dfi_dram_clk_disable),
      .dfi_wrdata_en       (dfi_wrdata_en),
      .dfi_wrdata          (dfi_wrdata),
      .dfi_wrdata_mask     (dfi_wrdata_mask),
      .dfi_wrdata_cs_n     (dfi_wrdata_cs_n),
      .dfi_rddata_en       (dfi_rddata_en),
      .dfi_rddata_cs_n     (dfi_rddata_cs_n)
  );

  // ==========================================================================
  // Stimulus state
  // ==========================================================================
  bit traffic[RANKS];
  bit top[RANKS];
  bit traffic_random = 1'b1;
  int phy_init_delay = 20;
  bit phy_init_never = 1'b0;
  int ctrlupd_ack_delay = 5;
  int ctrlupd_ack_len = 20;
  // Cycles the acknowledge outlives the request, as DFI allows
  int ctrlupd_ack_tail = 0;

  // ==========================================================================
  // Scheduler stand-in
  // ==========================================================================
  bit [15:0] open_mask[RANKS];
  logic [ROW_W-1:0] open_row[RANKS][16];
  int act_t[RANKS][16];
  int wr_t[RANKS][16];
  int rd_t[RANKS][16];
  int bank_pre_t[RANKS][16];
  int pre_t[RANKS];
  int ref_t[RANKS];
  int mnt_t[RANKS];
  int zq_t[RANKS];
  bit cke_on[RANKS];
  int cke_t[RANKS];
  int cas_t;
  logic gnt_ref_q;
  logic gnt_init_q;

  function automatic bit blocked(int r);
    return maint_ref.block[r] || maint_init.block[r];
  endfunction

  function automatic bit bank_pre_ok(int r, int b);
    return (cyc - act_t[r][b] >= T_RAS) && (cyc - wr_t[r][b] >= T_WREC) &&
           (cyc - rd_t[r][b] >= T_RTP);
  endfunction

  function automatic bit rank_pre_ok(int r);
    for (int b = 0; b < 16; b++) begin
      if (open_mask[r][b] && !bank_pre_ok(r, b)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Legality of a maintenance command against the stand-in state
  function automatic bit mnt_legal(mnt_cmd_t m, bit from_ref);
    for (int r = 0; r < RANKS; r++) begin
      if (!m.rank_mask[r]) continue;
      // Refresh commands other than exits wait while initialization closes the rank
      if (from_ref && maint_init.close[r] && !(m.op inside {MNT_PDX, MNT_SRX})) return 1'b0;
      if (cyc - mnt_t[r] < T_MOD) return 1'b0;
      unique case (m.op)
        MNT_REF, MNT_SRE, MNT_ZQCS, MNT_ZQCL, MNT_MRS: begin
          if (open_mask[r] != 0 || cyc - pre_t[r] < T_RP || cyc - ref_t[r] < T_RFC ||
              cyc - zq_t[r] < T_ZQCS || !cke_on[r] || cyc - cke_t[r] < T_XS)
            return 1'b0;
        end
        MNT_PDE: if (!cke_on[r] || cyc - cas_t < BURST_IDLE || cyc - cke_t[r] < T_CKE) return 1'b0;
        MNT_PDX, MNT_SRX: if (cke_on[r] || cyc - cke_t[r] < T_CKE) return 1'b0;
        default: ;
      endcase
    end
    return 1'b1;
  endfunction

  mnt_cmd_t last_req_cmd[2];
  int ref_withdrawals = 0;
  bit last_req[2];

  task automatic stand_in_step();
    act_cmd_t a;
    pre_cmd_t p;
    cas_cmd_t c;
    mnt_cmd_t m;
    int src;
    if (!rst_n) begin
      for (int r = 0; r < RANKS; r++) begin
        open_mask[r] = '0;
        pre_t[r] = -1000;
        ref_t[r] = -1000;
        mnt_t[r] = -1000;
        zq_t[r] = -1000;
        cke_on[r] = 1'b0;
        cke_t[r] = -1000;
        for (int b = 0; b < 16; b++) begin
          act_t[r][b] = -1000;
          wr_t[r][b] = -1000;
          rd_t[r][b] = -1000;
          bank_pre_t[r][b] = -1000;
        end
      end
      cas_t = -1000;
      cmd.act <= '0;
      cmd.pre <= '0;
      cmd.cas <= '0;
      cmd.mnt <= '0;
      gnt_ref_q <= 1'b0;
      gnt_init_q <= 1'b0;
      last_req[0] = 1'b0;
      last_req[1] = 1'b0;
    end else begin
      // Apply the commands of this cycle
      if (cmd.act.valid) begin
        open_mask[cmd.act.rank][{cmd.act.bg, cmd.act.ba}] = 1'b1;
        open_row[cmd.act.rank][{cmd.act.bg, cmd.act.ba}] = cmd.act.row;
        act_t[cmd.act.rank][{cmd.act.bg, cmd.act.ba}] = cyc;
      end
      if (cmd.pre.valid) begin
        if (cmd.pre.all) open_mask[cmd.pre.rank] = '0;
        else open_mask[cmd.pre.rank][{cmd.pre.bg, cmd.pre.ba}] = 1'b0;
        pre_t[cmd.pre.rank] = cyc;
        for (int b = 0; b < 16; b++) begin
          if (cmd.pre.all || b == {cmd.pre.bg, cmd.pre.ba}) bank_pre_t[cmd.pre.rank][b] = cyc;
        end
      end
      if (cmd.cas.valid) begin
        cas_t = cyc;
        if (cmd.cas.write) wr_t[cmd.cas.rank][{cmd.cas.bg, cmd.cas.ba}] = cyc;
        else rd_t[cmd.cas.rank][{cmd.cas.bg, cmd.cas.ba}] = cyc;
      end
      if (cmd.mnt.valid) begin
        for (int r = 0; r < RANKS; r++) begin
          if (!cmd.mnt.rank_mask[r]) continue;
          mnt_t[r] = cyc;
          unique case (cmd.mnt.op)
            MNT_REF: ref_t[r] = cyc;
            MNT_ZQCS, MNT_ZQCL: zq_t[r] = cyc;
            MNT_SRE, MNT_PDE: begin
              cke_on[r] = 1'b0;
              cke_t[r]  = cyc;
            end
            MNT_SRX, MNT_PDX: begin
              cke_on[r] = 1'b1;
              cke_t[r]  = cyc;
            end
            // CKE is only raised after a DRAM reset, which closed every bank
            MNT_CKE: begin
              cke_on[r] = 1'b1;
              cke_t[r] = cyc;
              open_mask[r] = '0;
            end
            default: ;
          endcase
        end
      end
      if (!dram_reset_n) begin
        for (int r = 0; r < RANKS; r++) cke_on[r] = 1'b0;
      end

      // Source handshake rules
      `CHECK(!(maint_ref.req && gnt_ref_q), "refresh request still raised in its grant cycle")
      `CHECK(!(maint_init.req && gnt_init_q), "init request still raised in its grant cycle")
      // The refresh source may withdraw a request, never change it
      if (last_req[0] && !gnt_ref_q && maint_ref.req) begin
        `CHECK(maint_ref.cmd == last_req_cmd[0], "refresh request changed before its grant")
      end
      if (last_req[0] && !gnt_ref_q && !maint_ref.req) ref_withdrawals++;
      if (last_req[1] && !gnt_init_q) begin
        `CHECK(maint_init.req && maint_init.cmd == last_req_cmd[1],
               "init request dropped or changed before its grant")
      end
      last_req[0] = maint_ref.req;
      last_req_cmd[0] = maint_ref.cmd;
      last_req[1] = maint_init.req;
      last_req_cmd[1] = maint_init.cmd;

      // Pick the next cycle's commands
      a = '0;
      p = '0;
      c = '0;
      m = '0;
      src = -1;
      for (int k = 0; k < RANKS; k++) begin
        int r;
        int b;
        r = (k + cyc) % RANKS;
        if (r >= (cfg.geom.two_ranks ? 2 : 1)) continue;
        if (blocked(r) || !cke_on[r]) continue;
        if (!traffic[r] || maint_ref.close[r] || maint_init.close[r]) continue;
        b = $urandom_range(15);
        if (!a.valid && !open_mask[r][b] && cyc - bank_pre_t[r][b] >= T_RP && $urandom_range(
                2
            ) == 0) begin
          a.valid = 1'b1;
          a.rank = RANK_W'(r);
          a.bg = b[3:2];
          a.ba = b[1:0];
          a.row = ROW_W'($urandom);
        end
        b = $urandom_range(15);
        if (!c.valid && open_mask[r][b] && cyc - act_t[r][b] >= T_RCD && $urandom_range(
                1
            ) == 0) begin
          c.valid = 1'b1;
          c.write = 1'($urandom);
          c.ap = 1'b0;
          c.rank = RANK_W'(r);
          c.bg = b[3:2];
          c.ba = b[1:0];
          c.col = LCOL_W'($urandom);
        end
      end
      for (int r = 0; r < RANKS; r++) begin
        if (p.valid || maint_init.hold) break;
        if ((maint_ref.close[r] || maint_init.close[r]) && open_mask[r] != 0 && rank_pre_ok(
                r
            ) && cke_on[r] && !(a.valid && a.rank == r) && !(c.valid && c.rank == r)) begin
          p.valid = 1'b1;
          p.all   = 1'b1;
          p.rank  = RANK_W'(r);
        end else if (open_mask[r] != 0 && $urandom_range(
                7
            ) == 0 && !blocked(
                r
            ) && traffic[r] && cke_on[r]) begin
          int b;
          b = $urandom_range(15);
          if (open_mask[r][b] && bank_pre_ok(
                  r, b
              ) && !(c.valid && c.rank == r) && !(a.valid && a.rank == r)) begin
            p.valid = 1'b1;
            p.rank = RANK_W'(r);
            p.bg = b[3:2];
            p.ba = b[1:0];
          end
        end
      end
      // A hold from the handshake unit stops every maintenance command
      if (maint_init.hold) begin
        src = -1;
      end else if (maint_init.req && !gnt_init_q && mnt_legal(maint_init.cmd, 1'b0)) begin
        m   = maint_init.cmd;
        src = 1;
      end else if (maint_ref.req && !gnt_ref_q && mnt_legal(maint_ref.cmd, 1'b1)) begin
        m   = maint_ref.cmd;
        src = 0;
      end
      // Drop a command to a rank whose CKE goes low in the same cycle
      if (m.valid && (m.op == MNT_PDE || m.op == MNT_SRE)) begin
        if (a.valid && m.rank_mask[a.rank]) a = '0;
        if (c.valid && m.rank_mask[c.rank]) c = '0;
        if (p.valid && m.rank_mask[p.rank]) p = '0;
      end
      m.valid = (src >= 0);
      cmd.act <= a;
      cmd.pre <= p;
      cmd.cas <= c;
      cmd.mnt <= m;
      gnt_ref_q <= (src == 0);
      gnt_init_q <= (src == 1);
    end
  endtask

  assign maint_ref.gnt  = gnt_ref_q;
  assign maint_init.gnt = gnt_init_q;

  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      logic pend;
      pend                      = (r < RANKS) ? traffic[r] : 1'b0;
      maint_ref.pending[r]      = pend || maint_init.close[r];
      maint_init.pending[r]     = pend;
      maint_ref.top_pending[r]  = pend && ((r < RANKS) ? top[r] : 1'b0);
      maint_init.top_pending[r] = maint_ref.top_pending[r];
      // An ACT on the interface this cycle counts as open, as in the scheduler
      maint_ref.closed[r]       = (r < RANKS) ? (open_mask[r] == 0 &&
                                                 !(cmd.act.valid && cmd.act.rank == r)) : 1'b1;
      maint_init.closed[r]      = maint_ref.closed[r];
    end
  end

  assign bus_idle = (cyc - cas_t >= BURST_IDLE) && !cmd.cas.valid;

  // Open rows as the timing engine reports them
  always_comb begin
    bank_open     = '0;
    bank_open_row = '0;
    for (int r = 0; r < RANKS; r++) begin
      for (int b = 0; b < 16; b++) begin
        bank_open[r*16+b]     = open_mask[r][b];
        bank_open_row[r*16+b] = open_row[r][b];
      end
    end
  end

  // Random data-path phases, checked for a single register stage
  always @(posedge clk) begin
    wr_en   <= 4'($urandom);
    wr_data <= {18{$urandom}};
    wr_mask <= {3{$urandom}};
    wr_cs_n <= 8'($urandom);
    rd_en   <= 4'($urandom);
    rd_cs_n <= 8'($urandom);
  end

  // ==========================================================================
  // PHY model
  // ==========================================================================
  int init_start_t = 0;
  int ctrl_t = 0;
  int ctrl_drop_t = -1000;
  always @(posedge clk) begin
    if (!rst_n) begin
      dfi_init_complete <= 1'b0;
      dfi_ctrlupd_ack   <= 1'b0;
    end else begin
      if (!dfi_init_start) init_start_t = cyc;
      dfi_init_complete <= dfi_init_start && !phy_init_never &&
                           (cyc - init_start_t >= phy_init_delay);
      // The acknowledge falls after ctrlupd_ack_len cycles, as DFI requires
      // before tctrlupd_max, or never rises when ctrlupd_ack_delay is negative
      if (!dfi_ctrlupd_req) ctrl_t = cyc;
      if (!dfi_ctrlupd_req && dfi_ctrlupd_ack && ctrl_drop_t < 0) ctrl_drop_t = cyc;
      if (!dfi_ctrlupd_ack) ctrl_drop_t = -1;
      dfi_ctrlupd_ack <= (dfi_ctrlupd_req && ctrlupd_ack_delay >= 0 &&
                          (cyc - ctrl_t >= ctrlupd_ack_delay) &&
                          (cyc - ctrl_t < ctrlupd_ack_delay + ctrlupd_ack_len)) ||
                         (!dfi_ctrlupd_req && dfi_ctrlupd_ack &&
                          (ctrl_drop_t < 0 || cyc - ctrl_drop_t < ctrlupd_ack_tail));
    end
  end

  `include "tdmc_maint_tb_checks.svh"

  // Checks read the state of this cycle before the stand-in moves on
  always @(posedge clk) begin
    check_pins();
    check_init();
    check_refresh();
    check_handshakes();
    check_clock();
    check_phymstr();
    stand_in_step();
  end
  `include "tdmc_maint_tb_test.svh"

endmodule

// The project bind of this checker names tdmc_top, so the unit binds its own
bind tdmc_maint_tb tdmc_dfi_upd_chk u_upd_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .dfi_cs_n       (dfi_cs_n),
    .dfi_ctrlupd_req(dfi_ctrlupd_req),
    .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
    .dfi_phyupd_req (dfi_phyupd_req),
    .dfi_phyupd_ack (dfi_phyupd_ack),
    .merge_hold     (u_dfi.upd_hold),
    .merge_arrive   (u_dfi.arrive),
    .merge_parked   (u_dfi.park_valid_q)
);
