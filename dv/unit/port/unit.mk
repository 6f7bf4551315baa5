# =============================================================================
# unit.mk : port front end unit test
# =============================================================================
include $(dir $(lastword $(MAKEFILE_LIST)))../../cov/cov.mk
ROOT      ?= $(COV_ROOT)
PORT_DIR  := $(ROOT)/build/port$(COV_SUFFIX)
SEEDS     ?= 1 2 3
# Cycle watchdog, twice the longest passing run (9,700 clk cycles)
WATCHDOG  ?= 20000
VFLAGS    := --binary --timing --assert -j 2 -Wno-fatal -Wno-WIDTH \
             --timescale 1ns/1ps --top-module tdmc_port_tb -CFLAGS -O1 \
             --output-split 4000 --output-split-cfuncs 2000 --output-groups 0 \
             dv/unit/tdmc_unit_watchdog.sv +define+TDMC_WATCHDOG_TB=tdmc_port_tb \
             +define+TDMC_WATCHDOG_CYCLES=$(WATCHDOG) $(COV_VFLAGS)

.PHONY: run run-macros

# Behavioural RAM arrays
run:
	mkdir -p $(PORT_DIR) && cd $(ROOT) && verilator $(VFLAGS) -f dv/unit/port/files.f rtl/chk/tdmc_port_chk.sv \
	    rtl/chk/tdmc_port_bind.sv --Mdir $(PORT_DIR)/sim -o tb
	cd $(ROOT) && for s in $(SEEDS); do \
	    $(call cov_prepare,seed$$s) && \
	    $(PORT_DIR)/sim/tb +seed=$$s $(call cov_file,seed$$s) | tee $(PORT_DIR)/seed$$s.log | grep -E "checks|PASS|FAIL|ERROR|Error"; \
	    grep -q '^PASS' $(PORT_DIR)/seed$$s.log || exit 1; \
	done

# RAM wrapper tiled from the fakeregfile models
run-macros:
	mkdir -p $(PORT_DIR) && cd $(ROOT) && verilator $(VFLAGS) -DTDMC_ASAP7_MACROS -f dv/unit/port/files.f \
	    rtl/tdmc_fakeregfile_model.sv dv/macros/fakeregfile_32x46.sv \
	    dv/macros/fakeregfile_64x64.sv dv/macros/fakeregfile_128x64.sv \
	    rtl/chk/tdmc_port_chk.sv rtl/chk/tdmc_port_bind.sv --Mdir $(PORT_DIR)/sim_macros -o tb
	cd $(ROOT) && $(PORT_DIR)/sim_macros/tb +seed=1 | tee $(PORT_DIR)/macros.log | grep -E "checks|PASS|FAIL|ERROR|Error"; \
	    grep -q '^PASS' $(PORT_DIR)/macros.log
