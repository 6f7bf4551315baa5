# ============================================================================
# tdmc_complete.sby : AXI completion, order and data proofs
# ============================================================================
[tasks]
complete_bmc           bmc free
complete_directed_bmc  bmc directed
complete_cover         cover directed
complete_witness       bmc witness

[options]
bmc: mode bmc
complete_bmc: depth 12
complete_directed_bmc: depth 36
complete_witness: depth 36
cover: mode cover
cover: skip 34
cover: depth 42
cover: timeout 1800

[engines]
free: abc bmc3
witness: abc bmc3
complete_directed_bmc: abc bmc3
complete_cover: smtbmc yices

[script]
free:     read_slang -D FORMAL tdmc_pkg.sv tdmc_admit_if.sv tdmc_bank_if.sv tdmc_cfg_if.sv tdmc_cmd_if.sv tdmc_line_req_if.sv tdmc_maint_if.sv tdmc_queue_if.sv tdmc_rd_result_if.sv tdmc_wdata_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_qos_bucket.sv tdmc_admit_arb.sv tdmc_admit_quota.sv tdmc_admit.sv tdmc_map_decode.sv tdmc_region_lut.sv tdmc_hazard.sv tdmc_addr_map.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_cas_delay.sv tdmc_phase_align.sv tdmc_popcount.sv tdmc_enc_secded.sv tdmc_enc_sec.sv tdmc_enc_byteinv.sv tdmc_enc_wordinv.sv tdmc_enc_check.sv tdmc_dbi_wr.sv tdmc_dbi_rd.sv tdmc_enc_apply.sv tdmc_wpath.sv tdmc_dec_secded.sv tdmc_dec_byteinv.sv tdmc_dec_wordinv.sv tdmc_dec_syndrome.sv tdmc_dec_correct.sv tdmc_rpath_capture.sv tdmc_rpath.sv tdmc_complete_formal.sv --top tdmc_complete_formal
directed: read_slang -D FORMAL -D DIRECTED_STIMULUS tdmc_pkg.sv tdmc_admit_if.sv tdmc_bank_if.sv tdmc_cfg_if.sv tdmc_cmd_if.sv tdmc_line_req_if.sv tdmc_maint_if.sv tdmc_queue_if.sv tdmc_rd_result_if.sv tdmc_wdata_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_qos_bucket.sv tdmc_admit_arb.sv tdmc_admit_quota.sv tdmc_admit.sv tdmc_map_decode.sv tdmc_region_lut.sv tdmc_hazard.sv tdmc_addr_map.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_cas_delay.sv tdmc_phase_align.sv tdmc_popcount.sv tdmc_enc_secded.sv tdmc_enc_sec.sv tdmc_enc_byteinv.sv tdmc_enc_wordinv.sv tdmc_enc_check.sv tdmc_dbi_wr.sv tdmc_dbi_rd.sv tdmc_enc_apply.sv tdmc_wpath.sv tdmc_dec_secded.sv tdmc_dec_byteinv.sv tdmc_dec_wordinv.sv tdmc_dec_syndrome.sv tdmc_dec_correct.sv tdmc_rpath_capture.sv tdmc_rpath.sv tdmc_complete_formal.sv --top tdmc_complete_formal
witness:  read_slang -D FORMAL -D DIRECTED_STIMULUS -D WITNESS tdmc_pkg.sv tdmc_admit_if.sv tdmc_bank_if.sv tdmc_cfg_if.sv tdmc_cmd_if.sv tdmc_line_req_if.sv tdmc_maint_if.sv tdmc_queue_if.sv tdmc_rd_result_if.sv tdmc_wdata_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_qos_bucket.sv tdmc_admit_arb.sv tdmc_admit_quota.sv tdmc_admit.sv tdmc_map_decode.sv tdmc_region_lut.sv tdmc_hazard.sv tdmc_addr_map.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_cas_delay.sv tdmc_phase_align.sv tdmc_popcount.sv tdmc_enc_secded.sv tdmc_enc_sec.sv tdmc_enc_byteinv.sv tdmc_enc_wordinv.sv tdmc_enc_check.sv tdmc_dbi_wr.sv tdmc_dbi_rd.sv tdmc_enc_apply.sv tdmc_wpath.sv tdmc_dec_secded.sv tdmc_dec_byteinv.sv tdmc_dec_wordinv.sv tdmc_dec_syndrome.sv tdmc_dec_correct.sv tdmc_rpath_capture.sv tdmc_rpath.sv tdmc_complete_formal.sv --top tdmc_complete_formal
prep -top tdmc_complete_formal

[files]
../../rtl/tdmc_pkg.sv
../../rtl/tdmc_admit_if.sv
../../rtl/tdmc_bank_if.sv
../../rtl/tdmc_cfg_if.sv
../../rtl/tdmc_cmd_if.sv
../../rtl/tdmc_line_req_if.sv
../../rtl/tdmc_maint_if.sv
../../rtl/tdmc_queue_if.sv
../../rtl/tdmc_rd_result_if.sv
../../rtl/tdmc_wdata_if.sv
../../rtl/tdmc_ram_1r1w.sv
../../rtl/tdmc_port_step.sv
../../rtl/tdmc_port_burst.sv
../../rtl/tdmc_port_rd.sv
../../rtl/tdmc_port_rob.sv
../../rtl/tdmc_port_wr.sv
../../rtl/tdmc_port_wbuf.sv
../../rtl/tdmc_port_bresp.sv
../../rtl/tdmc_port_excl.sv
../../rtl/tdmc_port.sv
../../rtl/tdmc_qos_bucket.sv
../../rtl/tdmc_admit_arb.sv
../../rtl/tdmc_admit_quota.sv
../../rtl/tdmc_admit.sv
../../rtl/tdmc_map_decode.sv
../../rtl/tdmc_region_lut.sv
../../rtl/tdmc_hazard.sv
../../rtl/tdmc_addr_map.sv
../../rtl/tdmc_age_matrix.sv
../../rtl/tdmc_sched_entry.sv
../../rtl/tdmc_sched_maint.sv
../../rtl/tdmc_sched_mode.sv
../../rtl/tdmc_sched_owner.sv
../../rtl/tdmc_sched_rows.sv
../../rtl/tdmc_sched_pick.sv
../../rtl/tdmc_sched.sv
../../rtl/tdmc_timing_conv.sv
../../rtl/tdmc_timing_bank.sv
../../rtl/tdmc_timing_rank.sv
../../rtl/tdmc_timing.sv
../../rtl/tdmc_cas_delay.sv
../../rtl/tdmc_phase_align.sv
../../rtl/tdmc_popcount.sv
../../rtl/tdmc_enc_secded.sv
../../rtl/tdmc_enc_sec.sv
../../rtl/tdmc_enc_byteinv.sv
../../rtl/tdmc_enc_wordinv.sv
../../rtl/tdmc_enc_check.sv
../../rtl/tdmc_dbi_wr.sv
../../rtl/tdmc_dbi_rd.sv
../../rtl/tdmc_enc_apply.sv
../../rtl/tdmc_wpath.sv
../../rtl/tdmc_dec_secded.sv
../../rtl/tdmc_dec_byteinv.sv
../../rtl/tdmc_dec_wordinv.sv
../../rtl/tdmc_dec_syndrome.sv
../../rtl/tdmc_dec_correct.sv
../../rtl/tdmc_rpath_capture.sv
../../rtl/tdmc_rpath.sv
tdmc_complete_formal.sv
