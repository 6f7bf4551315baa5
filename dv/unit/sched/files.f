// ============================================================================
// files.f : scheduler unit testbench file list
// ============================================================================
rtl/tdmc_pkg.sv
rtl/tdmc_cfg_if.sv
rtl/tdmc_queue_if.sv
rtl/tdmc_bank_if.sv
rtl/tdmc_cmd_if.sv
rtl/tdmc_maint_if.sv
rtl/tdmc_rd_result_if.sv
rtl/tdmc_timing_conv.sv
rtl/tdmc_timing_bank.sv
rtl/tdmc_timing_rank.sv
rtl/tdmc_timing.sv
rtl/tdmc_sched_entry.sv
rtl/tdmc_age_matrix.sv
rtl/tdmc_sched_mode.sv
rtl/tdmc_sched_maint.sv
rtl/tdmc_sched_owner.sv
rtl/tdmc_sched_rows.sv
rtl/tdmc_sched_pick.sv
rtl/tdmc_sched.sv
rtl/chk/tdmc_timing_chk.sv
rtl/chk/tdmc_sched_chk.sv
rtl/chk/tdmc_sched_age_chk.sv
rtl/chk/tdmc_sched_entry_chk.sv
rtl/chk/tdmc_timing_bind.sv
rtl/chk/tdmc_sched_bind.sv
dv/unit/sched/tdmc_sched_ref_timing.sv
dv/unit/sched/tdmc_sched_tb.sv
