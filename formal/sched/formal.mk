# ============================================================================
# formal.mk : scheduler proof harness in simulation
# ============================================================================
ROOT      ?= .
BUILD_DIR ?= $(ROOT)/build/formal
SEEDS     ?= 1 2 4
# Harness parameters of the simulation, for example -GPROFILE=3 -GAGE_THRESH=1
SIM_PARAMS ?=
SCHED_DIR := $(ROOT)/formal/sched

SCHED_RTL := $(addprefix $(ROOT)/rtl/,tdmc_pkg.sv tdmc_cfg_if.sv tdmc_queue_if.sv \
               tdmc_bank_if.sv tdmc_cmd_if.sv tdmc_maint_if.sv tdmc_rd_result_if.sv \
               tdmc_age_matrix.sv tdmc_sched_entry.sv tdmc_sched_maint.sv tdmc_sched_mode.sv \
               tdmc_sched_owner.sv tdmc_sched_rows.sv tdmc_sched_pick.sv tdmc_sched.sv tdmc_timing_conv.sv \
               tdmc_timing_bank.sv tdmc_timing_rank.sv tdmc_timing.sv tdmc_refresh_zq.sv \
               tdmc_refresh_rank.sv tdmc_refresh.sv tdmc_init_seq.sv tdmc_dbi_switch.sv \
               tdmc_phy_hs.sv tdmc_init.sv)

SIM_FILES := $(SCHED_DIR)/tdmc_sched_formal.sv $(SCHED_DIR)/tdmc_sched_formal_sva.sv \
             $(SCHED_DIR)/tdmc_sched_sim.sv

.PHONY: formal-sim clean

# The same properties as concurrent assertions in Verilator
formal-sim: $(BUILD_DIR)/sim/Vtdmc_sched_sim
	for seed in $(SEEDS); do $(BUILD_DIR)/sim/Vtdmc_sched_sim +seed=$$seed || exit 1; done

$(BUILD_DIR)/sim/Vtdmc_sched_sim: $(SCHED_RTL) $(SIM_FILES)
	mkdir -p $(BUILD_DIR)/sim
	verilator --binary --timing --assert -j 2 --build-jobs 2 -Wno-fatal -Wno-lint -Wno-style \
	  --timescale 1ns/1ps --top-module tdmc_sched_sim $(SIM_PARAMS) -MAKEFLAGS "OPT_FAST=-O1" \
	  -Mdir $(abspath $(BUILD_DIR))/sim $(SCHED_RTL) $(SIM_FILES)

clean:
	rm -rf $(BUILD_DIR)/sim
