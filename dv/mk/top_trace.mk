# Program-flow trace at the top level. Every run reads the buffer through the control
# registers once tracing has stopped and rebuilds each traced thread's retired pcs from the
# records and the program's ELF. The runs use the full and reduced models of top.mk.
TOP_TRACE_ISA_SEEDS ?= 1
# Stop mode counts the buffer full at record 494 on the full build, too early for the slowest
# of 32 streams to be traced to its end. The streams therefore run in wrap mode, and the host
# disables tracing as the write pointer reaches TOP_TRACE_ISA_DISABLE. The records still queued
# at the disable drain after it, so the point leaves room for them: at 800 the buffer wrapped
# over the first records, and at 480 the slowest thread was cut inside its stream. At 680 the
# run of seed 1 ends with 919 records.
TOP_TRACE_ISA_DISABLE ?= 680
TOP_TRACE_ISA_LENGTH ?= 80

# kernels and atomics traced in stall mode until the buffer is full
TOP_TRACE_RUN := +scenario=trace_run +max_cycles=300000
$(eval $(call top_run,trace_fft,full,fft,$(TOP_TRACE_RUN) +trace_ctrl=0x6,))
$(eval $(call top_run_dump,trace_bfs,full,bfs,$(TOP_TRACE_RUN) +trace_ctrl=0x6,))
$(eval $(call top_run,trace_atomics,full,atomics,$(TOP_TRACE_RUN) +trace_ctrl=0x6,))

# One thread whose whole run fits in the buffer, so that its minstret is checked: thread 31
# of the FFT emits about 540 records and thread 1 of the atomics about 800, where most
# threads emit more than 1,024. Every BFS thread emits more than 1,024.
# Stop mode counts the buffer full at record 494 on the full build, so these run in wrap
# mode, where a run of fewer than 1,024 records is held whole.
$(eval $(call top_run,trace_fft-complete,full,fft,$(TOP_TRACE_RUN) +trace_ctrl=0x2 \
  +trace_mask=0x80000000 +trace_full_runs=1,))
$(eval $(call top_run,trace_atomics-complete,full,atomics,$(TOP_TRACE_RUN) +trace_ctrl=0x2 \
  +trace_mask=0x00000002 +trace_full_runs=1,))
# one thread of each quad on the full build, about 50 records each
$(eval $(call top_run,trace_traps,full,trace_traps,$(TOP_TRACE_RUN) +trace_ctrl=0x6 +trace_mask=0x11111111 \
  +trace_full_runs=1,))
$(eval $(call top_run,trace_traps-reduced,reduced,trace_traps,$(TOP_TRACE_RUN) +trace_ctrl=0x6 \
  +trace_full_runs=1,))

# a traced thread reads the stopped buffer while the others wait for it at a barrier
$(eval $(call top_run,trace_stopfull,full,trace_stopfull,$(TOP_TRACE_RUN) +trace_ctrl=0x6 +trace_irq=1,))
$(eval $(call top_run,trace_stopfull-reduced,reduced,trace_stopfull,$(TOP_TRACE_RUN) +trace_ctrl=0x6 +trace_irq=1,))

# loop programs started at an entry of their own: $(1) name, $(2) scenario, $(3) build, $(4) options
define top_trace_loops
TOP_BUILD_top-$(1) := $(3)
.PHONY: top-$(1)
top-$(1): $$(TOP_MODEL_$(3)) $$(TOP_PROG)/$(3)/trace_loops.elf
	@mkdir -p $$(TOP_RUN)/$(1)
	@$(call top_cov_start,top-$(1),$(3))
	@rc=0; $$(TOP_MODEL_$(3)) $$(TOP_SIM_FLAGS) +name=top-$(1) $(call top_cov_file,top-$(1),$(3)) +config=$(3) \
	  +scenario=$(2) +image=$$(TOP_PROG)/$(3)/trace_loops.bin $(4) >$$(TOP_RUN)/$(1)/sim.log 2>&1 || rc=$$$$?; \
	  grep -E '^(ERROR|trace)' $$(TOP_RUN)/$(1)/sim.log | head -16 || true; \
	  tail -1 $$(TOP_RUN)/$(1)/sim.log; $(call top_cov_rc,top-$(1),$(3)) exit $$$$rc
endef

$(eval $(call top_trace_loops,trace_drop,trace_drop,full,+max_cycles=200000))
$(eval $(call top_trace_loops,trace_drop-reduced,trace_drop,reduced,+max_cycles=200000 +trace_iterations=100))
$(eval $(call top_trace_loops,trace_edge,trace_edge,reduced,+max_cycles=400000))
$(eval $(call top_trace_loops,trace_restart,trace_restart,reduced,+max_cycles=200000))
$(eval $(call top_trace_loops,trace_modes,trace_modes,reduced,+max_cycles=200000))

