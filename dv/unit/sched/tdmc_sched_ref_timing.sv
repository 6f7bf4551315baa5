// ============================================================================
// tdmc_sched_ref_timing.sv : reference DDR4 timing checker on nCK
// ============================================================================
module tdmc_sched_ref_timing
  import tdmc_pkg::*;
#(
    parameter int unsigned RANKS = MAX_RANKS
) (
    input logic        clk,
    input logic        rst_n,
    input timing_cfg_t t,
    input act_cmd_t    act,
    input pre_cmd_t    pre,
    input cas_cmd_t    cas,
    input mnt_cmd_t    mnt
);

  localparam longint NEVER = -100000;

  typedef enum int {
    ST_OFF,
    ST_ACTIVE,
    ST_PDOWN,
    ST_SREF
  } power_e;

  int unsigned errors;
  int unsigned commands;
  longint      cycle;

  // Bank records, flat index {rank, bg, ba}
  bit          open         [NUM_BANKS];
  int unsigned open_row     [NUM_BANKS];
  longint      last_act     [NUM_BANKS];
  longint      last_pre     [NUM_BANKS];
  longint      last_rd      [NUM_BANKS];
  longint      last_wr      [NUM_BANKS];

  // Rank records
  power_e      power        [MAX_RANKS];
  longint      act_hist     [MAX_RANKS] [4];
  longint      last_ref     [MAX_RANKS];
  longint      last_mrs     [MAX_RANKS];
  longint      last_zqcs    [MAX_RANKS];
  longint      last_zqcl    [MAX_RANKS];
  bit          zq_first     [MAX_RANKS];
  longint      last_pdx     [MAX_RANKS];
  longint      last_srx     [MAX_RANKS];
  longint      last_cke_on  [MAX_RANKS];
  longint      last_cke_edge[MAX_RANKS];
  longint      last_sre     [MAX_RANKS];
  longint      rank_rd      [MAX_RANKS];
  longint      rank_wr      [MAX_RANKS];
  longint      bg_rd        [MAX_RANKS] [4];
  longint      bg_wr        [MAX_RANKS] [4];

  function automatic int flat(int rank, int bg, int ba);
    return rank * 16 + bg * 4 + ba;
  endfunction

  function automatic void fail(longint nck, string what, int rank, int bank, longint gap,
                               longint need);
    errors++;
    if (errors <= 20) begin
      $display("[ref-timing] nCK %0d rank %0d bank %0d: %s gap %0d < %0d", nck, rank, bank, what,
               gap, need);
    end
  endfunction

  function automatic void need(longint nck, longint since, longint min_gap, string what, int rank,
                               int bank);
    if ((since != NEVER) && (nck - since < min_gap)) begin
      fail(nck, what, rank, bank, nck - since, min_gap);
    end
  endfunction

  // ==========================================================================
  // Rank-wide rules for every command
  // ==========================================================================
  function automatic void rank_ready(longint nck, int r, string what);
    if (power[r] != ST_ACTIVE) begin
      fail(nck, {what, " while rank not active"}, r, -1, 0, 0);
    end
    need(nck, last_ref[r], longint'(t.t_rfc), {what, " after REF (tRFC)"}, r, -1);
    need(nck, last_mrs[r], longint'(t.t_mod), {what, " after MRS (tMOD)"}, r, -1);
    need(nck, last_zqcs[r], longint'(t.t_zqcs), {what, " after ZQCS (tZQCS)"}, r, -1);
    need(nck, last_zqcl[r], zq_first[r] ? longint'(t.t_zqinit) : longint'(t.t_zqoper), {
         what, " after ZQCL (tZQoper/tZQinit)"}, r, -1);
    need(nck, last_pdx[r], longint'(t.t_xp), {what, " after PDX (tXP)"}, r, -1);
    need(nck, last_srx[r], longint'(t.t_xs), {what, " after SRX (tXS)"}, r, -1);
    need(nck, last_cke_on[r], longint'(t.t_xpr), {what, " after CKE (tXPR)"}, r, -1);
  endfunction

  function automatic void rank_precharged(longint nck, int r, string what);
    for (int b = 0; b < 16; b++) begin
      int fb;
      fb = r * 16 + b;
      if (open[fb]) begin
        fail(nck, {what, " with a bank open"}, r, b, 0, 0);
      end
      need(nck, last_pre[fb], longint'(t.t_rp), {what, " after PRE (tRP)"}, r, b);
      need(nck, last_act[fb], longint'(t.t_rc), {what, " after ACT (tRC)"}, r, b);
    end
  endfunction

  // ==========================================================================
  // Implied precharge of an auto-precharge CAS
  // ==========================================================================
  function automatic void close_auto(int fb, longint nck, bit write);
    longint at;
    if (write) begin
      at = nck + longint'(t.cwl) + longint'(t.al) + 4 + longint'(t.t_wr);
    end else begin
      at = nck + longint'(t.al) + longint'(t.t_rtp);
    end
    if (last_act[fb] + longint'(t.t_ras) > at) begin
      at = last_act[fb] + longint'(t.t_ras);
    end
    open[fb]     = 1'b0;
    last_pre[fb] = at;
  endfunction

  // ==========================================================================
  // Per-command checks
  // ==========================================================================
  task automatic check_act(longint nck);
    int r;
    int fb;
    r  = int'(act.rank);
    fb = flat(r, int'(act.bg), int'(act.ba));
    rank_ready(nck, r, "ACT");
    if (open[fb]) begin
      fail(nck, "ACT to an open bank", r, fb % 16, 0, 0);
    end
    need(nck, last_act[fb], longint'(t.t_rc), "ACT to ACT (tRC)", r, fb % 16);
    need(nck, last_pre[fb], longint'(t.t_rp), "PRE to ACT (tRP)", r, fb % 16);
    for (int b = 0; b < 16; b++) begin
      int ob;
      ob = r * 16 + b;
      if (ob != fb) begin
        if ((b / 4) == int'(act.bg)) begin
          need(nck, last_act[ob], longint'(t.t_rrd_l), "ACT to ACT (tRRD_L)", r, fb % 16);
        end else begin
          need(nck, last_act[ob], longint'(t.t_rrd_s), "ACT to ACT (tRRD_S)", r, fb % 16);
        end
      end
    end
    need(nck, act_hist[r][3], longint'(t.t_faw), "fifth ACT (tFAW)", r, fb % 16);
    for (int k = 3; k > 0; k--) begin
      act_hist[r][k] = act_hist[r][k-1];
    end
    act_hist[r][0] = nck;
    open[fb]       = 1'b1;
    open_row[fb]   = int'(act.row);
    last_act[fb]   = nck;
  endtask

  task automatic check_pre_bank(longint nck, int fb, bit all);
    int r;
    r = fb / 16;
    if (!open[fb]) begin
      if (!all) begin
        fail(nck, "PRE to a closed bank", r, fb % 16, 0, 0);
      end
      return;
    end
    need(nck, last_act[fb], longint'(t.t_ras), "ACT to PRE (tRAS)", r, fb % 16);
    need(nck, last_rd[fb], longint'(t.al) + longint'(t.t_rtp), "RD to PRE (AL+tRTP)", r, fb % 16);
    need(nck, last_wr[fb], longint'(t.cwl) + longint'(t.al) + 4 + longint'(t.t_wr),
         "WR to PRE (WL+4+tWR)", r, fb % 16);
    open[fb]     = 1'b0;
    last_pre[fb] = nck;
  endtask

  task automatic check_pre(longint nck);
    int r;
    r = int'(pre.rank);
    rank_ready(nck, r, "PRE");
    if (pre.all) begin
      for (int b = 0; b < 16; b++) begin
        check_pre_bank(nck, r * 16 + b, 1'b1);
      end
    end else begin
      check_pre_bank(nck, flat(r, int'(pre.bg), int'(pre.ba)), 1'b0);
    end
  endtask

  task automatic check_cas(longint nck);
    int r;
    int g;
    int fb;
    r  = int'(cas.rank);
    g  = int'(cas.bg);
    fb = flat(r, g, int'(cas.ba));
    rank_ready(nck, r, cas.write ? "WR" : "RD");
    if (!open[fb]) begin
      fail(nck, "CAS to a closed bank", r, fb % 16, 0, 0);
    end
    need(nck, last_act[fb], longint'(t.t_rcd), "ACT to CAS (tRCD)", r, fb % 16);
    if (!cas.write) begin
      need(nck, last_srx[r], longint'(t.t_xsdll), "SRX to RD (tXSDLL)", r, fb % 16);
    end

    for (int orank = 0; orank < RANKS; orank++) begin
      for (int og = 0; og < 4; og++) begin
        if (orank != r) begin
          if (cas.write) begin
            need(nck, bg_wr[orank][og], 4 + longint'(t.t_rtrs), "WR to WR other rank", r, fb % 16);
            need(nck, bg_rd[orank][og], longint'(t.t_rtw) + longint'(t.t_rtrs),
                 "RD to WR other rank", r, fb % 16);
          end else begin
            need(nck, bg_rd[orank][og], 4 + longint'(t.t_rtrs), "RD to RD other rank", r, fb % 16);
            need(nck, bg_wr[orank][og], longint'(t.cwl) + 4 + longint'(t.t_rtrs) - longint'(t.cl),
                 "WR to RD other rank", r, fb % 16);
          end
        end else if (og == g) begin
          if (cas.write) begin
            need(nck, bg_wr[orank][og], longint'(t.t_ccd_l), "WR to WR (tCCD_L)", r, fb % 16);
            need(nck, bg_rd[orank][og], longint'(t.t_rtw), "RD to WR (tRTW)", r, fb % 16);
          end else begin
            need(nck, bg_rd[orank][og], longint'(t.t_ccd_l), "RD to RD (tCCD_L)", r, fb % 16);
            need(nck, bg_wr[orank][og], longint'(t.cwl) + longint'(t.al) + 4 + longint'(t.t_wtr_l),
                 "WR to RD (tWTR_L)", r, fb % 16);
          end
        end else begin
          if (cas.write) begin
            need(nck, bg_wr[orank][og], longint'(t.t_ccd_s), "WR to WR (tCCD_S)", r, fb % 16);
            need(nck, bg_rd[orank][og], longint'(t.t_rtw), "RD to WR (tRTW)", r, fb % 16);
          end else begin
            need(nck, bg_rd[orank][og], longint'(t.t_ccd_s), "RD to RD (tCCD_S)", r, fb % 16);
            need(nck, bg_wr[orank][og], longint'(t.cwl) + longint'(t.al) + 4 + longint'(t.t_wtr_s),
                 "WR to RD (tWTR_S)", r, fb % 16);
          end
        end
      end
    end

    if (cas.write) begin
      bg_wr[r][g] = nck;
      last_wr[fb] = nck;
    end else begin
      bg_rd[r][g] = nck;
      last_rd[fb] = nck;
    end
    if (cas.ap) begin
      close_auto(fb, nck, cas.write);
    end
  endtask

  task automatic check_mnt(longint nck);
    for (int r = 0; r < RANKS; r++) begin
      if (mnt.rank_mask[r]) begin
        case (mnt.op)
          MNT_CKE: begin
            power[r]         = ST_ACTIVE;
            last_cke_on[r]   = nck;
            last_cke_edge[r] = nck;
            zq_first[r]      = 1'b1;
            for (int b = 0; b < 16; b++) begin
              open[r*16+b] = 1'b0;
            end
          end
          MNT_REF, MNT_ZQCS, MNT_ZQCL, MNT_SRE: begin
            rank_ready(nck, r, "REF/ZQ/SRE");
            rank_precharged(nck, r, "REF/ZQ/SRE");
            if (mnt.op == MNT_REF) begin
              last_ref[r] = nck;
            end else if (mnt.op == MNT_ZQCS) begin
              last_zqcs[r] = nck;
            end else if (mnt.op == MNT_ZQCL) begin
              last_zqcl[r] = nck;
            end else begin
              need(nck, last_cke_edge[r], longint'(t.t_cke), "SRE after CKE edge (tCKE)", r, -1);
              power[r]         = ST_SREF;
              last_sre[r]      = nck;
              last_cke_edge[r] = nck;
            end
          end
          MNT_MRS: begin
            if (power[r] != ST_ACTIVE) begin
              fail(nck, "MRS while rank not active", r, -1, 0, 0);
            end
            rank_precharged(nck, r, "MRS");
            need(nck, last_mrs[r], longint'(t.t_mrd), "MRS to MRS (tMRD)", r, -1);
            need(nck, last_ref[r], longint'(t.t_rfc), "MRS after REF (tRFC)", r, -1);
            need(nck, last_cke_on[r], longint'(t.t_xpr), "MRS after CKE (tXPR)", r, -1);
            need(nck, last_pdx[r], longint'(t.t_xp), "MRS after PDX (tXP)", r, -1);
            need(nck, last_srx[r], longint'(t.t_xs), "MRS after SRX (tXS)", r, -1);
            last_mrs[r] = nck;
          end
          MNT_PDE: begin
            rank_ready(nck, r, "PDE");
            need(nck, last_cke_edge[r], longint'(t.t_cke), "PDE after CKE edge (tCKE)", r, -1);
            need(nck, rank_rd[r], longint'(t.cl) + longint'(t.al) + 5, "RD to PDE", r, -1);
            need(nck, rank_wr[r], longint'(t.cwl) + longint'(t.al) + 4 + longint'(t.t_wr),
                 "WR to PDE", r, -1);
            power[r]         = ST_PDOWN;
            last_cke_edge[r] = nck;
          end
          MNT_PDX: begin
            if (power[r] != ST_PDOWN) begin
              fail(nck, "PDX while not in power-down", r, -1, 0, 0);
            end
            need(nck, last_cke_edge[r], longint'(t.t_cke), "PDX after PDE (tCKE)", r, -1);
            power[r]         = ST_ACTIVE;
            last_pdx[r]      = nck;
            last_cke_edge[r] = nck;
          end
          MNT_SRX: begin
            if (power[r] != ST_SREF) begin
              fail(nck, "SRX while not in self-refresh", r, -1, 0, 0);
            end
            need(nck, last_sre[r], longint'(t.t_ckesr), "SRX after SRE (tCKESR)", r, -1);
            power[r]         = ST_ACTIVE;
            last_srx[r]      = nck;
            last_cke_edge[r] = nck;
          end
          default: begin
          end
        endcase
      end
    end
  endtask

  // ==========================================================================
  // Command log in phase order
  // ==========================================================================
  task automatic reset_state();
    for (int b = 0; b < NUM_BANKS; b++) begin
      open[b]     = 1'b0;
      open_row[b] = 0;
      last_act[b] = NEVER;
      last_pre[b] = NEVER;
      last_rd[b]  = NEVER;
      last_wr[b]  = NEVER;
    end
    for (int r = 0; r < MAX_RANKS; r++) begin
      power[r]         = ST_OFF;
      last_ref[r]      = NEVER;
      last_mrs[r]      = NEVER;
      last_zqcs[r]     = NEVER;
      last_zqcl[r]     = NEVER;
      zq_first[r]      = 1'b1;
      last_pdx[r]      = NEVER;
      last_srx[r]      = NEVER;
      last_cke_on[r]   = NEVER;
      last_cke_edge[r] = NEVER;
      last_sre[r]      = NEVER;
      rank_rd[r]       = NEVER;
      rank_wr[r]       = NEVER;
      for (int k = 0; k < 4; k++) begin
        act_hist[r][k] = NEVER;
        bg_rd[r][k]    = NEVER;
        bg_wr[r][k]    = NEVER;
      end
    end
  endtask

  initial begin
    errors   = 0;
    commands = 0;
    cycle    = 0;
    reset_state();
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      reset_state();
      cycle = 0;
    end else begin
      cycle = cycle + 1;
      if (act.valid) begin
        commands++;
        check_act(4 * cycle + PHASE_ACT);
      end
      if (pre.valid) begin
        commands++;
        check_pre(4 * cycle + PHASE_PRE);
      end
      if (cas.valid) begin
        commands++;
        check_cas(4 * cycle + PHASE_CAS);
        if (cas.write) begin
          rank_wr[int'(cas.rank)] = 4 * cycle + PHASE_CAS;
        end else begin
          rank_rd[int'(cas.rank)] = 4 * cycle + PHASE_CAS;
        end
      end
      if (mnt.valid) begin
        commands++;
        check_mnt(4 * cycle + PHASE_MNT);
      end
    end
  end

endmodule
