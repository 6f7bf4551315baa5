# ============================================================================
# formal.mk : completion, order and data proof tasks
# ============================================================================
# The proof of the requirement is split by unit: the port front end
# (formal/port), admission (formal/admit), the write buffer and the data
# path (formal/dpath), and the chain and scheduler entries (formal/queue). The whole-path harness in this
# folder is kept for its directed round trip.
# The four data path tasks take about ten minutes together, two solvers
# each, which is more than CI has left, so they run outside CI with the
# port's product-size tasks and admission. The port's order and bounded
# response tasks at the reduced sizes take up to six minutes each and run in
# CI, and its read data task, about eight minutes, does not.
COMPLETE_CI_TASKS    := dpath.wbuf_kind queue.chain_kind queue.entry_kind port.port_wr_small_kind \
                        port.port_b_chain_small_kind port.port_b_small_kind port.port_rd_small_kind \
                        port.port_rd_live_kind port.port_rd_live_cover port.port_wr_live_kind \
                        port.port_wr_live_cover
COMPLETE_PROVE_TASKS := dpath.dpath_p0_kind dpath.dpath_p1_kind dpath.dpath_p2_kind \
                        dpath.dpath_p3_kind port.port_order_bmc port.port_data_bmc \
                        port.port_b_chain_kind port.port_b_kind port.port_rd_data_small_kind \
                        port.port_wr_kind port.port_rd_live4_kind port.port_wr_live4_kind \
                        admit.admit_kind complete.complete_bmc \
                        complete.complete_directed_bmc complete.complete_cover

.PHONY: $(COMPLETE_CI_TASKS) $(COMPLETE_PROVE_TASKS)

formal: $(COMPLETE_CI_TASKS)

formal-prove: $(COMPLETE_PROVE_TASKS)

$(filter admit.%,$(COMPLETE_CI_TASKS) $(COMPLETE_PROVE_TASKS)): admit.%:
	$(call run_sby,admit,admit,$*,tdmc_admit.sby)

$(filter complete.%,$(COMPLETE_CI_TASKS) $(COMPLETE_PROVE_TASKS)): complete.%:
	$(call run_sby,complete,complete,$*,tdmc_complete.sby)

PORT_WR_TASKS := $(filter port.port_wr_% port.port_b_%,$(COMPLETE_CI_TASKS) $(COMPLETE_PROVE_TASKS))

$(PORT_WR_TASKS): port.%:
	$(call run_sby,port,port,$*,tdmc_port_wr.sby)

$(filter-out $(PORT_WR_TASKS),$(filter port.%,$(COMPLETE_CI_TASKS) $(COMPLETE_PROVE_TASKS))): port.%:
	$(call run_sby,port,port,$*,tdmc_port.sby)

$(filter queue.%,$(COMPLETE_CI_TASKS) $(COMPLETE_PROVE_TASKS)): queue.%:
	$(call run_sby,queue,queue,$*,tdmc_queue.sby)

$(filter dpath.wbuf_%,$(COMPLETE_CI_TASKS) $(COMPLETE_PROVE_TASKS)): dpath.wbuf_%:
	$(call run_sby,dpath,dpath,wbuf_$*,tdmc_wbuf.sby)

$(filter dpath.dpath_%,$(COMPLETE_CI_TASKS) $(COMPLETE_PROVE_TASKS)): dpath.dpath_%:
	$(call run_sby,dpath,dpath,dpath_$*,tdmc_dpath.sby)
