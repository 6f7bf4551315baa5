# ============================================================================
# Makefile : lint, elaboration, tests, models, synthesis and layout
# ============================================================================
SHELL       := /bin/bash
BUILD       := build
RTL_F       := rtl/tdmc_top.f
CHK_F       := rtl/tdmc_chk.f
TOP         := tdmc_top
JOBS        ?= 4
export TMPDIR := /tmp

VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys

.PHONY: all lint elab test coverage coverage-report mutants mutants-ci formal formal-prove model regs-check synth pnr clean

all: lint elab test

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each shipped build
# ----------------------------------------------------------------------------
LINT_BUILDS := default asap7 proof
MACRO_MODELS := rtl/tdmc_fakeregfile_model.sv $(wildcard dv/macros/fakeregfile_*.sv)
PROOF_PARAMS := -GENTRIES=8 -GRANKS=1 -GBANKS=2

LINT_JOBS   ?= $(JOBS)
# The dataflow peephole pass of Verilator took 150 of the 190 CPU seconds of a
# lint run with the 48-entry scheduler and adds no warning, so lint leaves it
# out. The rest of the dataflow stage stays, because without it a false
# combinational loop is reported.
LINT_VFLAGS := --lint-only -Wall -fno-dfg-peephole

# Layout wrappers, each as its own top in the macro build
PNR_F       := rtl/tdmc_pnr.f
PNR_TOPS    := $(basename $(notdir $(shell cat $(PNR_F))))

# The 48-entry builds are the longest runs, so make starts them first
LINT_RUNS   := lint-verilator-default lint-verilator-asap7 lint-verilator-proof \
               lint-slang-default lint-slang-asap7 lint-slang-proof lint-slang-chk \
               $(addprefix lint-pnr-,$(filter %_sched,$(PNR_TOPS)) $(filter-out %_sched,$(PNR_TOPS)))
.PHONY: $(LINT_RUNS) lint-pnr

# The runs are independent, so they run side by side with their output kept
# whole per run
lint: regs-check
	@$(MAKE) --no-print-directory -k -j $(LINT_JOBS) --output-sync=target $(LINT_RUNS)
	@echo "lint: clean on builds $(LINT_BUILDS)"

lint-verilator-default:
	$(VERILATOR) $(LINT_VFLAGS) rtl/lint_waivers.vlt -f $(RTL_F) --top-module $(TOP)

lint-verilator-asap7:
	$(VERILATOR) $(LINT_VFLAGS) rtl/lint_waivers.vlt +define+TDMC_ASAP7_MACROS \
	    -f $(RTL_F) $(MACRO_MODELS) --top-module $(TOP)

lint-verilator-proof:
	$(VERILATOR) $(LINT_VFLAGS) rtl/lint_waivers.vlt $(PROOF_PARAMS) \
	    -f $(RTL_F) --top-module $(TOP)

lint-slang-default:
	$(SLANG) -Werror -f $(RTL_F) --top $(TOP)

lint-slang-asap7:
	$(SLANG) -Werror -D TDMC_ASAP7_MACROS -f $(RTL_F) $(MACRO_MODELS) --top $(TOP)

lint-slang-proof:
	$(SLANG) -Werror $(PROOF_PARAMS) -f $(RTL_F) --top $(TOP)

lint-slang-chk:
	$(SLANG) -Werror -f $(RTL_F) -f $(CHK_F) --top $(TOP)

lint-pnr: $(addprefix lint-pnr-,$(PNR_TOPS))

$(addprefix lint-pnr-,$(PNR_TOPS)): lint-pnr-%:
	$(VERILATOR) $(LINT_VFLAGS) rtl/lint_waivers.vlt rtl/tdmc_pnr_waivers.vlt \
	    +define+TDMC_ASAP7_MACROS -f $(RTL_F) -f $(PNR_F) $(MACRO_MODELS) --top-module $*
	$(SLANG) -q -Werror -D TDMC_ASAP7_MACROS -f $(RTL_F) -f $(PNR_F) $(MACRO_MODELS) --top $*

regs-check:
	python3 sw/gen_tdmc_regs.py --check

# ----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: clean"

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# The top-level testbench is built once; a failed build fails every top test
test:
	-$(MAKE) -s -f dv/tb.mk tb TB_JOBS=$(JOBS)
	python3 dv/run_tests.py --jobs $(JOBS) $(if $(filter 1,$(COVERAGE)),--coverage)

# ----------------------------------------------------------------------------
# Coverage: the tests built with coverage, merged and reported per unit
# ----------------------------------------------------------------------------
COV_DIR     := $(BUILD)/cov

