rtl/chk/tdmc_chk_pkg.sv
rtl/chk/tdmc_admit_chk.sv
rtl/chk/tdmc_csr_chk.sv
rtl/chk/tdmc_datapath_chk.sv
rtl/chk/tdmc_dbi_switch_chk.sv
rtl/chk/tdmc_dfi_chk.sv
rtl/chk/tdmc_dfi_upd_chk.sv
rtl/chk/tdmc_hazard_chk.sv
rtl/chk/tdmc_init_chk.sv
rtl/chk/tdmc_maint_chk.sv
rtl/chk/tdmc_port_chk.sv
rtl/chk/tdmc_profiler_chk.sv
rtl/chk/tdmc_sched_chk.sv
rtl/chk/tdmc_sched_age_chk.sv
rtl/chk/tdmc_sched_entry_chk.sv
rtl/chk/tdmc_scrub_chk.sv
rtl/chk/tdmc_timing_chk.sv
rtl/chk/tdmc_wpath_chk.sv
rtl/chk/tdmc_coding_chk.sv
rtl/chk/tdmc_axi_order_chk.sv
rtl/chk/tdmc_beat_encode_ref.sv
rtl/chk/tdmc_beat_decode_ref.sv
rtl/chk/tdmc_wpath_data_chk.sv
rtl/chk/tdmc_rpath_data_chk.sv
rtl/chk/tdmc_queue_order_chk.sv
rtl/chk/tdmc_port_hold_chk.sv
rtl/chk/tdmc_port_witness_chk.sv
rtl/chk/tdmc_port_live_chk.sv
rtl/chk/tdmc_admit_bind.sv
rtl/chk/tdmc_csr_bind.sv
rtl/chk/tdmc_datapath_bind.sv
rtl/chk/tdmc_dbi_switch_bind.sv
rtl/chk/tdmc_dfi_bind.sv
rtl/chk/tdmc_hazard_bind.sv
rtl/chk/tdmc_maint_bind.sv
rtl/chk/tdmc_port_bind.sv
rtl/chk/tdmc_profiler_bind.sv
rtl/chk/tdmc_sched_bind.sv
rtl/chk/tdmc_scrub_bind.sv
rtl/chk/tdmc_timing_bind.sv
rtl/chk/tdmc_coding_bind.sv
rtl/chk/tdmc_axi_order_bind.sv
rtl/chk/tdmc_port_witness_bind.sv
rtl/chk/tdmc_port_live_bind.sv
rtl/chk/tdmc_dpath_bind.sv
