# Line, branch and cover-point coverage. The unit testbenches and the reduced
# cluster are built again with coverage counters from the same sources and
# flags as their own fragments, every run writes its own data file, and the
# report merges them per RTL file. Not part of TEST_TARGETS.
COV_BUILD := $(BUILD)/coverage
COV_DAT := $(COV_BUILD)/dat
COV_LOG := $(COV_BUILD)/log
COV_JOBS ?= $(shell nproc)
COV_MIN ?= 90
COV_FLAGS := --coverage-line --coverage-user
COV_DIR := dv/coverage
COV_DUMP_SV := $(COV_DIR)/alp_cov_dump.sv
COV_DUMP_CPP := $(abspath $(COV_DIR)/alp_cov_dump.cpp)
COV_CLUSTER_SV := $(COV_DUMP_SV) $(COV_DIR)/alp_cov_cluster.sv $(COV_DIR)/alp_cov_bind_cluster.sv

.PHONY: coverage

# The rules need the source lists of fragments that are read after this one,
# so a second make reads them last.
COV_MAKE = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -f $(COV_DIR)/alp_coverage.mk

# A failed run shows up in the report as missing data, so the report always runs.
# Every model is built before the first run starts, because in one parallel make the
# runs of finished models were seen waiting behind the other builds for half an hour.
coverage:
	@$(COV_MAKE) -k -j$(COV_JOBS) coverage-builds || true
	@$(COV_MAKE) -k -j$(COV_JOBS) coverage-runs || true
	@$(COV_MAKE) coverage-report