coverage:
	$(MAKE) test COVERAGE=1
	$(MAKE) coverage-report

coverage-report:
	@mkdir -p $(COV_DIR)
	@rm -f $(COV_DIR)/merged.dat
	verilator_coverage --write $(COV_DIR)/merged.dat $$(find $(COV_DIR)/dat -name '*.dat' | sort)
	@rm -rf $(COV_DIR)/annotated
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat
	python3 dv/cov/cov_report.py --holes $(COV_DIR)/merged.dat > $(COV_DIR)/report.txt; \
	 status=$$?; sed '/^Missed lines/,/^$$/d' $(COV_DIR)/report.txt; exit $$status

# ----------------------------------------------------------------------------
# Mutants: deliberate test bugs applied to copies under build/mutants
# ----------------------------------------------------------------------------
# A copy runs the coverage build of its unit, the one that make test
# COVERAGE=1 compiles, so with a shared compiler cache only the files that a
# fault changes are compiled again
mutants:
	python3 dv/mutants/run_mutants.py --coverage --jobs $(JOBS)

# Units whose share runs in CI are named in the table header
mutants-ci:
	python3 dv/mutants/run_mutants.py --ci --coverage --jobs $(JOBS)

# ----------------------------------------------------------------------------
# Formal: coding, scheduler timing and queue proofs, the same rules in SVA
# ----------------------------------------------------------------------------
# Timing, queue invariant, coding and SVA simulation; FORMAL_JOBS tasks at once
FORMAL_JOBS ?= 3

formal:
	$(MAKE) --no-print-directory -j $(FORMAL_JOBS) -f formal/formal.mk formal

# Unbounded age-cap proof, outside CI
formal-prove:
	$(MAKE) --no-print-directory -j $(FORMAL_JOBS) -f formal/formal.mk formal-prove

# ----------------------------------------------------------------------------
# Ordering models (outside CI)
# ----------------------------------------------------------------------------
MODELS := tdmc_order_msg tdmc_order_pipe

model:
	@command -v rumur >/dev/null || { echo "rumur missing: apt-get install rumur"; exit 1; }
	@mkdir -p $(BUILD)/model
	@for m in $(MODELS); do \
	  rumur --threads 1 --pack-state off --output $(BUILD)/model/$$m.c model/$$m.m && \
	  gcc -O2 -mcx16 -o $(BUILD)/model/$$m $(BUILD)/model/$$m.c -lpthread && \
	  timeout 300 $(BUILD)/model/$$m || { echo "model $$m: FAILED"; exit 1; }; \
	done
	@echo "model: every model passed"

# ----------------------------------------------------------------------------
# Synthesis and slow-corner timing (outside CI)
# ----------------------------------------------------------------------------
# SYNTH_TOP names a unit to synthesize alone with the same config and SDC
SYNTH_TOP   ?= $(TOP)
SYNTH_WORK  := $(abspath $(BUILD)/synth)
SYNTH_FLOW   = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYNTH_WORK) \
               DESIGN_NAME=$(SYNTH_TOP) NUM_CORES=2

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(SYNTH_FLOW) synth
	$(SYNTH_FLOW) run RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=1_3_sta
	python3 syn/synth_report.py $(SYNTH_WORK) $(SYNTH_TOP)

# ----------------------------------------------------------------------------
# Layout, unit by unit, at the slow and fast corners (outside CI)
# ----------------------------------------------------------------------------
# Each run lays out one flat-port wrapper from rtl/tdmc_pnr.f with the same
# config and SDC. RUN names one run or a list, and runs go one after another.
PNR_RUNS    := timing rpath profiler regs wpath port admit maint sched
RUN         ?= $(PNR_RUNS)
PNR_CORES   ?= 3
PNR_WORK     = $(abspath $(BUILD)/pnr/$*)

PNR_TOP_timing   := tdmc_pnr_timing
PNR_TOP_rpath    := tdmc_pnr_rpath
PNR_TOP_profiler := tdmc_pnr_profiler
PNR_TOP_regs     := tdmc_pnr_regs
PNR_TOP_wpath    := tdmc_pnr_wpath
PNR_TOP_port     := tdmc_pnr_port
PNR_TOP_admit    := tdmc_pnr_admit
PNR_TOP_sched    := tdmc_pnr_sched
PNR_TOP_maint    := tdmc_pnr_maint

# The scheduler is taken at a third of its entries
PNR_PARAMS_sched := ENTRIES 16

