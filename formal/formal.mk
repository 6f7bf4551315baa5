# ============================================================================
# formal.mk : every formal proof, one make job a task
# ============================================================================
ROOT      ?= .
BUILD_DIR ?= $(ROOT)/build/formal

# ----------------------------------------------------------------------------
# Tasks
# ----------------------------------------------------------------------------
# The bounded timing tasks come first, so that make -j starts the longest
# ones ahead of the coding tasks. The induction tasks take about two
# minutes each.
TIMING_TASKS := timing_bmc timing_bg_bmc timing_rank_bmc timing_kind timing_bg_kind \
                timing_rank_kind timing_short_kind age_inv maint_kind maint_rank_kind \
                maint_unit_kind
CODING_TASKS := $(foreach mode,secded byteinv wordinv raw,$(mode)_rdbi $(mode)_nordbi)
PROVE_TASKS  := age_pdr age_small_pdr age_kind age_small_kind maint_cover maint_unit_rank_kind maint_unit_cover

TIMING_RUNS := $(addprefix sched.,$(TIMING_TASKS))
PROVE_RUNS  := $(addprefix sched.,$(PROVE_TASKS))
CODING_RUNS := $(addprefix coding.,$(CODING_TASKS))

.PHONY: formal formal-prove $(TIMING_RUNS) $(PROVE_RUNS) $(CODING_RUNS) sched-sim maint-sim \
        maint-unit-sim age-short-sim

formal: $(TIMING_RUNS) $(CODING_RUNS) sched-sim maint-sim maint-unit-sim age-short-sim

formal-prove: $(PROVE_RUNS)

# ----------------------------------------------------------------------------
# One SymbiYosys task
# ----------------------------------------------------------------------------
# Each task gets its own work directory (-d), because parallel sby runs under
# one --prefix share a status database and race on removing it. sby writes
# PASS to the status file only for a proof or a bounded check that finished
# without a counterexample. FAIL, UNKNOWN, TIMEOUT and ERROR, and a
# missing status file, all fail the task.
define run_sby
	@mkdir -p $(BUILD_DIR)
	@rm -rf $(BUILD_DIR)/$(1)_$(3)
	@echo "formal: $(1) $(3) started"
	@cd $(ROOT)/formal/$(2) && sby -f -d $(abspath $(BUILD_DIR))/$(1)_$(3) $(4) $(3) \
	  > $(abspath $(BUILD_DIR))/$(1)_$(3).log 2>&1 || true
	@grep -q '^PASS' $(BUILD_DIR)/$(1)_$(3)/status 2>/dev/null || \
	  { echo "formal: $(1) $(3) FAILED ($$(cat $(BUILD_DIR)/$(1)_$(3)/status 2>/dev/null || \
	    echo no status)), see $(BUILD_DIR)/$(1)_$(3).log"; exit 1; }
	@echo "formal: $(1) $(3) passed, $$(grep -o 'Elapsed clock time.*' \
	  $(BUILD_DIR)/$(1)_$(3)/logfile.txt | head -n 1)"
endef

$(TIMING_RUNS) $(PROVE_RUNS): sched.%:
	$(call run_sby,sched,sched,$*,tdmc_sched.sby)

$(CODING_RUNS): coding.%:
	$(call run_sby,coding,datapath,$*,tdmc_coding.sby)

# ----------------------------------------------------------------------------
# Scheduler properties as concurrent SVA
# ----------------------------------------------------------------------------
sched-sim:
	$(MAKE) --no-print-directory -f $(ROOT)/formal/sched/formal.mk ROOT=$(ROOT) \
	  BUILD_DIR=$(BUILD_DIR) formal-sim

# Every maintenance and power command at random maintenance timings, from
# the driver and from the refresh and initialization units
maint-sim:
	$(MAKE) --no-print-directory -f $(ROOT)/formal/sched/formal.mk ROOT=$(ROOT) \
	  BUILD_DIR=$(BUILD_DIR)/maint SIM_PARAMS=-GMAINT=1 formal-sim

maint-unit-sim:
	$(MAKE) --no-print-directory -f $(ROOT)/formal/sched/formal.mk ROOT=$(ROOT) \
	  BUILD_DIR=$(BUILD_DIR)/maint_unit SIM_PARAMS=-GMAINT=2 formal-sim

# The age cap at the shortest timings (profile 3) and AGE_THRESH 1
age-short-sim:
	$(MAKE) --no-print-directory -f $(ROOT)/formal/sched/formal.mk ROOT=$(ROOT) \
	  BUILD_DIR=$(BUILD_DIR)/age_short \
	  SIM_PARAMS="-GPROFILE=3 -GAGE_THRESH=1" formal-sim

# ----------------------------------------------------------------------------
# Completion and order
# ----------------------------------------------------------------------------
include $(ROOT)/formal/complete/formal.mk
