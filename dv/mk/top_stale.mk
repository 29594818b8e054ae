# answers that a neighbor holds and sends after newer requests: acknowledgments of an older
# store epoch, a line write acknowledgment of an earlier remote move, and answers to requests
# sent before a cluster reset
TOP_STALE_HDRS := dv/tests/cases/stale_layout.h
$(TOP_MODEL_full) $(TOP_MODEL_reduced): $(TOP_STALE_HDRS)
$(foreach b,full reduced,$(TOP_PROG)/$(b)/stale_epoch.elf $(TOP_PROG)/$(b)/stale_reset.elf): $(TOP_STALE_HDRS)

# one scenario: $(1) name, $(2) scenario, $(3) build, $(4) program or nothing
define top_stale
TOP_BUILD_top-$(1) := $(3)
.PHONY: top-$(1)
top-$(1): $$(TOP_MODEL_$(3)) $(if $(4),$$(TOP_PROG)/$(3)/$(4).elf)
	@mkdir -p $$(TOP_RUN)/$(1)
	@$(call top_cov_start,top-$(1),$(3))
	@$$(TOP_MODEL_$(3)) $$(TOP_SIM_FLAGS) +name=top-$(1) $(call top_cov_file,top-$(1),$(3)) +config=$(3) \
	  +scenario=$(2) $(if $(4),+image=$$(TOP_PROG)/$(3)/$(4).bin) +max_cycles=200000 \
	  >$$(TOP_RUN)/$(1)/sim.log 2>&1 && rc=0 || rc=$$$$?; \
	  grep -E '^(ERROR|stale)' $$(TOP_RUN)/$(1)/sim.log | head -12 || true; \
	  tail -1 $$(TOP_RUN)/$(1)/sim.log; $(call top_cov_rc,top-$(1),$(3)) exit $$$$rc
endef

$(eval $(call top_stale,stale_epoch-reduced,stale_epoch,reduced,stale_epoch))
$(eval $(call top_stale,stale_line-reduced,stale_line,reduced,))
$(eval $(call top_stale,stale_reset-reduced,stale_reset,reduced,stale_reset))
$(eval $(call top_stale,stale_reset,stale_reset,full,stale_reset))
TOP_TESTS += top-stale_epoch-reduced top-stale_line-reduced top-stale_reset-reduced top-stale_reset