# The die must also hold the wrapper pins (about 41 a micron of edge), so
# units with wide line interfaces get a lower utilization than the config's.
# The profiler's 5,570 pins need 26% or less, and at 24% the hold buffers of
# its 1,706 registered outputs crowded the edge rows until detailed placement
# failed in clock tree synthesis. The register run's 5,680 pins did not fit
# the perimeter at 25%. The write path's 11,183 pins fitted on M4 and M5 two
# tracks apart only at 4%, and on that die the clock tree's skew asked for
# over 10,000 hold buffers, past the resizer's limit. Its pins go on M4 to M7
# one track apart instead (22,440 places at 20%), with free tracks beside the
# clock pin (syn/pnr_clock_pins.tcl), whose routing rule is wider.
PNR_UTIL_profiler := 15
PNR_UTIL_regs     := 22
PNR_UTIL_wpath    := 20
PNR_PINS_H_wpath  := M4 M6
PNR_PINS_V_wpath  := M5 M7
PNR_PINS_ARGS_wpath := -min_distance 1 -min_distance_in_tracks
PNR_UTIL_admit    := 30
PNR_UTIL_maint    := 10

# Output paths of the runs with thousands of ports lost up to 38 ps of hold
# slack between global and detailed routing (the maintenance run ended at
# -18.4 ps at the fast corner with 20 ps), so they repair with more margin.
# At 50 ps the maintenance run stopped at the resizer's buffer limit after
# 3,095 hold buffers in clock tree synthesis, and the profiler run failed
# detailed placement after 2,299.
PNR_HOLD_maint    := 30
PNR_HOLD_wpath    := 30

# The setup repair of the port and timing runs stopped at +2.1 and +6.3 ps
# after global routing, and the scheduler's worst path from an input had
# +20.1 ps. The parasitics extracted after detailed routing can take that, so
# these runs repair setup to 20 ps.
PNR_SETUP_port    := 20
PNR_SETUP_timing  := 20
PNR_SETUP_sched   := 20

PNR_FLOW     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_WORK) \
               DESIGN_NAME=$(PNR_TOP_$*) NUM_CORES=$(PNR_CORES) \
               $(if $(PNR_PARAMS_$*),VERILOG_TOP_PARAMS="$(PNR_PARAMS_$*)") \
               $(if $(PNR_UTIL_$*),CORE_UTILIZATION=$(PNR_UTIL_$*)) \
               $(if $(PNR_HOLD_$*),HOLD_SLACK_MARGIN=$(PNR_HOLD_$*)) \
               $(if $(PNR_SETUP_$*),SETUP_SLACK_MARGIN=$(PNR_SETUP_$*)) \
               $(if $(PNR_PINS_H_$*),IO_PLACER_H="$(PNR_PINS_H_$*)" IO_PLACER_V="$(PNR_PINS_V_$*)") \
               $(if $(PNR_PINS_ARGS_$*),PLACE_PINS_ARGS="$(PNR_PINS_ARGS_$*)" \
                   PRE_IO_PLACEMENT_TCL=$(abspath syn/pnr_clock_pins.tcl))

# A run that fails does not stop the others, so the report at the end gives
# every run, and the units of tdmc_top that no run holds when RUN is all runs.
# PNR_JOBS runs go side by side.
PNR_JOBS    ?= 1

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(RUN)) || status=1; \
	python3 syn/pnr_report.py $(if $(filter-out $(RUN),$(PNR_RUNS)),,--top rtl/$(TOP).sv) \
	    $(addprefix $(abspath $(BUILD)/pnr)/,$(RUN)) || status=1; \
	exit $$status

pnr-%:
	@test -n "$(PNR_TOP_$*)" || { echo "pnr: no run $*"; exit 1; }
	@mkdir -p $(PNR_WORK)
	$(PNR_FLOW) finish
	$(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr_sta.tcl) RUN_LOG_NAME_STEM=7_pnr_sta
	python3 syn/pnr_report.py $(PNR_WORK)

# ----------------------------------------------------------------------------
# Gate level (outside CI)
# ----------------------------------------------------------------------------
# The cell functions are checked against the flow's models. The netlist then
# runs test_smoke and test_refresh_ranks in the top-level testbench, the
# second for eight refresh limits of both ranks with the rank model's
# refresh checks. In Icarus it runs the reset check from X in each reset
# order, and the reset from X followed by APB programming, initialization
# and the refresh of both ranks. Yosys's SAT solver then proves that every
# flop mapped with a reset takes its reset value while the reset is held
# (dv/gate/reset_proof.py). Every check always runs, and any failing, a
# missing netlist or tool, or a time-out fails the target. The default is the
# netlist at ENTRIES=16 from the same config, synthesized under build/gate.
# GATE_ENTRIES= (empty) takes the netlist of make synth instead.
GATE_ENTRIES       ?= 16
GATE_TESTS         ?= smoke:1 refresh_ranks:66
GATE_BUILD_TIMEOUT ?= 3600
GATE_SIM_TIMEOUT   ?= 3600

