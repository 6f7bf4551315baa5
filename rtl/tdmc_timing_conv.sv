// ============================================================================
// tdmc_timing_conv.sv : DRAM timings from nCK to controller cycles
// ============================================================================
module tdmc_timing_conv
  import tdmc_pkg::*;
#(
    parameter int unsigned BW = 8,
    parameter int unsigned RW = 10
) (
    input logic        clk,
    input logic        rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // tREFI belongs to the refresh unit
    input timing_cfg_t timing,
    // verilator lint_on UNUSEDSIGNAL

    // Bank constraints
    output logic [BW-1:0] w_rcd,
    output logic [BW-1:0] w_ras,
    output logic [BW-1:0] w_rc,
    output logic [BW-1:0] w_rp,
    output logic [BW-1:0] w_rtp,
    output logic [BW-1:0] w_wrpre,

    // Activate spacing
    output logic [BW-1:0] w_rrd_s,
    output logic [BW-1:0] w_rrd_l,
    output logic [BW-1:0] w_faw,

    // Column spacing
    output logic [BW-1:0] w_ccd_s,
    output logic [BW-1:0] w_ccd_l,
    output logic [BW-1:0] w_wtr_s,
    output logic [BW-1:0] w_wtr_l,
    output logic [BW-1:0] w_rtw,
    output logic [BW-1:0] w_rr_rank,
    output logic [BW-1:0] w_rtw_rank,
    output logic [BW-1:0] w_wtr_rank,

    // Rank and maintenance constraints
    output logic [RW-1:0] w_rp_mnt,
    output logic [RW-1:0] w_rc_mnt,
    output logic [RW-1:0] w_rdpde,
    output logic [RW-1:0] w_wrpde,
    output logic [RW-1:0] w_rfc,
    output logic [RW-1:0] w_mod,
    output logic [RW-1:0] w_mrd,
    output logic [RW-1:0] w_zqcs,
    output logic [RW-1:0] w_zqoper,
    output logic [RW-1:0] w_zqinit,
    output logic [RW-1:0] w_xp,
    output logic [RW-1:0] w_xs,
    output logic [RW-1:0] w_xsdll,
    output logic [RW-1:0] w_xpr,
    output logic [RW-1:0] w_cke,
    output logic [RW-1:0] w_ckesr
);

  localparam int unsigned SUM_W = 13;

  // A gap of n nCK from phase pa to phase pb needs ceil((n + pa - pb) / 4)
  // cycles between the two commands. The value kept is one less, the number
  // of cycles the later command is still blocked in the issue cycle.
  function automatic logic [SUM_W-1:0] wait_cycles(logic [SUM_W-1:0] nck, logic [1:0] phase_from,
                                                   logic [1:0] phase_to);
    logic signed [SUM_W+1:0] span;
    span = $signed({2'b00, nck}) + $signed({{SUM_W{1'b0}}, phase_from}) -
        $signed({{SUM_W{1'b0}}, phase_to}) - 1;
    if (span < 0) begin
      return '0;
    end
    return SUM_W'(span >>> 2);
  endfunction

  // ==========================================================================
  // Sums in nCK
  // ==========================================================================
  logic [SUM_W-1:0] nck_rtp;
  logic [SUM_W-1:0] nck_wrpre;
  logic [SUM_W-1:0] nck_wtr_s;
  logic [SUM_W-1:0] nck_wtr_l;
  logic [SUM_W-1:0] nck_rr_rank;
  logic [SUM_W-1:0] nck_rtw_rank;
  logic [SUM_W-1:0] nck_wtr_rank;
  logic [SUM_W-1:0] nck_rdpde;
  logic [SUM_W-1:0] nck_wrpde;
  logic [SUM_W-1:0] nck_zqinit;
  logic [SUM_W-1:0] wl_burst;

  always_comb begin
    wl_burst     = SUM_W'(timing.cwl) + SUM_W'(timing.al) + SUM_W'(4);
    nck_rtp      = SUM_W'(timing.al) + SUM_W'(timing.t_rtp);
    nck_wrpre    = wl_burst + SUM_W'(timing.t_wr);
    nck_wtr_s    = wl_burst + SUM_W'(timing.t_wtr_s);
    nck_wtr_l    = wl_burst + SUM_W'(timing.t_wtr_l);
    nck_rr_rank  = SUM_W'(4) + SUM_W'(timing.t_rtrs);
    nck_rtw_rank = SUM_W'(timing.t_rtw) + SUM_W'(timing.t_rtrs);
    nck_rdpde    = SUM_W'(timing.cl) + SUM_W'(timing.al) + SUM_W'(5);
    nck_wrpde    = nck_wrpre;
    nck_zqinit   = SUM_W'(timing.t_zqinit);

    // Write burst end plus tRTRS against the read burst start. A negative
    // difference leaves only the one-CAS-a-cycle limit.
    if ((SUM_W'(timing.cwl) + SUM_W'(4) + SUM_W'(timing.t_rtrs)) > SUM_W'(timing.cl)) begin
      nck_wtr_rank = SUM_W'(timing.cwl) + SUM_W'(4) + SUM_W'(timing.t_rtrs) - SUM_W'(timing.cl);
    end else begin
      nck_wtr_rank = '0;
    end
  end

  // ==========================================================================
  // Registered cycle counts
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_rcd      <= '0;
      w_ras      <= '0;
      w_rc       <= '0;
      w_rp       <= '0;
      w_rtp      <= '0;
      w_wrpre    <= '0;
      w_rrd_s    <= '0;
      w_rrd_l    <= '0;
      w_faw      <= '0;
      w_ccd_s    <= '0;
      w_ccd_l    <= '0;
      w_wtr_s    <= '0;
      w_wtr_l    <= '0;
      w_rtw      <= '0;
      w_rr_rank  <= '0;
      w_rtw_rank <= '0;
      w_wtr_rank <= '0;
      w_rp_mnt   <= '0;
      w_rc_mnt   <= '0;
      w_rdpde    <= '0;
      w_wrpde    <= '0;
      w_rfc      <= '0;
      w_mod      <= '0;
      w_mrd      <= '0;
      w_zqcs     <= '0;
      w_zqoper   <= '0;
      w_zqinit   <= '0;
      w_xp       <= '0;
      w_xs       <= '0;
      w_xsdll    <= '0;
      w_xpr      <= '0;
      w_cke      <= '0;
      w_ckesr    <= '0;
    end else begin
      w_rcd      <= BW'(wait_cycles(SUM_W'(timing.t_rcd), 2'(PHASE_ACT), 2'(PHASE_CAS)));
      w_ras      <= BW'(wait_cycles(SUM_W'(timing.t_ras), 2'(PHASE_ACT), 2'(PHASE_PRE)));
      w_rc       <= BW'(wait_cycles(SUM_W'(timing.t_rc), 2'(PHASE_ACT), 2'(PHASE_ACT)));
      w_rp       <= BW'(wait_cycles(SUM_W'(timing.t_rp), 2'(PHASE_PRE), 2'(PHASE_ACT)));
      w_rtp      <= BW'(wait_cycles(nck_rtp, 2'(PHASE_CAS), 2'(PHASE_PRE)));
      w_wrpre    <= BW'(wait_cycles(nck_wrpre, 2'(PHASE_CAS), 2'(PHASE_PRE)));
      w_rrd_s    <= BW'(wait_cycles(SUM_W'(timing.t_rrd_s), 2'(PHASE_ACT), 2'(PHASE_ACT)));
      w_rrd_l    <= BW'(wait_cycles(SUM_W'(timing.t_rrd_l), 2'(PHASE_ACT), 2'(PHASE_ACT)));
      w_faw      <= BW'(wait_cycles(SUM_W'(timing.t_faw), 2'(PHASE_ACT), 2'(PHASE_ACT)));
      w_ccd_s    <= BW'(wait_cycles(SUM_W'(timing.t_ccd_s), 2'(PHASE_CAS), 2'(PHASE_CAS)));
      w_ccd_l    <= BW'(wait_cycles(SUM_W'(timing.t_ccd_l), 2'(PHASE_CAS), 2'(PHASE_CAS)));
      w_wtr_s    <= BW'(wait_cycles(nck_wtr_s, 2'(PHASE_CAS), 2'(PHASE_CAS)));
      w_wtr_l    <= BW'(wait_cycles(nck_wtr_l, 2'(PHASE_CAS), 2'(PHASE_CAS)));
      w_rtw      <= BW'(wait_cycles(SUM_W'(timing.t_rtw), 2'(PHASE_CAS), 2'(PHASE_CAS)));
      w_rr_rank  <= BW'(wait_cycles(nck_rr_rank, 2'(PHASE_CAS), 2'(PHASE_CAS)));
      w_rtw_rank <= BW'(wait_cycles(nck_rtw_rank, 2'(PHASE_CAS), 2'(PHASE_CAS)));
      w_wtr_rank <= BW'(wait_cycles(nck_wtr_rank, 2'(PHASE_CAS), 2'(PHASE_CAS)));
      w_rp_mnt   <= RW'(wait_cycles(SUM_W'(timing.t_rp), 2'(PHASE_PRE), 2'(PHASE_MNT)));
      w_rc_mnt   <= RW'(wait_cycles(SUM_W'(timing.t_rc), 2'(PHASE_ACT), 2'(PHASE_MNT)));
      w_rdpde    <= RW'(wait_cycles(nck_rdpde, 2'(PHASE_CAS), 2'(PHASE_MNT)));
      w_wrpde    <= RW'(wait_cycles(nck_wrpde, 2'(PHASE_CAS), 2'(PHASE_MNT)));
      w_rfc      <= RW'(wait_cycles(SUM_W'(timing.t_rfc), 2'(PHASE_MNT), 2'(PHASE_ACT)));
      w_mod      <= RW'(wait_cycles(SUM_W'(timing.t_mod), 2'(PHASE_MNT), 2'(PHASE_ACT)));
      w_mrd      <= RW'(wait_cycles(SUM_W'(timing.t_mrd), 2'(PHASE_MNT), 2'(PHASE_MNT)));
      w_zqcs     <= RW'(wait_cycles(SUM_W'(timing.t_zqcs), 2'(PHASE_MNT), 2'(PHASE_ACT)));
      w_zqoper   <= RW'(wait_cycles(SUM_W'(timing.t_zqoper), 2'(PHASE_MNT), 2'(PHASE_ACT)));
      w_zqinit   <= RW'(wait_cycles(nck_zqinit, 2'(PHASE_MNT), 2'(PHASE_ACT)));
      w_xp       <= RW'(wait_cycles(SUM_W'(timing.t_xp), 2'(PHASE_MNT), 2'(PHASE_ACT)));
      w_xs       <= RW'(wait_cycles(SUM_W'(timing.t_xs), 2'(PHASE_MNT), 2'(PHASE_ACT)));
      w_xsdll    <= RW'(wait_cycles(SUM_W'(timing.t_xsdll), 2'(PHASE_MNT), 2'(PHASE_CAS)));
      w_xpr      <= RW'(wait_cycles(SUM_W'(timing.t_xpr), 2'(PHASE_MNT), 2'(PHASE_ACT)));
      w_cke      <= RW'(wait_cycles(SUM_W'(timing.t_cke), 2'(PHASE_MNT), 2'(PHASE_MNT)));
      w_ckesr    <= RW'(wait_cycles(SUM_W'(timing.t_ckesr), 2'(PHASE_MNT), 2'(PHASE_MNT)));
    end
  end

endmodule
