MESH_IF_BUILD := $(BUILD)/mesh_if$(COV_TAG)
# public package parameters keep the package, and the points of home_slice, in the coverage build
MESH_IF_VFLAGS := --binary --timing --assert --build-jobs 2 -O2 -Wno-fatal -Wno-lint -Wno-style \
  -CFLAGS "-O0" $(TB_UNROLL) --x-assign unique --x-initial unique $(if $(COV_DATA),$(COV_FLAGS) --public-params)
MESH_IF_CONFIGS := full reduced
MESH_IF_SEEDS := 3 11

# the run register is built with the interface, which feeds its counts
MESH_IF_RTL := rtl/common/alp_fifo.sv rtl/common/alp_rr_arb.sv \
  $(filter rtl/mesh/alp_mesh_if% rtl/mesh/alp_mesh_run%,$(shell cat rtl/mesh/alp_mesh.f))
MESH_IF_TB := dv/units/mesh_if/alp_mesh_if_tb.sv

.PHONY: test-meshif

$(MESH_IF_BUILD)/%/Valp_mesh_if_tb: $(MESH_IF_TB) $(MESH_IF_RTL) rtl/pkg/alp_pkg.sv rtl/pkg/alp_cfg_%_pkg.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(MESH_IF_VFLAGS) --top-module alp_mesh_if_tb --Mdir $(@D) \
	  rtl/pkg/alp_cfg_$*_pkg.sv rtl/pkg/alp_pkg.sv $(MESH_IF_RTL) $< > $(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; exit 1; }

test-meshif: $(foreach c,$(MESH_IF_CONFIGS),$(MESH_IF_BUILD)/$(c)/Valp_mesh_if_tb)
	@$(cov_start) for c in $(MESH_IF_CONFIGS); do for s in $(MESH_IF_SEEDS); do \
	  echo "mesh_if, $$c build, seed $$s:"; \
	  $(MESH_IF_BUILD)/$$c/Valp_mesh_if_tb +verilator+seed+$$s $(call cov_file,mesh_if_$${c}_$$s) \
	    > $(MESH_IF_BUILD)/$$c/run_$$s.log 2>&1 || true; \
	  grep -E "ERROR|PASS|FAIL|Assertion|failed" $(MESH_IF_BUILD)/$$c/run_$$s.log | head -20; \
	  rc=0; grep -q "^mesh_if: PASS" $(MESH_IF_BUILD)/$$c/run_$$s.log || rc=1; \
	  ! grep -q "Assertion failed" $(MESH_IF_BUILD)/$$c/run_$$s.log || rc=1; \
	  $(call cov_rc,mesh_if_$${c}_$$s) [ $$rc -eq 0 ] || exit 1; \
	done; done

TEST_TARGETS += test-meshif
COV_SUITES += test-meshif
cov_runs_test-meshif = $(foreach c,$(MESH_IF_CONFIGS),$(foreach s,$(MESH_IF_SEEDS),mesh_if_$(c)_$(s)))
