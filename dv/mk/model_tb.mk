# reference model self-test and the random slice testbench

MODEL_DIR := dv/model
MODEL_BUILD := $(BUILD)/model
MODEL_LIB_SRCS := $(wildcard $(MODEL_DIR)/alp_model_*.cpp)
MODEL_HDRS := $(wildcard $(MODEL_DIR)/*.h)
MODEL_CXXFLAGS := -std=c++20 -O1 -Wall -Wextra

SLICE_TB_DIR := dv/units/slice
SLICE_TB_OBJ := $(MODEL_BUILD)/slice_obj$(COV_TAG)
SLICE_TB_BIN := $(SLICE_TB_OBJ)/alp_slice_tb
SLICE_TB_SEEDS ?= $(shell seq 1 16) 1012
SLICE_TB_CYCLES ?= 40000
SLICE_TB_HOT_SEEDS ?= $(shell seq 101 108)
SLICE_RTL_F := rtl/common/alp_common.f rtl/macros/alp_macros.f rtl/slice/alp_slice.f
SLICE_RTL := rtl/pkg/alp_cfg_full_pkg.sv rtl/pkg/alp_pkg.sv \
  $(filter %.sv,$(shell cat $(SLICE_RTL_F)))

.PHONY: test-refmodel test-slice

ECC_TB_OBJ := $(MODEL_BUILD)/ecc_obj
ECC_TB_BIN := $(ECC_TB_OBJ)/alp_refmodel_ecc_tb
COMMON_RTL := rtl/pkg/alp_cfg_full_pkg.sv rtl/pkg/alp_pkg.sv \
  $(filter %.sv,$(shell cat rtl/common/alp_common.f))

$(MODEL_BUILD)/alp_refmodel_selftest: $(MODEL_LIB_SRCS) $(MODEL_DIR)/alp_refmodel_selftest.cpp \
    $(MODEL_HDRS)
	@mkdir -p $(@D)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_LIB_SRCS) $(MODEL_DIR)/alp_refmodel_selftest.cpp

# the shared SECDED cells must implement the model's code
$(ECC_TB_BIN): $(COMMON_RTL) $(MODEL_DIR)/alp_refmodel_ecc_tb.sv $(MODEL_DIR)/alp_refmodel_ecc_tb.cpp \
    $(MODEL_DIR)/alp_model_ecc.cpp $(MODEL_HDRS)
	@mkdir -p $(ECC_TB_OBJ)
	$(VERILATOR) --cc --exe --build --build-jobs 2 -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  --top-module alp_refmodel_ecc_tb -Mdir $(ECC_TB_OBJ) -o alp_refmodel_ecc_tb \
	  -CFLAGS "-std=c++20 -O1 -I$(CURDIR)/$(MODEL_DIR)" \
	  rtl/pkg/alp_cfg_full_pkg.sv rtl/pkg/alp_pkg.sv -f rtl/common/alp_common.f \
	  $(MODEL_DIR)/alp_refmodel_ecc_tb.sv \
	  $(abspath $(MODEL_DIR)/alp_refmodel_ecc_tb.cpp $(MODEL_DIR)/alp_model_ecc.cpp) \
	  > $(ECC_TB_OBJ)/build.log 2>&1 || { tail -40 $(ECC_TB_OBJ)/build.log; exit 1; }

test-refmodel: $(MODEL_BUILD)/alp_refmodel_selftest $(ECC_TB_BIN)
	$(MODEL_BUILD)/alp_refmodel_selftest
	$(ECC_TB_BIN)

$(SLICE_TB_BIN): $(SLICE_RTL) $(SLICE_RTL_F) $(SLICE_TB_DIR)/alp_slice_tb_top.sv \
    $(SLICE_TB_DIR)/alp_slice_tb.cpp $(SLICE_TB_DIR)/alp_slice_presence.h $(MODEL_LIB_SRCS) $(MODEL_HDRS)
	@mkdir -p $(SLICE_TB_OBJ)
	$(VERILATOR) --cc --exe --build --build-jobs 2 -j 2 --assert $(if $(COV_DATA),$(COV_FLAGS)) \
	  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  --top-module alp_slice_tb_top -Mdir $(SLICE_TB_OBJ) -o alp_slice_tb \
	  -CFLAGS "-std=c++20 -O1 -I$(CURDIR)/$(MODEL_DIR)" \
	  rtl/pkg/alp_cfg_full_pkg.sv rtl/pkg/alp_pkg.sv $(addprefix -f ,$(SLICE_RTL_F)) \
	  $(SLICE_TB_DIR)/alp_slice_tb_top.sv \
	  $(abspath $(SLICE_TB_DIR)/alp_slice_tb.cpp $(MODEL_LIB_SRCS)) > $(SLICE_TB_OBJ)/build.log 2>&1 \
	  || { tail -40 $(SLICE_TB_OBJ)/build.log; exit 1; }

test-slice: $(SLICE_TB_BIN)
	@$(cov_start) rc=0; $(SLICE_TB_BIN) +verilator+seed+7 +verilator+rand+reset+2 +cycles=$(SLICE_TB_CYCLES) \
	  $(addprefix +seed=,$(SLICE_TB_SEEDS)) $(if $(COV_DATA),+coverage_file=$(COV_DATA)/slice.dat) \
	  || rc=$$?; $(call cov_rc,slice) exit $$rc
	@rc=0; $(SLICE_TB_BIN) +verilator+seed+7 +verilator+rand+reset+2 +cbo_order +seed=3 \
	  $(if $(COV_DATA),+coverage_file=$(COV_DATA)/slice_cbo_order.dat) || rc=$$?; \
	  $(call cov_rc,slice_cbo_order) exit $$rc
	@rc=0; $(SLICE_TB_BIN) +verilator+seed+7 +verilator+rand+reset+2 +hot +cycles=$(SLICE_TB_CYCLES) \
	  $(addprefix +seed=,$(SLICE_TB_HOT_SEEDS)) $(if $(COV_DATA),+coverage_file=$(COV_DATA)/slice_hot.dat) \
	  || rc=$$?; $(call cov_rc,slice_hot) exit $$rc

TEST_TARGETS += test-refmodel test-slice
COV_SUITES += test-slice
cov_runs_test-slice = slice slice_cbo_order slice_hot