ifeq ($(GATE_ENTRIES),)
GATE_NETLIST       := $(SYNTH_WORK)/results/asap7/$(TOP)/base/1_2_yosys.v
GATE_SIZE          := full size, 48 entries
else
GATE_WORK          := $(abspath $(BUILD)/gate/synth_e$(GATE_ENTRIES))
GATE_NETLIST       := $(GATE_WORK)/results/asap7/$(TOP)/base/1_2_yosys.v
GATE_SIZE          := reduced size, ENTRIES=$(GATE_ENTRIES) of 48
endif

GATE_TB             = $(MAKE) -s -f dv/tb.mk TB_GATE=1 TB_NETLIST=$(GATE_NETLIST) \
                      TB_DIR=$(BUILD)/gate/tb_e$(or $(GATE_ENTRIES),48) TB_JOBS=3
GATE_XCHECK         = $(MAKE) -s -f dv/gate/gate.mk GATE_NETLIST=$(GATE_NETLIST) \
                      GATE_DIR=$(BUILD)/gate/x_e$(or $(GATE_ENTRIES),48)

.PHONY: gate gate-synth

# The flow keeps the reduced netlist up to date with the RTL
gate-synth:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	$(if $(GATE_ENTRIES),$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(GATE_WORK) DESIGN_NAME=$(TOP) \
	    NUM_CORES=2 VERILOG_TOP_PARAMS="ENTRIES $(GATE_ENTRIES)" synth)

gate: gate-synth
	@test -s $(GATE_NETLIST) || { echo "gate: netlist $(GATE_NETLIST) missing"; exit 1; }
	@for tool in $(VERILATOR) iverilog vvp timeout; do \
	   command -v $$tool >/dev/null || { echo "gate: $$tool missing"; exit 1; }; done
	@mkdir -p $(BUILD)/gate
	@echo "gate: netlist $(GATE_NETLIST) at $(GATE_SIZE)"
	@failed=0; \
	 $(GATE_XCHECK) cells-check || failed=1; \
	 if timeout $(GATE_BUILD_TIMEOUT) $(GATE_TB) tb > $(BUILD)/gate/tb_build.log 2>&1; then \
	   for run in $(GATE_TESTS); do \
	     timeout $(GATE_SIM_TIMEOUT) $(GATE_TB) sim TEST=$${run%%:*} SEED=$${run##*:} || failed=1; \
	   done; \
	 else \
	   tail -n 20 $(BUILD)/gate/tb_build.log; \
	   echo "gate: testbench build FAILED or timed out (log $(BUILD)/gate/tb_build.log)"; failed=1; \
	 fi; \
	 timeout $(GATE_SIM_TIMEOUT) $(GATE_XCHECK) xcheck || failed=1; \
	 timeout $(GATE_SIM_TIMEOUT) $(GATE_XCHECK) init-check || failed=1; \
	 timeout $(GATE_SIM_TIMEOUT) $(GATE_XCHECK) reset-proof || failed=1; \
	 if [ $$failed -ne 0 ]; then echo "gate: FAILED at $(GATE_SIZE)"; exit 1; fi; \
	 echo "gate: cell models, tests $(GATE_TESTS), the reset check from X, the initialization and" \
	      "refresh check and the reset proof passed at $(GATE_SIZE)"

# ----------------------------------------------------------------------------
# Residual error rates (outside CI)
# ----------------------------------------------------------------------------
# One row per mode, cell polarity and data set, with no threshold. The run
# fails on a response the reference model cannot explain or a missing row.
RESIDUAL_SEED  ?= 1
RESIDUAL_ARGS  ?= +RESIDUAL_LINES=1024
RESIDUAL_LOG   := $(BUILD)/tb/residual_$(RESIDUAL_SEED).log

.PHONY: residual

residual:
	$(MAKE) -s -f dv/tb.mk sim TEST=residual SEED=$(RESIDUAL_SEED) TB_PLUSARGS="$(RESIDUAL_ARGS)"
	@rows=$$(grep -c "^RESIDUAL " $(RESIDUAL_LOG)); \
	 if [ "$$rows" -ne 24 ]; then echo "residual: $$rows of 24 rows"; exit 1; fi
	@grep "^RESIDUAL" $(RESIDUAL_LOG)

clean:
	rm -rf $(BUILD)
