BLOCK_BUILD := $(BUILD)/block_unit$(COV_TAG)
# each seed runs in a few seconds, so the testbench is built without optimization
BLOCK_VFLAGS := --binary --timing --assert --build-jobs 2 -O2 -Wno-fatal -Wno-lint -Wno-style \
  -CFLAGS "-O0" $(TB_UNROLL) --x-assign unique --x-initial unique $(if $(COV_DATA),$(COV_FLAGS))
BLOCK_SRCS := rtl/pkg/alp_cfg_full_pkg.sv rtl/pkg/alp_pkg.sv $(shell cat rtl/common/alp_common.f) \
  rtl/ctrl/alp_axi_iso_master.sv $(shell cat rtl/block/alp_block.f) dv/units/block/alp_block_tb.sv
BLOCK_SEEDS ?= 3 11

.PHONY: test-block

$(BLOCK_BUILD)/Valp_block_tb: $(BLOCK_SRCS)
	@mkdir -p $(@D)
	$(VERILATOR) $(BLOCK_VFLAGS) --top-module alp_block_tb --Mdir $(@D) $(BLOCK_SRCS) \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

# every seed must pass; each run leaves its log beside the model
test-block: $(BLOCK_BUILD)/Valp_block_tb
	@$(cov_start) for s in $(BLOCK_SEEDS); do \
	  $(BLOCK_BUILD)/Valp_block_tb +verilator+seed+$$s +verilator+rand+reset+2 $(call cov_file,block_$$s) \
	    > $(BLOCK_BUILD)/run_$$s.log 2>&1 || true; \
	  grep -E '^(FAIL|PASS|clean|faults|late|dead|timeouts|backpressure|after|held|silent|block)' $(BLOCK_BUILD)/run_$$s.log \
	    | head -40; \
	  rc=0; grep -q '^PASS block' $(BLOCK_BUILD)/run_$$s.log || rc=1; \
	  $(call cov_rc,block_$$s) [ $$rc -eq 0 ] || exit 1; \
	done

TEST_TARGETS += test-block
COV_SUITES += test-block
cov_runs_test-block = $(addprefix block_,$(BLOCK_SEEDS))
