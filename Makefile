SHELL := bash
.SHELLFLAGS := -eo pipefail -c

BUILD ?= build
JOBS ?= 4
VERILATOR ?= verilator
SLANG ?= slang

RTL_F := rtl/alp_cluster.f
RTL_REDUCED_F := rtl/alp_cluster_reduced.f
MACROS_F := rtl/macros/alp_macros.f
TOP := alp_cluster

# unit and top-level test fragments append their targets here
TEST_TARGETS :=

.PHONY: all lint test elab model clean

all: lint test elab

include $(sort $(wildcard dv/mk/*.mk))

test: $(TEST_TARGETS)
	@echo "test: $(words $(TEST_TARGETS)) suites passed"

clean:
	rm -rf $(BUILD)
