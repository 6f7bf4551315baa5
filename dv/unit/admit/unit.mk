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
ADMIT_SRCS := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/dv/unit/admit/admit.f) dv/unit/admit/admit.f \
              dv/unit/admit/unit.mk dv/unit/tdmc_unit_watchdog.sv dv/cov/cov.mk)
ADMIT_MK   := $(firstword $(MAKEFILE_LIST))

.PHONY: run run-order run-small

# The test list runs run and run-order side by side on one build, so the
# build runs under a lock and the second run finds it up to date
ifeq ($(ADMIT_LOCKED),1)
$(ADMIT_DIR)/sim/tb: $(ADMIT_SRCS)
	cd $(ROOT) && verilator $(VFLAGS) -f dv/unit/admit/admit.f --Mdir $(ADMIT_DIR)/sim -o tb
else
$(ADMIT_DIR)/sim/tb: $(ADMIT_SRCS)
	mkdir -p $(ADMIT_DIR) && flock $(ADMIT_DIR)/sim.lock \
	    $(MAKE) --no-print-directory -f $(ADMIT_MK) ADMIT_LOCKED=1 $@
endif

# Product size, 48 entries
run: $(ADMIT_DIR)/sim/tb
	cd $(ROOT) && for s in $(SEEDS); do \
	    $(call cov_prepare,seed$$s) && \
	    $(ADMIT_DIR)/sim/tb +seed=$$s $(call cov_file,seed$$s) | tee $(ADMIT_DIR)/seed$$s.log | grep -E "^(share|TEST|ERROR|%Error)"; \
	    grep -q '^TEST PASSED' $(ADMIT_DIR)/seed$$s.log || exit 1; \
	done

# Directed admission order cases: quota per direction, top class, full bucket
run-order: $(ADMIT_DIR)/sim/tb
	cd $(ROOT) && for s in $(SEEDS); do \
	    $(call cov_prepare,order$$s) && \
	    $(ADMIT_DIR)/sim/tb +seed=$$s +order $(call cov_file,order$$s) | tee $(ADMIT_DIR)/order$$s.log | grep -E "phase|^(TEST|ERROR|%Error)"; \
	    grep -q '^TEST PASSED' $(ADMIT_DIR)/order$$s.log || exit 1; \
	done

# Proof size, 8 entries
run-small:
	mkdir -p $(ADMIT_DIR) && cd $(ROOT) && verilator $(VFLAGS) -GENTRIES=8 -f dv/unit/admit/admit.f --Mdir $(ADMIT_DIR)/sim8 -o tb
	cd $(ROOT) && for s in $(SEEDS); do \
	    $(call cov_prepare,small$$s) && \
	    $(ADMIT_DIR)/sim8/tb +seed=$$s $(call cov_file,small$$s) | tee $(ADMIT_DIR)/small$$s.log | grep -E "^(share|TEST|ERROR|%Error)"; \
	    grep -q '^TEST PASSED' $(ADMIT_DIR)/small$$s.log || exit 1; \
	done
