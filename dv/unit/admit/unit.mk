# =============================================================================
# unit.mk : admission and address map unit test
# =============================================================================
include $(dir $(lastword $(MAKEFILE_LIST)))../../cov/cov.mk
ROOT      ?= $(COV_ROOT)
ADMIT_DIR := $(ROOT)/build/admit$(COV_SUFFIX)
SEEDS     ?= 1
# Cycle watchdog, twice the longest passing run (109,400 clk cycles)
WATCHDOG  ?= 220000
VFLAGS    := --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal -Wno-lint -Wno-style \
             --top-module tdmc_admit_tb -CFLAGS -O0 \
             --output-split 4000 --output-split-cfuncs 2000 --output-groups 0 \
             dv/unit/tdmc_unit_watchdog.sv +define+TDMC_WATCHDOG_TB=tdmc_admit_tb \
             +define+TDMC_WATCHDOG_CYCLES=$(WATCHDOG) $(COV_VFLAGS)

.PHONY: run run-small

# Product size, 48 entries
run:
	mkdir -p $(ADMIT_DIR) && cd $(ROOT) && verilator $(VFLAGS) -f dv/unit/admit/admit.f --Mdir $(ADMIT_DIR)/sim -o tb
	cd $(ROOT) && for s in $(SEEDS); do \
	    $(call cov_prepare,seed$$s) && \
	    $(ADMIT_DIR)/sim/tb +seed=$$s $(call cov_file,seed$$s) | tee $(ADMIT_DIR)/seed$$s.log | grep -E "^(share|TEST|ERROR|%Error)"; \
	    grep -q '^TEST PASSED' $(ADMIT_DIR)/seed$$s.log || exit 1; \
	done

# Proof size, 8 entries
run-small:
	mkdir -p $(ADMIT_DIR) && cd $(ROOT) && verilator $(VFLAGS) -GENTRIES=8 -f dv/unit/admit/admit.f --Mdir $(ADMIT_DIR)/sim8 -o tb
	cd $(ROOT) && for s in $(SEEDS); do \
	    $(call cov_prepare,small$$s) && \
	    $(ADMIT_DIR)/sim8/tb +seed=$$s $(call cov_file,small$$s) | tee $(ADMIT_DIR)/small$$s.log | grep -E "^(share|TEST|ERROR|%Error)"; \
	    grep -q '^TEST PASSED' $(ADMIT_DIR)/small$$s.log || exit 1; \
	done
