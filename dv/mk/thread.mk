THREAD_BUILD := $(BUILD)/thread$(COV_TAG)
THREAD_TB := $(THREAD_BUILD)/tb/tb
THREAD_QUAD_TB := $(THREAD_BUILD)/quad/tb
THREAD_PKG := rtl/pkg/alp_cfg_full_pkg.sv rtl/pkg/alp_pkg.sv
THREAD_RTL := $(shell sed -e '/alp_quad/d' rtl/thread/alp_thread.f) dv/units/thread/alp_thread_tb_single.sv
THREAD_QUAD_RTL := rtl/common/alp_fifo.sv rtl/common/alp_rr_arb.sv $(shell cat rtl/fpu/alp_fpu.f) \
  $(shell cat rtl/thread/alp_thread.f) dv/units/thread/alp_thread_tb_quad.sv
# programs that also run on a quad with its own FPU
THREAD_QUAD_PROGS := fp muldiv csr_fp random_1 random_2
# Kept at -O1: without optimization the build takes a quarter less, but a mutant that hangs
# runs its programs to the 200,000-cycle limit, five times slower.
THREAD_VFLAGS := --cc --exe --build --build-jobs 2 --assert -O2 -Wno-fatal \
  -CFLAGS "-O1 -std=c++17" --x-assign unique --x-initial unique $(if $(COV_DATA),$(COV_FLAGS))
THREAD_CC := riscv64-unknown-elf-gcc
THREAD_CFLAGS := -march=rv64imafd_zicsr_zifencei_zicbom -mabi=lp64d -nostdlib -nostartfiles \
  -mcmodel=medany -Tdv/units/thread/isa.ld -Idv/tests/cases/isa -Wl,--no-warn-rwx-segments
