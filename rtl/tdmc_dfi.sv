// ============================================================================
// tdmc_dfi.sv : DFI command, CKE, ODT and data phase register
// ============================================================================
module tdmc_dfi
  import tdmc_pkg::*;
#(
    parameter int unsigned RANKS = MAX_RANKS
) (
    input logic            clk,
    input logic            rst_n,
          tdmc_cfg_if.unit csr,
          tdmc_cmd_if.sink cmd,
    input logic            dram_reset_n,

    // Controller update request, merged with the command stream, and the
    // handshake unit's command hold
    input  logic ctrlupd_req,
    output logic dfi_ctrlupd_req,
    input  logic dfi_ctrlupd_ack,
    input  logic hs_hold,

    // DRAM clock stop
    input  logic [MAX_RANKS-1:0] clk_stop_ok,
    output logic                 clk_ready,

    input logic [           DFI_PHASES-1:0] wr_en,
    input logic [DFI_PHASES*DFI_DATA_W-1:0] wr_data,
    input logic [DFI_PHASES*DFI_MASK_W-1:0] wr_mask,
    input logic [ DFI_PHASES*MAX_RANKS-1:0] wr_cs_n,
    input logic [           DFI_PHASES-1:0] rd_en,
    input logic [ DFI_PHASES*MAX_RANKS-1:0] rd_cs_n,

    output logic [DFI_PHASES*DFI_ADDR_W-1:0] dfi_address,
    output logic [      DFI_PHASES*BA_W-1:0] dfi_bank,
    output logic [      DFI_PHASES*BG_W-1:0] dfi_bg,
    output logic [           DFI_PHASES-1:0] dfi_act_n,
    output logic [ DFI_PHASES*MAX_RANKS-1:0] dfi_cs_n,
    output logic [ DFI_PHASES*MAX_RANKS-1:0] dfi_cke,
    output logic [ DFI_PHASES*MAX_RANKS-1:0] dfi_odt,
    output logic [           DFI_PHASES-1:0] dfi_reset_n,
    output logic [           DFI_PHASES-1:0] dfi_dram_clk_disable,

    output logic [           DFI_PHASES-1:0] dfi_wrdata_en,
    output logic [DFI_PHASES*DFI_DATA_W-1:0] dfi_wrdata,
    output logic [DFI_PHASES*DFI_MASK_W-1:0] dfi_wrdata_mask,
    output logic [ DFI_PHASES*MAX_RANKS-1:0] dfi_wrdata_cs_n,

    output logic [          DFI_PHASES-1:0] dfi_rddata_en,
    output logic [DFI_PHASES*MAX_RANKS-1:0] dfi_rddata_cs_n
);

  // ==========================================================================
  // Address pin positions and ODT window
  // ==========================================================================
  localparam int unsigned ADDR_RAS_N = 16;
  localparam int unsigned ADDR_CAS_N = 15;
  localparam int unsigned ADDR_WE_N = 14;
  localparam int unsigned ADDR_BC_N = 12;
  localparam int unsigned ADDR_A10 = 10;
  localparam int unsigned COLUMN_W = 10;

  // ODT is held for ODTH8 after the command that opens it
  localparam int unsigned ODT_HOLD = 6;
  localparam int unsigned ODT_SPAN = 80;
  localparam int unsigned ODT_OFS_W = 6;

  // ==========================================================================
  // Controller update hold
  // ==========================================================================
  // A command that reaches the merge during an update handshake is parked
  // and sent once the handshake ends. The handshake unit stops every source
  // first, so parking is a fault that the bound checker reports. A parked
  // CAS leaves its data phases behind, which is why this hold is no
  // substitute for the one upstream.
  //
  // Only registered terms decide, so dfi_ctrlupd_ack has no path to the
  // command outputs. The handshake hold, a cycle late, covers the first
  // request cycle, and the pin terms cover the request, the cycle after it
  // falls and the acknowledge as seen a cycle late.
  logic     hs_hold_q;
  logic     upd_req_last_q;
  logic     upd_ack_q;
  logic     upd_hold;
  logic     park_valid_q;
  act_cmd_t park_act_q;
  pre_cmd_t park_pre_q;
  cas_cmd_t park_cas_q;
  mnt_cmd_t park_mnt_q;
  logic     arrive;
  logic     merge_valid;
  act_cmd_t merge_act;
  pre_cmd_t merge_pre;
  cas_cmd_t merge_cas;
  mnt_cmd_t merge_mnt;
  act_cmd_t issue_act;
  pre_cmd_t issue_pre;
  // The CAS tag belongs to the data paths
  /* verilator lint_off UNUSEDSIGNAL */
  cas_cmd_t issue_cas;
  /* verilator lint_on UNUSEDSIGNAL */
  mnt_cmd_t issue_mnt;

  assign upd_hold = hs_hold_q || dfi_ctrlupd_req || upd_req_last_q || upd_ack_q;
  assign arrive   = cmd.act.valid || cmd.pre.valid || cmd.cas.valid || cmd.mnt.valid;

  // A parked command goes first, and one arriving behind it takes its place
  always_comb begin
    merge_valid = park_valid_q || arrive;
    merge_act   = park_valid_q ? park_act_q : cmd.act;
    merge_pre   = park_valid_q ? park_pre_q : cmd.pre;
    merge_cas   = park_valid_q ? park_cas_q : cmd.cas;
    merge_mnt   = park_valid_q ? park_mnt_q : cmd.mnt;

    issue_act   = merge_act;
    issue_pre   = merge_pre;
    issue_cas   = merge_cas;
    issue_mnt   = merge_mnt;
    if (upd_hold) begin
      issue_act.valid = 1'b0;
      issue_pre.valid = 1'b0;
      issue_cas.valid = 1'b0;
      issue_mnt.valid = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hs_hold_q      <= 1'b0;
      upd_req_last_q <= 1'b0;
      upd_ack_q      <= 1'b0;
      park_valid_q   <= 1'b0;
      park_act_q     <= '0;
      park_pre_q     <= '0;
      park_cas_q     <= '0;
      park_mnt_q     <= '0;
    end else begin
      hs_hold_q      <= hs_hold;
      upd_req_last_q <= dfi_ctrlupd_req;
      upd_ack_q      <= dfi_ctrlupd_ack;

      if (upd_hold) begin
        park_valid_q <= merge_valid;
        park_act_q   <= merge_act;
        park_pre_q   <= merge_pre;
        park_cas_q   <= merge_cas;
        park_mnt_q   <= merge_mnt;
      end else if (park_valid_q) begin
        park_valid_q <= arrive;
        park_act_q   <= cmd.act;
        park_pre_q   <= cmd.pre;
        park_cas_q   <= cmd.cas;
        park_mnt_q   <= cmd.mnt;
      end
    end
  end

  // ==========================================================================
  // Command encoding
  // ==========================================================================
  logic [DFI_PHASES*DFI_ADDR_W-1:0] address_d;
  logic [      DFI_PHASES*BA_W-1:0] bank_d;
  logic [      DFI_PHASES*BG_W-1:0] bg_d;
  logic [           DFI_PHASES-1:0] act_n_d;
  logic [ DFI_PHASES*MAX_RANKS-1:0] cs_n_d;
  logic [            MAX_RANKS-1:0] mnt_ranks;

  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      mnt_ranks[r] = issue_mnt.valid && issue_mnt.rank_mask[r] && (r < RANKS);
    end
  end

  always_comb begin
    address_d = '0;
    bank_d    = '0;
    bg_d      = '0;
    act_n_d   = '1;
    cs_n_d    = '1;

    // Idle phases drive RAS_n, CAS_n and WE_n high
    for (int p = 0; p < DFI_PHASES; p++) begin
      address_d[p*DFI_ADDR_W+ADDR_RAS_N] = 1'b1;
      address_d[p*DFI_ADDR_W+ADDR_CAS_N] = 1'b1;
      address_d[p*DFI_ADDR_W+ADDR_WE_N]  = 1'b1;
    end

    // ACT
    if (issue_act.valid && (int'(issue_act.rank) < RANKS)) begin
      cs_n_d[PHASE_ACT*MAX_RANKS+issue_act.rank] = 1'b0;
      act_n_d[PHASE_ACT] = 1'b0;
      address_d[PHASE_ACT*DFI_ADDR_W+:DFI_ADDR_W] = DFI_ADDR_W'(issue_act.row);
      bank_d[PHASE_ACT*BA_W+:BA_W] = issue_act.ba;
      bg_d[PHASE_ACT*BG_W+:BG_W] = issue_act.bg;
    end

    // PRE and PREA
    if (issue_pre.valid && (int'(issue_pre.rank) < RANKS)) begin
      cs_n_d[PHASE_PRE*MAX_RANKS+issue_pre.rank] = 1'b0;
      address_d[PHASE_PRE*DFI_ADDR_W+:DFI_ADDR_W] = '0;
      address_d[PHASE_PRE*DFI_ADDR_W+ADDR_RAS_N] = 1'b0;
      address_d[PHASE_PRE*DFI_ADDR_W+ADDR_CAS_N] = 1'b1;
      address_d[PHASE_PRE*DFI_ADDR_W+ADDR_WE_N] = 1'b0;
      address_d[PHASE_PRE*DFI_ADDR_W+ADDR_A10] = issue_pre.all;
      bank_d[PHASE_PRE*BA_W+:BA_W] = issue_pre.ba;
      bg_d[PHASE_PRE*BG_W+:BG_W] = issue_pre.bg;
    end

    // RD, RDA, WR and WRA
    if (issue_cas.valid && (int'(issue_cas.rank) < RANKS)) begin
      cs_n_d[PHASE_CAS*MAX_RANKS+issue_cas.rank] = 1'b0;
      address_d[PHASE_CAS*DFI_ADDR_W+:DFI_ADDR_W] = '0;
      address_d[PHASE_CAS*DFI_ADDR_W+ADDR_RAS_N] = 1'b1;
      address_d[PHASE_CAS*DFI_ADDR_W+ADDR_CAS_N] = 1'b0;
      address_d[PHASE_CAS*DFI_ADDR_W+ADDR_WE_N] = !issue_cas.write;
      address_d[PHASE_CAS*DFI_ADDR_W+ADDR_BC_N] = 1'b1;
      address_d[PHASE_CAS*DFI_ADDR_W+ADDR_A10] = issue_cas.ap;
      address_d[PHASE_CAS*DFI_ADDR_W+:COLUMN_W] = {issue_cas.col, 3'b000};
      bank_d[PHASE_CAS*BA_W+:BA_W] = issue_cas.ba;
      bg_d[PHASE_CAS*BG_W+:BG_W] = issue_cas.bg;
    end

    // Maintenance
    if (issue_mnt.valid) begin
      unique case (issue_mnt.op)
        MNT_REF, MNT_SRE: begin
          cs_n_d[PHASE_MNT*MAX_RANKS+:MAX_RANKS] = ~mnt_ranks;
          address_d[PHASE_MNT*DFI_ADDR_W+:DFI_ADDR_W] = '0;
          address_d[PHASE_MNT*DFI_ADDR_W+ADDR_WE_N] = 1'b1;
        end
        MNT_MRS: begin
          cs_n_d[PHASE_MNT*MAX_RANKS+:MAX_RANKS] = ~mnt_ranks;
          address_d[PHASE_MNT*DFI_ADDR_W+:DFI_ADDR_W] = DFI_ADDR_W'(issue_mnt.value);
          address_d[PHASE_MNT*DFI_ADDR_W+ADDR_RAS_N] = 1'b0;
          address_d[PHASE_MNT*DFI_ADDR_W+ADDR_CAS_N] = 1'b0;
          address_d[PHASE_MNT*DFI_ADDR_W+ADDR_WE_N] = 1'b0;
          bank_d[PHASE_MNT*BA_W+:BA_W] = issue_mnt.mr[1:0];
          bg_d[PHASE_MNT*BG_W+:BG_W] = {1'b0, issue_mnt.mr[2]};
        end
        MNT_ZQCS, MNT_ZQCL: begin
          cs_n_d[PHASE_MNT*MAX_RANKS+:MAX_RANKS] = ~mnt_ranks;
          address_d[PHASE_MNT*DFI_ADDR_W+:DFI_ADDR_W] = '0;
          address_d[PHASE_MNT*DFI_ADDR_W+ADDR_RAS_N] = 1'b1;
          address_d[PHASE_MNT*DFI_ADDR_W+ADDR_CAS_N] = 1'b1;
          address_d[PHASE_MNT*DFI_ADDR_W+ADDR_WE_N] = 1'b0;
          address_d[PHASE_MNT*DFI_ADDR_W+ADDR_A10] = (issue_mnt.op == MNT_ZQCL);
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // CKE level per rank
  // ==========================================================================
  logic [MAX_RANKS-1:0] cke_level_q;
  logic [MAX_RANKS-1:0] cke_level_d;

  always_comb begin
    cke_level_d = cke_level_q;
    if (issue_mnt.valid) begin
      unique case (issue_mnt.op)
        MNT_CKE, MNT_PDX, MNT_SRX: cke_level_d = cke_level_q | mnt_ranks;
        MNT_PDE, MNT_SRE:          cke_level_d = cke_level_q & ~mnt_ranks;
        default:                   ;
      endcase
    end
    if (!dram_reset_n) begin
      cke_level_d = '0;
    end
  end

  // ==========================================================================
  // DRAM clock stop
  // ==========================================================================
  // Counts run on the pin timeline: entry_age is the number of cycles since
  // the latest SRE or PDE reached the pins, run_age the number of cycles the
  // clock has been running since it was last stopped.
  localparam int unsigned AGE_W = 7;

  logic [MAX_RANKS-1:0] rank_cfg;
  logic                 entry_now;
  logic                 stop_allowed;
  logic                 clk_disable_d;
  logic [    AGE_W-1:0] entry_age_q;
  logic [    AGE_W-1:0] run_age_q;
  logic [    AGE_W-1:0] cksre_cycles_q;
  logic [    AGE_W-1:0] cksrx_cycles_q;

  assign rank_cfg = configured_ranks(RANKS, csr.cfg.geom.two_ranks);

  assign entry_now = issue_mnt.valid && (mnt_ranks != '0) &&
                     ((issue_mnt.op == MNT_SRE) || (issue_mnt.op == MNT_PDE));
  assign stop_allowed = dram_reset_n && ((clk_stop_ok | ~rank_cfg) == '1);

  // Stop at the first cycle n with 4n >= 4m + 3 + tCKSRE, m the entry cycle
  assign clk_disable_d = stop_allowed && !entry_now && (entry_age_q >= cksre_cycles_q);

  // An exit command reaches the pins at least one cycle after clk_ready, so
  // a whole cycle per four nCK of tCKSRX keeps it late enough
  assign clk_ready = !dfi_dram_clk_disable[0] && (run_age_q >= cksrx_cycles_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_age_q    <= '0;
      run_age_q      <= '1;
      cksre_cycles_q <= '1;
      cksrx_cycles_q <= '1;
    end else begin
      cksre_cycles_q <= AGE_W'((9'(csr.cfg.timing.t_cksre) + 9'd6) >> 2);
      cksrx_cycles_q <= AGE_W'((9'(csr.cfg.timing.t_cksrx) + 9'd3) >> 2);

      if (entry_now) begin
        entry_age_q <= AGE_W'(1);
      end else if (entry_age_q != '1) begin
        entry_age_q <= entry_age_q + AGE_W'(1);
      end

      if (dfi_dram_clk_disable[0]) begin
        run_age_q <= '0;
      end else if (run_age_q != '1) begin
        run_age_q <= run_age_q + AGE_W'(1);
      end
    end
  end

  // ==========================================================================
  // ODT windows
  // ==========================================================================
  // Bit k of a rank's window is nCK 4n + k of the cycle n now on the pins.
  // The pin is opened with the command because the device applies its own
  // ODT latency of WL - 2, which lands the termination ahead of the burst.
  logic [MAX_RANKS-1:0][ODT_SPAN-1:0] odt_window_q;
  logic [MAX_RANKS-1:0][ODT_SPAN-1:0] odt_window_d;
  logic [ODT_OFS_W-1:0]               read_offset;
  logic [ ODT_SPAN-1:0]               write_pulse;
  logic [ ODT_SPAN-1:0]               read_pulse;

  always_comb begin
    if (csr.cfg.timing.cl > csr.cfg.timing.cwl) begin
      read_offset = csr.cfg.timing.cl - csr.cfg.timing.cwl;
    end else begin
      read_offset = '0;
    end
  end

  assign write_pulse = ODT_SPAN'({ODT_HOLD{1'b1}}) << PHASE_CAS;
  assign read_pulse  = write_pulse << read_offset;

  always_comb begin
    for (int r = 0; r < MAX_RANKS; r++) begin
      odt_window_d[r] = odt_window_q[r] >> DFI_PHASES;
      if (issue_cas.valid && (int'(issue_cas.rank) < RANKS) && (r < RANKS)) begin
        if (issue_cas.write && csr.cfg.dfi.odt_wr_map[issue_cas.rank][r]) begin
          odt_window_d[r] = odt_window_d[r] | write_pulse;
        end
        if (!issue_cas.write && csr.cfg.dfi.odt_rd_map[issue_cas.rank][r]) begin
          odt_window_d[r] = odt_window_d[r] | read_pulse;
        end
      end
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dfi_address          <= '0;
      dfi_bank             <= '0;
      dfi_bg               <= '0;
      dfi_act_n            <= '1;
      dfi_cs_n             <= '1;
      dfi_cke              <= '0;
      dfi_odt              <= '0;
      dfi_reset_n          <= '0;
      dfi_dram_clk_disable <= '0;
      dfi_wrdata_en        <= '0;
      dfi_wrdata           <= '0;
      dfi_wrdata_mask      <= '1;
      dfi_wrdata_cs_n      <= '1;
      dfi_rddata_en        <= '0;
      dfi_rddata_cs_n      <= '1;
      dfi_ctrlupd_req      <= 1'b0;
      cke_level_q          <= '0;
      odt_window_q         <= '0;
    end else begin
      dfi_address          <= address_d;
      dfi_bank             <= bank_d;
      dfi_bg               <= bg_d;
      dfi_act_n            <= act_n_d;
      dfi_cs_n             <= cs_n_d;
      dfi_reset_n          <= {DFI_PHASES{dram_reset_n}};
      dfi_dram_clk_disable <= {DFI_PHASES{clk_disable_d}};
      dfi_wrdata_en        <= wr_en;
      dfi_wrdata           <= wr_data;
      dfi_wrdata_mask      <= wr_mask;
      dfi_wrdata_cs_n      <= wr_cs_n;
      dfi_rddata_en        <= rd_en;
      dfi_rddata_cs_n      <= rd_cs_n;
      dfi_ctrlupd_req      <= ctrlupd_req;
      cke_level_q          <= cke_level_d;
      odt_window_q         <= odt_window_d;
      for (int p = 0; p < DFI_PHASES; p++) begin
        for (int r = 0; r < MAX_RANKS; r++) begin
          dfi_cke[p*MAX_RANKS+r] <= (p == PHASE_MNT) ? cke_level_d[r] :
                                    (cke_level_q[r] && dram_reset_n);
          dfi_odt[p*MAX_RANKS+r] <= odt_window_d[r][p];
        end
      end
    end
  end

endmodule
