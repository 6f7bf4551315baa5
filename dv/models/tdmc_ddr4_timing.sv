// ============================================================================
// tdmc_ddr4_timing.sv : DDR4 timing set for the rank model
// ============================================================================
class tdmc_ddr4_timing;

  // Latencies and constraints in nCK. The rank model takes cl and t_rtw
  // without the read DBI adder and adds rd_dbi_add itself while MR5 A12 is
  // set.
  int cl       = 22;
  int cwl      = 16;
  int al       = 0;
  int t_rcd    = 22;
  int t_rp     = 22;
  int t_ras    = 52;
  int t_rc     = 74;
  int t_rtp    = 12;
  int t_wr     = 24;
  int t_ccd_s  = 4;
  int t_ccd_l  = 8;
  int t_rrd_s  = 4;
  int t_rrd_l  = 8;
  int t_faw    = 34;
  int t_wtr_s  = 4;
  int t_wtr_l  = 12;
  int t_rtw    = 12;
  int t_rtrs   = 2;
  int t_cke    = 8;
  int t_ckesr  = 9;
  int t_xp     = 10;
  int t_mod    = 24;
  int t_mrd    = 8;
  int t_rfc    = 560;
  int t_xs     = 576;
  int t_xsdll  = 1024;
  int t_xpr    = 576;
  int t_zqcs   = 128;
  int t_zqoper = 512;
  int t_zqinit = 1024;
  int t_refi   = 12480;
  int t_cksre  = 16;
  int t_cksrx  = 16;
  int rd_dbi_add = 4;

  // Refreshes that may be postponed, so the longest REF-to-REF gap is
  // (postpone_max + 1) x tREFI
  int postpone_max = 8;

  function new();
  endfunction

  // ==========================================================================
  // DDR4-3200 sets
  // ==========================================================================
  function void set_ddr4_3200(bit gb16 = 0, bit read_dbi = 0);
    cl       = read_dbi ? 26 : 22;
    cwl      = 16;
    al       = 0;
    t_rcd    = 22;
    t_rp     = 22;
    t_ras    = 52;
    t_rc     = 74;
    t_rtp    = 12;
    t_wr     = 24;
    t_ccd_s  = 4;
    t_ccd_l  = 8;
    t_rrd_s  = 4;
    t_rrd_l  = 8;
    t_faw    = 34;
    t_wtr_s  = 4;
    t_wtr_l  = 12;
    t_rtw    = cl + 4 + 2 - cwl;
    t_rtrs   = 2;
    t_cke    = 8;
    t_ckesr  = 9;
    t_xp     = 10;
    t_mod    = 24;
    t_mrd    = 8;
    t_rfc    = gb16 ? 880 : 560;
    t_xs     = t_rfc + 16;
    t_xsdll  = 1024;
    t_xpr    = t_rfc + 16;
    t_zqcs   = 128;
    t_zqoper = 512;
    t_zqinit = 1024;
    t_refi   = 12480;
    t_cksre  = 16;
    t_cksrx  = 16;
    rd_dbi_add = 4;
  endfunction

  // ==========================================================================
  // Conversion from the register image
  // ==========================================================================
  function void set_from_cfg(tdmc_pkg::timing_cfg_t cfg);
    cl       = int'(cfg.cl);
    cwl      = int'(cfg.cwl);
    al       = int'(cfg.al);
    t_rcd    = int'(cfg.t_rcd);
    t_rp     = int'(cfg.t_rp);
    t_ras    = int'(cfg.t_ras);
    t_rc     = int'(cfg.t_rc);
    t_rtp    = int'(cfg.t_rtp);
    t_wr     = int'(cfg.t_wr);
    t_ccd_s  = int'(cfg.t_ccd_s);
    t_ccd_l  = int'(cfg.t_ccd_l);
    t_rrd_s  = int'(cfg.t_rrd_s);
    t_rrd_l  = int'(cfg.t_rrd_l);
    t_faw    = int'(cfg.t_faw);
    t_wtr_s  = int'(cfg.t_wtr_s);
    t_wtr_l  = int'(cfg.t_wtr_l);
    t_rtw    = int'(cfg.t_rtw);
    t_rtrs   = int'(cfg.t_rtrs);
    t_cke    = int'(cfg.t_cke);
    t_ckesr  = int'(cfg.t_ckesr);
    t_xp     = int'(cfg.t_xp);
    t_mod    = int'(cfg.t_mod);
    t_mrd    = int'(cfg.t_mrd);
    t_rfc    = int'(cfg.t_rfc);
    t_xs     = int'(cfg.t_xs);
    t_xsdll  = int'(cfg.t_xsdll);
    t_xpr    = int'(cfg.t_xpr);
    t_zqcs   = int'(cfg.t_zqcs);
    t_zqoper = int'(cfg.t_zqoper);
    t_zqinit = int'(cfg.t_zqinit);
    t_refi   = int'(cfg.t_refi);
    t_cksre  = int'(cfg.t_cksre);
    t_cksrx  = int'(cfg.t_cksrx);
    rd_dbi_add = int'(cfg.rd_dbi_add);
  endfunction

  function tdmc_ddr4_timing copy();
    tdmc_ddr4_timing result = new();
    result.cl           = cl;
    result.cwl          = cwl;
    result.al           = al;
    result.t_rcd        = t_rcd;
    result.t_rp         = t_rp;
    result.t_ras        = t_ras;
    result.t_rc         = t_rc;
    result.t_rtp        = t_rtp;
    result.t_wr         = t_wr;
    result.t_ccd_s      = t_ccd_s;
    result.t_ccd_l      = t_ccd_l;
    result.t_rrd_s      = t_rrd_s;
    result.t_rrd_l      = t_rrd_l;
    result.t_faw        = t_faw;
    result.t_wtr_s      = t_wtr_s;
    result.t_wtr_l      = t_wtr_l;
    result.t_rtw        = t_rtw;
    result.t_rtrs       = t_rtrs;
    result.t_cke        = t_cke;
    result.t_ckesr      = t_ckesr;
    result.t_xp         = t_xp;
    result.t_mod        = t_mod;
    result.t_mrd        = t_mrd;
    result.t_rfc        = t_rfc;
    result.t_xs         = t_xs;
    result.t_xsdll      = t_xsdll;
    result.t_xpr        = t_xpr;
    result.t_zqcs       = t_zqcs;
    result.t_zqoper     = t_zqoper;
    result.t_zqinit     = t_zqinit;
    result.t_refi       = t_refi;
    result.t_cksre      = t_cksre;
    result.t_cksrx      = t_cksrx;
    result.rd_dbi_add   = rd_dbi_add;
    result.postpone_max = postpone_max;
    return result;
  endfunction

  // Read and write latency
  function int rl();
    return al + cl;
  endfunction

  function int wl();
    return al + cwl;
  endfunction

endclass
