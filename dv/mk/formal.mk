FORMAL_BUILD := $(BUILD)/formal
# one proof per two cores, at least two at a time
FORMAL_JOBS ?= $(shell n=$$(nproc); echo $$(( n / 2 > 2 ? n / 2 : 2 )))
# wall seconds a proof may take before it counts as undecided
FORMAL_TIMEOUT ?= 3600
FORMAL_RUN := python3 dv/formal/alp_formal.py --build $(FORMAL_BUILD) --jobs $(FORMAL_JOBS) \
  --timeout $(FORMAL_TIMEOUT)

.PHONY: formal formal-faults

# every proof must pass; a failed, undecided or broken one fails the target
formal:
	$(FORMAL_RUN) $(PROOFS)

# every planted fault must make its proof fail on the named property
formal-faults:
	$(FORMAL_RUN) --faults $(PROOFS)
