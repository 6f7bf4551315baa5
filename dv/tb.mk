# ============================================================================
# tb.mk : top-level testbench build and runs with Verilator
# ============================================================================
include $(dir $(lastword $(MAKEFILE_LIST)))cov/cov.mk

TB_DIR        ?= build/tb$(COV_SUFFIX)
TB_RTL_F      ?= rtl/tdmc_top.f
TB_WAIVERS    ?= $(wildcard rtl/lint_waivers.vlt)
TB_CHK_F      ?= $(wildcard rtl/tdmc_chk.f)
TB_REF_F      ?= $(wildcard dv/ref/tdmc_ref.f)
TB_TEST_DIR   ?= dv/tests
TB_JOBS       ?= 2
TB_VERILATOR  ?= verilator
TEST          ?= smoke
SEED          ?= 1
TB_PLUSARGS   ?=

# TB_GATE=1 builds the synthesized netlist (TB_NETLIST) with the ASAP7 cell
# and macro models in place of the RTL, and leaves the bound checkers out.
# Verilator's front end spent most of an hour on the flow's primitive cell
# models. dv/gate/gate_cells.py therefore reads each cell's function from the
# RVT Liberty files, and dv/gate/gate_inline.py writes every cell instance of
# the netlist as that function before Verilator reads it.
TB_GATE       ?= 0
ifeq ($(TB_GATE),1)
TB_NETLIST    ?= build/synth/results/asap7/tdmc_top/base/1_2_yosys.v
TB_LIB_DIR    ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
TB_DIR        := build/gate/tb
TB_RTL_F      := dv/gate/tdmc_gate.f
TB_CHK_F      :=
TB_WAIVERS    := dv/gate/tdmc_gate.vlt
TB_CELL_LIBS  := $(sort $(foreach group,AO OA INVBUF SIMPLE SEQ, \
                   $(wildcard $(TB_LIB_DIR)/asap7sc7p5t_$(group)_RVT_TT_nldm_*.lib*)))
TB_CELL_TABLE := $(TB_DIR)/cells/asap7_cells.json
TB_GATE_SRCS  := $(TB_DIR)/netlist/netlist_inline.v
# Every C++ file of the netlist loads a precompiled header of about 200 MB,
# which cost more than its own code at the default split, so the files are
# made ten times larger
TB_SPLIT      := --output-split 40000 --output-split-cfuncs 4000 --output-groups 0
# The gate-level tests run at most about 20,000 cycles, so the netlist code is
# compiled without optimization, which halves its compile time
TB_CXX_OPT    := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1
endif

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
TB_MODEL_SRCS := dv/models/tdmc_dfi_if.sv \
                 dv/models/tdmc_model_pkg.sv
TB_SRCS       := dv/bfm/tdmc_axi_if.sv \
                 dv/bfm/tdmc_apb_if.sv \
                 dv/tb/tdmc_tb_ctrl_if.sv \
                 dv/tb/tdmc_tb_pkg.sv
TB_TOP_SRCS   := dv/bfm/tdmc_axi_checker.sv \
                 dv/tb/tdmc_tb_top.sv
