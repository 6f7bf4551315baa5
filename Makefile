# ============================================================================
# Makefile : lint, elaboration, tests and models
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

.PHONY: all lint elab test model regs-check clean

all: lint elab test

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each shipped build
# ----------------------------------------------------------------------------
LINT_BUILDS := default asap7

lint: regs-check
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module $(TOP) rtl/lint_waivers.vlt
	$(VERILATOR) --lint-only -Wall +define+TDMC_ASAP7_MACROS -f $(RTL_F) \
	    rtl/tdmc_fakeregfile_model.sv --top-module $(TOP) rtl/lint_waivers.vlt
	$(SLANG) -f $(RTL_F) --top $(TOP) -Weverything --error-limit 50
	$(SLANG) -D TDMC_ASAP7_MACROS -f $(RTL_F) rtl/tdmc_fakeregfile_model.sv \
	    --top $(TOP) -Weverything --error-limit 50
	@echo "lint: clean on builds $(LINT_BUILDS)"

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
test:
	python3 dv/run_tests.py --jobs $(JOBS)

# ----------------------------------------------------------------------------
# Ordering models (outside CI)
# ----------------------------------------------------------------------------
model:
	@echo "model: see doc/ordering_models.rst"

clean:
	rm -rf $(BUILD)
