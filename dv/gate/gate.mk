# ============================================================================
# gate.mk : netlist reset check from X with Icarus Verilog
# ============================================================================
GATE_DIR      ?= build/gate
GATE_NETLIST  ?= build/synth/results/asap7/tdmc_top/base/1_2_yosys.v
GATE_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_ORDERS   ?= both core apb
GATE_TIMEOUT  ?= 3600
IVERILOG      ?= iverilog
VVP           ?= vvp

GATE_LIB_DIR  ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM

GATE_CELLS    := $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_MACROS   := rtl/tdmc_fakeregfile_model.sv dv/macros/fakeregfile_32x46.sv
GATE_XCHECK   := $(GATE_DIR)/xcheck/tdmc_gate_xcheck.vvp
GATE_CELL_LIBS := $(sort $(foreach group,AO OA INVBUF SIMPLE SEQ, \
                    $(wildcard $(GATE_LIB_DIR)/asap7sc7p5t_$(group)_RVT_TT_nldm_*.lib*)))

.PHONY: xcheck xcheck-build cells-check

# ----------------------------------------------------------------------------
# Cell models
# ----------------------------------------------------------------------------
# The Verilator testbench uses the two-state models of dv/gate/gate_cells.py.
# Each is compared here with the flow's model of the same cell over every
# input combination, and a flop over a sequence of clock edges.
cells-check:
	@command -v $(IVERILOG) >/dev/null || { echo "cells-check: $(IVERILOG) missing"; exit 1; }
	@test -n "$(GATE_CELL_LIBS)" || { echo "cells-check: Liberty files missing in '$(GATE_LIB_DIR)'"; exit 1; }
	@mkdir -p $(GATE_DIR)/cells
	@python3 dv/gate/gate_cells.py --lib $(GATE_CELL_LIBS) --out $(GATE_DIR)/cells/asap7_cells.v \
	    --check $(GATE_DIR)/cells/check.v
	@$(IVERILOG) -g2012 -o $(GATE_DIR)/cells/check.vvp -s gate_cells_check \
	    $(GATE_CELLS) $(GATE_DIR)/cells/check.v > $(GATE_DIR)/cells/build.log 2>&1 || \
	 { tail -n 20 $(GATE_DIR)/cells/build.log; echo "cells-check: build FAILED"; exit 1; }
	@$(VVP) -n $(GATE_DIR)/cells/check.vvp > $(GATE_DIR)/cells/check.log 2>&1; status=$$?; \
	 grep "^MISMATCH\|^CELLS" $(GATE_DIR)/cells/check.log | head -n 20; \
	 if [ $$status -ne 0 ] || ! grep -q "^CELLS PASSED" $(GATE_DIR)/cells/check.log; then \
	   echo "cells-check: FAILED (log $(GATE_DIR)/cells/check.log)"; exit 1; fi

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
# The cell library draws "sorry" notes for its specify paths, which are not
# simulated. A port width warning means the testbench widths no longer match
# the netlist, so it fails the build.
xcheck-build: $(GATE_XCHECK)

$(GATE_XCHECK): $(GATE_NETLIST) $(GATE_MACROS) dv/gate/tdmc_gate_xcheck.sv dv/gate/gate.mk
	@command -v $(IVERILOG) >/dev/null || { echo "xcheck: $(IVERILOG) missing"; exit 1; }
	@test -d "$(GATE_CELL_DIR)" || { echo "xcheck: cell models missing in '$(GATE_CELL_DIR)'"; exit 1; }
	@mkdir -p $(GATE_DIR)/xcheck
	@timeout $(GATE_TIMEOUT) $(IVERILOG) -g2012 -o $@.tmp -s tdmc_gate_xcheck \
	    $(GATE_CELLS) $(GATE_MACROS) $(GATE_NETLIST) dv/gate/tdmc_gate_xcheck.sv \
	    > $(GATE_DIR)/xcheck/build.log 2>&1; status=$$?; \
	 if [ $$status -ne 0 ]; then \
	   tail -n 20 $(GATE_DIR)/xcheck/build.log; \
	   echo "xcheck: build FAILED with status $$status (log $(GATE_DIR)/xcheck/build.log)"; exit 1; fi; \
	 if grep -i "port.*expects\|padding\|pruning" $(GATE_DIR)/xcheck/build.log; then \
	   echo "xcheck: port width mismatch (log $(GATE_DIR)/xcheck/build.log)"; exit 1; fi
	@mv $@.tmp $@

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# Each order runs from X and passes only on its pass line
xcheck: $(GATE_XCHECK)
	@failed=0; \
	 for order in $(GATE_ORDERS); do \
	   log=$(GATE_DIR)/xcheck/$$order.log; \
	   timeout $(GATE_TIMEOUT) $(VVP) -n $(GATE_XCHECK) +ORDER=$$order > $$log 2>&1; status=$$?; \
	   grep "^X:\|^XCHECK" $$log; \
	   if [ $$status -ne 0 ] || ! grep -q "^XCHECK PASSED: $$order " $$log; then \
	     echo "xcheck: $$order reset FAILED with status $$status (log $$log)"; failed=1; fi; \
	 done; \
	 exit $$failed
