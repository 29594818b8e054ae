# directed slice tests: design-review cases and the protocol-model counterexamples

SLICE_DIR_BUILD := $(BUILD)/slice_directed$(COV_TAG)
SLICE_DIR_SRC := dv/units/slice_directed
SLICE_DIR_SEED ?= 1
SLICE_DIR_RTL := rtl/pkg/alp_cfg_full_pkg.sv rtl/pkg/alp_pkg.sv \
  $(filter-out %pkg.sv,$(shell cat rtl/common/alp_common.f)) rtl/macros/fakeregfile_128x64.sv \
  $(shell cat rtl/slice/alp_slice.f)
SLICE_DIR_CPP := $(SLICE_DIR_SRC)/slice_tb.cpp $(SLICE_DIR_SRC)/slice_directed.cpp
# the testbench writes no coverage itself, so a bound module writes it at the end
SLICE_DIR_COV_SV := $(if $(COV_DATA),dv/coverage/alp_cov_dump.sv dv/coverage/alp_cov_slice.sv \
  dv/coverage/alp_cov_bind_slice.sv)
SLICE_DIR_COV_CPP := $(if $(COV_DATA),$(abspath dv/coverage/alp_cov_dump.cpp))

.PHONY: test-slice-directed

$(SLICE_DIR_BUILD)/Valp_slice: $(SLICE_DIR_RTL) $(SLICE_DIR_CPP) $(SLICE_DIR_SRC)/slice_tb.h \
    dv/units/slice/alp_slice_presence.h \
    $(SLICE_DIR_COV_SV) $(SLICE_DIR_COV_CPP)
	@mkdir -p $(SLICE_DIR_BUILD)
	$(VERILATOR) --cc --exe --build --build-jobs 2 -j 2 --assert --public-flat-rw $(if $(COV_DATA),$(COV_FLAGS)) \
	  -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
	  --top-module alp_slice -Mdir $(SLICE_DIR_BUILD) -o Valp_slice \
	  -CFLAGS "-std=c++17 -O1 -I$(CURDIR)/$(SLICE_DIR_SRC)" \
	  $(SLICE_DIR_RTL) $(SLICE_DIR_COV_SV) $(abspath $(SLICE_DIR_CPP)) $(SLICE_DIR_COV_CPP) \
	  > $(SLICE_DIR_BUILD)/build.log 2>&1 || \
	  { tail -40 $(SLICE_DIR_BUILD)/build.log; exit 1; }

test-slice-directed: $(SLICE_DIR_BUILD)/Valp_slice
	@$(cov_start) rc=0; $(SLICE_DIR_BUILD)/Valp_slice +seed=$(SLICE_DIR_SEED) +verilator+seed+$(SLICE_DIR_SEED) \
	  +verilator+rand+reset+2 $(call cov_file,slice_directed) | tee $(SLICE_DIR_BUILD)/test.log || rc=$$?; \
	  $(call cov_rc,slice_directed) exit $$rc

TEST_TARGETS += test-slice-directed
COV_SUITES += test-slice-directed
cov_runs_test-slice-directed = slice_directed
