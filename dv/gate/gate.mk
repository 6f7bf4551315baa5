# ============================================================================
# gate.mk : reset and refresh checks from X with Icarus Verilog
# ============================================================================
GATE_DIR      ?= build/gate
GATE_NETLIST  ?= build/synth/results/asap7/tdmc_top/base/1_2_yosys.v
GATE_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_ORDERS   ?= both core apb
GATE_TIMEOUT  ?= 3600
TOP_MODULE    ?= tdmc_top
IVERILOG      ?= iverilog
VVP           ?= vvp

GATE_LIB_DIR  ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM

GATE_CELLS    := $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_MACROS   := rtl/tdmc_fakeregfile_model.sv dv/macros/fakeregfile_32x46.sv
GATE_XCHECK   := $(GATE_DIR)/xcheck/tdmc_gate_xcheck.vvp
GATE_INIT     := $(GATE_DIR)/init/tdmc_gate_init.vvp
GATE_CELL_LIBS := $(sort $(foreach group,AO OA INVBUF SIMPLE SEQ, \
                    $(wildcard $(GATE_LIB_DIR)/asap7sc7p5t_$(group)_RVT_TT_nldm_*.lib*)))

.PHONY: xcheck xcheck-build cells-check init-check init-check-rtl reset-proof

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

$(GATE_INIT): $(GATE_NETLIST) $(GATE_MACROS) dv/gate/tdmc_gate_init.sv dv/fw/tdmc_fw_regs.svh dv/gate/gate.mk
	@command -v $(IVERILOG) >/dev/null || { echo "init-check: $(IVERILOG) missing"; exit 1; }
	@test -d "$(GATE_CELL_DIR)" || { echo "init-check: cell models missing in '$(GATE_CELL_DIR)'"; exit 1; }
	@mkdir -p $(GATE_DIR)/init
	@timeout $(GATE_TIMEOUT) $(IVERILOG) -g2012 -Idv/fw -o $@.tmp -s tdmc_gate_init \
	    $(GATE_CELLS) $(GATE_MACROS) $(GATE_NETLIST) dv/gate/tdmc_gate_init.sv \
	    > $(GATE_DIR)/init/build.log 2>&1; status=$$?; \
	 if [ $$status -ne 0 ]; then \
	   tail -n 20 $(GATE_DIR)/init/build.log; \
	   echo "init-check: build FAILED with status $$status (log $(GATE_DIR)/init/build.log)"; exit 1; fi; \
	 if grep -i "port.*expects\|padding\|pruning" $(GATE_DIR)/init/build.log; then \
	   echo "init-check: port width mismatch (log $(GATE_DIR)/init/build.log)"; exit 1; fi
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

# Reset from X, APB programming, initialization and the refresh of both
# ranks, on the netlist
init-check: $(GATE_INIT)
	@log=$(GATE_DIR)/init/run.log; \
	 timeout $(GATE_TIMEOUT) $(VVP) -n $(GATE_INIT) > $$log 2>&1; status=$$?; \
	 grep "^X:\|^ERROR\|^rank\|^INITCHECK" $$log; \
	 if [ $$status -ne 0 ] || ! grep -q "^INITCHECK PASSED" $$log; then \
	   echo "init-check: FAILED with status $$status (log $$log)"; exit 1; fi

# ----------------------------------------------------------------------------
# Reset proof
# ----------------------------------------------------------------------------
# Every flop that the netlist maps with a synchronous reset takes its reset
# value while rst_n (presetn on the APB side) is low, proved module by module
# by Yosys's SAT solver with every flop left free. A four-state simulator can
# miss this where the mapped logic gives the reset value as a & ~a. The
# registers that the RTL leaves unreset but synthesis maps with a reset are
# waived in dv/gate/reset_waivers.txt.
RESET_PROOF_JOBS ?= 4

reset-proof:
	@command -v $(YOSYS) >/dev/null || { echo "reset-proof: $(YOSYS) missing"; exit 1; }
	@test -s $(GATE_NETLIST) || { echo "reset-proof: netlist $(GATE_NETLIST) missing"; exit 1; }
	@test -n "$(GATE_CELL_LIBS)" || { echo "reset-proof: Liberty files missing in '$(GATE_LIB_DIR)'"; exit 1; }
	@mkdir -p $(GATE_DIR)/reset_proof
	@timeout $(GATE_TIMEOUT) python3 dv/gate/reset_proof.py --netlist $(GATE_NETLIST) --lib $(GATE_CELL_LIBS) \
	    --waivers dv/gate/reset_waivers.txt --work $(GATE_DIR)/reset_proof --yosys $(YOSYS) \
	    --jobs $(RESET_PROOF_JOBS) > $(GATE_DIR)/reset_proof.log 2>&1; status=$$?; \
	 cat $(GATE_DIR)/reset_proof.log; \
	 if [ $$status -ne 0 ] || ! grep -q "^RESETPROOF PASSED" $(GATE_DIR)/reset_proof.log; then \
	   echo "reset-proof: FAILED with status $$status (log $(GATE_DIR)/reset_proof.log)"; exit 1; fi

