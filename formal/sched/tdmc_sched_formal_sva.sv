// ============================================================================
// tdmc_sched_formal_sva.sv : command timing and age cap as concurrent SVA
// ============================================================================
module tdmc_sched_formal_sva
  import tdmc_pkg::*;
#(
    parameter int unsigned ENTRIES    = 8,
    parameter int unsigned BANKS      = 2,
    parameter int unsigned RESULT_LAT = 6,
    parameter bit          CHECK_AGE  = 1'b1
) (
    input logic                      clk,
    input logic                      rst_n,
    input timing_cfg_t               timing,
    input sched_cfg_t                sched,
    input act_cmd_t                  act,
    input pre_cmd_t                  pre,
    input cas_cmd_t                  cas,
    input mnt_cmd_t                  mnt,
    input logic                      insert_valid,
    input logic        [ENTRY_W-1:0] insert_idx,
    input logic        [ENTRIES-1:0] queued,
    input logic                      blocked
);

  // Counts are controller cycles since the command, saturating at CYC_SAT.
  // A gap of n nCK from phase pa to phase pb holds when 4 x cycles + pb - pa
  // reaches n.
  localparam int unsigned CW = 10;
  localparam int unsigned BGS = 1 << BG_W;
  localparam logic [CW-1:0] CYC_SAT = '1;

  typedef logic [CW-1:0] count_t;

  function automatic count_t tick(count_t value);
    return (value == CYC_SAT) ? CYC_SAT : value + count_t'(1);
  endfunction

  function automatic logic spaced(count_t cycles, int unsigned phase_from, int unsigned phase_to,
                                  int unsigned nck);
    return (4 * int'(cycles) + int'(phase_to) - int'(phase_from)) >= int'(nck);
  endfunction

  int unsigned wl_burst;
  assign wl_burst = int'(timing.cwl) + int'(timing.al) + 4;

  // ==========================================================================
  // Bank and rank history
  // ==========================================================================
  count_t [BANKS-1:0] act_cycles;
  count_t [BANKS-1:0] pre_cycles;
  count_t [BANKS-1:0] rd_cycles;
  count_t [BANKS-1:0] wr_cycles;
  count_t [BANKS-1:0] ap_cycles;
  logic   [BANKS-1:0] ap_write;
  logic   [BANKS-1:0] closed_by_ap;
  logic   [BANKS-1:0] bank_open;
  count_t [  BGS-1:0] bg_act_cycles;
  count_t [  BGS-1:0] bg_rd_cycles;
  count_t [  BGS-1:0] bg_wr_cycles;
  count_t             any_act_cycles;
  count_t             any_rd_cycles;
  count_t             any_wr_cycles;
  count_t [      3:0] act_window;
  count_t             ref_cycles;

  logic   [BANKS-1:0] act_to;
  logic   [BANKS-1:0] pre_to;
  logic   [BANKS-1:0] cas_to;
  logic               ref_issued;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      act_to[b] = act.valid && (act.rank == '0) && ({act.bg, act.ba} == BANK_W'(b));
      pre_to[b] = pre.valid && (pre.rank == '0) && (pre.all || ({pre.bg, pre.ba} == BANK_W'(b)));
      cas_to[b] = cas.valid && (cas.rank == '0) && ({cas.bg, cas.ba} == BANK_W'(b));
    end
    ref_issued = mnt.valid && mnt.rank_mask[0] && (mnt.op == MNT_REF);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_cycles     <= {BANKS{CYC_SAT}};
      pre_cycles     <= {BANKS{CYC_SAT}};
      rd_cycles      <= {BANKS{CYC_SAT}};
      wr_cycles      <= {BANKS{CYC_SAT}};
      ap_cycles      <= {BANKS{CYC_SAT}};
      ap_write       <= '0;
      closed_by_ap   <= '0;
      bank_open      <= '0;
      bg_act_cycles  <= {BGS{CYC_SAT}};
      bg_rd_cycles   <= {BGS{CYC_SAT}};
      bg_wr_cycles   <= {BGS{CYC_SAT}};
      any_act_cycles <= CYC_SAT;
      any_rd_cycles  <= CYC_SAT;
      any_wr_cycles  <= CYC_SAT;
      act_window     <= {4{CYC_SAT}};
      ref_cycles     <= CYC_SAT;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        act_cycles[b] <= act_to[b] ? count_t'(1) : tick(act_cycles[b]);
        rd_cycles[b]  <= (cas_to[b] && !cas.write) ? count_t'(1) : tick(rd_cycles[b]);
        wr_cycles[b]  <= (cas_to[b] && cas.write) ? count_t'(1) : tick(wr_cycles[b]);
        if (cas_to[b] && cas.ap) begin
          ap_cycles[b]    <= count_t'(1);
          ap_write[b]     <= cas.write;
          closed_by_ap[b] <= 1'b1;
          bank_open[b]    <= 1'b0;
        end else begin
          ap_cycles[b] <= tick(ap_cycles[b]);
          if (pre_to[b] && bank_open[b]) begin
            closed_by_ap[b] <= 1'b0;
            bank_open[b]    <= 1'b0;
          end else if (act_to[b]) begin
            bank_open[b] <= 1'b1;
          end else if (mnt.valid && mnt.rank_mask[0] && (mnt.op == MNT_CKE)) begin
            bank_open[b] <= 1'b0;
          end
        end
        pre_cycles[b] <= (pre_to[b] && bank_open[b]) ? count_t'(1) : tick(pre_cycles[b]);
      end

      for (int g = 0; g < BGS; g++) begin
        bg_act_cycles[g] <= (act.valid && (act.bg == BG_W'(g))) ? count_t'(1) : tick(
            bg_act_cycles[g]
        );
        bg_rd_cycles[g] <= (cas.valid && !cas.write && (cas.bg == BG_W'(g))) ? count_t'(1) : tick(
            bg_rd_cycles[g]
        );
        bg_wr_cycles[g] <= (cas.valid && cas.write && (cas.bg == BG_W'(g))) ? count_t'(1) : tick(
            bg_wr_cycles[g]
        );
      end

      any_act_cycles <= act.valid ? count_t'(1) : tick(any_act_cycles);
      any_rd_cycles  <= (cas.valid && !cas.write) ? count_t'(1) : tick(any_rd_cycles);
      any_wr_cycles  <= (cas.valid && cas.write) ? count_t'(1) : tick(any_wr_cycles);

      if (act.valid) begin
        act_window <= {tick(act_window[2]), tick(act_window[1]), tick(act_window[0]), count_t'(1)};
      end else begin
        for (int k = 0; k < 4; k++) begin
          act_window[k] <= tick(act_window[k]);
        end
      end

      ref_cycles <= ref_issued ? count_t'(1) : tick(ref_cycles);
    end
  end

  // ==========================================================================
  // Activate
  // ==========================================================================
  logic [BANK_W-1:0] ab;
  logic [BANK_W-1:0] pb;
  logic [BANK_W-1:0] cb;

  assign ab = {act.bg, act.ba};
  assign pb = {pre.bg, pre.ba};
  assign cb = {cas.bg, cas.ba};

  a_act_closed :
  assert property (@(posedge clk) disable iff (!rst_n) act.valid |-> !bank_open[ab])
  else $error("ACT to an open bank");

  a_trc :
  assert property (@(posedge clk) disable iff (!rst_n) act.valid |-> spaced(
      act_cycles[ab], PHASE_ACT, PHASE_ACT, timing.t_rc
  ))
  else $error("tRC");

  a_trp :
  assert property (@(posedge clk) disable iff (!rst_n) act.valid && !closed_by_ap[ab] |-> spaced(
      pre_cycles[ab], PHASE_PRE, PHASE_ACT, timing.t_rp
  ))
  else $error("tRP");

  // After an auto-precharge the ACT follows both the CAS recovery and tRAS
  // by tRP.
  a_trp_ap :
  assert property (@(posedge clk) disable iff (!rst_n) act.valid && closed_by_ap[ab] |-> spaced(
      ap_cycles[ab],
      PHASE_CAS,
      PHASE_ACT,
      (ap_write[ab] ? wl_burst + timing.t_wr : timing.al + timing.t_rtp) + timing.t_rp
  ) && spaced(
      act_cycles[ab], PHASE_ACT, PHASE_ACT, timing.t_ras + timing.t_rp
  ))
  else $error("tRP after auto-precharge");

  a_trrd_s :
  assert property (@(posedge clk) disable iff (!rst_n) act.valid |-> spaced(
      any_act_cycles, PHASE_ACT, PHASE_ACT, timing.t_rrd_s
  ))
  else $error("tRRD_S");

  a_trrd_l :
  assert property (@(posedge clk) disable iff (!rst_n) act.valid |-> spaced(
      bg_act_cycles[act.bg], PHASE_ACT, PHASE_ACT, timing.t_rrd_l
  ))
  else $error("tRRD_L");

  a_tfaw :
  assert property (@(posedge clk) disable iff (!rst_n) act.valid |-> spaced(
      act_window[3], PHASE_ACT, PHASE_ACT, timing.t_faw
  ))
  else $error("tFAW");

  a_act_trfc :
  assert property (@(posedge clk) disable iff (!rst_n) act.valid |-> spaced(
      ref_cycles, PHASE_MNT, PHASE_ACT, timing.t_rfc
  ))
  else $error("tRFC before ACT");

  // ==========================================================================
  // Precharge
  // ==========================================================================
  for (genvar b = 0; b < BANKS; b++) begin : g_pre
    a_tras :
    assert property (@(posedge clk) disable iff (!rst_n) pre_to[b] && bank_open[b] |-> spaced(
        act_cycles[b], PHASE_ACT, PHASE_PRE, timing.t_ras
    ))
    else $error("tRAS");

    a_trtp :
    assert property (@(posedge clk) disable iff (!rst_n) pre_to[b] && bank_open[b] |-> spaced(
        rd_cycles[b], PHASE_CAS, PHASE_PRE, timing.al + timing.t_rtp
    ))
    else $error("tRTP");

    a_twr :
    assert property (@(posedge clk) disable iff (!rst_n) pre_to[b] && bank_open[b] |-> spaced(
        wr_cycles[b], PHASE_CAS, PHASE_PRE, wl_burst + timing.t_wr
    ))
    else $error("tWR");
  end

  // ==========================================================================
  // Column
  // ==========================================================================
  a_cas_open :
  assert property (@(posedge clk) disable iff (!rst_n) cas.valid |-> bank_open[cb])
  else $error("CAS to a closed bank");

  a_trcd :
  assert property (@(posedge clk) disable iff (!rst_n) cas.valid |-> spaced(
      act_cycles[cb], PHASE_ACT, PHASE_CAS, timing.t_rcd
  ))
  else $error("tRCD");

  a_tccd_s :
  assert property (@(posedge clk) disable iff (!rst_n) cas.valid |-> spaced(
      cas.write ? any_wr_cycles : any_rd_cycles, PHASE_CAS, PHASE_CAS, timing.t_ccd_s
  ))
  else $error("tCCD_S");

  a_tccd_l :
  assert property (@(posedge clk) disable iff (!rst_n) cas.valid |-> spaced(
      cas.write ? bg_wr_cycles[cas.bg] : bg_rd_cycles[cas.bg], PHASE_CAS, PHASE_CAS, timing.t_ccd_l
  ))
  else $error("tCCD_L");

  a_twtr_s :
  assert property (@(posedge clk) disable iff (!rst_n) cas.valid && !cas.write |-> spaced(
      any_wr_cycles, PHASE_CAS, PHASE_CAS, wl_burst + timing.t_wtr_s
  ))
  else $error("tWTR_S");

  a_twtr_l :
  assert property (@(posedge clk) disable iff (!rst_n) cas.valid && !cas.write |-> spaced(
      bg_wr_cycles[cas.bg], PHASE_CAS, PHASE_CAS, wl_burst + timing.t_wtr_l
  ))
  else $error("tWTR_L");

  a_trtw :
  assert property (@(posedge clk) disable iff (!rst_n) cas.valid && cas.write |-> spaced(
      any_rd_cycles, PHASE_CAS, PHASE_CAS, timing.t_rtw
  ))
  else $error("read to write");

  // ==========================================================================
  // Refresh
  // ==========================================================================
  a_ref_closed :
  assert property (@(posedge clk) disable iff (!rst_n) ref_issued |-> (bank_open == '0))
  else $error("REF with a bank open");

  for (genvar b = 0; b < BANKS; b++) begin : g_ref
    a_ref_trp :
    assert property (@(posedge clk) disable iff (!rst_n) ref_issued |-> spaced(
        act_cycles[b], PHASE_ACT, PHASE_MNT, timing.t_rc
    ) && (closed_by_ap[b] ? spaced(
        ap_cycles[b],
        PHASE_CAS,
        PHASE_MNT,
        (ap_write[b] ? wl_burst + timing.t_wr : timing.al + timing.t_rtp) + timing.t_rp
    ) && spaced(
        act_cycles[b], PHASE_ACT, PHASE_MNT, timing.t_ras + timing.t_rp
    ) : spaced(
        pre_cycles[b], PHASE_PRE, PHASE_MNT, timing.t_rp
    )))
    else $error("REF before tRP or tRC");
  end

  a_ref_trfc :
  assert property (@(posedge clk) disable iff (!rst_n) ref_issued |-> spaced(
      ref_cycles, PHASE_MNT, PHASE_MNT, timing.t_rfc
  ))
  else $error("REF within tRFC of the previous one");

  // ==========================================================================
  // Maintenance and power
  // ==========================================================================
  // The last CKE edge is the latest CKE, PDE, PDX, SRE or SRX. Power state
  // 0 is reset, 1 active, 2 power-down and 3 self-refresh.
  count_t       mrs_cycles;
  count_t       zqcs_cycles;
  count_t       zqcl_cycles;
  count_t       srx_cycles;
  count_t       pdx_cycles;
  count_t       cke_cycles;
  count_t       edge_cycles;
  logic         edge_sre;
  logic         zq_first;
  logic         zq_init;
  logic   [1:0] power;

  logic         mnt_now;
  logic         busy_now;
  logic         mod_now;
  logic         idle_now;
  logic         edge_now;

  assign mnt_now = mnt.valid && mnt.rank_mask[0];
  assign busy_now = mnt_now &&
      (mnt.op inside {MNT_REF, MNT_MRS, MNT_ZQCS, MNT_ZQCL, MNT_SRE, MNT_PDE});
  assign mod_now = busy_now && (mnt.op != MNT_MRS);
  assign idle_now = mnt_now && (mnt.op inside {MNT_MRS, MNT_ZQCS, MNT_ZQCL, MNT_SRE});
  assign edge_now = mnt_now && (mnt.op inside {MNT_CKE, MNT_PDE, MNT_PDX, MNT_SRE, MNT_SRX});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mrs_cycles  <= CYC_SAT;
      zqcs_cycles <= CYC_SAT;
      zqcl_cycles <= CYC_SAT;
      srx_cycles  <= CYC_SAT;
      pdx_cycles  <= CYC_SAT;
      cke_cycles  <= CYC_SAT;
      edge_cycles <= CYC_SAT;
      edge_sre    <= 1'b0;
      zq_first    <= 1'b1;
      zq_init     <= 1'b0;
      power       <= 2'd0;
    end else begin
      mrs_cycles  <= (mnt_now && (mnt.op == MNT_MRS)) ? count_t'(1) : tick(mrs_cycles);
      zqcs_cycles <= (mnt_now && (mnt.op == MNT_ZQCS)) ? count_t'(1) : tick(zqcs_cycles);
      zqcl_cycles <= (mnt_now && (mnt.op == MNT_ZQCL)) ? count_t'(1) : tick(zqcl_cycles);
      srx_cycles  <= (mnt_now && (mnt.op == MNT_SRX)) ? count_t'(1) : tick(srx_cycles);
      pdx_cycles  <= (mnt_now && (mnt.op == MNT_PDX)) ? count_t'(1) : tick(pdx_cycles);
      cke_cycles  <= (mnt_now && (mnt.op == MNT_CKE)) ? count_t'(1) : tick(cke_cycles);
      edge_cycles <= edge_now ? count_t'(1) : tick(edge_cycles);
      if (edge_now) begin
        edge_sre <= (mnt.op == MNT_SRE);
      end
      if (mnt_now) begin
        case (mnt.op)
          MNT_CKE: begin
            power    <= 2'd1;
            zq_first <= 1'b1;
          end
          MNT_ZQCL: begin
            zq_init  <= zq_first;
            zq_first <= 1'b0;
          end
          MNT_PDE: power <= 2'd2;
          MNT_SRE: power <= 2'd3;
          MNT_PDX, MNT_SRX: power <= 2'd1;
          default: ;
        endcase
      end
    end
  end

  // Every command of the rank on the bus now, with the given maintenance
  // commands, lies at least nck after the maintenance command counted
  function automatic logic after_mnt(count_t cycles, int unsigned nck, logic mnt_counted);
    return (!act.valid || spaced(cycles, PHASE_MNT, PHASE_ACT, nck)) &&
        (!pre.valid || spaced(cycles, PHASE_MNT, PHASE_PRE, nck)) &&
        (!cas.valid || spaced(cycles, PHASE_MNT, PHASE_CAS, nck)) &&
        (!mnt_counted || spaced(cycles, PHASE_MNT, PHASE_MNT, nck));
  endfunction

  a_trfc :
  assert property (@(posedge clk) disable iff (!rst_n) after_mnt(
      ref_cycles, timing.t_rfc, busy_now
  ))
  else $error("tRFC");

  a_tmod :
  assert property (@(posedge clk) disable iff (!rst_n) after_mnt(mrs_cycles, timing.t_mod, mod_now))
  else $error("tMOD");

  a_tmrd :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_now && (mnt.op == MNT_MRS) |-> spaced(
      mrs_cycles, PHASE_MNT, PHASE_MNT, timing.t_mrd
  ))
  else $error("tMRD");

  a_tzq :
  assert property (@(posedge clk) disable iff (!rst_n) after_mnt(
      zqcs_cycles, timing.t_zqcs, busy_now
  ) && after_mnt(
      zqcl_cycles, zq_init ? timing.t_zqinit : timing.t_zqoper, busy_now
  ))
  else $error("tZQCS, tZQoper or tZQinit");

  a_txs :
  assert property (@(posedge clk) disable iff (!rst_n) after_mnt(srx_cycles, timing.t_xs, busy_now))
  else $error("tXS");

  a_txsdll :
  assert property (@(posedge clk) disable iff (!rst_n) cas.valid && !cas.write |-> spaced(
      srx_cycles, PHASE_MNT, PHASE_CAS, timing.t_xsdll
  ))
  else $error("tXSDLL");

  a_txp :
  assert property (@(posedge clk) disable iff (!rst_n) after_mnt(pdx_cycles, timing.t_xp, busy_now))
  else $error("tXP");

  a_txpr :
  assert property (@(posedge clk) disable iff (!rst_n) after_mnt(
      cke_cycles, timing.t_xpr, busy_now
  ))
  else $error("tXPR");

  a_tcke :
  assert property (@(posedge clk) disable iff (!rst_n)
      mnt_now && (mnt.op inside {MNT_PDE, MNT_PDX, MNT_SRE, MNT_SRX}) |-> spaced(
      edge_cycles, PHASE_MNT, PHASE_MNT, edge_sre ? timing.t_ckesr : timing.t_cke
  ))
  else $error("tCKE or tCKESR");

  a_pde_cas :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_now && (mnt.op == MNT_PDE) |-> spaced(
      any_rd_cycles, PHASE_CAS, PHASE_MNT, timing.cl + timing.al + 5
  ) && spaced(
      any_wr_cycles, PHASE_CAS, PHASE_MNT, wl_burst + timing.t_wr
  ))
  else $error("power-down entry after a CAS");

  a_mnt_closed :
  assert property (@(posedge clk) disable iff (!rst_n) idle_now |-> (bank_open == '0))
  else $error("MRS, ZQ calibration or SRE with a bank open");

  for (genvar b = 0; b < BANKS; b++) begin : g_mnt
    a_mnt_trp :
    assert property (@(posedge clk) disable iff (!rst_n) idle_now |-> spaced(
        act_cycles[b], PHASE_ACT, PHASE_MNT, timing.t_rc
    ) && (closed_by_ap[b] ? spaced(
        ap_cycles[b],
        PHASE_CAS,
        PHASE_MNT,
        (ap_write[b] ? wl_burst + timing.t_wr : timing.al + timing.t_rtp) + timing.t_rp
    ) && spaced(
        act_cycles[b], PHASE_ACT, PHASE_MNT, timing.t_ras + timing.t_rp
    ) : spaced(
        pre_cycles[b], PHASE_PRE, PHASE_MNT, timing.t_rp
    )))
    else $error("MRS, ZQ calibration or SRE before tRP or tRC");
  end

  a_power :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!(act.valid || pre.valid || cas.valid || busy_now) || (power == 2'd1)) &&
      (!(mnt_now && (mnt.op == MNT_PDX)) || (power == 2'd2)) &&
      (!(mnt_now && (mnt.op == MNT_SRX)) || (power == 2'd3)))
  else $error("command in the wrong power state");

  // ==========================================================================
  // Age cap
  // ==========================================================================
  logic [ENTRIES-1:0][15:0] wait_cycles;
  logic [       15:0]       age_cap;

  function automatic int unsigned larger(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  function automatic int unsigned ceil4(int unsigned nck);
    return (nck + 3) / 4;
  endfunction

  // Row change, bus turn, access slot, batch, self-refresh exit and
  // maintenance terms. The floors 13, 11, 14 and 8 nCK are the spacing of
  // the pick pipeline.
  always_comb begin
    int unsigned close;
    int unsigned row;
    int unsigned turn;
    int unsigned slot;
    int unsigned batch;
    int unsigned exit_time;
    int unsigned sched_part;
    int unsigned mnt;
    int unsigned mnt_count;
    close =
        larger(larger(timing.t_ras, wl_burst + timing.t_wr), larger(timing.al + timing.t_rtp, 13));
    row = ceil4(close + larger(timing.t_rp, 11) + larger(timing.t_rcd, 14) + timing.t_faw);
    turn =
        ceil4(larger(timing.t_rtw, 8) + larger(wl_burst + timing.t_wtr_l, 8) + 2 * timing.t_rtrs);
    batch = sched.rank_batch * larger(ceil4(timing.t_ccd_l), 3);
    slot = 2 * row + turn + RESULT_LAT + batch + 4;
    exit_time = ceil4(larger(timing.t_xs, timing.t_xsdll));
    sched_part = sched.age_thresh + 3 * ENTRIES * slot + exit_time;
    mnt = ceil4(
        larger(larger(timing.t_rfc, timing.t_zqcs), larger(timing.t_zqoper, timing.t_mod))) + row;
    mnt_count = 2 + sched_part / (timing.t_refi / 4);
    age_cap = 16'(sched_part + mnt_count * mnt);
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_age
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wait_cycles[e] <= '0;
      end else if (insert_valid && (insert_idx == ENTRY_W'(e))) begin
        wait_cycles[e] <= '0;
      end else if (queued[e] && !blocked && (wait_cycles[e] != '1)) begin
        wait_cycles[e] <= wait_cycles[e] + 16'd1;
      end
    end

    a_age_cap :
    assert property (@(posedge clk) disable iff (!rst_n || !CHECK_AGE) queued[e] |->
        wait_cycles[e] <= age_cap)
    else $error("entry %0d waited past the age cap", e);
  end

endmodule
