# ============================================================================
# cov.mk : coverage switch shared by the testbench makefiles
# ============================================================================
# COVERAGE=1 builds with line and user coverage into a separate directory, and
# each run writes its data under build/cov/dat/<COV_NAME>/. The test runner
# sets COV_NAME to the name in the test list.
COVERAGE   ?= 0
COV_NAME   ?= manual
COV_ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
COV_DATDIR := $(COV_ROOT)/build/cov/dat/$(COV_NAME)

ifeq ($(COVERAGE),1)
COV_VFLAGS := --coverage-line --coverage-user
COV_SUFFIX := _cov
cov_file    = +verilator+coverage+file+$(COV_DATDIR)/$(1).dat
cov_prepare = mkdir -p $(COV_DATDIR) && rm -f $(COV_DATDIR)/$(1).dat
else
COV_VFLAGS :=
COV_SUFFIX :=
cov_file    =
cov_prepare = true
endif
