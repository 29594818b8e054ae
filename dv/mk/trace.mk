TRACE_BUILD := $(BUILD)/trace_unit$(COV_TAG)
# the runs are short and the model is large, so the testbench is built without optimization
TRACE_VFLAGS := --binary --timing --assert --build-jobs 2 -O2 -Wno-fatal -Wno-lint -Wno-style \
  -CFLAGS "-O0" $(TB_UNROLL) --x-assign unique --x-initial unique $(if $(COV_DATA),$(COV_FLAGS))
TRACE_RTL := rtl/pkg/alp_cfg_full_pkg.sv rtl/pkg/alp_pkg.sv $(shell cat rtl/common/alp_common.f) \
  $(shell cat $(MACROS_F)) $(shell cat rtl/trace/alp_trace.f 2>/dev/null)
TRACE_SRCS := $(TRACE_RTL) dv/units/trace/alp_trace_tb.sv
TRACE_SEEDS ?= 1 2

# one target per group of phases, so that a failing phase is reported on its own
TRACE_GROUPS := kinds stall mask wrap drop full full_clear reset
trace_phases_kinds := kinds,seq_time
trace_phases_stall := stall,queued,stall_switch
trace_phases_mask := mask_busy,mask_flip
trace_phases_wrap := wrap
trace_phases_drop := drop
trace_phases_full := full
trace_phases_full_clear := full_clear
trace_phases_reset := reset

.PHONY: $(addprefix test-trace-,$(TRACE_GROUPS))

$(TRACE_BUILD)/Valp_trace_tb: $(TRACE_SRCS)
	@mkdir -p $(@D)
	$(VERILATOR) $(TRACE_VFLAGS) --top-module alp_trace_tb --Mdir $(@D) $(TRACE_SRCS) \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

# every seed must pass; a failed phase prints its first cases
$(addprefix test-trace-,$(TRACE_GROUPS)): test-trace-%: $(TRACE_BUILD)/Valp_trace_tb
	@$(cov_start) for s in $(TRACE_SEEDS); do \
	  log=$(TRACE_BUILD)/run_$*_$$s.log; \
	  $(TRACE_BUILD)/Valp_trace_tb +verilator+seed+$$s +verilator+rand+reset+2 +phases=$(trace_phases_$*) \
	    $(call cov_file,trace_$*_$$s) > $$log 2>&1 || true; \
	  grep -E '^(FAIL|PASS|  |%Error)' $$log | head -40; \
	  rc=0; grep -q '^PASS trace' $$log || rc=1; \
	  $(call cov_rc,trace_$*_$$s) [ $$rc -eq 0 ] || exit 1; \
	done

TEST_TARGETS += $(addprefix test-trace-,$(TRACE_GROUPS))
COV_SUITES += $(addprefix test-trace-,$(TRACE_GROUPS))
$(foreach g,$(TRACE_GROUPS),$(eval cov_runs_test-trace-$(g) = $(addprefix trace_$(g)_,$(TRACE_SEEDS))))

# every group, the unit test that the mutant draw names
.PHONY: test-trace
test-trace: $(addprefix test-trace-,$(TRACE_GROUPS))
