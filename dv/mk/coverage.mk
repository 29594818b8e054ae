# Line, branch and cover-point coverage. With COV_DATA set, the suites of COV_SUITES build
# their testbenches and the top-level models with coverage counters, run exactly their usual
# runs and write one data file per run. The report merges the files per RTL file. CI runs
# each suite once this way as its own job and reports from their folders at the end.
COV_BUILD := $(BUILD)/coverage
COV_JOBS ?= $(shell nproc)
COV_MIN ?= 90
COV_DIR := dv/coverage
COV_DUMP_SV := $(COV_DIR)/alp_cov_dump.sv
COV_DUMP_CPP := $(abspath $(COV_DIR)/alp_cov_dump.cpp)
COV_CLUSTER_SV := $(COV_DUMP_SV) $(COV_DIR)/alp_cov_cluster.sv $(COV_DIR)/alp_cov_bind_cluster.sv \
  $(COV_DIR)/alp_cov_hpm.sv $(COV_DIR)/alp_cov_bind_hpm.sv

# folders that hold the data files, and every run that must have written one
COV_FROM ?= $(COV_BUILD)/dat
COV_EXPECT = $(foreach t,$(COV_SUITES),$(addprefix $(t):,$(cov_runs_$(t))))

.PHONY: coverage coverage-report print-cov-suites

# A failed run shows up in the report, so the report always runs.
coverage:
	@rm -rf $(COV_BUILD)/dat
	@$(MAKE) --no-print-directory -k -j$(COV_JOBS) COV_DATA=$(COV_BUILD)/dat $(COV_SUITES) || true
	@$(MAKE) --no-print-directory coverage-report COV_FROM=$(COV_BUILD)/dat

coverage-report:
	$(shell mkdir -p $(COV_BUILD))$(file >$(COV_BUILD)/expected.txt,$(COV_EXPECT))
	@python3 $(COV_DIR)/alp_cov_report.py --min $(COV_MIN) --exclusions $(COV_DIR)/exclusions.txt \
	  --out $(COV_BUILD) --expected $(COV_BUILD)/expected.txt $(addprefix --data ,$(wildcard $(COV_FROM)))

print-cov-suites:
	@echo $(COV_SUITES)
