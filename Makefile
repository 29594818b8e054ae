SHELL := bash
.SHELLFLAGS := -eo pipefail -c

BUILD ?= build
JOBS ?= 4
VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format

RTL_F := rtl/alp_cluster.f
RTL_REDUCED_F := rtl/alp_cluster_reduced.f
MACROS_F := rtl/macros/alp_macros.f
TOP := alp_cluster

# Coverage counters in the test builds: with COV_DATA set, every suite that feeds the
# coverage report builds its models instrumented, in folders of their own, and each of its
# runs writes <run>.dat and <run>.rc (its exit code) into COV_DATA.
COV_DATA ?=
COV_FLAGS := --coverage-line --coverage-user
COV_TAG := $(if $(COV_DATA),_cov)
# The unit testbenches whose runs are short keep their loops rolled. Unrolled, every loop
# of the testbench and the RTL is copied up to 64 times, which made the router testbench's
# C++ four times larger and its compile three times longer, with the same output.
TB_UNROLL := --unroll-count 1
COV_SUITES :=
cov_start = $(if $(COV_DATA),mkdir -p $(COV_DATA);)
cov_file = $(if $(COV_DATA),+verilator+coverage+file+$(COV_DATA)/$(1).dat)
cov_rc = $(if $(COV_DATA),echo $$rc >$(COV_DATA)/$(1).rc;)

# unit and top-level test fragments append their targets here, and CI runs
# every target of both lists as its own job
TEST_TARGETS :=
CI_TARGETS := lint elab formal coverage mutants-ci

.PHONY: all lint lint-format format test elab model clean print-test-targets print-ci-targets mutants-ci

all: lint test elab

include $(sort $(wildcard dv/mk/*.mk))
include syn/units.mk
include $(sort $(wildcard tools/*.mk))

# lint: both builds, both linters; waivers sit in the RTL beside their reasons
LINT_BUILDS := full reduced
lint_f_full := $(RTL_F)
lint_f_reduced := $(RTL_REDUCED_F)

lint: $(addprefix lint-verilator-,$(LINT_BUILDS)) $(addprefix lint-slang-,$(LINT_BUILDS)) lint-format
	@echo "lint: passed"

# every RTL file must be as the formatter writes it with the house flags
lint-format:
	@bad=0; for f in $$(find rtl -name '*.sv' | sort); do \
	  $(VERIBLE_FORMAT) --flagfile=rtl/verible.flags --verify $$f >/dev/null 2>&1 || { echo "not formatted: $$f"; bad=1; }; \
	done; [ $$bad -eq 0 ] && echo "lint-format: every RTL file formatted"

format:
	for f in $$(find rtl -name '*.sv' | sort); do $(VERIBLE_FORMAT) --flagfile=rtl/verible.flags --inplace $$f; done

lint-verilator-%:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(lint_f_$*) -f $(MACROS_F)

lint-slang-%:
	$(SLANG) --quiet --top $(TOP) --error-limit 50 -Werror -f $(lint_f_$*) -f $(MACROS_F)

test: $(TEST_TARGETS)
	@echo "test: $(words $(TEST_TARGETS)) suites passed"

clean:
	rm -rf $(BUILD)

print-test-targets:
	@echo $(TEST_TARGETS)

print-ci-targets:
	@echo $(CI_TARGETS) $(TEST_TARGETS)

# mutants: each row of dv/mutants/mutants.csv on a copy of the tree, against its test
mutants-ci:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --build $(BUILD)/mutants
