# =============================================================================
# unit.mk : admission and address map unit test
# =============================================================================
ROOT      ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
ADMIT_DIR := $(ROOT)/build/admit
SEEDS     ?= 1
# Cycle watchdog, twice the longest passing run (105,100 clk cycles)
WATCHDOG  ?= 210000
VFLAGS    := --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal -Wno-lint -Wno-style \
             --top-module tdmc_admit_tb -CFLAGS -O0 \
             --output-split 4000 --output-split-cfuncs 2000 --output-groups 0 \
             dv/unit/tdmc_unit_watchdog.sv +define+TDMC_WATCHDOG_TB=tdmc_admit_tb \
             +define+TDMC_WATCHDOG_CYCLES=$(WATCHDOG)

.PHONY: run run-small

# Product size, 48 entries
run:
	mkdir -p $(ADMIT_DIR) && cd $(ROOT) && verilator $(VFLAGS) -f dv/unit/admit/admit.f --Mdir $(ADMIT_DIR)/sim -o tb
	cd $(ROOT) && for s in $(SEEDS); do \
	    $(ADMIT_DIR)/sim/tb +seed=$$s | tee $(ADMIT_DIR)/seed$$s.log | grep -E "^(share|TEST|ERROR|%Error)"; \
	    grep -q '^TEST PASSED' $(ADMIT_DIR)/seed$$s.log || exit 1; \
	done

# Proof size, 8 entries
run-small:
	mkdir -p $(ADMIT_DIR) && cd $(ROOT) && verilator $(VFLAGS) -GENTRIES=8 -f dv/unit/admit/admit.f --Mdir $(ADMIT_DIR)/sim8 -o tb
	cd $(ROOT) && for s in $(SEEDS); do \
	    $(ADMIT_DIR)/sim8/tb +seed=$$s | tee $(ADMIT_DIR)/small$$s.log | grep -E "^(share|TEST|ERROR|%Error)"; \
	    grep -q '^TEST PASSED' $(ADMIT_DIR)/small$$s.log || exit 1; \
	done
