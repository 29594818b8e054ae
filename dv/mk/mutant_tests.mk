# Narrow targets for the mutant table: each builds one unit testbench with its own
# fragment's rule and runs one program, seed or bench. The unit fragments are read after
# this one, so their paths are named in second-expanded prerequisites.
.SECONDEXPANSION:

# thread: one program on one seed, with the plusargs of test-thread
mutant-thread-%: $$(THREAD_TB) $$(THREAD_BUILD)/isa/$$(basename $$*).bin
	@n=$(basename $*); s=$(patsubst .%,%,$(suffix $*)); \
	m=; case $$n in load_use) m=+load_use;; spin_loop) m=+spin;; reset) m=+reset=$$((300 + 37 * s));; \
	  store_saturate) m=+saturate;; late_answer) m=+late;; stale_answer) m=+stale;; \
	  store_epoch*) m=+epochs;; \
	  random_*) [ $$s = 2 ] && m=+irq=40;; esac; \
	log=$(THREAD_BUILD)/mutant_$$n.$$s.log; \
	if $(THREAD_TB) +image=$(THREAD_BUILD)/isa/$$n.bin +seed=$$s $$m > $$log 2>&1; then \
	  echo "PASS $$n seed $$s: $$(tail -1 $$log)"; \
	else \
	  echo "FAIL $$n seed $$s:"; tail -5 $$log | sed 's/^/  /'; exit 1; \
	fi

# thread: one program on the quad with its own FPU, seed 1
mutant-quad-%: $$(THREAD_QUAD_TB) $$(THREAD_BUILD)/isa/$$*.bin
	@log=$(THREAD_BUILD)/mutant_quad_$*.log; \
	if $(THREAD_QUAD_TB) +image=$(THREAD_BUILD)/isa/$*.bin +seed=1 > $$log 2>&1; then \
	  echo "PASS quad $*: $$(tail -1 $$log)"; \
	else \
	  echo "FAIL quad $*:"; tail -5 $$log | sed 's/^/  /'; exit 1; \
	fi

