# ============================================================================
# unit.mk : write path and read path unit testbench
# ============================================================================
ROOT      ?= .
include $(dir $(lastword $(MAKEFILE_LIST)))../../cov/cov.mk
BUILD_DIR ?= $(ROOT)/build/datapath$(COV_SUFFIX)
SEED      ?= 1
# Cycle watchdog, twice the longest passing run (9,500 clk cycles)
WATCHDOG  ?= 20000
UNIT_DIR  := $(ROOT)/dv/unit/datapath
SIM_DIR   := $(BUILD_DIR)/tb

VERILATOR_FLAGS := --binary --timing --assert -j 2 --build-jobs 2 \
                   -Wno-fatal -Wno-lint -Wno-style \
                   --unroll-count 4 --output-split 20000 --output-split-cfuncs 1000 \
                   --output-groups 0 \
                   -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
                   --x-assign unique --x-initial unique \
                   --timescale 1ns/1ps --top-module tdmc_datapath_tb \
                   dv/unit/tdmc_unit_watchdog.sv +define+TDMC_WATCHDOG_TB=tdmc_datapath_tb \
                   +define+TDMC_WATCHDOG_CYCLES=$(WATCHDOG) $(COV_VFLAGS)

.PHONY: run build formal formal-sim clean

FORMAL_DIR   := $(ROOT)/formal/datapath
CODING_FILES := $(filter rtl/tdmc_pkg.sv rtl/tdmc_popcount.sv rtl/tdmc_enc_%.sv rtl/tdmc_dbi_%.sv \
                  rtl/tdmc_dec_%.sv,$(shell cat $(UNIT_DIR)/files.f))

build: $(SIM_DIR)/Vtdmc_datapath_tb

$(SIM_DIR)/Vtdmc_datapath_tb: $(UNIT_DIR)/files.f $(shell sed 's|^|$(ROOT)/|' $(UNIT_DIR)/files.f) \
                              $(UNIT_DIR)/unit.mk $(ROOT)/dv/unit/tdmc_unit_watchdog.sv
	mkdir -p $(SIM_DIR)
	cd $(ROOT) && verilator $(VERILATOR_FLAGS) -Mdir $(abspath $(SIM_DIR)) -f $(UNIT_DIR)/files.f

run: build
	@$(call cov_prepare,seed$(SEED))
	$(SIM_DIR)/Vtdmc_datapath_tb +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	    $(call cov_file,seed$(SEED))

# Encode and decode proofs, one task per coding mode
formal:
	mkdir -p $(BUILD_DIR)/formal
	cd $(FORMAL_DIR) && sby -f -j 2 --prefix $(abspath $(BUILD_DIR))/formal/coding tdmc_coding.sby

# The same properties as concurrent assertions in Verilator
formal-sim:
	mkdir -p $(BUILD_DIR)/coding_sim
	cd $(ROOT) && verilator --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal -Wno-lint \
	  -Wno-style --timescale 1ns/1ps --top-module tdmc_coding_sim \
	  -Mdir $(abspath $(BUILD_DIR))/coding_sim $(CODING_FILES) \
	  formal/datapath/tdmc_coding_formal.sv formal/datapath/tdmc_coding_sim.sv
	$(BUILD_DIR)/coding_sim/Vtdmc_coding_sim +seed=$(SEED)

clean:
	rm -rf $(BUILD_DIR)/tb $(BUILD_DIR)/formal $(BUILD_DIR)/coding_sim
