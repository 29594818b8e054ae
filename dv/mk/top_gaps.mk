# PMP-killed stores, AMOs and SCs beside legal traffic to the same lines, on the default seed
# and on every seed of TOP_CORNER_SEEDS
corner_prog_pmpkill := corner_pmpkill
corner_opts_pmpkill := +scenario=corner_pmpkill
$(eval $(call top_run,corner-pmpkill,full,corner_pmpkill,$(TOP_CORNER) $(corner_opts_pmpkill),))
$(foreach s,$(TOP_CORNER_SEEDS),$(eval $(call top_corner_seed,pmpkill,$(s),full,)))
TOP_TESTS += top-corner-pmpkill $(addprefix top-corner-pmpkill-s,$(TOP_CORNER_SEEDS))
$(foreach b,full reduced,$(TOP_PROG)/$(b)/corner_pmpkill.elf): dv/tests/cases/corner_trap.h

# several thousand packets through the router of the reduced cluster, on both networks and
# both VCs, under neighbor backpressure and a neighbor's link-up held low, beside the threads'
# own mesh traffic
$(eval $(call top_run,mesh_forward-reduced,reduced,mesh_remote,+scenario=mesh_forward +max_cycles=600000,))
TOP_TESTS += top-mesh_forward-reduced

# Seed sweep, outside CI: every target of TOP_SWEEP_TESTS on every seed of TOP_SWEEP_SEEDS, each
# run in its own folder under build/sweep, against the models of this build. One line per run
# goes to results.txt and one per target to summary.txt. TOP_SWEEP_ORDER=target runs all seeds
# of a target before the next, a run not started by TOP_SWEEP_UNTIL is listed as not run, and
# TOP_SWEEP_RESUME=1 starts only the runs that the folder has no result for.
TOP_SWEEP_SEEDS ?= 3 5 9 11 13 17 19 23 29 31 37 41 43 47 53 59
TOP_SWEEP_ORDER ?= seed
TOP_SWEEP_UNTIL ?=
TOP_SWEEP_RESUME ?= 0
TOP_SWEEP_DIR := $(BUILD)/sweep

# The tests whose harness draws its traffic, data, delays or reset times from the seed, and
# litmus, whose outcomes are counts of interleavings. The other program runs (e2e and its defect
# runs, stream, atomics, fft, bfs, latency, fairness, barrier, triad and remote_stream, on either
# build) are left out. Their programs and checked values are fixed, the neighbors and the AXI4
# memory are idle, and the seed moves only their timing, through the host's mailbox polls and
# the initial state.
TOP_SWEEP_REDUCED = top-mesh_remote-reduced top-mesh_forward-reduced top-mesh_inject-reduced \
  top-mesh_reset_cluster-reduced top-mesh_reset_fabric-reduced top-regs-reduced \
  top-stop_atomics-reduced top-ctrl_contend-reduced top-window_race top-block_moves-reduced \
  top-block_reset-reduced top-block_remote_down-reduced top-block_boot-reduced \
  top-reset_cluster-reduced top-reset_fabric-reduced top-load_check-reduced top-litmus-reduced \
  $(addprefix top-,$(TOP_RESET_TESTS))
TOP_SWEEP_FULL = top-mesh_remote top-mesh_inject top-mesh_reset_cluster top-mesh_reset_fabric \
  top-regs top-stop_atomics top-ctrl_contend top-block_moves top-block_reset top-block_remote_down \
  top-block_boot top-reset_busy top-reset_cluster top-reset_fabric top-load_check-full \
  top-axi_timeout top-mesh_hol top-irq isa-qemu-@SEED@
TOP_SWEEP_RANDOM = $(TOP_SWEEP_REDUCED) $(TOP_SWEEP_FULL)
TOP_SWEEP_CORNERS = $(addprefix top-corner-,$(TOP_CORNERS) pmpkill ctrl) \
  $(addsuffix -reduced,$(addprefix top-corner-,$(TOP_REDUCED_CORNERS)))
TOP_SWEEP_MESH = $(addprefix top2x2-,$(MESH_SCENARIOS))
TOP_SWEEP_TESTS ?= $(TOP_SWEEP_RANDOM) $(TOP_SWEEP_CORNERS) $(TOP_SWEEP_MESH)
# the models are built once here, because the runs of one seed would otherwise build them side by side
TOP_SWEEP_MODELS ?= $(TOP_MODEL_full) $(TOP_MODEL_reduced) $(MESH_TB)

.PHONY: top-sweep
top-sweep: $(TOP_SWEEP_MODELS)
	@SWEEP_ORDER=$(TOP_SWEEP_ORDER) SWEEP_UNTIL="$(TOP_SWEEP_UNTIL)" SWEEP_RESUME=$(TOP_SWEEP_RESUME) \
	  dv/scripts/alp_sweep.sh $(TOP_SWEEP_DIR) $(TOP_JOBS) "$(TOP_SWEEP_SEEDS)" "$(TOP_SWEEP_TESTS)" \
	  TOP_MODEL_BUILD=$(TOP_MODEL_BUILD)
