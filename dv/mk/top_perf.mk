PERF_MISS_TOOL := $(TOP_DIR)/perf/alp_miss_expect
PERF_HDRS := dv/tests/cases/perf_common.h dv/tests/cases/perf_miss.h

$(PERF_MISS_TOOL): dv/model/alp_miss_expect.cpp $(MODEL_LIB_SRCS) $(MODEL_HDRS) dv/tests/cases/perf_miss.h \
    sw/alp_regs.h
	@mkdir -p $(@D)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_LIB_SRCS) dv/model/alp_miss_expect.cpp

$(foreach b,full reduced,$(foreach p,perf_retire perf_cycles perf_miss,$(TOP_PROG)/$(b)/$(p).elf)): $(PERF_HDRS)

# miss program run, whose expected counts come from its steps replayed through the reference
# model: $(1) build
define top_perf_miss
TOP_BUILD_top-perf_miss-$(1) := $(1)
.PHONY: top-perf_miss-$(1)
top-perf_miss-$(1): $$(TOP_MODEL_$(1)) $$(TOP_PROG)/$(1)/perf_miss.elf $$(PERF_MISS_TOOL)
	@mkdir -p $$(TOP_RUN)/perf_miss-$(1)
	@$(call top_cov_start,top-perf_miss-$(1),$(1))
	@$$(PERF_MISS_TOOL) --sym $$(TOP_PROG)/$(1)/perf_miss.sym --config $(1) \
	  --out $$(TOP_RUN)/perf_miss-$(1)/checks.txt > $$(TOP_RUN)/perf_miss-$(1)/expected.txt
	@$$(TOP_MODEL_$(1)) $$(TOP_SIM_FLAGS) +name=top-perf_miss-$(1) $(call top_cov_file,top-perf_miss-$(1),$(1)) \
	  +config=$(1) +image=$$(TOP_PROG)/$(1)/perf_miss.bin +checks=$$(TOP_RUN)/perf_miss-$(1)/checks.txt \
	  +max_cycles=300000 >$$(TOP_RUN)/perf_miss-$(1)/sim.log 2>&1 && rc=0 || rc=$$$$?; \
	  grep -E '^(ERROR|run:)' $$(TOP_RUN)/perf_miss-$(1)/sim.log | head -12 || true; \
	  tail -1 $$(TOP_RUN)/perf_miss-$(1)/sim.log; $(call top_cov_rc,top-perf_miss-$(1),$(1)) exit $$$$rc
endef

# the retirement program reaches another cluster, so the mesh neighbors are brought up
$(foreach b,full reduced,$(eval $(call top_run,perf_retire-$(b),$(b),perf_retire,+max_cycles=300000 +mesh_live=0xF +results=12,)))
$(foreach b,full reduced,$(eval $(call top_run,perf_cycles-$(b),$(b),perf_cycles,+max_cycles=300000 +results=30,)))
$(foreach b,full reduced,$(eval $(call top_perf_miss,$(b))))

# The runs join the top-level suite, which CI starts once both models are built, and
# test-top-perf runs them alone.
TOP_PERF_TESTS := $(foreach b,full reduced,top-perf_retire-$(b) top-perf_cycles-$(b) top-perf_miss-$(b))
TOP_TESTS += $(TOP_PERF_TESTS)

.PHONY: test-top-perf
test-top-perf: $(TOP_MODEL_full) $(TOP_MODEL_reduced)
	@mkdir -p $(TOP_DIR)
	@{ $(MAKE) --no-print-directory -k $(if $(TOP_JOBS),-j$(TOP_JOBS)) --output-sync=target $(TOP_PERF_TESTS) 2>&1 \
	  || true; } | tee $(TOP_DIR)/test-top-perf.log; \
	  python3 $(TOP_SCRIPTS)/alp_summary.py --suite test-top-perf $(TOP_DIR)/test-top-perf.log $(TOP_PERF_TESTS)