# ----------------------------------------------------------------------------
# The same check on the RTL
# ----------------------------------------------------------------------------
# Icarus cannot read the RTL sources, so Yosys elaborates them with the
# synthesis front end, sources and defines and writes them out with no
# optimization that could resolve an X. An index out of range then reads X,
# as in any four-state simulator. Each unit stays a module of its own,
# because Icarus took ten times longer to generate code for the flat design.
# bwmuxmap writes bit-wise multiplexers, which Icarus has no model for, as
# gates. The queue is reduced as in the netlist check, and
# INIT_ENTRIES= (empty) elaborates the full size.
INIT_ENTRIES   ?= 16
INIT_RTL_DIR   := $(GATE_DIR)/rtl_e$(or $(INIT_ENTRIES),48)
INIT_RTL       := $(INIT_RTL_DIR)/tdmc_top_rtl.v
INIT_RTL_VVP   := $(INIT_RTL_DIR)/tdmc_gate_init.vvp
INIT_RTL_SRCS  := $(shell grep -hv '^\s*\#' rtl/tdmc_top.f rtl/tdmc_pnr.f)
YOSYS          ?= yosys

$(INIT_RTL): $(INIT_RTL_SRCS) rtl/tdmc_top.f rtl/tdmc_pnr.f dv/macros/fakeregfile_32x46.sv dv/gate/gate.mk
	@command -v $(YOSYS) >/dev/null || { echo "init-check-rtl: $(YOSYS) missing"; exit 1; }
	@mkdir -p $(INIT_RTL_DIR)
	@TMPDIR=/tmp timeout $(GATE_TIMEOUT) $(YOSYS) -q -l $(INIT_RTL_DIR)/yosys.log -p " \
	    read_verilog -sv -lib dv/macros/fakeregfile_32x46.sv; \
	    read_slang -D TDMC_ASAP7_MACROS --keep-hierarchy $(INIT_RTL_SRCS) --top $(TOP_MODULE) \
	      $(if $(INIT_ENTRIES),-G ENTRIES=$(INIT_ENTRIES)); \
	    hierarchy -check -top $(TOP_MODULE); \
	    proc; \
	    opt_clean; \
	    bwmuxmap; \
	    write_verilog -noattr $@.tmp" > /dev/null 2>&1; status=$$?; \
	 if [ $$status -ne 0 ]; then \
	   tail -n 20 $(INIT_RTL_DIR)/yosys.log; \
	   echo "init-check-rtl: elaboration FAILED with status $$status (log $(INIT_RTL_DIR)/yosys.log)"; exit 1; fi
	@mv $@.tmp $@

$(INIT_RTL_VVP): $(INIT_RTL) rtl/tdmc_fakeregfile_model.sv dv/macros/fakeregfile_32x46.sv \
                 dv/gate/tdmc_gate_init.sv dv/fw/tdmc_fw_regs.svh dv/gate/gate.mk
	@command -v $(IVERILOG) >/dev/null || { echo "init-check-rtl: $(IVERILOG) missing"; exit 1; }
	@timeout $(GATE_TIMEOUT) $(IVERILOG) -g2012 -Idv/fw -o $@.tmp -s tdmc_gate_init \
	    rtl/tdmc_fakeregfile_model.sv dv/macros/fakeregfile_32x46.sv $(INIT_RTL) dv/gate/tdmc_gate_init.sv \
	    > $(INIT_RTL_DIR)/build.log 2>&1; status=$$?; \
	 if [ $$status -ne 0 ]; then \
	   tail -n 20 $(INIT_RTL_DIR)/build.log; \
	   echo "init-check-rtl: build FAILED with status $$status (log $(INIT_RTL_DIR)/build.log)"; exit 1; fi; \
	 if grep -i "port.*expects\|padding\|pruning" $(INIT_RTL_DIR)/build.log; then \
	   echo "init-check-rtl: port width mismatch (log $(INIT_RTL_DIR)/build.log)"; exit 1; fi
	@mv $@.tmp $@

init-check-rtl: $(INIT_RTL_VVP)
	@log=$(INIT_RTL_DIR)/run.log; \
	 timeout $(GATE_TIMEOUT) $(VVP) -n $(INIT_RTL_VVP) > $$log 2>&1; status=$$?; \
	 grep "^X:\|^ERROR\|^rank\|^INITCHECK" $$log; \
	 if [ $$status -ne 0 ] || ! grep -q "^INITCHECK PASSED" $$log; then \
	   echo "init-check-rtl: FAILED with status $$status (log $$log)"; exit 1; fi
