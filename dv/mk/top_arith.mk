ARITH_BUILD := $(BUILD)/arith
ARITH_MUL_TB := $(ARITH_BUILD)/mul/tb
ARITH_SEEDS ?= 1 2

.PHONY: test-arith test-arith-mul

$(ARITH_MUL_TB): dv/units/thread/tb_mul_sweep.cpp $(CSR_PKG) rtl/thread/alp_thread_mul.sv
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build --build-jobs 2 --assert -O2 -Wno-fatal -CFLAGS "-O1 -std=c++17" \
	  --x-assign unique --x-initial unique --top-module alp_thread_mul --Mdir $(@D)/obj -o ../tb \
	  $(CSR_PKG) rtl/thread/alp_thread_mul.sv $(abspath $<) > $(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; exit 1; }

test-arith-mul: $(ARITH_MUL_TB)
	@rc=0; for s in $(ARITH_SEEDS); do \
	  $(ARITH_MUL_TB) +seed=$$s > $(ARITH_BUILD)/mul/run.$$s.log 2>&1 || rc=1; \
	  tail -8 $(ARITH_BUILD)/mul/run.$$s.log; \
	done; exit $$rc

# multiply sweep program on one thread and on a quad, checked by the program and by the
# testbench's product check
ARITH_THREAD := $(ARITH_BUILD)/thread
ARITH_THREAD_RUNS := single:1:+hold single:2:+hold_+irq=40 quad:3:

.PHONY: test-arith-thread

$(ARITH_THREAD)/mul_sweep.S: dv/units/thread/gen_mul_sweep.py
	@mkdir -p $(@D)
	python3 $< 1 > $@

$(ARITH_THREAD)/mul_sweep.bin: $(ARITH_THREAD)/mul_sweep.S dv/tests/cases/isa/isa_test.h dv/units/thread/isa.ld
	$(THREAD_CC) $(THREAD_CFLAGS) -o $(@:.bin=.elf) $<
	riscv64-unknown-elf-objcopy -O binary $(@:.bin=.elf) $@

test-arith-thread: $(THREAD_TB) $(THREAD_QUAD_TB) $(ARITH_THREAD)/mul_sweep.bin
	@rc=0; for run in $(ARITH_THREAD_RUNS); do \
	  tb=$$(echo $$run | cut -d: -f1); seed=$$(echo $$run | cut -d: -f2); \
	  options=$$(echo $$run | cut -d: -f3 | tr _ ' '); \
	  if [ $$tb = quad ]; then model=$(THREAD_QUAD_TB); else model=$(THREAD_TB); fi; \
	  log=$(ARITH_THREAD)/mul_sweep.$$tb.$$seed.log; \
	  $$model +image=$(ARITH_THREAD)/mul_sweep.bin +seed=$$seed +cycles=3000000 $$options > $$log 2>&1 || rc=1; \
	  echo "$$tb seed $$seed $$options: $$(grep 'products checked' $$log)"; tail -1 $$log; \
	done; exit $$rc

# carry sweeps through the FPU pipe's add, beside a small set of the unit's own vectors so that
# every operation and the result holding path still run
ARITH_FPU := $(ARITH_BUILD)/fpu
ARITH_FPU_SCALE ?= 4

.PHONY: test-arith-fpu

test-arith-fpu: $(FPU_BUILD)/obj/Valp_fpu_tb
	@mkdir -p $(ARITH_FPU)
	@rc=0; for s in $(ARITH_SEEDS); do \
	  python3 dv/units/fpu/gen_vectors.py --seed $$s --scale 1 --out $(ARITH_FPU)/base.$$s.txt > /dev/null || rc=1; \
	  python3 dv/units/fpu/gen_carry.py --seed $$s --scale $(ARITH_FPU_SCALE) --out $(ARITH_FPU)/carry.$$s.txt || rc=1; \
	  cat $(ARITH_FPU)/base.$$s.txt $(ARITH_FPU)/carry.$$s.txt > $(ARITH_FPU)/vectors.$$s.txt; \
	  $(FPU_BUILD)/obj/Valp_fpu_tb +vectors=$(ARITH_FPU)/vectors.$$s.txt +seed=$$s +verilator+rand+reset+2 \
	    +verilator+seed+$$s > $(ARITH_FPU)/run.$$s.log 2>&1 || rc=1; \
	  grep -E '^(loaded|add |sub |madd|msub|nmsub|nmadd|FAIL|PASS)' $(ARITH_FPU)/run.$$s.log | head -40; \
	done; exit $$rc

# the integer models of the cluster program against SoftFloat and Python integers on the host
ARITH_MODEL := $(ARITH_BUILD)/model

.PHONY: test-arith-model

test-arith-model: dv/tests/cases/arith_model.h dv/scripts/alp_arith_model_check.py
	@mkdir -p $(ARITH_MODEL)
	python3 dv/units/fpu/gen_vectors.py --seed 3 --scale 2 --out $(ARITH_MODEL)/base.txt > /dev/null
	python3 dv/units/fpu/gen_carry.py --seed 3 --scale 1 --out $(ARITH_MODEL)/carry.txt > /dev/null
	python3 dv/scripts/alp_arith_model_check.py --header dv/tests/cases/arith_model.h --work $(ARITH_MODEL) \
	  $(ARITH_MODEL)/base.txt $(ARITH_MODEL)/carry.txt

# the arithmetic sweeps on every thread of the cluster, checked against the integer models,
# which must hold no multiply or FP instruction
$(eval $(call top_run,arith,full,arith,+max_cycles=3000000 +results=10,))
$(TOP_PROG)/full/arith.elf: dv/tests/cases/arith_model.h
top-arith: $(TOP_PROG)/full/arith.model_free

$(TOP_PROG)/full/arith.model_free: $(TOP_PROG)/full/arith.elf dv/scripts/alp_arith_objcheck.py
	riscv64-unknown-elf-objdump -d $< > $(@:.model_free=.dis)
	python3 dv/scripts/alp_arith_objcheck.py $(@:.model_free=.dis)
	@touch $@

ARITH_SUITES := test-arith-mul test-arith-thread test-arith-fpu test-arith-model

test-arith:
	@passed=0; for t in $(ARITH_SUITES); do \
	  if $(MAKE) --no-print-directory $$t; then passed=$$((passed + 1)); else echo "FAIL $$t"; fi; \
	done; echo "test-arith: $$passed of $(words $(ARITH_SUITES)) suites passed"; \
	test $$passed -eq $(words $(ARITH_SUITES))

TEST_TARGETS += test-arith
TOP_TESTS += top-arith

# the mutant rows of the FPU pipe against the sweeps, outside CI; no row lies in either multiplier
ARITH_MUTANTS ?= M06 M17 M23
ARITH_MUTANT_TARGETS ?= test-arith-fpu top-arith

.PHONY: mutants-arith
mutants-arith:
	python3 dv/scripts/alp_arith_mutants.py --build $(BUILD)/mutants-arith --ids $(ARITH_MUTANTS) \
	  --targets $(ARITH_MUTANT_TARGETS)