# fpu: the vectors of test-fpu at a scale of one tenth
mutant-fpu-small: $$(FPU_BUILD)/obj/Valp_fpu_tb
	python3 dv/units/fpu/gen_vectors.py --seed $(FPU_SEED) --scale 1 --out $(FPU_BUILD)/vectors_small.txt
	$(FPU_BUILD)/obj/Valp_fpu_tb +vectors=$(FPU_BUILD)/vectors_small.txt +seed=$(FPU_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(FPU_SEED) | tee $(FPU_BUILD)/test_small.log

# slice: one seed of the random testbench, or its cbo ordering mode
mutant-slice-seed-%: $$(SLICE_TB_BIN)
	$(SLICE_TB_BIN) +verilator+seed+7 +verilator+rand+reset+2 +cycles=$(SLICE_TB_CYCLES) +seed=$*

mutant-slice-cbo: $$(SLICE_TB_BIN)
	$(SLICE_TB_BIN) +verilator+seed+7 +verilator+rand+reset+2 +cbo_order +seed=3

# Run a testbench and stop it at its first failure message, because several benches report
# a failure and then run silently on to their watchdog: $(1) bench and plusargs, $(2) log,
# $(3) pass line, $(4) failure lines if not those of the unit benches. The bench writes by
# lines, so that a failure is seen while it runs.
mutant_fail = $(or $(1),^FAIL|Assertion failed|%Fatal|%Error)
define mutant_run
	@: > $(2); stdbuf -oL $(1) >> $(2) 2>&1 & bench=$$!; \
	if grep -m1 -qE '$(call mutant_fail,$(4))' <(tail --pid=$$bench -n +1 -f $(2)); then \
	  kill $$bench 2> /dev/null || true; \
	fi; \
	wait $$bench || true; \
	tail -3 $(2); \
	! grep -qE '$(call mutant_fail,$(4))' $(2) && grep -q "$(3)" $(2)
endef

# switch and icache: one configuration on one seed, named <configuration>.<seed>
mutant-switch-%: $$(SWITCH_BUILD)/switch_$$(basename $$*)/Valp_switch_tb
	$(call mutant_run,$< +verilator+seed+$(patsubst .%,%,$(suffix $*)),$(<D)/mutant_run.log,switch: PASS)

mutant-icache-%: $$(SWITCH_BUILD)/icache_$$(basename $$*)/Valp_icache_tb
	$(call mutant_run,$< +verilator+seed+$(patsubst .%,%,$(suffix $*)),$(<D)/mutant_run.log,icache: PASS)

# mem, ctrl and barrier: one bench with the seed test-mem, test-ctrl or test-barrier gives it
mutant-mem-full: $$(TOP_UNITS_BUILD)/mem_full/Valp_mem_tb
	$(call mutant_run,$< +verilator+seed+3,$(<D)/mutant_run.log,^PASS mem)

mutant-mem-reduced: $$(TOP_UNITS_BUILD)/mem_reduced/Valp_mem_tb
	$(call mutant_run,$< +verilator+seed+5,$(<D)/mutant_run.log,^PASS mem)

mutant-ctrl: $$(TOP_UNITS_BUILD)/ctrl_full/Valp_ctrl_tb
	$(call mutant_run,$< +verilator+seed+7,$(<D)/mutant_run.log,^PASS ctrl)

mutant-axi-iso: $$(TOP_UNITS_BUILD)/axi_iso_full/Valp_axi_iso_tb
	$(call mutant_run,$< +verilator+seed+13,$(<D)/mutant_run.log,^PASS axi_iso)

mutant-barrier: $$(TOP_UNITS_BUILD)/barrier_full/Valp_barrier_tb
	$(call mutant_run,$< +verilator+seed+9,$(<D)/mutant_run.log,^PASS barrier)

mutant-barrier-tree: $$(TOP_UNITS_BUILD)/barrier_tree_full/Valp_barrier_tree_tb
	$(call mutant_run,$< +verilator+seed+17,$(<D)/mutant_run.log,^PASS barrier_tree)

# router: one bench on one seed, named <bench>.<seed>
mutant-router-%: $$(ROUTER_BUILD)/$$(basename $$*)/V$$(basename $$*)
	$(call mutant_run,$< +verilator+seed+$(patsubst .%,%,$(suffix $*)),$(<D)/mutant_run.log,router: PASS)

# mesh interface: one configuration on one seed, named <configuration>.<seed>
mutant-meshif-%: $$(MESH_IF_BUILD)/$$(basename $$*)/Valp_mesh_if_tb
	$(call mutant_run,$< +verilator+seed+$(patsubst .%,%,$(suffix $*)),$(<D)/mutant_run.log,^mesh_if: PASS)

# block engine: one seed
mutant-block-%: $$(BLOCK_BUILD)/Valp_block_tb
	$(call mutant_run,$< +verilator+seed+$* +verilator+rand+reset+2,$(BLOCK_BUILD)/mutant_run_$*.log,^PASS block)

# Top level: one scenario of the reduced build on the seed of its test, stopped at its first
# error, because a scenario reports every later check after a failure and each may wait out
# its own limit. The model is compiled without optimization, because a row in the top module
# recompiles most of it and the scenario stops within a few thousand cycles.
mutant-top-%:
	@$(MAKE) --no-print-directory $(TOP_MODEL_reduced) TOP_OPT=-O0
	@mkdir -p $(TOP_RUN)/mutant-$*
	$(call mutant_run,$(TOP_MODEL_reduced) +verilator+seed+$(TOP_SEED) +verilator+rand+reset+2 +seed=$(TOP_SEED) +name=top-$* \
	  +config=reduced +scenario=$* +max_cycles=600000,$(TOP_RUN)/mutant-$*/sim.log,^PASS top-$*,^ERROR|Assertion failed|%Error)

# trace: one phase of the unit testbench on one seed, named <phase>.<seed>
mutant-trace-%: $$(TRACE_BUILD)/Valp_trace_tb
	$(call mutant_run,$< +verilator+seed+$(patsubst .%,%,$(suffix $*)) +verilator+rand+reset+2 +phases=$(basename $*),$(<D)/mutant_run.log,^PASS trace)
