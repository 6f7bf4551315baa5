# ============================================================================
# unit.mk : refresh, init and DFI unit testbench
# ============================================================================
MAINT_ROOT  ?= .
include $(dir $(lastword $(MAKEFILE_LIST)))../../cov/cov.mk
MAINT_BUILD ?= $(MAINT_ROOT)/build/maint$(COV_SUFFIX)
MAINT_SEEDS ?= 1 2 3
# Cycle watchdog, twice the longest passing run (1,074,000 clk cycles)
MAINT_WATCHDOG ?= 2200000
MAINT_BIN   := $(MAINT_BUILD)/obj/Vtdmc_maint_tb
MAINT_SRC   := $(shell sed 's|^|$(MAINT_ROOT)/|' $(MAINT_ROOT)/dv/unit/maint/files.f) \
               $(wildcard $(MAINT_ROOT)/dv/unit/maint/*.sv $(MAINT_ROOT)/dv/unit/maint/*.svh) \
               $(MAINT_ROOT)/dv/unit/maint/unit.mk $(MAINT_ROOT)/dv/unit/tdmc_unit_watchdog.sv $(COV_ROOT)/dv/cov/cov.mk

.PHONY: run build

build: $(MAINT_BIN)

$(MAINT_BIN): $(MAINT_SRC)
	cd $(MAINT_ROOT) && mkdir -p $(MAINT_BUILD) && verilator --binary --timing --assert -j 2 -Wno-fatal -CFLAGS -O1 \
	  $(COV_VFLAGS) \
	  --output-split 4000 --output-split-cfuncs 2000 --output-groups 0 \
	  -Idv/unit/maint -f dv/unit/maint/files.f dv/unit/maint/tdmc_maint_tb.sv \
	  dv/unit/tdmc_unit_watchdog.sv +define+TDMC_WATCHDOG_TB=tdmc_maint_tb \
	  +define+TDMC_WATCHDOG_CYCLES=$(MAINT_WATCHDOG) \
	  --top-module tdmc_maint_tb -Mdir $(MAINT_BUILD)/obj > $(MAINT_BUILD)/build.log 2>&1 \
	  || (cat $(MAINT_BUILD)/build.log; exit 1)

# Every seed must print TEST PASSED; a crash, an assertion or a missing line fails
run: $(MAINT_BIN)
	@for seed in $(MAINT_SEEDS); do \
	  $(call cov_prepare,seed$$seed); \
	  $(MAINT_BIN) +seed=$$seed $(call cov_file,seed$$seed) > $(MAINT_BUILD)/seed_$$seed.log 2>&1; \
	  if grep -q "TEST PASSED" $(MAINT_BUILD)/seed_$$seed.log; then \
	    echo "maint seed $$seed: passed"; \
	  else \
	    tail -20 $(MAINT_BUILD)/seed_$$seed.log; echo "maint seed $$seed: FAILED"; exit 1; \
	  fi; \
	done
