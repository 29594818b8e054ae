TOP_UNITS_BUILD := $(BUILD)/top_units$(COV_TAG)
# built without optimization, which saves more compile time than the runs lose, in
# test-mem too
TOP_UNITS_VFLAGS := --binary --timing --assert --build-jobs 2 -O2 -Wno-fatal -Wno-lint -Wno-style \
  -CFLAGS "-O0" $(TB_UNROLL) --x-assign unique --x-initial unique $(if $(COV_DATA),$(COV_FLAGS))
TOP_UNITS_COMMON := $(shell cat rtl/common/alp_common.f rtl/macros/alp_macros.f)
TOP_UNITS_MEM := $(TOP_UNITS_COMMON) $(shell cat rtl/mem/alp_mem.f)
TOP_UNITS_CTRL := $(TOP_UNITS_MEM) $(shell cat rtl/ctrl/alp_ctrl.f)
TOP_UNITS_BARRIER := $(shell cat rtl/barrier/alp_barrier.f)

.PHONY: test-mem test-ctrl test-barrier

# one model per unit and configuration: name, configuration, top, sources, included files
define top_units_build
$(TOP_UNITS_BUILD)/$(1)_$(2)/V$(3): $(4) $(5) rtl/pkg/alp_pkg.sv rtl/pkg/alp_cfg_$(2)_pkg.sv
	@mkdir -p $$(@D)
	$$(VERILATOR) $$(TOP_UNITS_VFLAGS) --top-module $(3) --Mdir $$(@D) $(addprefix -I,$(sort $(dir $(5)))) \
	  rtl/pkg/alp_cfg_$(2)_pkg.sv rtl/pkg/alp_pkg.sv $(4) > $$(@D)/build.log 2>&1 \
	  || { tail -30 $$(@D)/build.log; exit 1; }
endef

$(eval $(call top_units_build,mem,full,alp_mem_tb,$(TOP_UNITS_MEM) dv/units/mem/alp_mem_tb.sv))
$(eval $(call top_units_build,mem,reduced,alp_mem_tb,$(TOP_UNITS_MEM) dv/units/mem/alp_mem_tb.sv))
$(eval $(call top_units_build,ctrl,full,alp_ctrl_tb,$(TOP_UNITS_CTRL) dv/units/ctrl/alp_ctrl_tb.sv,dv/units/ctrl/alp_ctrl_tb_cases.svh))
$(eval $(call top_units_build,axi_iso,full,alp_axi_iso_tb,$(TOP_UNITS_CTRL) dv/units/ctrl/alp_axi_iso_tb.sv))
$(eval $(call top_units_build,barrier,full,alp_barrier_tb,$(TOP_UNITS_BARRIER) dv/units/barrier/alp_barrier_tb.sv))
$(eval $(call top_units_build,barrier_tree,full,alp_barrier_tree_tb,$(TOP_UNITS_BARRIER) dv/units/barrier/alp_barrier_tree_tb.sv))

# run one model with a fixed seed and look for its pass line; the data file is named by the
# model's folder
define top_units_run
	@$(cov_start) $(1) +verilator+seed+$(2) $(call cov_file,$(notdir $(patsubst %/,%,$(dir $(1))))) \
	  > $(dir $(1))run.log 2>&1 || true
	@grep -v '^-' $(dir $(1))run.log | tail -12
	@rc=0; grep -q "^PASS $(3)" $(dir $(1))run.log || rc=1; \
	  $(call cov_rc,$(notdir $(patsubst %/,%,$(dir $(1))))) exit $$rc
endef

test-mem: $(TOP_UNITS_BUILD)/mem_full/Valp_mem_tb $(TOP_UNITS_BUILD)/mem_reduced/Valp_mem_tb
	$(call top_units_run,$(TOP_UNITS_BUILD)/mem_full/Valp_mem_tb,3,mem)
	$(call top_units_run,$(TOP_UNITS_BUILD)/mem_reduced/Valp_mem_tb,5,mem)

test-ctrl: $(TOP_UNITS_BUILD)/ctrl_full/Valp_ctrl_tb $(TOP_UNITS_BUILD)/axi_iso_full/Valp_axi_iso_tb
	$(call top_units_run,$(TOP_UNITS_BUILD)/ctrl_full/Valp_ctrl_tb,7,ctrl)
	$(call top_units_run,$(TOP_UNITS_BUILD)/axi_iso_full/Valp_axi_iso_tb,13,axi_iso)

test-barrier: $(TOP_UNITS_BUILD)/barrier_full/Valp_barrier_tb \
  $(TOP_UNITS_BUILD)/barrier_tree_full/Valp_barrier_tree_tb
	$(call top_units_run,$(TOP_UNITS_BUILD)/barrier_full/Valp_barrier_tb,9,barrier)
	$(call top_units_run,$(TOP_UNITS_BUILD)/barrier_tree_full/Valp_barrier_tree_tb,17,barrier_tree)

TEST_TARGETS += test-mem test-ctrl test-barrier
COV_SUITES += test-mem test-ctrl test-barrier
cov_runs_test-mem = mem_full mem_reduced
cov_runs_test-ctrl = ctrl_full axi_iso_full
cov_runs_test-barrier = barrier_full barrier_tree_full
