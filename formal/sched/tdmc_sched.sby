# ============================================================================
# tdmc_sched.sby : scheduler and timing engine proofs
# ============================================================================
[tasks]
timing_bmc       timing bmc   one_bg
timing_bg_bmc    timing bmc   two_bg
timing_rank_bmc  timing bmc   two_rank
timing_bg_cover    cover_bg cover
timing_rank_cover  cover_rank cover
age_pdr          age pdr
age_small_pdr    age_small pdr
age_kind         age_k age_kind kind
age_small_kind   age_small_k age_kind kind
age_inv          age_inv kind
timing_kind      timing_kind kind
timing_bg_kind   timing_bg_kind kind
timing_rank_kind timing_rank_kind kind
timing_short_kind timing_short_kind kind
maint_kind       maint_kind kind
maint_rank_kind  maint_rank_kind kind
maint_cover      maint_cover cover
maint_unit_kind  maint_unit_kind kind
maint_unit_cover maint_unit_cover cover
maint_unit_rank_kind maint_unit_rank_kind kind

[options]
pdr:  mode prove
bmc:  mode bmc
kind: mode prove
age_inv: depth 6
timing_kind: depth 4
timing_bg_kind: depth 4
timing_rank_kind: depth 4
timing_short_kind: depth 4
maint_kind: depth 4
maint_rank_kind: depth 4
maint_unit_kind: depth 4
maint_unit_rank_kind: depth 4
age_kind: depth 50
cover: mode cover
cover: depth 20
maint_cover: depth 20
maint_unit_cover: depth 40
timing_bmc: depth 32
timing_bg_bmc: depth 20
timing_rank_bmc: depth 20
age_pdr: timeout 3600
age_small_pdr: timeout 3600
age_kind: timeout 3600

[engines]
pdr:  abc pdr
bmc:  smtbmc yices
kind: smtbmc yices
cover: smtbmc yices

