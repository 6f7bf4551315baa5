# ============================================================================
# tdmc_queue.sby : same-line chain and queue entry proofs
# ============================================================================
[tasks]
chain_kind   chain kind
chain_cover  chain cover
entry_kind   entry kind
entry_cover  entry cover

[options]
kind: mode prove
chain_kind: depth 4
cover: mode cover
chain_cover: depth 12
entry_cover: depth 30
entry_kind: depth 8

[engines]
smtbmc yices

[script]
chain: read_slang -D FORMAL tdmc_pkg.sv tdmc_cfg_if.sv tdmc_admit_if.sv tdmc_queue_if.sv tdmc_map_decode.sv tdmc_region_lut.sv tdmc_hazard.sv tdmc_addr_map.sv tdmc_chain_formal.sv --top tdmc_chain_formal
chain: prep -top tdmc_chain_formal
entry: read_slang -D FORMAL tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_pick.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_entry_formal.sv --top tdmc_entry_formal
entry: prep -top tdmc_entry_formal

[files]
../../rtl/tdmc_pkg.sv
../../rtl/tdmc_cfg_if.sv
../../rtl/tdmc_admit_if.sv
../../rtl/tdmc_queue_if.sv
../../rtl/tdmc_map_decode.sv
../../rtl/tdmc_region_lut.sv
../../rtl/tdmc_hazard.sv
../../rtl/tdmc_addr_map.sv
../../rtl/tdmc_bank_if.sv
../../rtl/tdmc_cmd_if.sv
../../rtl/tdmc_maint_if.sv
../../rtl/tdmc_rd_result_if.sv
../../rtl/tdmc_age_matrix.sv
../../rtl/tdmc_sched_entry.sv
../../rtl/tdmc_sched_maint.sv
../../rtl/tdmc_sched_mode.sv
../../rtl/tdmc_sched_pick.sv
../../rtl/tdmc_sched_owner.sv
../../rtl/tdmc_sched_rows.sv
../../rtl/tdmc_sched.sv
../../rtl/tdmc_timing_conv.sv
../../rtl/tdmc_timing_bank.sv
../../rtl/tdmc_timing_rank.sv
../../rtl/tdmc_timing.sv
tdmc_chain_formal.sv
tdmc_entry_formal.sv
