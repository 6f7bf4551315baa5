// ============================================================================
// tdmc_timing_chk.sv : DDR4 timing assertions on the command stream
// ============================================================================
module tdmc_timing_chk
  import tdmc_pkg::*;
// verilator lint_off UNUSEDSIGNAL
// The checker observes a subset of the configuration and command fields.
#(
    parameter int unsigned RANKS = MAX_RANKS
) (
    input logic        clk,
    input logic        rst_n,
    input timing_cfg_t timing,
    input act_cmd_t    act,
    input pre_cmd_t    pre,
    input cas_cmd_t    cas,
    input mnt_cmd_t    mnt
);

  localparam int unsigned TW = 32;
  localparam int unsigned BGS = 1 << BG_W;

  // Timestamps are nCK of the command phase. A record that has not been
  // written holds a value far enough in the past to satisfy every rule.
  typedef logic signed [TW-1:0] stamp_t;
  localparam stamp_t NEVER = -stamp_t'(1 << 20);

  stamp_t now;
  stamp_t t_act;
  stamp_t t_pre;
  stamp_t t_cas;
  stamp_t t_mnt;

  stamp_t last_act[NUM_BANKS];
  stamp_t last_pre[NUM_BANKS];
  stamp_t last_rd[NUM_BANKS];
  stamp_t last_wr[NUM_BANKS];
  logic open[NUM_BANKS];
  stamp_t act_hist[MAX_RANKS][4];
  stamp_t bg_act[MAX_RANKS][BGS];
  stamp_t rank_act[MAX_RANKS];
  stamp_t bg_rd[MAX_RANKS][BGS];
  stamp_t bg_wr[MAX_RANKS][BGS];
  stamp_t last_ref[MAX_RANKS];
  stamp_t last_mrs[MAX_RANKS];
  stamp_t busy_until[MAX_RANKS];
  stamp_t rd_block_until[MAX_RANKS];
  stamp_t cke_until[MAX_RANKS];
  logic rank_active[MAX_RANKS];
  logic zq_first[MAX_RANKS];

  function automatic stamp_t n(logic [11:0] value);
    return stamp_t'(value);
  endfunction

  function automatic stamp_t nl(logic [10:0] value);
    return stamp_t'(value);
  endfunction

  assign t_act = now + stamp_t'(PHASE_ACT);
  assign t_pre = now + stamp_t'(PHASE_PRE);
  assign t_cas = now + stamp_t'(PHASE_CAS);
  assign t_mnt = now + stamp_t'(PHASE_MNT);

  // ==========================================================================
  // Violations of the commands on the interface now
  // ==========================================================================
  logic bad_act_state;
  logic bad_trc;
  logic bad_trp;
  logic bad_trrd;
  logic bad_tfaw;
  logic bad_tras;
  logic bad_trtp;
  logic bad_twr;
  logic bad_cas_state;
  logic bad_trcd;
  logic bad_tccd;
  logic bad_twtr;
  logic bad_trtw;
  logic bad_trank;
  logic bad_txsdll;
  logic bad_rank_busy;
  logic bad_mnt_open;
  logic bad_mnt_trp;
  logic bad_tmrd;

  always_comb begin
    logic   [FLAT_BANK_W-1:0] ab;
    logic   [FLAT_BANK_W-1:0] cb;
    logic   [     RANK_W-1:0] ar;
    logic   [     RANK_W-1:0] cr;
    stamp_t                   since_rd;
    stamp_t                   since_wr;
    bad_act_state = 1'b0;
    bad_trc       = 1'b0;
    bad_trp       = 1'b0;
    bad_trrd      = 1'b0;
    bad_tfaw      = 1'b0;
    bad_tras      = 1'b0;
    bad_trtp      = 1'b0;
    bad_twr       = 1'b0;
    bad_cas_state = 1'b0;
    bad_trcd      = 1'b0;
    bad_tccd      = 1'b0;
    bad_twtr      = 1'b0;
    bad_trtw      = 1'b0;
    bad_trank     = 1'b0;
    bad_txsdll    = 1'b0;
    bad_rank_busy = 1'b0;
    bad_mnt_open  = 1'b0;
    bad_mnt_trp   = 1'b0;
    bad_tmrd      = 1'b0;

    ab            = flat_bank(act.rank, act.bg, act.ba);
    ar            = act.rank;
    cb            = flat_bank(cas.rank, cas.bg, cas.ba);
    cr            = cas.rank;
    since_rd      = '0;
    since_wr      = '0;

    // Activate
    if (act.valid) begin
      bad_act_state = open[ab] || !rank_active[ar];
      bad_trc       = (t_act - last_act[ab]) < n(12'(timing.t_rc));
      bad_trp       = (t_act - last_pre[ab]) < n(12'(timing.t_rp));
      for (int g = 0; g < BGS; g++) begin
        if ((g == int'(act.bg)) && ((t_act - bg_act[ar][g]) < n(12'(timing.t_rrd_l)))) begin
          bad_trrd = 1'b1;
        end
      end
      if ((t_act - rank_act[ar]) < n(12'(timing.t_rrd_s))) begin
        bad_trrd = 1'b1;
      end
      bad_tfaw = (t_act - act_hist[ar][3]) < n(12'(timing.t_faw));
      if (t_act < busy_until[ar]) begin
        bad_rank_busy = 1'b1;
      end
    end

    // Precharge
    if (pre.valid) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (((b / BANKS_PER_RANK) == int'(pre.rank)) && open[b] && (pre.all || (b == int'(flat_bank(
                pre.rank, pre.bg, pre.ba
            ))))) begin
          if ((t_pre - last_act[b]) < n(12'(timing.t_ras))) begin
            bad_tras = 1'b1;
          end
          if ((t_pre - last_rd[b]) < n(12'(timing.al) + 12'(timing.t_rtp))) begin
            bad_trtp = 1'b1;
          end
          if ((t_pre - last_wr[b]) < n(
                  12'(timing.cwl) + 12'(timing.al) + 12'd4 + 12'(timing.t_wr)
              )) begin
            bad_twr = 1'b1;
          end
        end
      end
      if (t_pre < busy_until[pre.rank]) begin
        bad_rank_busy = 1'b1;
      end
    end

    // Column
    if (cas.valid) begin
      bad_cas_state = !open[cb] || !rank_active[cr];
      bad_trcd      = (t_cas - last_act[cb]) < n(12'(timing.t_rcd));
      bad_txsdll    = !cas.write && (t_cas < rd_block_until[cr]);
      if (t_cas < busy_until[cr]) begin
        bad_rank_busy = 1'b1;
      end
      for (int r = 0; r < RANKS; r++) begin
        for (int g = 0; g < BGS; g++) begin
          since_rd = t_cas - bg_rd[r][g];
          since_wr = t_cas - bg_wr[r][g];
          if (r != int'(cr)) begin
            if (cas.write) begin
              bad_trank = bad_trank || (since_wr < n(12'd4 + 12'(timing.t_rtrs))) ||
                  (since_rd < n(12'(timing.t_rtw) + 12'(timing.t_rtrs)));
            end else begin
              bad_trank = bad_trank || (since_rd < n(12'd4 + 12'(timing.t_rtrs))) || (
                  since_wr < (n(12'(timing.cwl) + 12'd4 + 12'(timing.t_rtrs)) - n(12'(timing.cl))));
            end
          end else if (cas.write) begin
            bad_tccd = bad_tccd ||
                (since_wr < n((g == int'(cas.bg)) ? 12'(timing.t_ccd_l) : 12'(timing.t_ccd_s)));
            bad_trtw = bad_trtw || (since_rd < n(12'(timing.t_rtw)));
          end else begin
            bad_tccd = bad_tccd ||
                (since_rd < n((g == int'(cas.bg)) ? 12'(timing.t_ccd_l) : 12'(timing.t_ccd_s)));
            bad_twtr = bad_twtr || (since_wr < n(12'(timing.cwl) + 12'(timing.al) + 12'd4 +
                ((g == int'(cas.bg)) ? 12'(timing.t_wtr_l) : 12'(timing.t_wtr_s))));
          end
        end
      end
    end

    // Maintenance
    if (mnt.valid) begin
      for (int r = 0; r < RANKS; r++) begin
        if (mnt.rank_mask[r]) begin
          if ((mnt.op == MNT_REF) || (mnt.op == MNT_MRS) || (mnt.op == MNT_ZQCS) ||
              (mnt.op == MNT_ZQCL) || (mnt.op == MNT_SRE)) begin
            for (int b = 0; b < BANKS_PER_RANK; b++) begin
              if (open[r*BANKS_PER_RANK+b]) begin
                bad_mnt_open = 1'b1;
              end
              if (((t_mnt - last_pre[r*BANKS_PER_RANK+b]) < n(
                      12'(timing.t_rp)
                  )) || ((t_mnt - last_act[r*BANKS_PER_RANK+b]) < n(
                      12'(timing.t_rc)
                  ))) begin
                bad_mnt_trp = 1'b1;
              end
            end
          end
          if (mnt.op == MNT_MRS) begin
            bad_tmrd = (t_mnt - last_mrs[r]) < n(12'(timing.t_mrd));
            if (!rank_active[r] || ((t_mnt - last_ref[r]) < nl(timing.t_rfc))) begin
              bad_rank_busy = 1'b1;
            end
          end else if ((mnt.op != MNT_CKE) && (mnt.op != MNT_SRX) && (mnt.op != MNT_PDX) &&
                       (mnt.op != MNT_NOP)) begin
            if (!rank_active[r] || (t_mnt < busy_until[r])) begin
              bad_rank_busy = 1'b1;
            end
          end
          if (((mnt.op == MNT_SRX) || (mnt.op == MNT_PDX) || (mnt.op == MNT_PDE) ||
               (mnt.op == MNT_SRE)) && (t_mnt < cke_until[r])) begin
            bad_rank_busy = 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Records
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        last_act[b] <= NEVER;
        last_pre[b] <= NEVER;
        last_rd[b]  <= NEVER;
        last_wr[b]  <= NEVER;
        open[b]     <= 1'b0;
      end
      for (int r = 0; r < MAX_RANKS; r++) begin
        for (int k = 0; k < 4; k++) begin
          act_hist[r][k] <= NEVER;
        end
        for (int g = 0; g < BGS; g++) begin
          bg_act[r][g] <= NEVER;
          bg_rd[r][g]  <= NEVER;
          bg_wr[r][g]  <= NEVER;
        end
        rank_act[r]       <= NEVER;
        last_ref[r]       <= NEVER;
        last_mrs[r]       <= NEVER;
        busy_until[r]     <= NEVER;
        rd_block_until[r] <= NEVER;
        cke_until[r]      <= NEVER;
        rank_active[r]    <= 1'b0;
        zq_first[r]       <= 1'b1;
      end
    end else begin
      now <= now + stamp_t'(4);

      if (act.valid) begin
        last_act[flat_bank(act.rank, act.bg, act.ba)] <= t_act;
        open[flat_bank(act.rank, act.bg, act.ba)]     <= 1'b1;
        bg_act[act.rank][act.bg]                      <= t_act;
        rank_act[act.rank]                            <= t_act;
        act_hist[act.rank][0]                         <= t_act;
        for (int k = 1; k < 4; k++) begin
          act_hist[act.rank][k] <= act_hist[act.rank][k-1];
        end
      end

      if (pre.valid) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (((b / BANKS_PER_RANK) == int'(pre.rank)) && (pre.all || (b == int'(flat_bank(
                  pre.rank, pre.bg, pre.ba
              )))) && open[b]) begin
            open[b]     <= 1'b0;
            last_pre[b] <= t_pre;
          end
        end
      end

      if (cas.valid) begin
        if (cas.write) begin
          last_wr[flat_bank(cas.rank, cas.bg, cas.ba)] <= t_cas;
          bg_wr[cas.rank][cas.bg]                      <= t_cas;
        end else begin
          last_rd[flat_bank(cas.rank, cas.bg, cas.ba)] <= t_cas;
          bg_rd[cas.rank][cas.bg]                      <= t_cas;
        end
        if (cas.ap) begin
          stamp_t implied;
          logic [FLAT_BANK_W-1:0] cb;
          cb = flat_bank(cas.rank, cas.bg, cas.ba);
          if (cas.write) begin
            implied = t_cas + n(12'(timing.cwl) + 12'(timing.al) + 12'd4 + 12'(timing.t_wr));
          end else begin
            implied = t_cas + n(12'(timing.al) + 12'(timing.t_rtp));
          end
          if ((last_act[cb] + n(12'(timing.t_ras))) > implied) begin
            implied = last_act[cb] + n(12'(timing.t_ras));
          end
          open[cb]     <= 1'b0;
          last_pre[cb] <= implied;
        end
      end

      if (mnt.valid) begin
        for (int r = 0; r < RANKS; r++) begin
          if (mnt.rank_mask[r]) begin
            case (mnt.op)
              MNT_CKE: begin
                rank_active[r] <= 1'b1;
                zq_first[r]    <= 1'b1;
                busy_until[r]  <= t_mnt + nl(timing.t_xpr);
                cke_until[r]   <= t_mnt + n(12'(timing.t_cke));
                for (int b = 0; b < BANKS_PER_RANK; b++) begin
                  open[r*BANKS_PER_RANK+b] <= 1'b0;
                end
              end
              MNT_REF: begin
                last_ref[r]   <= t_mnt;
                busy_until[r] <= t_mnt + nl(timing.t_rfc);
              end
              MNT_MRS: begin
                last_mrs[r]   <= t_mnt;
                busy_until[r] <= t_mnt + n(12'(timing.t_mod));
              end
              MNT_ZQCS: busy_until[r] <= t_mnt + n(12'(timing.t_zqcs));
              MNT_ZQCL: begin
                zq_first[r] <= 1'b0;
                busy_until[r] <= t_mnt + (zq_first[r] ? nl(
                    timing.t_zqinit
                ) : n(
                    12'(timing.t_zqoper)
                ));
              end
              MNT_SRE, MNT_PDE: begin
                rank_active[r] <= 1'b0;
                cke_until[r]   <= t_mnt + n(12'(timing.t_cke));
              end
              MNT_SRX: begin
                rank_active[r]    <= 1'b1;
                cke_until[r]      <= t_mnt + n(12'(timing.t_cke));
                busy_until[r]     <= t_mnt + nl(timing.t_xs);
                rd_block_until[r] <= t_mnt + nl(timing.t_xsdll);
              end
              MNT_PDX: begin
                rank_active[r] <= 1'b1;
                cke_until[r]   <= t_mnt + n(12'(timing.t_cke));
                busy_until[r]  <= t_mnt + n(12'(timing.t_xp));
              end
              default: begin
              end
            endcase
          end
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_act_state :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_act_state)
  else $error("ACT to an open bank or an inactive rank");
  a_trc :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_trc)
  else $error("tRC");
  a_trp :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_trp)
  else $error("tRP");
  a_trrd :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_trrd)
  else $error("tRRD");
  a_tfaw :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_tfaw)
  else $error("tFAW");
  a_tras :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_tras)
  else $error("tRAS");
  a_trtp :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_trtp)
  else $error("tRTP");
  a_twr :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_twr)
  else $error("tWR");
  a_cas_state :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_cas_state)
  else $error("CAS to a closed bank or an inactive rank");
  a_trcd :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_trcd)
  else $error("tRCD");
  a_tccd :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_tccd)
  else $error("tCCD");
  a_twtr :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_twtr)
  else $error("tWTR");
  a_trtw :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_trtw)
  else $error("read to write");
  a_trank :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_trank)
  else $error("rank to rank switch");
  a_txsdll :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_txsdll)
  else $error("tXSDLL");
  a_rank_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_rank_busy)
  else $error("rank busy (tRFC, tMOD, tZQ, tXP, tXS, tXPR or tCKE)");
  a_mnt_open :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_mnt_open)
  else $error("maintenance command with a bank open");
  a_mnt_trp :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_mnt_trp)
  else $error("maintenance command before tRP or tRC");
  a_tmrd :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_tmrd)
  else $error("tMRD");

  // verilator lint_on UNUSEDSIGNAL

endmodule
