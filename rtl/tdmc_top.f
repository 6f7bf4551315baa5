rtl/tdmc_pkg.sv
rtl/tdmc_csr_pkg.sv
rtl/tdmc_admit_if.sv
rtl/tdmc_bank_if.sv
rtl/tdmc_cfg_if.sv
rtl/tdmc_cmd_if.sv
rtl/tdmc_line_req_if.sv
rtl/tdmc_maint_if.sv
rtl/tdmc_queue_if.sv
rtl/tdmc_rd_result_if.sv
rtl/tdmc_wdata_if.sv
rtl/tdmc_addr_map.sv
rtl/tdmc_admit.sv
rtl/tdmc_admit_arb.sv
rtl/tdmc_admit_quota.sv
rtl/tdmc_age_matrix.sv
rtl/tdmc_apb_slave.sv
rtl/tdmc_cas_delay.sv
rtl/tdmc_csr.sv
rtl/tdmc_csr_bridge.sv
rtl/tdmc_csr_decode.sv
rtl/tdmc_csr_regs.sv
rtl/tdmc_dbi_rd.sv
rtl/tdmc_dbi_switch.sv
rtl/tdmc_dbi_wr.sv
rtl/tdmc_dec_byteinv.sv
rtl/tdmc_dec_correct.sv
rtl/tdmc_dec_secded.sv
rtl/tdmc_dec_syndrome.sv
rtl/tdmc_dec_wordinv.sv
rtl/tdmc_dfi.sv
rtl/tdmc_enc_apply.sv
rtl/tdmc_enc_byteinv.sv
rtl/tdmc_enc_check.sv
rtl/tdmc_enc_sec.sv
rtl/tdmc_enc_secded.sv
rtl/tdmc_enc_wordinv.sv
rtl/tdmc_errmgr.sv
rtl/tdmc_hazard.sv
rtl/tdmc_init.sv
rtl/tdmc_init_seq.sv
rtl/tdmc_map_decode.sv
rtl/tdmc_phase_align.sv
rtl/tdmc_phy_hs.sv
rtl/tdmc_popcount.sv
rtl/tdmc_port.sv
rtl/tdmc_port_bresp.sv
rtl/tdmc_port_burst.sv
rtl/tdmc_port_excl.sv
rtl/tdmc_port_rd.sv
rtl/tdmc_port_rob.sv
rtl/tdmc_port_step.sv
rtl/tdmc_port_wbuf.sv
rtl/tdmc_port_wr.sv
rtl/tdmc_profiler.sv
rtl/tdmc_qos_bucket.sv
rtl/tdmc_ram_1r1w.sv
rtl/tdmc_refresh.sv
rtl/tdmc_refresh_zq.sv
rtl/tdmc_refresh_rank.sv
rtl/tdmc_region_lut.sv
rtl/tdmc_rpath.sv
rtl/tdmc_rpath_capture.sv
rtl/tdmc_sched.sv
rtl/tdmc_sched_entry.sv
rtl/tdmc_sched_maint.sv
rtl/tdmc_sched_mode.sv
rtl/tdmc_sched_owner.sv
rtl/tdmc_sched_rows.sv
rtl/tdmc_sched_pick.sv
rtl/tdmc_scrub.sv
rtl/tdmc_sync2.sv
rtl/tdmc_timing.sv
rtl/tdmc_timing_bank.sv
rtl/tdmc_timing_conv.sv
rtl/tdmc_timing_rank.sv
rtl/tdmc_wpath.sv
rtl/tdmc_top.sv
