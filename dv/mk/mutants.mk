# mutants that no test can see: proofs of equivalence at the ports of their unit
MUTANTS_EQUIV := M19 M28 M38

# every mutant builds its test with two compile jobs
MUTANT_JOBS ?= $(shell n=$$(nproc); echo $$(( n / 4 > 1 ? n / 4 : 1 )))

.PHONY: test-mutants

test-mutants:
	python3 dv/mutants/equiv/alp_equiv.py --build $(BUILD)/mutants/equiv $(MUTANTS_EQUIV)

TEST_TARGETS += test-mutants
