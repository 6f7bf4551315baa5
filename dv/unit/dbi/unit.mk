# ============================================================================
# unit.mk : DBI switch and run-time MR path unit test
# ============================================================================
# Run from the repository root: make -f dv/unit/dbi/unit.mk run
include $(dir $(lastword $(MAKEFILE_LIST)))../../cov/cov.mk
DBI_BUILD := build/dbi$(COV_SUFFIX)
DBI_SEEDS ?= 1 2 3
DBI_SRC   := rtl/tdmc_pkg.sv rtl/tdmc_dbi_switch.sv rtl/tdmc_phy_hs.sv \
             rtl/chk/tdmc_dbi_switch_chk.sv rtl/chk/tdmc_dbi_switch_bind.sv \
             dv/unit/dbi/tdmc_dbi_tb.sv

.PHONY: run

$(DBI_BUILD)/obj/Vtdmc_dbi_tb: $(DBI_SRC) dv/unit/dbi/unit.mk dv/cov/cov.mk
	mkdir -p $(DBI_BUILD) && verilator --binary --timing --assert -j 2 --build-jobs 2 \
	  --timescale 1ns/1ps -CFLAGS -O1 $(COV_VFLAGS) $(DBI_SRC) --top-module tdmc_dbi_tb \
	  -Mdir $(DBI_BUILD)/obj > $(DBI_BUILD)/build.log 2>&1 || (cat $(DBI_BUILD)/build.log; exit 1)

# Every seed must print PASS; a crash, an assertion or a missing line fails
run: $(DBI_BUILD)/obj/Vtdmc_dbi_tb
	@for seed in $(DBI_SEEDS); do \
	  $(call cov_prepare,seed$$seed); \
	  $(DBI_BUILD)/obj/Vtdmc_dbi_tb +seed=$$seed $(call cov_file,seed$$seed) > $(DBI_BUILD)/seed_$$seed.log 2>&1; \
	  echo "dbi seed $$seed: $$(grep -m1 'checks' $(DBI_BUILD)/seed_$$seed.log)"; \
	  grep -q "^PASS" $(DBI_BUILD)/seed_$$seed.log || \
	    { grep -m 20 "ERROR\|Assertion\|%Error\|FAIL" $(DBI_BUILD)/seed_$$seed.log; exit 1; }; \
	done
