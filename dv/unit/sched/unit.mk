# ============================================================================
# unit.mk : scheduler and timing engine unit testbench
# ============================================================================
# Run from the repository root: make -f dv/unit/sched/unit.mk run

include $(dir $(lastword $(MAKEFILE_LIST)))../../cov/cov.mk
SCHED_BUILD ?= build/sched$(COV_SUFFIX)
SCHED_FILES := dv/unit/sched/files.f
SCHED_SEEDS ?= 1 2
# Cycle watchdog, twice the longest passing run (the proof size at 52,000)
SCHED_WATCHDOG ?= 110000

# The dataflow peephole pass of Verilator takes most of the front end's time at
# 48 entries (150 of 190 CPU seconds in lint) and runs again in every mutant of
# this unit. Without it the C++ is about the same size, so it is left out.
SCHED_VFLAGS := --binary --timing --assert -j 2 --x-assign fast --x-initial unique \
                --unroll-count 8 -fno-dfg-peephole --output-split 4000 --output-split-cfuncs 2000 --output-groups 0 \
                -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1" --top-module tdmc_sched_tb \
                -Wno-fatal -Wno-lint -Wno-style \
                -Idv/unit/sched dv/unit/tdmc_unit_watchdog.sv +define+TDMC_WATCHDOG_TB=tdmc_sched_tb \
                +define+TDMC_WATCHDOG_CYCLES=$(SCHED_WATCHDOG) $(COV_VFLAGS)

SCHED_SRCS := $(shell grep -v '^//' $(SCHED_FILES)) dv/unit/sched/tdmc_sched_tb_rules.svh \
              dv/unit/sched/unit.mk dv/unit/tdmc_unit_watchdog.sv dv/cov/cov.mk

.PHONY: run run-full run-prep run-owner run-rules build clean

build: $(SCHED_BUILD)/full/sim $(SCHED_BUILD)/proof/sim

# The test list runs run, run-prep and run-owner side by side on the same
# builds, so each build runs under a lock and the later runs find it up to date
SCHED_MK := $(firstword $(MAKEFILE_LIST))

ifeq ($(SCHED_LOCKED),1)
$(SCHED_BUILD)/full/sim: $(SCHED_FILES) $(SCHED_SRCS)
	verilator $(SCHED_VFLAGS) -f $(SCHED_FILES) -Mdir $(SCHED_BUILD)/full -o sim

$(SCHED_BUILD)/proof/sim: $(SCHED_FILES) $(SCHED_SRCS)
	verilator $(SCHED_VFLAGS) -GENTRIES=8 -GRANKS=1 -GBANKS=2 -f $(SCHED_FILES) \
	    -Mdir $(SCHED_BUILD)/proof -o sim
else
$(SCHED_BUILD)/full/sim: $(SCHED_FILES) $(SCHED_SRCS)
	mkdir -p $(SCHED_BUILD) && flock $(SCHED_BUILD)/full.lock \
	    $(MAKE) --no-print-directory -f $(SCHED_MK) SCHED_LOCKED=1 $@

$(SCHED_BUILD)/proof/sim: $(SCHED_FILES) $(SCHED_SRCS)
	mkdir -p $(SCHED_BUILD) && flock $(SCHED_BUILD)/proof.lock \
	    $(MAKE) --no-print-directory -f $(SCHED_MK) SCHED_LOCKED=1 $@
endif

# Every run must print PASS. Random initial state comes from the seed.
run: build
	@set -e; for s in $(SCHED_SEEDS); do \
	  $(call cov_prepare,full$$s); \
	  $(SCHED_BUILD)/full/sim +seed=$$s +verilator+rand+reset+2 +verilator+seed+$$s $(call cov_file,full$$s) \
	      > $(SCHED_BUILD)/full_$$s.log 2>&1 || true; \
	  grep -E '^\[tb\] (PASS|FAIL)|Error' $(SCHED_BUILD)/full_$$s.log | head -5; \
	  grep -q '^\[tb\] PASS' $(SCHED_BUILD)/full_$$s.log; \
	  $(call cov_prepare,proof$$s); \
	  $(SCHED_BUILD)/proof/sim +seed=$$s +short +verilator+rand+reset+2 +verilator+seed+$$s \
	      $(call cov_file,proof$$s) \
	      > $(SCHED_BUILD)/proof_$$s.log 2>&1 || true; \
	  grep -E '^\[tb\] (PASS|FAIL)|Error' $(SCHED_BUILD)/proof_$$s.log | head -5; \
	  grep -q '^\[tb\] PASS' $(SCHED_BUILD)/proof_$$s.log; \
	done

