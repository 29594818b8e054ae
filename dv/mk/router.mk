ROUTER_BUILD := $(BUILD)/router$(COV_TAG)
ROUTER_VFLAGS := --binary --timing --assert --build-jobs 2 -O2 -Wno-fatal -Wno-lint -Wno-style \
  -CFLAGS "-O0" $(TB_UNROLL) --x-assign unique --x-initial unique $(if $(COV_DATA),$(COV_FLAGS))
ROUTER_SEEDS := 3 11 29
ROUTER_RTL := rtl/pkg/alp_cfg_full_pkg.sv rtl/pkg/alp_pkg.sv rtl/common/alp_fifo.sv rtl/common/alp_rr_arb.sv \
  $(filter rtl/mesh/alp_router%,$(shell cat rtl/mesh/alp_mesh.f))
ROUTER_BENCHES := alp_router_tb alp_router_mesh_tb

.PHONY: test-router

define router_bench
$(ROUTER_BUILD)/$(1)/V$(1): dv/units/router/$(1).sv $(ROUTER_RTL)
	@mkdir -p $$(@D)
	$(VERILATOR) $(ROUTER_VFLAGS) --top-module $(1) --Mdir $$(@D) $(ROUTER_RTL) $$< > $$(@D)/build.log 2>&1 \
	  || { tail -30 $$(@D)/build.log; exit 1; }
endef

$(foreach b,$(ROUTER_BENCHES),$(eval $(call router_bench,$(b))))

test-router: $(foreach b,$(ROUTER_BENCHES),$(ROUTER_BUILD)/$(b)/V$(b))
	@$(cov_start) for b in $(ROUTER_BENCHES); do for s in $(ROUTER_SEEDS); do \
	  echo "$$b, seed $$s:"; \
	  $(ROUTER_BUILD)/$$b/V$$b +verilator+seed+$$s $(call cov_file,$${b}_$$s) | tee $(ROUTER_BUILD)/$$b/run_$$s.log || true; \
	  rc=0; grep -q "router: PASS" $(ROUTER_BUILD)/$$b/run_$$s.log || rc=1; $(call cov_rc,$${b}_$$s) \
	  [ $$rc -eq 0 ] || { echo "FAIL $$b, seed $$s"; exit 1; }; \
	done; done

TEST_TARGETS += test-router
COV_SUITES += test-router
cov_runs_test-router = $(foreach b,$(ROUTER_BENCHES),$(foreach s,$(ROUTER_SEEDS),$(b)_$(s)))
