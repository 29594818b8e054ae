# answers sent before cluster resets and held by a neighbor until after them: a run is used
# again only when it owes no answer, and every run owing answers leaves the cluster without one
TOP_RUN_HDRS := dv/tests/cases/run_layout.h
$(TOP_MODEL_full) $(TOP_MODEL_reduced): $(TOP_RUN_HDRS)
$(foreach b,full reduced,$(TOP_PROG)/$(b)/run_reuse.elf): $(TOP_RUN_HDRS) dv/tests/cases/corner_trap.h

# one scenario: $(1) name, $(2) scenario, $(3) build
define top_run_reuse
TOP_BUILD_top-$(1) := $(3)
.PHONY: top-$(1)
top-$(1): $$(TOP_MODEL_$(3)) $$(TOP_PROG)/$(3)/run_reuse.elf
	@mkdir -p $$(TOP_RUN)/$(1)
	@$(call top_cov_start,top-$(1),$(3))
	@rc=0; $$(TOP_MODEL_$(3)) $$(TOP_SIM_FLAGS) +name=top-$(1) $(call top_cov_file,top-$(1),$(3)) +config=$(3) \
	  +scenario=$(2) +image=$$(TOP_PROG)/$(3)/run_reuse.bin +max_cycles=200000 \
	  >$$(TOP_RUN)/$(1)/sim.log 2>&1 || rc=$$$$?; \
	  grep -E '^(ERROR|run )' $$(TOP_RUN)/$(1)/sim.log | head -12 || true; \
	  tail -1 $$(TOP_RUN)/$(1)/sim.log; $(call top_cov_rc,top-$(1),$(3)) exit $$$$rc
endef

$(eval $(call top_run_reuse,run_thread-reduced,run_thread,reduced))
$(eval $(call top_run_reuse,run_thread,run_thread,full))
$(eval $(call top_run_reuse,run_block-reduced,run_block,reduced))
$(eval $(call top_run_reuse,run_none-reduced,run_none,reduced))
$(eval $(call top_run_reuse,run_keep-reduced,run_keep,reduced))
TOP_TESTS += top-run_thread-reduced top-run_thread top-run_block-reduced top-run_none-reduced top-run_keep-reduced
