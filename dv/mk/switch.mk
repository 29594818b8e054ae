SWITCH_BUILD := $(BUILD)/switch$(COV_TAG)
SWITCH_VFLAGS := --binary --timing --assert --build-jobs 2 -O2 -Wno-fatal -Wno-lint -Wno-style \
  -CFLAGS "-O0" $(TB_UNROLL) --x-assign unique --x-initial unique $(if $(COV_DATA),$(COV_FLAGS))
SWITCH_CONFIGS := full reduced
SWITCH_SEEDS := 7 21

SWITCH_RTL := rtl/common/alp_fifo.sv rtl/common/alp_rr_arb.sv $(shell cat rtl/switch/alp_switch.f)
ICACHE_RTL := $(shell cat rtl/common/alp_common.f rtl/macros/alp_macros.f rtl/icache/alp_icache.f)

.PHONY: test-switch test-icache

$(SWITCH_BUILD)/switch_%/Valp_switch_tb: dv/units/switch/alp_switch_tb.sv $(SWITCH_RTL) rtl/pkg/alp_pkg.sv rtl/pkg/alp_cfg_%_pkg.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(SWITCH_VFLAGS) --top-module alp_switch_tb --Mdir $(@D) \
	  rtl/pkg/alp_cfg_$*_pkg.sv rtl/pkg/alp_pkg.sv $(SWITCH_RTL) $< > $(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; exit 1; }

$(SWITCH_BUILD)/icache_%/Valp_icache_tb: dv/units/icache/alp_icache_tb.sv $(ICACHE_RTL) rtl/pkg/alp_pkg.sv rtl/pkg/alp_cfg_full_pkg.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(SWITCH_VFLAGS) --top-module alp_icache_tb -GPORTS=$* --Mdir $(@D) \
	  rtl/pkg/alp_cfg_full_pkg.sv rtl/pkg/alp_pkg.sv $(ICACHE_RTL) $< > $(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; exit 1; }

test-switch: $(foreach c,$(SWITCH_CONFIGS),$(SWITCH_BUILD)/switch_$(c)/Valp_switch_tb)
	@$(cov_start) for c in $(SWITCH_CONFIGS); do for s in $(SWITCH_SEEDS); do \
	  echo "switch, $$c build, seed $$s:"; \
	  rc=0; $(SWITCH_BUILD)/switch_$$c/Valp_switch_tb +verilator+seed+$$s $(call cov_file,switch_$${c}_$$s) \
	    | tee $(SWITCH_BUILD)/switch_$$c/run_$$s.log || rc=$$?; \
	  grep -q "switch: PASS" $(SWITCH_BUILD)/switch_$$c/run_$$s.log || rc=1; \
	  $(call cov_rc,switch_$${c}_$$s) [ $$rc -eq 0 ] || exit 1; \
	done; done

# a pair with two quads, and the last pair of a build with an odd number of quads
ICACHE_PORTS := 8 4

test-icache: $(foreach p,$(ICACHE_PORTS),$(SWITCH_BUILD)/icache_$(p)/Valp_icache_tb)
	@$(cov_start) for p in $(ICACHE_PORTS); do for s in $(SWITCH_SEEDS); do \
	  echo "icache, $$p ports, seed $$s:"; \
	  rc=0; $(SWITCH_BUILD)/icache_$$p/Valp_icache_tb +verilator+seed+$$s $(call cov_file,icache_$${p}_$$s) \
	    | tee $(SWITCH_BUILD)/icache_$$p/run_$$s.log || rc=$$?; \
	  grep -q "icache: PASS" $(SWITCH_BUILD)/icache_$$p/run_$$s.log || rc=1; \
	  $(call cov_rc,icache_$${p}_$$s) [ $$rc -eq 0 ] || exit 1; \
	done; done

TEST_TARGETS += test-switch test-icache
COV_SUITES += test-switch test-icache
cov_runs_test-switch = $(foreach c,$(SWITCH_CONFIGS),$(foreach s,$(SWITCH_SEEDS),switch_$(c)_$(s)))
cov_runs_test-icache = $(foreach p,$(ICACHE_PORTS),$(foreach s,$(SWITCH_SEEDS),icache_$(p)_$(s)))
