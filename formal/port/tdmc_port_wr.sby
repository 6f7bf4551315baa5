# ============================================================================
# tdmc_port_wr.sby : port front end write side proofs
# ============================================================================
[tasks]
port_wr_kind            kind lines read_lines
port_b_chain_kind       kind bresp chain read_bresp
port_b_kind             kind bresp order read_bresp
port_wr_small_kind      kind lines read_lines_small
port_b_chain_small_kind kind bresp chain read_bresp_small
port_b_small_kind       kind bresp order read_bresp_small
port_wr_live_kind       kind live read_live
port_wr_live_cover      cover live read_live
port_wr_live4_kind      kind live read_live4

[options]
kind: mode prove
kind: depth 2
read_live4: timeout 3000
cover: mode cover
cover: depth 24

[engines]
lines: smtbmc yices
live: smtbmc yices
bresp: smtbmc bitwuzla

[script]
# The small tasks run the port at 4 transactions and 8 buffer lines
read_lines: read_slang -D FORMAL tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_port_wr_formal.sv --top tdmc_port_wr_formal
read_bresp: read_slang -D FORMAL -D PORT_WR_B tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_port_wr_formal.sv --top tdmc_port_wr_formal
read_lines_small: read_slang -D FORMAL -G OUTSTANDING=4 -G LINES=8 tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_port_wr_formal.sv --top tdmc_port_wr_formal
read_live: read_slang -D FORMAL -D PORT_WR_B -D PORT_WR_LIVE -G OUTSTANDING=2 -G LINES=4 tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_port_wr_formal.sv --top tdmc_port_wr_formal
read_live4: read_slang -D FORMAL -D PORT_WR_B -D PORT_WR_LIVE -G OUTSTANDING=4 -G LINES=8 tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_port_wr_formal.sv --top tdmc_port_wr_formal
read_bresp_small: read_slang -D FORMAL -D PORT_WR_B -G OUTSTANDING=4 -G LINES=8 tdmc_pkg.sv tdmc_cfg_if.sv tdmc_line_req_if.sv tdmc_wdata_if.sv tdmc_rd_result_if.sv tdmc_ram_1r1w.sv tdmc_port_step.sv tdmc_port_burst.sv tdmc_port_rd.sv tdmc_port_rob.sv tdmc_port_wr.sv tdmc_port_wbuf.sv tdmc_port_bresp.sv tdmc_port_excl.sv tdmc_port.sv tdmc_port_wr_formal.sv --top tdmc_port_wr_formal
prep -top tdmc_port_wr_formal
# The queue memories are proved as flops
memory_map
opt_clean
# port_wr_kind proves the line assertions and invariants, so the B tasks
# assume them. The chain task needs only the free transaction slots.
chain: chformal -assert2assume */a_inv_txn_free
order: chformal -assert2assume */a_w_owed */a_beat_write */a_beat_half */a_beat_strb */a_beat_line */a_beat_free */a_strb_write */a_strb_value */a_no_extra_line */a_line_req
order: chformal -assert2assume */a_inv_txn_room */a_inv_txn_free */a_inv_bq_count */a_inv_cur_active */a_inv_cur */a_inv_cur_idle */a_inv_lq_count */a_inv_win
order: chformal -assert2assume */*.a_inv_bq_entry */*.a_inv_lq_entry */*.a_inv_lq_distinct */*.a_inv_win_line */*.a_inv_win_distinct
order: chformal -assert2assume */*.a_inv_held */*.a_inv_queued */*.a_inv_in_queue */*.a_inv_admitted */*.a_inv_window */*.a_inv_fresh */*.a_inv_unmerged
order: chformal -assert2assume */*.a_inv_admitted_state */*.a_inv_full */*.a_inv_held_state */*.a_inv_open
# port_b_chain_kind proves the per-ID chain of the transaction table, and
# port_b_kind assumes it for the lines and the response of the witness
bresp: select -set chain_rules */a_b_owed */a_inv_open_writes_0 */a_inv_open_writes_1 */a_inv_bid */a_inv_tail_exists */*.a_inv_txn_id */*.a_inv_head */*.a_inv_pred */*.a_inv_succ */*.a_inv_tail */*.a_inv_rank */*.a_inv_tail_rank */*.a_inv_rank_distinct
chain: select -set chain_keep @chain_rules */a_inv_open_count
chain: chformal -assert -remove t:$check t:$assert %u @chain_keep %d
order: chformal -assert2assume @chain_rules
order: chformal -assert -remove */a_inv_open_count

[files]
../../rtl/tdmc_pkg.sv
../../rtl/tdmc_cfg_if.sv
../../rtl/tdmc_line_req_if.sv
../../rtl/tdmc_wdata_if.sv
../../rtl/tdmc_rd_result_if.sv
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
tdmc_port_wr_formal.sv
