# ============================================================================
# formal.mk : completion and order proof tasks
# ============================================================================
COMPLETE_CI_TASKS    :=
COMPLETE_PROVE_TASKS := complete_bmc complete_directed_bmc complete_cover

COMPLETE_CI_RUNS    := $(addprefix complete.,$(COMPLETE_CI_TASKS))
COMPLETE_PROVE_RUNS := $(addprefix complete.,$(COMPLETE_PROVE_TASKS))

.PHONY: $(COMPLETE_CI_RUNS) $(COMPLETE_PROVE_RUNS)

formal: $(COMPLETE_CI_RUNS)

formal-prove: $(COMPLETE_PROVE_RUNS)

$(COMPLETE_CI_RUNS) $(COMPLETE_PROVE_RUNS): complete.%:
	$(call run_sby,complete,complete,$*,tdmc_complete.sby)
