// ============================================================================
// tdmc_timing_rank.sv : per-rank activate, column and power timing
// ============================================================================
module tdmc_timing_rank
  import tdmc_pkg::*;
#(
    parameter int unsigned RANK  = 0,
    parameter int unsigned BANKS = BANKS_PER_RANK,
    parameter int unsigned BW    = 8,
    parameter int unsigned RW    = 10
) (
    input logic clk,
    input logic rst_n,

    input logic [BW-1:0] w_rrd_s,
    input logic [BW-1:0] w_rrd_l,
    input logic [BW-1:0] w_faw,
    input logic [BW-1:0] w_ccd_s,
    input logic [BW-1:0] w_ccd_l,
    input logic [BW-1:0] w_wtr_s,
    input logic [BW-1:0] w_wtr_l,
    input logic [BW-1:0] w_rtw,
    input logic [BW-1:0] w_rr_rank,
    input logic [BW-1:0] w_rtw_rank,
    input logic [BW-1:0] w_wtr_rank,
    input logic [RW-1:0] w_rp_mnt,
    input logic [RW-1:0] w_rc_mnt,
    input logic [RW-1:0] w_rdpde,
    input logic [RW-1:0] w_wrpde,
    input logic [RW-1:0] w_rfc,
    input logic [RW-1:0] w_mod,
    input logic [RW-1:0] w_mrd,
    input logic [RW-1:0] w_zqcs,
    input logic [RW-1:0] w_zqoper,
    input logic [RW-1:0] w_zqinit,
    input logic [RW-1:0] w_xp,
    input logic [RW-1:0] w_xs,
    input logic [RW-1:0] w_xsdll,
    input logic [RW-1:0] w_xpr,
    input logic [RW-1:0] w_cke,
    input logic [RW-1:0] w_ckesr,

    // Commands on the issue interface this cycle. Only the rank, bank group
    // and operation fields matter here.
    // verilator lint_off UNUSEDSIGNAL
    input act_cmd_t act,
    input pre_cmd_t pre,
    input cas_cmd_t cas,
    input mnt_cmd_t mnt,
    // verilator lint_on UNUSEDSIGNAL

    // Bank state of this rank
    input logic [BANKS-1:0] bank_idle,
    input logic [BANKS-1:0] bank_pre_ok,
    input logic [BANKS-1:0] bank_auto_pre,

    output logic [(1<<BG_W)-1:0] act_ok_bg,
    output logic [(1<<BG_W)-1:0] rd_ok_bg,
    output logic [(1<<BG_W)-1:0] wr_ok_bg,
    output logic                 pre_ok,
    output logic                 prea_ok,
    output logic [         15:0] mnt_ok,
    output logic                 bank_reset
);

  localparam int unsigned BGS = 1 << BG_W;
  localparam int unsigned SLOTS = 4;

  typedef enum logic [1:0] {
    RK_RESET  = 2'd0,
    RK_ACTIVE = 2'd1,
    RK_PDOWN  = 2'd2,
    RK_SREF   = 2'd3
  } rank_state_e;

  rank_state_e                     state;
  logic        [   BW-1:0]         rrd_s_wait;
  logic        [  BGS-1:0][BW-1:0] rrd_l_wait;
  logic        [SLOTS-1:0][BW-1:0] faw_wait;
  logic        [      1:0]         faw_ptr;
  logic        [  BGS-1:0][BW-1:0] rd_wait;
  logic        [  BGS-1:0][BW-1:0] wr_wait;
  logic        [   RW-1:0]         busy_wait;
  logic        [   RW-1:0]         mrs_wait;
  logic        [   RW-1:0]         prech_wait;
  logic        [   RW-1:0]         pde_wait;
  logic        [   RW-1:0]         rdblk_wait;
  logic        [   RW-1:0]         cke_wait;

  logic        [  BGS-1:0][BW-1:0] rd_next;
  logic        [  BGS-1:0][BW-1:0] wr_next;
  logic        [   BW-1:0]         rrd_s_next;
  logic        [  BGS-1:0][BW-1:0] rrd_l_next;
  logic        [SLOTS-1:0][BW-1:0] faw_next;
  logic        [   RW-1:0]         busy_next;
  logic        [   RW-1:0]         mrs_next;
  logic        [   RW-1:0]         prech_next;
  logic        [   RW-1:0]         pde_next;
  logic        [   RW-1:0]         rdblk_next;
  logic        [   RW-1:0]         cke_next;

  logic        [  BGS-1:0]         rd_clear;
  logic        [  BGS-1:0]         wr_clear;
  logic                            rrd_s_clear;
  logic        [  BGS-1:0]         rrd_l_clear;
  logic        [SLOTS-1:0]         faw_clear;
  logic                            busy_clear;
  logic                            mrs_clear;
  logic                            prech_clear;
  logic                            pde_clear;
  logic                            rdblk_clear;
  logic                            cke_clear;
  logic                            zq_first;

  logic                            act_now;
  logic                            pre_now;
  logic                            cas_now;
  logic                            cas_other;
  logic                            mnt_now;
  logic                            cmd_now;
  logic                            faw_ok;
  logic                            active_ok;
  logic                            banks_idle;
  logic        [  BGS-1:0][BW-1:0] rd_load;
  logic        [  BGS-1:0][BW-1:0] wr_load;
  logic        [   RW-1:0]         busy_load;
  logic        [   RW-1:0]         mrs_load;

  function automatic logic [BW-1:0] dec_b(logic [BW-1:0] value);
    return (value == '0) ? '0 : value - BW'(1);
  endfunction

  function automatic logic [RW-1:0] dec_r(logic [RW-1:0] value);
    return (value == '0) ? '0 : value - RW'(1);
  endfunction

  function automatic logic [BW-1:0] max_b(logic [BW-1:0] a, logic [BW-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [RW-1:0] max_r(logic [RW-1:0] a, logic [RW-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // ==========================================================================
  // Commands to this rank
  // ==========================================================================
  assign act_now = act.valid && (act.rank == RANK_W'(RANK));
  assign pre_now = pre.valid && (pre.rank == RANK_W'(RANK));
  assign cas_now = cas.valid && (cas.rank == RANK_W'(RANK));
  assign cas_other = cas.valid && (cas.rank != RANK_W'(RANK));
  assign mnt_now = mnt.valid && mnt.rank_mask[RANK];
  assign cmd_now = act_now || pre_now || cas_now || mnt_now;

  assign bank_reset = mnt_now && (mnt.op == MNT_CKE);
  assign banks_idle = &bank_idle;

  // ==========================================================================
  // Legality masks
  // ==========================================================================
  assign active_ok = (state == RK_ACTIVE) && busy_clear && !mnt_now;

  always_comb begin
    if (act_now) begin
      faw_ok = faw_clear[faw_ptr+2'd1];
    end else begin
      faw_ok = faw_clear[faw_ptr];
    end
  end

  always_comb begin
    for (int g = 0; g < BGS; g++) begin
      act_ok_bg[g] = active_ok && faw_ok && rrd_s_clear && rrd_l_clear[g];
      if (act_now) begin
        if (act.bg == BG_W'(g)) begin
          act_ok_bg[g] = act_ok_bg[g] && (w_rrd_l == '0) && (w_rrd_s == '0);
        end else begin
          act_ok_bg[g] = act_ok_bg[g] && (w_rrd_s == '0);
        end
      end

      rd_ok_bg[g] = active_ok && rdblk_clear && rd_clear[g] && (rd_load[g] == '0);
      wr_ok_bg[g] = active_ok && wr_clear[g] && (wr_load[g] == '0);
    end

    pre_ok  = active_ok;
    prea_ok = active_ok && (&bank_pre_ok);
  end

  always_comb begin
    logic base_ok;
    logic idle_ok;

    base_ok          = (state == RK_ACTIVE) && busy_clear && mrs_clear && !cmd_now;
    idle_ok          = base_ok && banks_idle && prech_clear;

    mnt_ok           = '0;
    mnt_ok[MNT_NOP]  = 1'b1;
    mnt_ok[MNT_REF]  = idle_ok;
    mnt_ok[MNT_ZQCS] = idle_ok;
    mnt_ok[MNT_ZQCL] = idle_ok;
    mnt_ok[MNT_SRE]  = idle_ok && pde_clear && cke_clear;
    mnt_ok[MNT_MRS]  = (state == RK_ACTIVE) && mrs_clear && banks_idle && prech_clear && !cmd_now;
    mnt_ok[MNT_PDE]  = base_ok && pde_clear && cke_clear;
    mnt_ok[MNT_PDX]  = (state == RK_PDOWN) && cke_clear && !mnt_now;
    mnt_ok[MNT_SRX]  = (state == RK_SREF) && cke_clear && !mnt_now;
    mnt_ok[MNT_CKE]  = !mnt_now;
  end

  // ==========================================================================
  // Column spacing loads from the CAS on the interface
  // ==========================================================================
  always_comb begin
    for (int g = 0; g < BGS; g++) begin
      rd_load[g] = '0;
      wr_load[g] = '0;
      if (cas_other) begin
        rd_load[g] = cas.write ? w_wtr_rank : w_rr_rank;
        wr_load[g] = cas.write ? w_rr_rank : w_rtw_rank;
      end else if (cas_now && (cas.bg == BG_W'(g))) begin
        rd_load[g] = cas.write ? w_wtr_l : w_ccd_l;
        wr_load[g] = cas.write ? w_ccd_l : w_rtw;
      end else if (cas_now) begin
        rd_load[g] = cas.write ? w_wtr_s : w_ccd_s;
        wr_load[g] = cas.write ? w_ccd_s : w_rtw;
      end
    end
  end

  always_comb begin
    for (int g = 0; g < BGS; g++) begin
      rd_next[g] = max_b(dec_b(rd_wait[g]), dec_b(rd_load[g]));
      wr_next[g] = max_b(dec_b(wr_wait[g]), dec_b(wr_load[g]));
    end
  end

  // ==========================================================================
  // Activate spacing and four-activate window
  // ==========================================================================
  always_comb begin
    rrd_s_next = act_now ? max_b(dec_b(rrd_s_wait), dec_b(w_rrd_s)) : dec_b(rrd_s_wait);
    for (int g = 0; g < BGS; g++) begin
      if (act_now && (act.bg == BG_W'(g))) begin
        rrd_l_next[g] = max_b(dec_b(rrd_l_wait[g]), dec_b(w_rrd_l));
      end else begin
        rrd_l_next[g] = dec_b(rrd_l_wait[g]);
      end
    end
    for (int k = 0; k < SLOTS; k++) begin
      if (act_now && (faw_ptr == 2'(k))) begin
        faw_next[k] = dec_b(w_faw);
      end else begin
        faw_next[k] = dec_b(faw_wait[k]);
      end
    end
  end

  // ==========================================================================
  // Precharge, power-down entry and maintenance spacing
  // ==========================================================================
  always_comb begin
    busy_load = '0;
    mrs_load  = '0;
    if (mnt_now) begin
      case (mnt.op)
        MNT_REF:  busy_load = w_rfc;
        MNT_MRS:  busy_load = w_mod;
        MNT_ZQCS: busy_load = w_zqcs;
        MNT_ZQCL: busy_load = zq_first ? w_zqinit : w_zqoper;
        MNT_SRX:  busy_load = w_xs;
        MNT_PDX:  busy_load = w_xp;
        MNT_CKE:  busy_load = w_xpr;
        default:  busy_load = '0;
      endcase
      mrs_load = (mnt.op == MNT_MRS) ? w_mrd : busy_load;
    end
  end

  always_comb begin
    busy_next = max_r(dec_r(busy_wait), dec_r(busy_load));
    mrs_next  = max_r(dec_r(mrs_wait), dec_r(mrs_load));

    if (act_now) begin
      prech_next = max_r(dec_r(prech_wait), dec_r(w_rc_mnt));
    end else if (pre_now || (|bank_auto_pre)) begin
      prech_next = max_r(dec_r(prech_wait), dec_r(w_rp_mnt));
    end else begin
      prech_next = dec_r(prech_wait);
    end

    if (cas_now) begin
      pde_next = max_r(dec_r(pde_wait), dec_r(cas.write ? w_wrpde : w_rdpde));
    end else begin
      pde_next = dec_r(pde_wait);
    end

    if (mnt_now && (mnt.op == MNT_SRX)) begin
      rdblk_next = max_r(dec_r(rdblk_wait), dec_r(w_xsdll));
    end else begin
      rdblk_next = dec_r(rdblk_wait);
    end

    if (mnt_now && (mnt.op == MNT_SRE)) begin
      cke_next = dec_r(w_ckesr);
    end else if (mnt_now && ((mnt.op == MNT_PDE) || (mnt.op == MNT_PDX) ||
                             (mnt.op == MNT_SRX) || (mnt.op == MNT_CKE))) begin
      cke_next = dec_r(w_cke);
    end else begin
      cke_next = dec_r(cke_wait);
    end
  end

  // ==========================================================================
  // Counter registers
  // ==========================================================================
  // Each counter keeps a registered zero flag, so the masks toward the
  // scheduler do not carry the compare.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_wait     <= '0;
      wr_wait     <= '0;
      rrd_s_wait  <= '0;
      rrd_l_wait  <= '0;
      faw_wait    <= '0;
      faw_ptr     <= '0;
      busy_wait   <= '0;
      mrs_wait    <= '0;
      prech_wait  <= '0;
      pde_wait    <= '0;
      rdblk_wait  <= '0;
      cke_wait    <= '0;
      rd_clear    <= '1;
      wr_clear    <= '1;
      rrd_s_clear <= 1'b1;
      rrd_l_clear <= '1;
      faw_clear   <= '1;
      busy_clear  <= 1'b1;
      mrs_clear   <= 1'b1;
      prech_clear <= 1'b1;
      pde_clear   <= 1'b1;
      rdblk_clear <= 1'b1;
      cke_clear   <= 1'b1;
    end else begin
      rd_wait    <= rd_next;
      wr_wait    <= wr_next;
      rrd_s_wait <= rrd_s_next;
      rrd_l_wait <= rrd_l_next;
      faw_wait   <= faw_next;
      if (act_now) begin
        faw_ptr <= faw_ptr + 2'd1;
      end
      busy_wait  <= busy_next;
      mrs_wait   <= mrs_next;
      prech_wait <= prech_next;
      pde_wait   <= pde_next;
      rdblk_wait <= rdblk_next;
      cke_wait   <= cke_next;

      for (int g = 0; g < BGS; g++) begin
        rd_clear[g]    <= (rd_next[g] == '0);
        wr_clear[g]    <= (wr_next[g] == '0);
        rrd_l_clear[g] <= (rrd_l_next[g] == '0);
      end
      for (int k = 0; k < SLOTS; k++) begin
        faw_clear[k] <= (faw_next[k] == '0);
      end
      rrd_s_clear <= (rrd_s_next == '0);
      busy_clear  <= (busy_next == '0);
      mrs_clear   <= (mrs_next == '0);
      prech_clear <= (prech_next == '0);
      pde_clear   <= (pde_next == '0);
      rdblk_clear <= (rdblk_next == '0);
      cke_clear   <= (cke_next == '0);
    end
  end

  // ==========================================================================
  // Power state
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state    <= RK_RESET;
      zq_first <= 1'b1;
    end else if (mnt_now) begin
      case (mnt.op)
        MNT_CKE: begin
          state    <= RK_ACTIVE;
          zq_first <= 1'b1;
        end
        MNT_ZQCL: zq_first <= 1'b0;
        MNT_PDE:  state <= RK_PDOWN;
        MNT_PDX:  state <= RK_ACTIVE;
        MNT_SRE:  state <= RK_SREF;
        MNT_SRX:  state <= RK_ACTIVE;
        default:  state <= state;
      endcase
    end
  end

endmodule
