// ============================================================================
// tdmc_chk_pkg.sv : progress bound shared by the port checkers
// ============================================================================
package tdmc_chk_pkg;
  import tdmc_pkg::*;

  localparam int unsigned RDLAT_MAX = 64;
  localparam int unsigned READ_STAGES = 16;

  typedef logic [31:0] wait_t;

  typedef struct packed {
    wait_t limit;
    logic  bounded;
  } step_bound_t;

  function automatic wait_t larger(wait_t a, wait_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic wait_t ceil4(wait_t nck);
    return (nck + wait_t'(3)) >> 2;
  endfunction

  // The checkers are not synthesized, so they divide
  function automatic wait_t ceil_div(wait_t a, wait_t b);
    return (a + b - wait_t'(1)) / b;
  endfunction

  // ==========================================================================
  // Step bound
  // ==========================================================================
  // A step is the wait of one transaction of a port between two events that
  // its answer needs. Without controller updates the longest step, in clk
  // cycles with an nCK value n entering as ceil(n/4), is the sum of the
  // terms below, each bounded by the rule named.
  //
  //   TOKEN   ceil(512 / RATE_MAX)       Maximum-rate bucket: a line costs
  //                                      one line of tokens, a partial two
  //   TURN    ceil(256 x BURST /         Guaranteed bucket: once full, the
  //           RATE_GUAR) + NUM_PORTS + 1 port is passed over only for groups
  //                                      1 and 2, which take turns
  //   CAP     AGE_THRESH + 3 x ENTRIES   Age cap: the stream's oldest entry
  //           x S + X + N x M            frees its quota, or the waiting
  //                                      transaction's own entry issues
  //   BLOCK   N x LEAD                   Refresh and ZQ: the blocks ahead of
  //                                      the N closing commands, which the
  //                                      cap does not count
  //   MASTER  RANKS x (POSTPONE_MAX + P) PHY handshakes: preparation of one
  //           x (ceil(tRFC/4) + 2) + A   mastership, its longest hold of
  //           + P x T_REFI/4 + X         P = PHYMSTR_MAX and the exit, and
  //           + 2 x RANKS x (M + LEAD)   the two REFs a rank may then owe
  //   SWITCH  ceil(tRP/4) + 2 x RANKS x  DBI switch: admission held over its
  //           ceil(tMOD/4) + 8           precharge and MR writes (its drain
  //                                      is within CAP)
  //
  // A, S, X, M and LEAD are those of the age cap and the refresh lead, with
  // the merge latency R taken as ceil((TRDDATA_EN + RD_DBI_ADD + 64) / 4) +
  // 16 (a tphy_rdlat of up to 64 nCK and the read path stages) and T_RTW
  // with the read DBI adder. N is that of the age cap plus, with ZQ_EN,
  // RANKS x (W / Z + 2) ZQCS, Z = ZQ_INTERVAL x 1024. MASTER counts when
  // PHYMSTR_EN is set.
  //
  // With CTRLUPD_EN and ZQ_EN every ZQCS is followed by an update, which
  // holds every command for at most U = MAX' + 19 cycles (its 3-cycle lead
  // and the acknowledge fall of 16) and leaves at most ceil(U / (T_REFI/4))
  // + 1 REFs of each rank to go back to back, each M + LEAD. A rank has at
  // most L / Z + 2 ZQCS in L cycles. While the updates of every rank fill at
  // most half of Z, a step of L cycles gives at least half of them to the
  // terms above, so the longest step is twice their sum plus the four
  // updates of the ZQCS that may be owed at its start. Updates that fill
  // more than half of Z can follow one another with almost no command
  // between them, which the specification allows, and the step is then
  // unbounded.
  //
  // The step is unbounded as well while RATE_MAX, BURST, RATE_GUAR or
  // RANK_BATCH is 0. The limit leaves out class-3 heads of other ports,
  // which go first at any rate, a PHY update's hold, which only the PHY
  // bounds, and a second PHY mastership before the transaction moves again.
  function automatic step_bound_t step_bound(cfg_t cfg, int unsigned port_index,
                                             int unsigned entries);
    port_qos_cfg_t qos;
    step_bound_t   result;
    wait_t         write_end;
    wait_t         close;
    wait_t         row;
    wait_t         turn;
    wait_t         merge;
    wait_t         batch;
    wait_t         slot;
    wait_t         exit_time;
    wait_t         sched_part;
    wait_t         mnt;
    wait_t         interval;
    wait_t         ranks;
    wait_t         zq_period;
    wait_t         mnt_count;
    wait_t         cap;
    wait_t         lead;
    wait_t         postpone;
    wait_t         mstr_max;
    wait_t         master;
    wait_t         switch_time;
    wait_t         token;
    wait_t         guar_turn;
    wait_t         base;
    wait_t         update;
    wait_t         update_fill;
    logic          rates_set;
    logic          update_on;

    qos = cfg.port_qos[port_index];

    // Age cap
    write_end = wait_t'(cfg.timing.al) + wait_t'(cfg.timing.cwl) + wait_t'(4);
    close = larger(
        larger(
            wait_t'(cfg.timing.t_ras), write_end + wait_t'(cfg.timing.t_wr)
        ),
        larger(
            wait_t'(cfg.timing.al) + wait_t'(cfg.timing.t_rtp), wait_t'(13))
    );
    row = ceil4(
        close + larger(
            wait_t'(cfg.timing.t_rp), wait_t'(11)
        ) + larger(
            wait_t'(cfg.timing.t_rcd), wait_t'(14)) + wait_t'(cfg.timing.t_faw)
    );
    turn = ceil4(
        larger(
            wait_t'(cfg.timing.t_rtw) + wait_t'(cfg.timing.rd_dbi_add), wait_t'(8)
        ) + larger(
            write_end + wait_t'(cfg.timing.t_wtr_l), wait_t'(8)) + wait_t'(2 * cfg.timing.t_rtrs)
    );
    merge = ceil4(wait_t'(cfg.dfi.trddata_en) + wait_t'(cfg.timing.rd_dbi_add) +
                  wait_t'(RDLAT_MAX)) + wait_t'(READ_STAGES);
    batch = wait_t'(cfg.sched.rank_batch) * larger(ceil4(wait_t'(cfg.timing.t_ccd_l)), wait_t'(3));
    slot = (row << 1) + turn + merge + batch + wait_t'(4);
    exit_time = ceil4(larger(wait_t'(cfg.timing.t_xs), wait_t'(cfg.timing.t_xsdll)));
    sched_part = wait_t'(cfg.sched.age_thresh) + wait_t'(3 * entries) * slot + exit_time;
    mnt = ceil4(
        larger(
            larger(
                wait_t'(cfg.timing.t_rfc), wait_t'(cfg.timing.t_zqcs)
            ),
            larger(
                wait_t'(cfg.timing.t_zqoper), wait_t'(cfg.timing.t_mod)))
    ) + row;
    interval = wait_t'(cfg.timing.t_refi) >> 2;
    ranks = cfg.geom.two_ranks ? wait_t'(2) : wait_t'(1);
    zq_period = larger(wait_t'(cfg.refresh.zq_interval), wait_t'(1)) << 10;
    mnt_count = wait_t'(2) + ((interval != '0) ? sched_part / interval : '0);
    if (cfg.refresh.zq_en) mnt_count = mnt_count + ranks * (sched_part / zq_period + wait_t'(2));
    cap = sched_part + mnt_count * mnt;

    // Block ahead of a refresh or ZQ command
    lead = ((close + wait_t'(cfg.timing.t_rp) + wait_t'(cfg.timing.t_xp) +
             wait_t'(cfg.timing.t_zqcs) + (wait_t'(cfg.timing.t_rfc) << 1)) >> 2) + wait_t'(16);

    // PHY mastership, POSTPONE_MAX of 0 counting as 1 and above 8 as 8
    postpone = larger(wait_t'(cfg.refresh.postpone_max), wait_t'(1));
    if (postpone > wait_t'(8)) postpone = wait_t'(8);
    mstr_max = '0;
    for (int k = 0; k < 4; k++) mstr_max = larger(mstr_max, wait_t'(cfg.dfi.phymstr_max[k]));
    master = cfg.dfi.phymstr_en ?
        ranks * (postpone + mstr_max) * (ceil4(wait_t'(cfg.timing.t_rfc)) + wait_t'(2)) + row +
        mstr_max * interval + exit_time + wait_t'(2) * ranks * (mnt + lead) : '0;

    // DBI switch
    switch_time = ceil4(wait_t'(cfg.timing.t_rp)) + wait_t'(2) * ranks *
        ceil4(larger(wait_t'(cfg.timing.t_mod), wait_t'(cfg.timing.t_mrd))) + wait_t'(8);

    // Admission of one line
    rates_set = (qos.rate_max != '0) && (qos.burst != '0) && (qos.rate_guar != '0) &&
        (cfg.sched.rank_batch != '0);
    token = rates_set ? ceil_div(wait_t'(512), wait_t'(qos.rate_max)) : '0;
    guar_turn = rates_set ? ceil_div(wait_t'(256) * wait_t'(qos.burst), wait_t'(qos.rate_guar)) +
        wait_t'(NUM_PORTS + 1) : '0;

    base = token + guar_turn + cap + mnt_count * lead + master + switch_time;

    // Controller updates, MAX' = max(MAX, MIN, 1)
    update = larger(wait_t'(cfg.dfi.ctrlupd_max),
                    larger(wait_t'(cfg.dfi.ctrlupd_min), wait_t'(1))) + wait_t'(19);
    if (interval != '0)
      update = update + ranks * (ceil_div(update, interval) + wait_t'(1)) * (mnt + lead);
    update_on = cfg.dfi.ctrlupd_en && cfg.refresh.zq_en;
    update_fill = ranks * update;

    result.bounded = rates_set && (!update_on || ((update_fill << 1) <= zq_period));
    result.limit = update_on ? (base + (update_fill << 1)) << 1 : base;
    return result;
  endfunction

endpackage