# Scheduler monitor, bound by name into tdmc_sched, which the netlist lacks
ifneq ($(TB_GATE),1)
TB_TOP_SRCS   += dv/tb/tdmc_sched_mon.sv
endif
# Test plan cover points, bound into tdmc_top in the coverage build only
TB_COV_SRCS   := $(if $(COV_SUFFIX),dv/cov/tdmc_cov.sv dv/cov/tdmc_cov_refresh.sv dv/cov/tdmc_cov_bind.sv)
TB_TESTS      := $(sort $(wildcard $(TB_TEST_DIR)/tdmc_test_*.sv))
TB_TEST_NAMES := $(patsubst $(TB_TEST_DIR)/tdmc_test_%.sv,%,$(TB_TESTS))
TB_DEPS       := $(wildcard $(TB_RTL_F) $(TB_CHK_F) $(TB_REF_F) $(TB_WAIVERS) $(TB_GATE_SRCS) dv/models/*.sv \
                   dv/bfm/*.sv dv/tb/*.sv $(shell cat $(TB_RTL_F) $(TB_CHK_F) $(TB_REF_F) 2>/dev/null)) \
                 $(TB_TESTS) $(TB_COV_SRCS) dv/cov/cov.mk

# C++ build of the model
# Verilator groups its output into one file per build job, and a few groups of
# 10 MB at -Os kept the build serial. Small split files and functions spread
# over the jobs instead. Every compiled file loads the 120 MB precompiled
# header, about a CPU second, so the 770 small files are compiled in about 70
# groups. The initial and static code runs once, so it is compiled without
# optimization.
TB_SPLIT      ?= --output-split 4000 --output-split-cfuncs 2000 --output-groups 32
TB_CXX_OPT    ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# Random initial state in every flop the design does not reset
TB_VFLAGS     := --binary --timing --assert -j $(TB_JOBS) --timescale 1ns/1ps \
                 --x-assign unique --x-initial unique \
                 $(TB_SPLIT) -MAKEFLAGS "$(TB_CXX_OPT)" \
                 -Idv/models -Idv/bfm -Idv/tb -I$(TB_TEST_DIR) -I$(TB_DIR) $(COV_VFLAGS)
TB_RUNFLAGS   := +SEED=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
                 $(call cov_file,$(TEST)_$(SEED))

.PHONY: tb sim model-selftest tb-lint tb-clean

# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------
# Every dv/tests/tdmc_test_<name>.sv holds class tdmc_test_<name>; the list
# package maps +TEST=<name> to its constructor
$(TB_DIR)/tdmc_test_list_pkg.sv: $(TB_TESTS) dv/tb.mk
	@mkdir -p $(TB_DIR)
	@{ echo "package tdmc_test_list_pkg;"; \
	   echo "  import tdmc_pkg::*;"; \
	   echo "  import tdmc_model_pkg::*;"; \
	   echo "  import tdmc_tb_pkg::*;"; \
	   for name in $(TB_TEST_NAMES); do echo "  \`include \"tdmc_test_$$name.sv\""; done; \
	   echo "  function automatic tdmc_test_base tdmc_test_create(string name, tdmc_tb_env env);"; \
	   echo "    case (name)"; \
	   for name in $(TB_TEST_NAMES); do \
	     echo "      \"$$name\": begin tdmc_test_$$name test = new(env); return test; end"; done; \
	   echo "      default: return null;"; \
	   echo "    endcase"; \
	   echo "  endfunction"; \
	   echo "  function automatic string tdmc_test_names();"; \
	   echo "    return \"$(TB_TEST_NAMES)\";"; \
	   echo "  endfunction"; \
	   echo "endpackage"; } > $@.$$$$.tmp; \
	 if cmp -s $@.$$$$.tmp $@; then rm -f $@.$$$$.tmp; else mv $@.$$$$.tmp $@; fi

# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------
tb: $(TB_DIR)/obj/tdmc_tb

$(TB_DIR)/obj/tdmc_tb: $(TB_DEPS) $(TB_DIR)/tdmc_test_list_pkg.sv dv/tb.mk
	@mkdir -p $(TB_DIR)
	$(TB_VERILATOR) $(TB_VFLAGS) $(TB_WAIVERS) -f $(TB_RTL_F) $(if $(TB_CHK_F),-f $(TB_CHK_F)) \
	    $(TB_GATE_SRCS) $(TB_MODEL_SRCS) $(TB_SRCS) $(if $(TB_REF_F),-f $(TB_REF_F)) \
	    $(TB_DIR)/tdmc_test_list_pkg.sv $(TB_TOP_SRCS) $(TB_COV_SRCS) \
	    --top-module tdmc_tb_top -Mdir $(TB_DIR)/obj -o tdmc_tb

ifeq ($(TB_GATE),1)
$(TB_CELL_TABLE): dv/gate/gate_cells.py $(TB_CELL_LIBS)
	@test -n "$(TB_CELL_LIBS)" || { echo "tb: ASAP7 Liberty files missing in '$(TB_LIB_DIR)'"; exit 1; }
	python3 dv/gate/gate_cells.py --lib $(TB_CELL_LIBS) --out $(@:.json=.v) --table $@

$(TB_GATE_SRCS): $(TB_NETLIST) $(TB_CELL_TABLE) dv/gate/gate_inline.py
	@test -s $(TB_NETLIST) || { echo "tb: netlist $(TB_NETLIST) missing"; exit 1; }
	python3 dv/gate/gate_inline.py --table $(TB_CELL_TABLE) --netlist $(TB_NETLIST) --out $@

$(TB_DIR)/obj/tdmc_tb: $(TB_GATE_SRCS)
endif

# A run passes only when the simulator exits cleanly and the testbench
# printed its pass line. The verdict line is printed again after the tail,
# because the checkers' end-of-run figures can push it out of the tail.
sim: tb
	@rm -f $(TB_DIR)/$(TEST)_$(SEED).log
	@$(call cov_prepare,$(TEST)_$(SEED))
	@$(TB_DIR)/obj/tdmc_tb +TEST=$(TEST) $(TB_RUNFLAGS) $(TB_PLUSARGS) \
	    > $(TB_DIR)/$(TEST)_$(SEED).log 2>&1; status=$$?; \
	 tail -n 20 $(TB_DIR)/$(TEST)_$(SEED).log; \
	 grep -m 1 "^TEST \(PASSED\|FAILED\)" $(TB_DIR)/$(TEST)_$(SEED).log; \
	 if [ $$status -ne 0 ] || ! grep -q "^TEST PASSED: $(TEST) " $(TB_DIR)/$(TEST)_$(SEED).log; then \
	   echo "sim: $(TEST) seed $(SEED) FAILED (log $(TB_DIR)/$(TEST)_$(SEED).log)"; exit 1; fi; \
	 echo "sim: $(TEST) seed $(SEED) passed"

# ----------------------------------------------------------------------------
# Model self-test
# ----------------------------------------------------------------------------
$(TB_DIR)/selftest/tdmc_model_selftest: $(TB_MODEL_SRCS) $(wildcard dv/models/*.sv) dv/tb.mk
	@mkdir -p $(TB_DIR)/selftest
	$(TB_VERILATOR) $(TB_VFLAGS) rtl/tdmc_pkg.sv $(TB_MODEL_SRCS) dv/models/tdmc_model_selftest.sv \
	    --top-module tdmc_model_selftest -Mdir $(TB_DIR)/selftest -o tdmc_model_selftest

model-selftest: $(TB_DIR)/selftest/tdmc_model_selftest
	@$(call cov_prepare,model_selftest)
	@$(TB_DIR)/selftest/tdmc_model_selftest $(call cov_file,model_selftest) \
	    > $(TB_DIR)/selftest/selftest.log 2>&1; status=$$?; \
	 tail -n 5 $(TB_DIR)/selftest/selftest.log; \
	 if [ $$status -ne 0 ] || ! grep -q "^TEST PASSED: model_selftest" $(TB_DIR)/selftest/selftest.log; then \
	   echo "model-selftest: FAILED (log $(TB_DIR)/selftest/selftest.log)"; exit 1; fi

# ----------------------------------------------------------------------------
# Lint of the testbench, with its waivers in dv/tb/tdmc_tb_lint.vlt
# ----------------------------------------------------------------------------
# The dataflow peephole pass is left out for the reason given at the lint
# target of the top Makefile. It took two thirds of the run here.
TB_LINT_VFLAGS := --lint-only -Wall -fno-dfg-peephole --timing --timescale 1ns/1ps
TB_SLANG       ?= slang

tb-lint: $(TB_DIR)/tdmc_test_list_pkg.sv
	$(TB_VERILATOR) $(TB_LINT_VFLAGS) -Idv/models \
	    dv/tb/tdmc_tb_lint.vlt rtl/tdmc_pkg.sv $(TB_MODEL_SRCS) dv/models/tdmc_model_selftest.sv \
	    --top-module tdmc_model_selftest
	$(TB_VERILATOR) $(TB_LINT_VFLAGS) \
	    -Idv/models -Idv/bfm -Idv/tb -I$(TB_TEST_DIR) -I$(TB_DIR) dv/tb/tdmc_tb_lint.vlt \
	    $(TB_WAIVERS) -f $(TB_RTL_F) $(TB_MODEL_SRCS) $(TB_SRCS) $(if $(TB_REF_F),-f $(TB_REF_F)) \
	    $(TB_DIR)/tdmc_test_list_pkg.sv $(TB_TOP_SRCS) --top-module tdmc_tb_top
	$(TB_SLANG) -Werror --timescale 1ns/1ps -I dv/models rtl/tdmc_pkg.sv $(TB_MODEL_SRCS) \
	    dv/models/tdmc_model_selftest.sv --top tdmc_model_selftest
	$(TB_SLANG) -Werror --timescale 1ns/1ps -I dv/models -I dv/bfm -I dv/tb -I $(TB_TEST_DIR) -I $(TB_DIR) \
	    -f $(TB_RTL_F) $(TB_MODEL_SRCS) $(TB_SRCS) $(if $(TB_REF_F),-f $(TB_REF_F)) \
	    $(TB_DIR)/tdmc_test_list_pkg.sv $(TB_TOP_SRCS) --top tdmc_tb_top

tb-clean:
	rm -rf $(TB_DIR)