[script]
one_bg:   read_slang -D FORMAL -D PROVE_TIMING tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_sched_formal.sv --top tdmc_sched_formal
timing_kind: read_slang -D FORMAL -D PROVE_TIMING_KIND tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_sched_formal.sv --top tdmc_sched_formal
timing_short_kind: read_slang -D FORMAL -D PROVE_TIMING_KIND tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_sched_formal.sv --top tdmc_sched_formal -G PROFILE=3
two_bg:   read_slang -D FORMAL -D PROVE_TIMING tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_sched_formal.sv --top tdmc_sched_formal -G LAYOUT=1 -G BANKS=5 -G PROFILE=2
timing_bg_kind: read_slang -D FORMAL -D PROVE_TIMING_KIND tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_sched_formal.sv --top tdmc_sched_formal -G LAYOUT=1 -G BANKS=5 -G PROFILE=2
two_rank: read_slang -D FORMAL -D PROVE_TIMING tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_sched_formal.sv --top tdmc_sched_formal -G LAYOUT=2 -G RANKS=2 -G BANKS=1 -G PROFILE=2
timing_rank_kind: read_slang -D FORMAL -D PROVE_TIMING_KIND tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_sched_formal.sv --top tdmc_sched_formal -G LAYOUT=2 -G RANKS=2 -G BANKS=1 -G PROFILE=2
cover_bg:   read_slang -D FORMAL -D COVER_TIMING tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_sched_formal.sv --top tdmc_sched_formal -G LAYOUT=1 -G BANKS=5 -G PROFILE=2
cover_rank: read_slang -D FORMAL -D COVER_TIMING tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_sched_formal.sv --top tdmc_sched_formal -G LAYOUT=2 -G RANKS=2 -G BANKS=1 -G PROFILE=2
age:      read_slang -D FORMAL -D PROVE_AGE tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_sched_formal.sv --top tdmc_sched_formal -G RESULT_LAT=6 -G MNT_GAP=390 -G PROFILE=3 -G AGE_THRESH=1 -G RANK_BATCH=4 -G SCHED_PHASE=8 -G ROW_IDLE=4 -G ROW_RUN=4 -G PAGE_IDLE=4
age_k:    read_slang -D FORMAL -D PROVE_AGE -D AGE_INVARIANTS tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_sched_formal.sv --top tdmc_sched_formal -G RESULT_LAT=6 -G MNT_GAP=390 -G PROFILE=3 -G AGE_THRESH=1 -G RANK_BATCH=4 -G SCHED_PHASE=8 -G ROW_IDLE=4 -G ROW_RUN=4 -G PAGE_IDLE=4 -G HEAD_CAP=40
age_inv:  read_slang -D FORMAL -D PROVE_AGE_INV tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_sched_formal.sv --top tdmc_sched_formal -G RESULT_LAT=6 -G MNT_GAP=278
age_small: read_slang -D FORMAL -D PROVE_AGE tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_sched_formal.sv --top tdmc_sched_formal -G ENTRIES=2 -G RESULT_LAT=6 -G MNT_GAP=390 -G PROFILE=3 -G AGE_THRESH=1 -G RANK_BATCH=4 -G SCHED_PHASE=8 -G ROW_IDLE=4 -G ROW_RUN=4 -G PAGE_IDLE=4
age_small_k: read_slang -D FORMAL -D PROVE_AGE -D AGE_INVARIANTS tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_sched_formal.sv --top tdmc_sched_formal -G ENTRIES=2 -G RESULT_LAT=6 -G MNT_GAP=390 -G PROFILE=3 -G AGE_THRESH=1 -G RANK_BATCH=4 -G SCHED_PHASE=8 -G ROW_IDLE=4 -G ROW_RUN=4 -G PAGE_IDLE=4 -G HEAD_CAP=40
maint_kind: read_slang -D FORMAL -D PROVE_TIMING_KIND -D PROVE_MAINT tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_sched_formal.sv --top tdmc_sched_formal -G MAINT=1
maint_rank_kind: read_slang -D FORMAL -D PROVE_TIMING_KIND -D PROVE_MAINT tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_sched_formal.sv --top tdmc_sched_formal -G LAYOUT=2 -G RANKS=2 -G BANKS=1 -G PROFILE=2 -G MAINT=1
maint_cover: read_slang -D FORMAL -D COVER_MAINT tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_sched_formal.sv --top tdmc_sched_formal -G MAINT=1
maint_unit_kind: read_slang -D FORMAL -D PROVE_TIMING_KIND -D PROVE_MAINT tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_refresh_zq.sv tdmc_refresh_rank.sv tdmc_refresh.sv tdmc_init_seq.sv tdmc_dbi_switch.sv tdmc_phy_hs.sv tdmc_init.sv tdmc_sched_formal.sv --top tdmc_sched_formal -G MAINT=2
maint_unit_rank_kind: read_slang -D FORMAL -D PROVE_TIMING_KIND -D PROVE_MAINT tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_refresh_zq.sv tdmc_refresh_rank.sv tdmc_refresh.sv tdmc_init_seq.sv tdmc_dbi_switch.sv tdmc_phy_hs.sv tdmc_init.sv tdmc_sched_formal.sv --top tdmc_sched_formal -G LAYOUT=2 -G RANKS=2 -G BANKS=1 -G PROFILE=2 -G MAINT=2
maint_unit_cover: read_slang -D FORMAL -D COVER_SOURCES tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_refresh_zq.sv tdmc_refresh_rank.sv tdmc_refresh.sv tdmc_init_seq.sv tdmc_dbi_switch.sv tdmc_phy_hs.sv tdmc_init.sv tdmc_sched_formal.sv --top tdmc_sched_formal -G MAINT=2
prep -top tdmc_sched_formal

[files]
../../rtl/tdmc_pkg.sv
../../rtl/tdmc_cfg_if.sv
../../rtl/tdmc_queue_if.sv
../../rtl/tdmc_bank_if.sv
../../rtl/tdmc_cmd_if.sv
../../rtl/tdmc_maint_if.sv
../../rtl/tdmc_rd_result_if.sv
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
../../rtl/tdmc_refresh_zq.sv
../../rtl/tdmc_refresh_rank.sv
../../rtl/tdmc_refresh.sv
../../rtl/tdmc_init_seq.sv
../../rtl/tdmc_dbi_switch.sv
../../rtl/tdmc_phy_hs.sv
../../rtl/tdmc_init.sv
tdmc_sched_formal.sv