# Product size alone, the test that the scheduler's mutant rows name
run-full: $(SCHED_BUILD)/full/sim
	@set -e; for s in $(SCHED_SEEDS); do \
	  $(call cov_prepare,full$$s); \
	  $(SCHED_BUILD)/full/sim +seed=$$s +verilator+rand+reset+2 +verilator+seed+$$s $(call cov_file,full$$s) \
	      > $(SCHED_BUILD)/full_$$s.log 2>&1 || true; \
	  grep -E '^\[tb\] (PASS|FAIL)|Error' $(SCHED_BUILD)/full_$$s.log | head -5; \
	  grep -q '^\[tb\] PASS' $(SCHED_BUILD)/full_$$s.log; \
	done

# ACTs closed before any CAS in a class-0 random mix, at product size
run-prep: $(SCHED_BUILD)/full/sim
	@set -e; for s in $(SCHED_SEEDS); do \
	  $(call cov_prepare,prep$$s); \
	  $(SCHED_BUILD)/full/sim +seed=$$s +prep_waste +verilator+rand+reset+2 +verilator+seed+$$s \
	      $(call cov_file,prep$$s) > $(SCHED_BUILD)/prep_$$s.log 2>&1 || true; \
	  grep -E '^\[tb\] (PASS|FAIL)|ACT,|Error' $(SCHED_BUILD)/prep_$$s.log | head -5; \
	  grep -q '^\[tb\] PASS' $(SCHED_BUILD)/prep_$$s.log; \
	done

# Bank owner phases, at product size and at the proof size. Every seed runs
# at both sizes before the target fails, so that one failing run does not
# hide the others.
run-owner: build
	@fail=0; for s in $(SCHED_SEEDS); do \
	  $(call cov_prepare,owner$$s); \
	  $(SCHED_BUILD)/full/sim +seed=$$s +owner +verilator+rand+reset+2 +verilator+seed+$$s \
	      $(call cov_file,owner$$s) > $(SCHED_BUILD)/owner_$$s.log 2>&1 || true; \
	  grep -E '^\[tb\] (PASS|FAIL)|Error' $(SCHED_BUILD)/owner_$$s.log | head -5; \
	  grep -q '^\[tb\] PASS' $(SCHED_BUILD)/owner_$$s.log || fail=1; \
	  $(call cov_prepare,owner_proof$$s); \
	  $(SCHED_BUILD)/proof/sim +seed=$$s +short +owner +verilator+rand+reset+2 +verilator+seed+$$s \
	      $(call cov_file,owner_proof$$s) > $(SCHED_BUILD)/owner_proof_$$s.log 2>&1 || true; \
	  grep -E '^\[tb\] (PASS|FAIL)|Error' $(SCHED_BUILD)/owner_proof_$$s.log | head -5; \
	  grep -q '^\[tb\] PASS' $(SCHED_BUILD)/owner_proof_$$s.log || fail=1; \
	done; test $$fail -eq 0

# Direction phase, row run and page close phases, at product size and at the
# proof size, every run before the target fails
run-rules: build
	@fail=0; for s in $(SCHED_SEEDS); do \
	  $(call cov_prepare,rules$$s); \
	  $(SCHED_BUILD)/full/sim +seed=$$s +rules +verilator+rand+reset+2 +verilator+seed+$$s \
	      $(call cov_file,rules$$s) > $(SCHED_BUILD)/rules_$$s.log 2>&1 || true; \
	  grep -E '^\[tb\] (PASS|FAIL)|Error' $(SCHED_BUILD)/rules_$$s.log | head -5; \
	  grep -q '^\[tb\] PASS' $(SCHED_BUILD)/rules_$$s.log || fail=1; \
	  $(call cov_prepare,rules_proof$$s); \
	  $(SCHED_BUILD)/proof/sim +seed=$$s +short +rules +verilator+rand+reset+2 +verilator+seed+$$s \
	      $(call cov_file,rules_proof$$s) > $(SCHED_BUILD)/rules_proof_$$s.log 2>&1 || true; \
	  grep -E '^\[tb\] (PASS|FAIL)|Error' $(SCHED_BUILD)/rules_proof_$$s.log | head -5; \
	  grep -q '^\[tb\] PASS' $(SCHED_BUILD)/rules_proof_$$s.log || fail=1; \
	done; test $$fail -eq 0

clean:
	rm -rf $(SCHED_BUILD)/full $(SCHED_BUILD)/proof