# random streams of the instruction-set check, every thread traced, against QEMU
define top_trace_isa
TOP_BUILD_top-trace_isa-$(1) := full
.PHONY: top-trace_isa-$(1)
top-trace_isa-$(1): $$(TOP_MODEL_full)
	@mkdir -p $$(TOP_RUN)/trace_isa-$(1)/pcs
	@$(call top_cov_start,top-trace_isa-$(1),full)
	@python3 $$(TOP_SCRIPTS)/alp_gen_random.py --seed $(1) --length $$(TOP_TRACE_ISA_LENGTH) \
	  --out $$(TOP_RUN)/trace_isa-$(1)/random.S
	@$$(TOP_SCRIPTS)/alp_build_prog.sh $$(TOP_RUN)/trace_isa-$(1)/random 32 $$(TOP_RUN)/trace_isa-$(1)/random.S
	@rc=0; $$(TOP_MODEL_full) $$(TOP_SIM_FLAGS) +name=top-trace_isa-$(1) $(call top_cov_file,top-trace_isa-$(1),full) \
	  +config=full $$(TOP_TRACE_RUN) +trace_ctrl=0x2 +trace_disable_at=$$(TOP_TRACE_ISA_DISABLE) \
	  +image=$$(TOP_RUN)/trace_isa-$(1)/random.bin +trace_pcs=$$(TOP_RUN)/trace_isa-$(1)/pcs \
	  >$$(TOP_RUN)/trace_isa-$(1)/sim.log 2>&1 || rc=$$$$?; \
	  grep -E '^(ERROR|trace)' $$(TOP_RUN)/trace_isa-$(1)/sim.log | head -12 || true; \
	  tail -1 $$(TOP_RUN)/trace_isa-$(1)/sim.log; \
	  python3 $$(TOP_SCRIPTS)/alp_trace_qemu.py --elf $$(TOP_RUN)/trace_isa-$(1)/random.elf \
	    --sym $$(TOP_RUN)/trace_isa-$(1)/random.sym --work $$(TOP_RUN)/trace_isa-$(1) \
	    --pcs $$(TOP_RUN)/trace_isa-$(1)/pcs --name top-trace_isa-$(1) || rc=1; \
	  $(call top_cov_rc,top-trace_isa-$(1),full) exit $$$$rc
endef

$(foreach s,$(TOP_TRACE_ISA_SEEDS),$(eval $(call top_trace_isa,$(s))))

# the decoder alone, on records made from the commit logs of an FFT run
TOP_BUILD_top-trace_decode := full
.PHONY: top-trace_decode
top-trace_decode: $(TOP_MODEL_full) $(TOP_PROG)/full/fft.elf
	@rm -rf $(TOP_RUN)/trace_decode
	@mkdir -p $(TOP_RUN)/trace_decode/logs $(TOP_RUN)/trace_decode/pcs
	@$(call top_cov_start,top-trace_decode,full)
	@rc=0; $(TOP_MODEL_full) $(TOP_SIM_FLAGS) +name=top-trace_decode-run $(call top_cov_file,top-trace_decode,full) \
	  +config=full +max_cycles=200000 +image=$(TOP_PROG)/full/fft.bin +commitlog=$(TOP_RUN)/trace_decode/logs \
	  >$(TOP_RUN)/trace_decode/sim.log 2>&1 || rc=$$?; \
	  python3 $(TOP_SCRIPTS)/alp_trace_encode.py --logs $(TOP_RUN)/trace_decode/logs \
	    --out $(TOP_RUN)/trace_decode/records.txt || rc=1; \
	  $(TOP_MODEL_full) +name=top-trace_decode-decoder +config=full +scenario=trace_decode \
	    +elf=$(TOP_PROG)/full/fft.elf +trace_records=$(TOP_RUN)/trace_decode/records.txt \
	    +trace_pcs=$(TOP_RUN)/trace_decode/pcs >$(TOP_RUN)/trace_decode/decode.log 2>&1 || rc=1; \
	  grep -E '^(ERROR|trace)' $(TOP_RUN)/trace_decode/sim.log $(TOP_RUN)/trace_decode/decode.log | head -12 || true; \
	  python3 $(TOP_SCRIPTS)/alp_trace_encode.py --logs $(TOP_RUN)/trace_decode/logs \
	    --check $(TOP_RUN)/trace_decode/pcs || rc=1; \
	  [ $$rc = 0 ] || echo "FAIL top-trace_decode: the run, the encoder or the decoder failed"; \
	  $(call top_cov_rc,top-trace_decode,full) exit $$rc

TOP_TRACE_TESTS := top-trace_decode top-trace_fft top-trace_bfs top-trace_atomics top-trace_fft-complete \
  top-trace_atomics-complete top-trace_traps \
  top-trace_traps-reduced top-trace_stopfull top-trace_stopfull-reduced top-trace_drop top-trace_drop-reduced \
  top-trace_edge top-trace_restart top-trace_modes $(addprefix top-trace_isa-,$(TOP_TRACE_ISA_SEEDS))

# cover points of the record kinds, modes and flags, seen at the control port
TOP_COV_SV += $(COV_DIR)/alp_cov_trace.sv $(COV_DIR)/alp_cov_bind_trace.sv
$(TOP_MODEL_DIR)/model_full_cov/V$(TOP) $(TOP_MODEL_DIR)/model_reduced_cov/V$(TOP): \
  $(COV_DIR)/alp_cov_trace.sv $(COV_DIR)/alp_cov_bind_trace.sv

.PHONY: test-top-trace
test-top-trace: $(TOP_MODEL_full) $(TOP_MODEL_reduced)
	@mkdir -p $(TOP_DIR)
	@{ $(MAKE) --no-print-directory -k $(if $(TOP_JOBS),-j$(TOP_JOBS)) --output-sync=target $(TOP_TRACE_TESTS) 2>&1 \
	  || true; } | tee $(TOP_DIR)/test-top-trace.log; \
	  python3 $(TOP_SCRIPTS)/alp_summary.py --suite test-top-trace $(TOP_DIR)/test-top-trace.log $(TOP_TRACE_TESTS)

TEST_TARGETS += test-top-trace
COV_SUITES += test-top-trace
cov_runs_test-top-trace = $(foreach t,$(TOP_TRACE_TESTS),$(if $(filter $(TOP_BUILD_$(t)),$(TOP_COV_BUILDS)),$(t)))
