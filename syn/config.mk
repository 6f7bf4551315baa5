# ============================================================================
# config.mk : OpenROAD flow settings for tdmc_top on ASAP7
# ============================================================================
TDMC_ROOT              := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM         = asap7
# A flat-port unit or a layout wrapper from rtl/tdmc_pnr.f can be named
# instead, with the same sources and SDC
export DESIGN_NAME     ?= tdmc_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
export VERILOG_FILES    = $(addprefix $(TDMC_ROOT)/,$(shell grep -hv '^\s*\#' $(TDMC_ROOT)/rtl/tdmc_top.f \
                                                              $(TDMC_ROOT)/rtl/tdmc_pnr.f))
export VERILOG_DEFINES  = -D TDMC_ASAP7_MACROS
export SDC_FILE         = $(TDMC_ROOT)/syn/constraints.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =
# Units above the platform's keep size (1,000 gate equivalents) stay
# separate modules, so cells are counted per unit
export SYNTH_HIERARCHICAL ?= 1

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Register-file macros of the port buffers
# ----------------------------------------------------------------------------
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# ----------------------------------------------------------------------------
# Floorplan
# ----------------------------------------------------------------------------
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.55

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
# Hold is repaired to 20 ps, not to zero, because the parasitics extracted
# after detailed routing can take a few ps from the global-route estimate
# that the repair works on. Runs with thousands of output ports take more
# (Makefile, PNR_HOLD_*).
export HOLD_SLACK_MARGIN ?= 20
