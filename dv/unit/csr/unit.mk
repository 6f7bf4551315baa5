# ============================================================================
# unit.mk : register file, error manager and scrubber unit test
# ============================================================================
# Run from the repository root: make -f dv/unit/csr/unit.mk run

include $(dir $(lastword $(MAKEFILE_LIST)))../../cov/cov.mk
CSR_UNIT_DIR   := dv/unit/csr
CSR_BUILD_DIR  := build/csr$(COV_SUFFIX)
CSR_SIM        := $(CSR_BUILD_DIR)/obj/Vtdmc_csr_tb
CSR_SOURCES    := $(shell cat $(CSR_UNIT_DIR)/csr.f) $(wildcard $(CSR_UNIT_DIR)/*.svh)
CSR_SEED       ?= 1
# Cycle watchdog, twice the longest passing run (267,000 clk cycles)
CSR_WATCHDOG   ?= 550000

# pclk half periods in ns against a 5 ns clk half period: faster than clk,
# slightly slower, and four times slower
CSR_PCLK_HALVES := 3 7 20

.PHONY: build run

build: $(CSR_SIM)

$(CSR_SIM): $(CSR_SOURCES) $(CSR_UNIT_DIR)/csr.f $(CSR_UNIT_DIR)/unit.mk doc/registers.csv \
            dv/unit/tdmc_unit_watchdog.sv dv/cov/cov.mk
	mkdir -p $(CSR_BUILD_DIR) && verilator --binary --timing --assert -j 2 --build-jobs 2 \
	  -I$(CSR_UNIT_DIR) -f $(CSR_UNIT_DIR)/csr.f \
	  dv/unit/tdmc_unit_watchdog.sv +define+TDMC_WATCHDOG_TB=tdmc_csr_tb \
	  +define+TDMC_WATCHDOG_CYCLES=$(CSR_WATCHDOG) \
	  --timescale 1ns/1ps --no-sched-zero-delay \
	  --output-split 4000 --output-split-cfuncs 2000 --output-groups 0 \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1" \
	  $(COV_VFLAGS) --top-module tdmc_csr_tb -Mdir $(CSR_BUILD_DIR)/obj -o Vtdmc_csr_tb

run: $(CSR_SIM)
	@set -e; for half in $(CSR_PCLK_HALVES); do \
	  $(call cov_prepare,pclk$$half); \
	  $(CSR_SIM) +pclk_half=$$half +seed=$(CSR_SEED) +csv=doc/registers.csv $(call cov_file,pclk$$half) \
	    > $(CSR_BUILD_DIR)/run_$$half.log 2>&1 || true; \
	  echo "pclk half period $$half ns: $$(grep -m1 'PASS tdmc_csr_tb\|FAIL tdmc_csr_tb' $(CSR_BUILD_DIR)/run_$$half.log || echo 'no result')"; \
	  grep -q "^PASS tdmc_csr_tb" $(CSR_BUILD_DIR)/run_$$half.log || \
	    { grep -m 20 "ERROR\|Assertion\|%Error\|%Warning" $(CSR_BUILD_DIR)/run_$$half.log; exit 1; }; \
	done
