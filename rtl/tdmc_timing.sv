// ============================================================================
// tdmc_timing.sv : timing engine, bank state and legality masks
// ============================================================================
module tdmc_timing
  import tdmc_pkg::*;
#(
    parameter int unsigned RANKS = MAX_RANKS,
    parameter int unsigned BANKS = BANKS_PER_RANK
) (
    input logic               clk,
    input logic               rst_n,
          tdmc_cfg_if.unit    csr,
          tdmc_cmd_if.sink    cmd,
          tdmc_bank_if.timing bank
);

  localparam int unsigned BW = 8;
  localparam int unsigned RW = 10;
  localparam int unsigned BGS = 1 << BG_W;

  // ==========================================================================
  // Converted timings
  // ==========================================================================
  logic [BW-1:0] w_rcd;
  logic [BW-1:0] w_ras;
  logic [BW-1:0] w_rc;
  logic [BW-1:0] w_rp;
  logic [BW-1:0] w_rtp;
  logic [BW-1:0] w_wrpre;
  logic [BW-1:0] w_rrd_s;
  logic [BW-1:0] w_rrd_l;
  logic [BW-1:0] w_faw;
  logic [BW-1:0] w_ccd_s;
  logic [BW-1:0] w_ccd_l;
  logic [BW-1:0] w_wtr_s;
  logic [BW-1:0] w_wtr_l;
  logic [BW-1:0] w_rtw;
  logic [BW-1:0] w_rr_rank;
  logic [BW-1:0] w_rtw_rank;
  logic [BW-1:0] w_wtr_rank;
  logic [RW-1:0] w_rp_mnt;
  logic [RW-1:0] w_rc_mnt;
  logic [RW-1:0] w_rdpde;
  logic [RW-1:0] w_wrpde;
  logic [RW-1:0] w_rfc;
  logic [RW-1:0] w_mod;
  logic [RW-1:0] w_mrd;
  logic [RW-1:0] w_zqcs;
  logic [RW-1:0] w_zqoper;
  logic [RW-1:0] w_zqinit;
  logic [RW-1:0] w_xp;
  logic [RW-1:0] w_xs;
  logic [RW-1:0] w_xsdll;
  logic [RW-1:0] w_xpr;
  logic [RW-1:0] w_cke;
  logic [RW-1:0] w_ckesr;

  tdmc_timing_conv #(
      .BW(BW),
      .RW(RW)
  ) u_conv (
      .clk       (clk),
      .rst_n     (rst_n),
      .timing    (csr.cfg.timing),
      .w_rcd     (w_rcd),
      .w_ras     (w_ras),
      .w_rc      (w_rc),
      .w_rp      (w_rp),
      .w_rtp     (w_rtp),
      .w_wrpre   (w_wrpre),
      .w_rrd_s   (w_rrd_s),
      .w_rrd_l   (w_rrd_l),
      .w_faw     (w_faw),
      .w_ccd_s   (w_ccd_s),
      .w_ccd_l   (w_ccd_l),
      .w_wtr_s   (w_wtr_s),
      .w_wtr_l   (w_wtr_l),
      .w_rtw     (w_rtw),
      .w_rr_rank (w_rr_rank),
      .w_rtw_rank(w_rtw_rank),
      .w_wtr_rank(w_wtr_rank),
      .w_rp_mnt  (w_rp_mnt),
      .w_rc_mnt  (w_rc_mnt),
      .w_rdpde   (w_rdpde),
      .w_wrpde   (w_wrpde),
      .w_rfc     (w_rfc),
      .w_mod     (w_mod),
      .w_mrd     (w_mrd),
      .w_zqcs    (w_zqcs),
      .w_zqoper  (w_zqoper),
      .w_zqinit  (w_zqinit),
      .w_xp      (w_xp),
      .w_xs      (w_xs),
      .w_xsdll   (w_xsdll),
      .w_xpr     (w_xpr),
      .w_cke     (w_cke),
      .w_ckesr   (w_ckesr)
  );

  // ==========================================================================
  // Ranks and banks
  // ==========================================================================
  logic [MAX_RANKS-1:0][  BGS-1:0] act_ok_bg;
  logic [MAX_RANKS-1:0][  BGS-1:0] rd_ok_bg;
  logic [MAX_RANKS-1:0][  BGS-1:0] wr_ok_bg;
  logic [MAX_RANKS-1:0]            rank_pre_ok;
  logic [MAX_RANKS-1:0]            rank_prea_ok;
  logic [MAX_RANKS-1:0][     15:0] rank_mnt_ok;
  logic [MAX_RANKS-1:0]            bank_reset;

  logic [NUM_BANKS-1:0]            bank_open;
  logic [NUM_BANKS-1:0][ROW_W-1:0] bank_row;
  // Banks past BANKS in a rank exist only as tied-off entries of the masks
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_BANKS-1:0]            bank_idle;
  logic [NUM_BANKS-1:0]            bank_auto_pre;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_BANKS-1:0]            bank_act_ok;
  logic [NUM_BANKS-1:0]            bank_pre_ok;
  logic [NUM_BANKS-1:0]            bank_cas_ok;

  for (genvar r = 0; r < MAX_RANKS; r++) begin : g_rank
    if (r < RANKS) begin : g_used
      localparam int unsigned BASE = r * BANKS_PER_RANK;

      tdmc_timing_rank #(
          .RANK (r),
          .BANKS(BANKS),
          .BW   (BW),
          .RW   (RW)
      ) u_rank (
          .clk          (clk),
          .rst_n        (rst_n),
          .w_rrd_s      (w_rrd_s),
          .w_rrd_l      (w_rrd_l),
          .w_faw        (w_faw),
          .w_ccd_s      (w_ccd_s),
          .w_ccd_l      (w_ccd_l),
          .w_wtr_s      (w_wtr_s),
          .w_wtr_l      (w_wtr_l),
          .w_rtw        (w_rtw),
          .w_rr_rank    (w_rr_rank),
          .w_rtw_rank   (w_rtw_rank),
          .w_wtr_rank   (w_wtr_rank),
          .w_rp_mnt     (w_rp_mnt),
          .w_rc_mnt     (w_rc_mnt),
          .w_rdpde      (w_rdpde),
          .w_wrpde      (w_wrpde),
          .w_rfc        (w_rfc),
          .w_mod        (w_mod),
          .w_mrd        (w_mrd),
          .w_zqcs       (w_zqcs),
          .w_zqoper     (w_zqoper),
          .w_zqinit     (w_zqinit),
          .w_xp         (w_xp),
          .w_xs         (w_xs),
          .w_xsdll      (w_xsdll),
          .w_xpr        (w_xpr),
          .w_cke        (w_cke),
          .w_ckesr      (w_ckesr),
          .act          (cmd.act),
          .pre          (cmd.pre),
          .cas          (cmd.cas),
          .mnt          (cmd.mnt),
          .bank_idle    (bank_idle[BASE+:BANKS]),
          .bank_pre_ok  (bank_pre_ok[BASE+:BANKS]),
          .bank_auto_pre(bank_auto_pre[BASE+:BANKS]),
          .act_ok_bg    (act_ok_bg[r]),
          .rd_ok_bg     (rd_ok_bg[r]),
          .wr_ok_bg     (wr_ok_bg[r]),
          .pre_ok       (rank_pre_ok[r]),
          .prea_ok      (rank_prea_ok[r]),
          .mnt_ok       (rank_mnt_ok[r]),
          .bank_reset   (bank_reset[r])
      );
    end else begin : g_unused
      assign act_ok_bg[r]    = '0;
      assign rd_ok_bg[r]     = '0;
      assign wr_ok_bg[r]     = '0;
      assign rank_pre_ok[r]  = 1'b0;
      assign rank_prea_ok[r] = 1'b0;
      assign rank_mnt_ok[r]  = '0;
      assign bank_reset[r]   = 1'b0;
    end
  end

  for (genvar fb = 0; fb < NUM_BANKS; fb++) begin : g_bank
    localparam int unsigned RANK_IDX = fb / BANKS_PER_RANK;
    localparam int unsigned BANK_IDX = fb % BANKS_PER_RANK;
    localparam logic [FLAT_BANK_W-1:0] FLAT = FLAT_BANK_W'(fb);

    if ((RANK_IDX < RANKS) && (BANK_IDX < BANKS)) begin : g_used
      logic act_now;
      logic pre_now;
      logic cas_now;

      assign act_now = cmd.act.valid && (flat_bank(cmd.act.rank, cmd.act.bg, cmd.act.ba) == FLAT);
      assign pre_now = cmd.pre.valid && (cmd.pre.rank == RANK_W'(RANK_IDX)) &&
          (cmd.pre.all || ({cmd.pre.bg, cmd.pre.ba} == BANK_W'(BANK_IDX)));
      assign cas_now = cmd.cas.valid && (flat_bank(cmd.cas.rank, cmd.cas.bg, cmd.cas.ba) == FLAT);

      tdmc_timing_bank #(
          .BW(BW)
      ) u_bank (
          .clk       (clk),
          .rst_n     (rst_n),
          .w_rcd     (w_rcd),
          .w_ras     (w_ras),
          .w_rc      (w_rc),
          .w_rp      (w_rp),
          .w_rtp     (w_rtp),
          .w_wrpre   (w_wrpre),
          .act_now   (act_now),
          .act_row   (cmd.act.row),
          .pre_now   (pre_now),
          .cas_now   (cas_now),
          .cas_write (cmd.cas.write),
          .cas_ap    (cmd.cas.ap),
          .bank_reset(bank_reset[RANK_IDX]),
          .open      (bank_open[fb]),
          .open_row  (bank_row[fb]),
          .idle      (bank_idle[fb]),
          .act_ok    (bank_act_ok[fb]),
          .pre_ok    (bank_pre_ok[fb]),
          .cas_ok    (bank_cas_ok[fb]),
          .auto_pre  (bank_auto_pre[fb])
      );
    end else begin : g_unused
      assign bank_open[fb]     = 1'b0;
      assign bank_row[fb]      = '0;
      assign bank_idle[fb]     = 1'b1;
      assign bank_act_ok[fb]   = 1'b0;
      assign bank_pre_ok[fb]   = 1'b1;
      assign bank_cas_ok[fb]   = 1'b0;
      assign bank_auto_pre[fb] = 1'b0;
    end
  end

  // ==========================================================================
  // Masks toward the scheduler
  // ==========================================================================
  always_comb begin
    for (int fb = 0; fb < NUM_BANKS; fb++) begin
      logic [RANK_W-1:0] rank_idx;
      logic [  BG_W-1:0] bg_idx;
      rank_idx        = RANK_W'(fb / BANKS_PER_RANK);
      bg_idx          = BG_W'((fb % BANKS_PER_RANK) >> BA_W);
      bank.act_ok[fb] = bank_act_ok[fb] && act_ok_bg[rank_idx][bg_idx];
      bank.pre_ok[fb] = bank_pre_ok[fb] && bank_open[fb] && rank_pre_ok[rank_idx];
      bank.rd_ok[fb]  = bank_cas_ok[fb] && rd_ok_bg[rank_idx][bg_idx];
      bank.wr_ok[fb]  = bank_cas_ok[fb] && wr_ok_bg[rank_idx][bg_idx];
    end
  end

  assign bank.open     = bank_open;
  assign bank.open_row = bank_row;
  assign bank.prea_ok  = rank_prea_ok;
  assign bank.mnt_ok   = rank_mnt_ok;

endmodule