THREAD_SRCS := $(sort $(wildcard dv/tests/cases/isa/*.S))
THREAD_RANDOM := 1 2 3 4 5 6
THREAD_DIRECTED := alu muldiv
THREAD_PROGS := $(patsubst dv/tests/cases/isa/%.S,$(THREAD_BUILD)/isa/%.bin,$(THREAD_SRCS)) \
  $(patsubst %,$(THREAD_BUILD)/isa/%.bin,$(THREAD_DIRECTED)) \
  $(patsubst %,$(THREAD_BUILD)/isa/random_%.bin,$(THREAD_RANDOM))
THREAD_SEEDS ?= 1 2

.PHONY: test-thread thread-tb thread-progs

$(THREAD_TB): dv/units/thread/tb_thread.cpp $(THREAD_PKG) $(THREAD_RTL)
	@mkdir -p $(@D)
	$(VERILATOR) $(THREAD_VFLAGS) --top-module alp_thread_tb_single --Mdir $(@D)/obj -o ../tb \
	  $(THREAD_PKG) $(THREAD_RTL) $(abspath $<) > $(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; exit 1; }

$(THREAD_QUAD_TB): dv/units/thread/tb_thread.cpp $(THREAD_PKG) $(THREAD_QUAD_RTL)
	@mkdir -p $(@D)
	$(VERILATOR) $(THREAD_VFLAGS) -CFLAGS -DTB_QUAD --top-module alp_thread_tb_quad \
	  --Mdir $(@D)/obj -o ../tb $(THREAD_PKG) $(THREAD_QUAD_RTL) $(abspath $<) \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

$(THREAD_BUILD)/isa/%.bin: dv/tests/cases/isa/%.S dv/tests/cases/isa/isa_test.h dv/units/thread/isa.ld
	@mkdir -p $(@D)
	$(THREAD_CC) $(THREAD_CFLAGS) -o $(@:.bin=.elf) $<
	riscv64-unknown-elf-objcopy -O binary $(@:.bin=.elf) $@

# generated programs: random streams and directed ALU and M tests
.SECONDARY: $(patsubst %,$(THREAD_BUILD)/gen/random_%.S,$(THREAD_RANDOM)) \
  $(patsubst %,$(THREAD_BUILD)/gen/%.S,$(THREAD_DIRECTED))

$(THREAD_BUILD)/gen/random_%.S: dv/units/thread/gen_random.py
	@mkdir -p $(@D)
	python3 $< $* 400 > $@

$(THREAD_BUILD)/gen/%.S: dv/units/thread/gen_directed.py dv/units/thread/gen_random.py
	@mkdir -p $(@D)
	python3 $< $* > $@

$(THREAD_BUILD)/isa/%.bin: $(THREAD_BUILD)/gen/%.S dv/tests/cases/isa/isa_test.h dv/units/thread/isa.ld
	@mkdir -p $(@D)
	$(THREAD_CC) $(THREAD_CFLAGS) -o $(@:.bin=.elf) $<
	riscv64-unknown-elf-objcopy -O binary $(@:.bin=.elf) $@

thread-tb: $(THREAD_TB) $(THREAD_QUAD_TB)
thread-progs: $(THREAD_PROGS)

test-thread: $(THREAD_TB) $(THREAD_QUAD_TB) $(THREAD_PROGS)
	@$(cov_start) fails=0; runs=0; \
	for n in $(THREAD_QUAD_PROGS); do \
	  p=$(THREAD_BUILD)/isa/$$n.bin; runs=$$((runs + 1)); \
	  if [ ! -f $$p ]; then fails=$$((fails + 1)); echo "FAIL quad $$n: no program"; continue; fi; \
	  rc=0; $(THREAD_QUAD_TB) +image=$$p +seed=1 $(call cov_file,quad_$$n) > $(THREAD_BUILD)/quad_$$n.log 2>&1 || rc=$$?; \
	  $(call cov_rc,quad_$$n) \
	  if [ $$rc -eq 0 ]; then \
	    echo "PASS quad $$n: $$(tail -1 $(THREAD_BUILD)/quad_$$n.log)"; \
	  else \
	    fails=$$((fails + 1)); \
	    echo "FAIL quad $$n:"; tail -5 $(THREAD_BUILD)/quad_$$n.log | sed 's/^/  /'; \
	  fi; \
	done; \
	for p in $(THREAD_PROGS); do \
	  n=$$(basename $$p .bin); \
	  for s in $(THREAD_SEEDS); do \
	    runs=$$((runs + 1)); \
	    m=; case $$n in load_use) m=+load_use;; spin_loop) m=+spin;; reset) m=+reset=$$((300 + 37 * s));; \
      store_saturate) m=+saturate;; late_answer) m=+late;; stale_answer) m=+stale;; \
	      store_epoch*) m=+epochs;; \
	      random_*) m=+hold; [ $$s = 2 ] && m="+hold +irq=40";; esac; \
	    rc=0; $(THREAD_TB) +image=$$p +seed=$$s $$m $(call cov_file,thread_$${n}_$$s) \
	      > $(THREAD_BUILD)/$$n.$$s.log 2>&1 || rc=$$?; \
	    $(call cov_rc,thread_$${n}_$$s) \
	    if [ $$rc -eq 0 ]; then \
	      echo "PASS $$n seed $$s: $$(tail -1 $(THREAD_BUILD)/$$n.$$s.log)"; \
	    else \
	      fails=$$((fails + 1)); \
	      echo "FAIL $$n seed $$s:"; tail -5 $(THREAD_BUILD)/$$n.$$s.log | sed 's/^/  /'; \
	    fi; \
	    grep -h "load-to-use\|spin loop" $(THREAD_BUILD)/$$n.$$s.log | sed 's/^/  /' || true; \
	  done; \
	done; \
	echo "test-thread: $$((runs - fails)) of $$runs runs passed"; \
	test $$fails -eq 0

TEST_TARGETS += test-thread
COV_SUITES += test-thread
cov_runs_test-thread = $(addprefix quad_,$(THREAD_QUAD_PROGS)) \
  $(foreach p,$(THREAD_PROGS),$(foreach s,$(THREAD_SEEDS),thread_$(basename $(notdir $(p)))_$(s)))
