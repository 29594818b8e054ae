# directed slice tests: design-review cases and the protocol-model counterexamples

SLICE_DIR_BUILD := $(BUILD)/slice_directed
SLICE_DIR_SRC := dv/units/slice_directed
SLICE_DIR_SEED ?= 1
SLICE_DIR_RTL := rtl/pkg/alp_cfg_full_pkg.sv rtl/pkg/alp_pkg.sv \
  $(filter-out %pkg.sv,$(shell cat rtl/common/alp_common.f)) rtl/macros/fakeregfile_128x64.sv \
  $(shell cat rtl/slice/alp_slice.f)
SLICE_DIR_CPP := $(SLICE_DIR_SRC)/slice_tb.cpp $(SLICE_DIR_SRC)/slice_directed.cpp

.PHONY: test-slice-directed

$(SLICE_DIR_BUILD)/Valp_slice: $(SLICE_DIR_RTL) $(SLICE_DIR_CPP) $(SLICE_DIR_SRC)/slice_tb.h
	@mkdir -p $(SLICE_DIR_BUILD)
	$(VERILATOR) --cc --exe --build --build-jobs 2 -j 2 --assert --public-flat-rw \
	  -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
	  --top-module alp_slice -Mdir $(SLICE_DIR_BUILD) -o Valp_slice \
	  -CFLAGS "-std=c++17 -O1 -I$(CURDIR)/$(SLICE_DIR_SRC)" \
	  $(SLICE_DIR_RTL) $(abspath $(SLICE_DIR_CPP)) > $(SLICE_DIR_BUILD)/build.log 2>&1 || \
	  { tail -40 $(SLICE_DIR_BUILD)/build.log; exit 1; }

test-slice-directed: $(SLICE_DIR_BUILD)/Valp_slice
	$(SLICE_DIR_BUILD)/Valp_slice +seed=$(SLICE_DIR_SEED) +verilator+seed+$(SLICE_DIR_SEED) \
	  +verilator+rand+reset+2 | tee $(SLICE_DIR_BUILD)/test.log

TEST_TARGETS += test-slice-directed
