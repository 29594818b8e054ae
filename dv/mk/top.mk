# Models live under TOP_MODEL_BUILD, runs under BUILD. CI builds every model once in one
# folder and then gives each parallel job its own BUILD, so that no two jobs write one folder.
TOP_MODEL_BUILD ?= $(BUILD)
MODEL_JOBS ?= 2
TOP_DIR := $(BUILD)/verif
TOP_MODEL_DIR := $(TOP_MODEL_BUILD)/verif
TOP_PROG := $(TOP_DIR)/prog
TOP_RUN := $(TOP_DIR)/run
TOP_ISA := $(TOP_DIR)/isa
TOP_SCRIPTS := dv/scripts
TOP_SEED ?= 7
# with TOP_JOBS empty, test-top takes its job slots from the make that started it
TOP_JOBS ?= 4
TOP_ISA_SEEDS ?= 1 2 3 4

TOP_TB_SRCS := $(wildcard dv/tb/*.cpp)
TOP_TB_HDRS := $(wildcard dv/tb/*.h)
TOP_TB_HDRS += dv/tests/cases/mesh_layout.h dv/tests/cases/mesh_hol.h
TOP_TB_SV := $(wildcard dv/tb/*.sv)
# the scoreboard compiles the reference model into the harness
TOP_TB_HDRS += $(wildcard dv/model/*.h dv/model/alp_model_*.cpp)
TOP_RTL_DEPS := $(shell find rtl -name '*.sv' -o -name '*.f' 2>/dev/null)
TOP_SW_DEPS := $(wildcard dv/sw/*) $(TOP_SCRIPTS)/alp_build_prog.sh

# Random flop and RAM contents on a fixed seed. The model and the harness are compiled at
# -O1, which costs least in build and runs together: at -O0 the instrumented reduced model
# built in 4.7 instead of 6.7 processor minutes but ran top-e2e-reduced five times slower,
# and at -O2 its evaluation code alone had not compiled after 10 processor minutes.
# The start-up code (constructors, initial and settle functions) runs once per test, so it
# is built at -O0 in every model.
TOP_OPT ?= -O1
TOP_VERILATOR_FLAGS := --cc --exe --build --top-module $(TOP) --assert \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  --build-jobs $(MODEL_JOBS) -MAKEFLAGS "OPT_FAST=$(TOP_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(TOP_OPT)" \
  -CFLAGS "-std=c++20 -I$(CURDIR)/dv/tb"
TOP_SIM_FLAGS := +verilator+seed+$(TOP_SEED) +verilator+rand+reset+2 +seed=$(TOP_SEED)

# With COV_DATA set the tests run on models with coverage counters and the cluster cover
# points, and every run writes its data file and exit code into that folder.
#
# The function that declares the coverage points holds one statement per point, which
# the compiler had not finished after twelve minutes at -O1 and took 20 seconds for at
# -O0, as start-up code. The package functions are measured here: Verilator removes a
# package whose functions are all inlined, and their points with it, unless its
# parameters are public.
TOP_COV_FLAGS := $(COV_FLAGS) --public-params
TOP_COV_SV := $(COV_CLUSTER_SV)
TOP_COV_CPP := $(COV_DUMP_CPP)

# Coverage counters double the run time of a model, so CI instruments the reduced cluster
# alone, where the top-level coverage has always been measured, and runs the full-build tests
# on the plain model.
TOP_COV_BUILDS ?= reduced
TOP_MODEL_full := $(TOP_MODEL_DIR)/model_full$(if $(filter full,$(TOP_COV_BUILDS)),$(COV_TAG))/V$(TOP)
TOP_MODEL_reduced := $(TOP_MODEL_DIR)/model_reduced$(if $(filter reduced,$(TOP_COV_BUILDS)),$(COV_TAG))/V$(TOP)

# model build: $(1) build, $(2) _cov for the instrumented model or nothing
define top_model
$$(TOP_MODEL_DIR)/model_$(1)$(2)/V$$(TOP): $$(TOP_RTL_DEPS) $$(TOP_TB_SRCS) $$(TOP_TB_HDRS) $$(TOP_TB_SV) \
    $(if $(2),$$(TOP_COV_SV) $$(TOP_COV_CPP))
	@mkdir -p $$(@D)
	$$(VERILATOR) $$(TOP_VERILATOR_FLAGS) $(if $(2),$$(TOP_COV_FLAGS)) -Mdir $$(@D) \
	  -f $(if $(filter reduced,$(1)),$$(RTL_REDUCED_F),$$(RTL_F)) -f $$(MACROS_F) $$(TOP_TB_SV) \
	  $(if $(2),$$(TOP_COV_SV)) $$(abspath $$(TOP_TB_SRCS)) $(if $(2),$$(TOP_COV_CPP)) \
	  >$$(@D)/build.log 2>&1 || { tail -40 $$(@D)/build.log; exit 1; }
endef

$(foreach b,full reduced,$(foreach c,_cov,$(eval $(call top_model,$(b),$(c)))))
$(foreach b,full reduced,$(eval $(call top_model,$(b),)))

# data file and exit code of one run when COV_DATA is set: $(1) run name
top_cov_on = $(and $(COV_DATA),$(filter $(1),$(TOP_COV_BUILDS)))
top_cov_file = $(if $(call top_cov_on,$(2)),+verilator+coverage+file+$(COV_DATA)/$(1).dat)
top_cov_start = $(if $(call top_cov_on,$(2)),mkdir -p $(COV_DATA); rm -f $(COV_DATA)/$(1).dat $(COV_DATA)/$(1).rc;)
top_cov_rc = $(if $(call top_cov_on,$(2)),echo $$$$rc >$(COV_DATA)/$(1).rc;)

.PRECIOUS: $(TOP_MODEL_full) $(TOP_MODEL_reduced) $(TOP_PROG)/full/%.elf $(TOP_PROG)/reduced/%.elf

# programs, with 32 thread stacks for the full build and 8 for the reduced one
$(TOP_PROG)/full/%.elf: dv/tests/cases/%.c $(TOP_SW_DEPS)
	$(TOP_SCRIPTS)/alp_build_prog.sh $(basename $@) 32 $<

$(TOP_PROG)/reduced/%.elf: dv/tests/cases/%.c $(TOP_SW_DEPS)
	$(TOP_SCRIPTS)/alp_build_prog.sh $(basename $@) 8 $<

# one program run: $(1) name, $(2) build, $(3) program, $(4) harness options, $(5) expected-value options
define top_run
TOP_BUILD_top-$(1) := $(2)
.PHONY: top-$(1)
top-$(1): $$(TOP_MODEL_$(2)) $$(TOP_PROG)/$(2)/$(3).elf
	@mkdir -p $$(TOP_RUN)/$(1)
	@$(call top_cov_start,top-$(1),$(2))
	@python3 $$(TOP_SCRIPTS)/alp_expect.py $(3) --sym $$(TOP_PROG)/$(2)/$(3).sym --config $(2) $(5) \
	  --out $$(TOP_RUN)/$(1)/checks.txt
	@$$(TOP_MODEL_$(2)) $$(TOP_SIM_FLAGS) +name=top-$(1) $(call top_cov_file,top-$(1),$(2)) +config=$(2) \
	  +image=$$(TOP_PROG)/$(2)/$(3).bin +checks=$$(TOP_RUN)/$(1)/checks.txt $(4) \
	  >$$(TOP_RUN)/$(1)/sim.log 2>&1 && rc=0 || rc=$$$$?; \
	  grep -E '^(ERROR|result|barrier|run:)' $$(TOP_RUN)/$(1)/sim.log | head -12 || true; \
	  tail -1 $$(TOP_RUN)/$(1)/sim.log; $(call top_cov_rc,top-$(1),$(2)) exit $$$$rc
endef

# a program run whose result has more than one right answer: the harness writes
# those regions out and the expected-value script checks them after the run
define top_run_dump
TOP_BUILD_top-$(1) := $(2)
.PHONY: top-$(1)
top-$(1): $$(TOP_MODEL_$(2)) $$(TOP_PROG)/$(2)/$(3).elf
	@mkdir -p $$(TOP_RUN)/$(1)
	@$(call top_cov_start,top-$(1),$(2))
	@rm -f $$(TOP_RUN)/$(1)/memory.txt
	@python3 $$(TOP_SCRIPTS)/alp_expect.py $(3) --sym $$(TOP_PROG)/$(2)/$(3).sym --config $(2) $(5) \
	  --out $$(TOP_RUN)/$(1)/checks.txt --regions-out $$(TOP_RUN)/$(1)/regions.txt
	@$$(TOP_MODEL_$(2)) $$(TOP_SIM_FLAGS) +name=top-$(1) $(call top_cov_file,top-$(1),$(2)) +config=$(2) \
	  +image=$$(TOP_PROG)/$(2)/$(3).bin +checks=$$(TOP_RUN)/$(1)/checks.txt $(4) \
	  +dump=$$(TOP_RUN)/$(1)/regions.txt +dump_out=$$(TOP_RUN)/$(1)/memory.txt \
	  >$$(TOP_RUN)/$(1)/sim.log 2>&1 && rc=0 || rc=$$$$?; \
	  grep -E '^(ERROR|result|barrier|run:)' $$(TOP_RUN)/$(1)/sim.log | head -12 || true; \
	  tail -1 $$(TOP_RUN)/$(1)/sim.log; \
	  python3 $$(TOP_SCRIPTS)/alp_expect.py $(3) --sym $$(TOP_PROG)/$(2)/$(3).sym --config $(2) $(5) \
	    --verify-dump $$(TOP_RUN)/$(1)/memory.txt --name top-$(1) || rc=1; $(call top_cov_rc,top-$(1),$(2)) exit $$$$rc
endef

# reset scenario: $(1) name, $(2) scenario, $(3) seed, $(4) build if not full
define top_reset
TOP_BUILD_top-$(1) := $(or $(4),full)
.PHONY: top-$(1)
top-$(1): $$(TOP_MODEL_$(or $(4),full))
	@mkdir -p $$(TOP_RUN)/$(1)
	@$(call top_cov_start,top-$(1),$(or $(4),full))
	@$$(TOP_MODEL_$(or $(4),full)) +verilator+seed+$(3) +verilator+rand+reset+2 +seed=$(3) +name=top-$(1) $(call top_cov_file,top-$(1),$(or $(4),full)) \
	  +config=$(or $(4),full) \
	  +scenario=$(2) +max_cycles=600000 >$$(TOP_RUN)/$(1)/sim.log 2>&1 && rc=0 || rc=$$$$?; \
	  grep -E '^(ERROR|cluster|fabric|block throughput)' $$(TOP_RUN)/$(1)/sim.log | head -12 || true; \
	  tail -1 $$(TOP_RUN)/$(1)/sim.log; $(call top_cov_rc,top-$(1),$(or $(4),full)) exit $$$$rc
endef

TOP_DEFECT := +bank_defect=0x10 +quad_defect=0x08

$(eval $(call top_run,e2e,full,e2e,+max_cycles=400000 +load=window,))
$(eval $(call top_run,e2e-reduced,reduced,e2e,+max_cycles=300000 +load=window,))
$(eval $(call top_run,e2e-defect,full,e2e,+max_cycles=400000 $(TOP_DEFECT),$(TOP_DEFECT)))
$(eval $(call top_run,stream,full,stream,+max_cycles=400000,))
$(eval $(call top_run,atomics,full,atomics,+max_cycles=400000,))
$(eval $(call top_run,latency,full,latency,+max_cycles=200000 +threads=0x1 +results=6,))
$(eval $(call top_run,fairness,full,fairness,+max_cycles=300000 +results=4,))
$(eval $(call top_run,fairness_atomic,full,fairness_atomic,+max_cycles=600000 +results=10,))
$(eval $(call top_run,barrier,full,barrier,+max_cycles=300000,))
$(eval $(call top_run,triad,full,triad,+max_cycles=1500000 +results=3,))
$(eval $(call top_run,remote_stream,full,remote_stream,+max_cycles=300000 +results=6,))
$(eval $(call top_run,mul_late,full,mul_late,+max_cycles=300000 +threads=0x1 +results=7,))
$(eval $(call top_run,fft,full,fft,+max_cycles=200000,))
$(eval $(call top_run_dump,bfs,full,bfs,+max_cycles=200000,))
$(eval $(call top_reset,reset_cluster,reset_cluster,$(TOP_SEED)))
$(eval $(call top_reset,reset_fabric,reset_fabric,$(TOP_SEED)))
$(eval $(call top_reset,reset_cluster-s2,reset_cluster,23))
$(eval $(call top_reset,reset_fabric-s2,reset_fabric,23))
$(eval $(call top_run,mesh_remote,full,mesh_remote,+scenario=mesh_remote +max_cycles=600000,))
$(eval $(call top_run,mesh_remote-reduced,reduced,mesh_remote,+scenario=mesh_remote +max_cycles=600000,))
$(eval $(call top_reset,mesh_inject,mesh_inject,$(TOP_SEED)))
$(eval $(call top_reset,mesh_reset_cluster,mesh_reset_cluster,$(TOP_SEED)))
$(eval $(call top_reset,mesh_reset_fabric,mesh_reset_fabric,$(TOP_SEED)))
$(eval $(call top_reset,block_moves,block_moves,$(TOP_SEED)))
$(eval $(call top_reset,block_reset,block_reset,$(TOP_SEED)))
$(eval $(call top_reset,block_remote_down,block_remote_down,$(TOP_SEED)))
$(eval $(call top_run,block_boot,full,e2e,+scenario=block_boot +max_cycles=600000,))
$(eval $(call top_reset,block_moves-reduced,block_moves,$(TOP_SEED),reduced))
$(eval $(call top_reset,block_reset-reduced,block_reset,$(TOP_SEED),reduced))
$(eval $(call top_reset,block_remote_down-reduced,block_remote_down,$(TOP_SEED),reduced))
$(eval $(call top_run,block_boot-reduced,reduced,e2e,+scenario=block_boot +max_cycles=600000,))

# With a bank removed the reduced build has 16 KB of memory, which holds a program only
# with the stacks of the four threads that remain.
TOP_DEFECT_REDUCED := +bank_defect=0x2 +quad_defect=0x2

$(TOP_PROG)/half/%.elf: dv/tests/cases/%.c $(TOP_SW_DEPS)
	$(TOP_SCRIPTS)/alp_build_prog.sh $(basename $@) 4 $<

.PRECIOUS: $(TOP_PROG)/half/%.elf
TOP_BUILD_top-e2e-defect-reduced := reduced
.PHONY: top-e2e-defect-reduced
top-e2e-defect-reduced: $(TOP_MODEL_reduced) $(TOP_PROG)/half/e2e.elf
	@mkdir -p $(TOP_RUN)/e2e-defect-reduced
	@$(call top_cov_start,top-e2e-defect-reduced,reduced)
	@python3 $(TOP_SCRIPTS)/alp_expect.py e2e --sym $(TOP_PROG)/half/e2e.sym --config reduced $(TOP_DEFECT_REDUCED) \
	  --out $(TOP_RUN)/e2e-defect-reduced/checks.txt
	@$(TOP_MODEL_reduced) $(TOP_SIM_FLAGS) +name=top-e2e-defect-reduced \
	  $(call top_cov_file,top-e2e-defect-reduced,reduced) +config=reduced +image=$(TOP_PROG)/half/e2e.bin \
	  +checks=$(TOP_RUN)/e2e-defect-reduced/checks.txt +max_cycles=300000 $(TOP_DEFECT_REDUCED) \
	  >$(TOP_RUN)/e2e-defect-reduced/sim.log 2>&1; rc=$$?; \
	  grep -E '^(ERROR|result|barrier|run:)' $(TOP_RUN)/e2e-defect-reduced/sim.log | head -12 || true; \
	  tail -1 $(TOP_RUN)/e2e-defect-reduced/sim.log; $(if $(filter reduced,$(TOP_COV_BUILDS)),$(call cov_rc,top-e2e-defect-reduced)) exit $$rc

# window writes racing block engine row writes to the same rows
$(eval $(call top_reset,window_race,window_race,$(TOP_SEED),reduced))
$(foreach b,full reduced,$(eval $(call top_reset,load_check-$(b),load_check,$(TOP_SEED),$(b))))

TOP_TESTS := top-e2e top-e2e-reduced top-e2e-defect top-stream top-atomics top-latency \
  top-fairness top-fairness_atomic top-barrier top-triad top-reset_cluster top-reset_fabric \
  top-reset_cluster-s2 top-reset_fabric-s2
TOP_TESTS += top-fft top-bfs
TOP_TESTS += top-remote_stream top-mul_late
TOP_TESTS += top-mesh_remote top-mesh_remote-reduced top-mesh_inject top-mesh_reset_cluster top-mesh_reset_fabric
TOP_TESTS += top-block_moves top-block_reset top-block_remote_down top-block_boot
TOP_TESTS += top-block_moves-reduced top-block_reset-reduced top-block_remote_down-reduced top-block_boot-reduced
TOP_TESTS += top-window_race top-e2e-defect-reduced top-load_check-full top-load_check-reduced

# a scenario that prints its own figures: $(1) scenario, $(2) program or nothing, $(3) harness
# options, $(4) prefix of the lines to show
define top_figures
TOP_BUILD_top-$(1) := full
.PHONY: top-$(1)
top-$(1): $$(TOP_MODEL_full) $(if $(2),$$(TOP_PROG)/full/$(2).elf)
	@mkdir -p $$(TOP_RUN)/$(1)
	@$(call top_cov_start,top-$(1),full)
	@$$(TOP_MODEL_full) $$(TOP_SIM_FLAGS) +name=top-$(1) $(call top_cov_file,top-$(1),full) +config=full +scenario=$(1) \
	  $(if $(2),+image=$$(TOP_PROG)/full/$(2).bin) $(3) >$$(TOP_RUN)/$(1)/sim.log 2>&1 && rc=0 || rc=$$$$?; \
	  grep -E '^(ERROR|$(4))' $$(TOP_RUN)/$(1)/sim.log | head -16 || true; \
	  tail -1 $$(TOP_RUN)/$(1)/sim.log; $(call top_cov_rc,top-$(1),full) exit $$$$rc
endef

$(eval $(call top_figures,axi_timeout,,+max_cycles=600000,axi timeout))
$(eval $(call top_figures,mesh_hol,mesh_hol,+max_cycles=600000,mesh hol))
$(TOP_PROG)/full/mesh_hol.elf: dv/tests/cases/mesh_hol.h
TOP_TESTS += top-axi_timeout top-mesh_hol

# corner cases and cover points, each checked by its program, its scenario and the scoreboard,
# on the default seed and on every seed of TOP_CORNER_SEEDS (targets top-corner-<name>-s<seed>)
TOP_CORNER := +max_cycles=300000
TOP_CORNER_SEEDS ?= 11 23 31
TOP_CORNERS := hitmiss repart lrsc defect barscope poison pmp subword cbo remote slicereg icache tagpar
corner_prog_hitmiss := corner_hitmiss
corner_opts_hitmiss := +scenario=corner_hitmiss
corner_prog_repart := corner_repart
corner_opts_repart := +scenario=corner_repart
corner_prog_lrsc := corner_lrsc
corner_prog_defect := corner_barrier
corner_opts_defect := +scenario=corner_defect $(TOP_DEFECT)
corner_expect_defect := $(TOP_DEFECT)
corner_prog_barscope := corner_barrier
corner_opts_barscope := +scenario=corner_barscope
corner_prog_poison := corner_poison
corner_opts_poison := +scenario=corner_poison
corner_prog_pmp := corner_pmp
corner_opts_pmp := +scenario=corner_pmp
corner_prog_subword := corner_subword
corner_prog_cbo := corner_cbo
corner_prog_remote := corner_remote
corner_prog_slicereg := corner_slicereg
corner_prog_icache := corner_subword
corner_opts_icache := +scenario=corner_icache
corner_prog_tagpar := corner_tagpar
# the lost line reads older data than the thread's own store, which the order check would report
corner_opts_tagpar := +scenario=corner_tagpar +threads=0x1 +order_check=0

# a corner test on another seed of the random initial state, with its run time: $(1) name, $(2) seed,
# $(3) build, $(4) suffix of the build in the target name
define top_corner_seed
TOP_BUILD_top-corner-$(1)$(4)-s$(2) := $(3)
.PHONY: top-corner-$(1)$(4)-s$(2)
top-corner-$(1)$(4)-s$(2): $$(TOP_MODEL_$(3)) $$(TOP_PROG)/$(3)/$$(corner_prog_$(1)).elf
	@mkdir -p $$(TOP_RUN)/corner-$(1)$(4)-s$(2)
	@$(call top_cov_start,top-corner-$(1)$(4)-s$(2),$(3))
	@python3 $$(TOP_SCRIPTS)/alp_expect.py $$(corner_prog_$(1)) --sym $$(TOP_PROG)/$(3)/$$(corner_prog_$(1)).sym \
	  --config $(3) $$(corner_expect_$(1)) --out $$(TOP_RUN)/corner-$(1)$(4)-s$(2)/checks.txt
	@TIMEFORMAT="time: top-corner-$(1)$(4)-s$(2) %R s, %U s user"; time { \
	  $$(TOP_MODEL_$(3)) +verilator+seed+$(2) +verilator+rand+reset+2 +seed=$(2) +name=top-corner-$(1)$(4)-s$(2) $(call top_cov_file,top-corner-$(1)$(4)-s$(2),$(3)) \
	  +config=$(3) +image=$$(TOP_PROG)/$(3)/$$(corner_prog_$(1)).bin \
	  +checks=$$(TOP_RUN)/corner-$(1)$(4)-s$(2)/checks.txt $$(TOP_CORNER) $$(corner_opts_$(1)) \
	  >$$(TOP_RUN)/corner-$(1)$(4)-s$(2)/sim.log 2>&1 && rc=0 || rc=$$$$?; } 2>&1; \
	  grep -E '^(ERROR|result|barrier|run:)' $$(TOP_RUN)/corner-$(1)$(4)-s$(2)/sim.log | head -12 || true; \
	  tail -1 $$(TOP_RUN)/corner-$(1)$(4)-s$(2)/sim.log; $(call top_cov_rc,top-corner-$(1)$(4)-s$(2),$(3)) exit $$$$rc
endef

$(foreach c,$(TOP_CORNERS),$(eval $(call top_run,corner-$(c),full,$(corner_prog_$(c)),$(TOP_CORNER) $(corner_opts_$(c)),$(corner_expect_$(c)))))
$(foreach c,$(TOP_CORNERS),$(foreach s,$(TOP_CORNER_SEEDS),$(eval $(call top_corner_seed,$(c),$(s),full,))))
TOP_TESTS += $(addprefix top-corner-,$(TOP_CORNERS))
TOP_TESTS += $(foreach s,$(TOP_CORNER_SEEDS),$(addsuffix -s$(s),$(addprefix top-corner-,$(TOP_CORNERS))))

# register space, access rules and window traffic beside block moves, on both builds: $(1) name,
# $(2) build, $(3) seed
define top_regs
TOP_BUILD_top-$(1) := $(2)
.PHONY: top-$(1)
top-$(1): $$(TOP_MODEL_$(2))
	@mkdir -p $$(TOP_RUN)/$(1)
	@$(call top_cov_start,top-$(1),$(2))
	@$$(TOP_MODEL_$(2)) +verilator+seed+$(3) +verilator+rand+reset+2 +seed=$(3) +name=top-$(1) $(call top_cov_file,top-$(1),$(2)) +config=$(2) \
	  +scenario=regs +max_cycles=400000 >$$(TOP_RUN)/$(1)/sim.log 2>&1 && rc=0 || rc=$$$$?; \
	  grep -E '^(ERROR|regs)' $$(TOP_RUN)/$(1)/sim.log | head -12 || true; \
	  tail -1 $$(TOP_RUN)/$(1)/sim.log; $(call top_cov_rc,top-$(1),$(2)) exit $$$$rc
endef

$(eval $(call top_regs,regs,full,$(TOP_SEED)))
$(eval $(call top_regs,regs-reduced,reduced,$(TOP_SEED)))
TOP_TESTS += top-regs top-regs-reduced

# threads stopped and started in the middle of atomics, and threads and host on one register
$(eval $(call top_run,stop_atomics,full,stop_atomics,+scenario=stop_atomics +max_cycles=600000 +results=3,))
$(eval $(call top_run,ctrl_contend,full,ctrl_contend,+scenario=ctrl_contend +max_cycles=300000,))
$(eval $(call top_run,stop_atomics-reduced,reduced,stop_atomics,+scenario=stop_atomics +max_cycles=600000 +results=3,))
$(eval $(call top_run,ctrl_contend-reduced,reduced,ctrl_contend,+scenario=ctrl_contend +max_cycles=300000,))
TOP_TESTS += top-stop_atomics top-ctrl_contend top-stop_atomics-reduced top-ctrl_contend-reduced

# thread accesses to the control block that must trap before they reach it
$(eval $(call top_run,corner-ctrl,full,corner_ctrl,$(TOP_CORNER),))
TOP_TESTS += top-corner-ctrl

# user-mode SCs with and without a reservation to a line that PMP denies
$(eval $(call top_run,sc_pmp-reduced,reduced,sc_pmp,+threads=0x1 +max_cycles=100000 +results=11,))
TOP_TESTS += top-sc_pmp-reduced

# acquire and release between threads on different quads and slices
$(eval $(call top_run,litmus-reduced,reduced,litmus,+max_cycles=600000 +results=7,))
TOP_TESTS += top-litmus-reduced

# a cluster reset with block moves and mesh traffic in flight, then a program run on the same cluster
$(eval $(call top_run,reset_busy,full,e2e,+scenario=reset_busy +max_cycles=900000,))
TOP_TESTS += top-reset_busy

# the scenarios that cost seconds of processor time, again on every seed of TOP_SHORT_SEEDS
# (targets top-<name>-s<seed>): $(1) name, $(2) build, $(3) program or nothing, $(4) harness
# options, $(5) seed
TOP_SHORT_SEEDS ?= 3 5 9
define top_seeded
TOP_BUILD_top-$(1)-s$(5) := $(2)
.PHONY: top-$(1)-s$(5)
top-$(1)-s$(5): $$(TOP_MODEL_$(2)) $(if $(3),$$(TOP_PROG)/$(2)/$(3).elf)
	@mkdir -p $$(TOP_RUN)/$(1)-s$(5)
	@$(call top_cov_start,top-$(1)-s$(5),$(2))
	@TIMEFORMAT="time: top-$(1)-s$(5) %R s, %U s user"; time { \
	  $$(TOP_MODEL_$(2)) +verilator+seed+$(5) +verilator+rand+reset+2 +seed=$(5) +name=top-$(1)-s$(5) $(call top_cov_file,top-$(1)-s$(5),$(2)) \
	  +config=$(2) $(if $(3),+image=$$(TOP_PROG)/$(2)/$(3).bin) $(4) \
	  >$$(TOP_RUN)/$(1)-s$(5)/sim.log 2>&1 && rc=0 || rc=$$$$?; } 2>&1; \
	  grep -E '^(ERROR|mesh|cluster|fabric|regs|run control)' $$(TOP_RUN)/$(1)-s$(5)/sim.log | head -12 || true; \
	  tail -1 $$(TOP_RUN)/$(1)-s$(5)/sim.log; $(call top_cov_rc,top-$(1)-s$(5),$(2)) exit $$$$rc
endef

TOP_SHORT := mesh_remote-reduced mesh_inject mesh_reset_cluster mesh_reset_fabric regs-reduced \
  stop_atomics-reduced ctrl_contend-reduced
$(foreach s,$(TOP_SHORT_SEEDS),$(eval $(call top_seeded,mesh_remote-reduced,reduced,mesh_remote,+scenario=mesh_remote +max_cycles=600000,$(s))))
$(foreach n,mesh_inject mesh_reset_cluster mesh_reset_fabric,$(foreach s,$(TOP_SHORT_SEEDS),$(eval $(call top_seeded,$(n),full,,+scenario=$(n) +max_cycles=600000,$(s)))))
$(foreach s,$(TOP_SHORT_SEEDS),$(eval $(call top_seeded,regs-reduced,reduced,,+scenario=regs +max_cycles=400000,$(s))))
$(foreach n,stop_atomics ctrl_contend,$(foreach s,$(TOP_SHORT_SEEDS),$(eval $(call top_seeded,$(n)-reduced,reduced,$(n),+scenario=$(n) +max_cycles=600000,$(s)))))
TOP_TESTS += $(foreach n,$(TOP_SHORT),$(addprefix top-$(n)-s,$(TOP_SHORT_SEEDS)))

# every interrupt source in turn, through IRQ_ENABLE and IRQ_STATUS
$(eval $(call top_reset,irq,irq,$(TOP_SEED)))
TOP_TESTS += top-irq

# interrupts raised by a thread's own loads, an uncorrectable word and an undeliverable request
$(eval $(call top_run,irq_thread,reduced,irq_thread,+scenario=irq_thread +threads=0x1 +max_cycles=300000,))
TOP_TESTS += top-irq_thread
CORNER_TRAP_PROGS := corner_repart corner_poison corner_pmp corner_remote corner_slicereg corner_tagpar corner_ctrl \
  irq_thread
$(foreach b,full reduced,$(addprefix $(TOP_PROG)/$(b)/,$(addsuffix .elf,$(CORNER_TRAP_PROGS)))): \
  dv/tests/cases/corner_trap.h

# performance targets, judged on the logs of the full-build runs after the suite
TOP_TARGETS := target-local_hit target-remote_hit target-own_bank_miss target-fairness target-fairness_amo \
  target-fairness_amo_store target-fairness_amo_lrsc target-fairness_amo_word target-fairness_amo_word_dense \
  target-fairness_amo_set target-barrier \
  target-triad

.PHONY: test-top top-model top-model-full top-model-reduced
top-model: $(TOP_MODEL_full) $(TOP_MODEL_reduced)
top-model-full: $(TOP_MODEL_full)
top-model-reduced: $(TOP_MODEL_reduced)

# the models are prerequisites here so that one make builds each of them once
test-top: $(TOP_MODEL_full) $(TOP_MODEL_reduced)
	@mkdir -p $(TOP_DIR)
	@{ $(MAKE) --no-print-directory -k $(if $(TOP_JOBS),-j$(TOP_JOBS)) --output-sync=target $(TOP_TESTS) 2>&1 \
	  || true; } \
	  | tee $(TOP_DIR)/test-top.log; \
	  python3 $(TOP_SCRIPTS)/alp_targets.py $(TOP_RUN) $(TOP_TARGETS) | tee -a $(TOP_DIR)/test-top.log; \
	  python3 $(TOP_SCRIPTS)/alp_summary.py $(TOP_DIR)/test-top.log $(TOP_TESTS) $(TOP_TARGETS)

# instruction-set comparison against QEMU on random data-race-free streams
define top_isa
.PHONY: isa-qemu-$(1)
isa-qemu-$(1): $$(TOP_MODEL_full)
	@mkdir -p $$(TOP_ISA)/$(1)/logs
	@$(call top_cov_start,isa-qemu-$(1),full)
	@python3 $$(TOP_SCRIPTS)/alp_gen_random.py --seed $(1) --out $$(TOP_ISA)/$(1)/random.S \
	  --report $$(TOP_ISA)/$(1)/mix.txt
	@$$(TOP_SCRIPTS)/alp_build_prog.sh $$(TOP_ISA)/$(1)/random 32 $$(TOP_ISA)/$(1)/random.S
	@python3 $$(TOP_SCRIPTS)/alp_qemu_compare.py --elf $$(TOP_ISA)/$(1)/random.elf \
	  --sym $$(TOP_ISA)/$(1)/random.sym --work $$(TOP_ISA)/$(1) --regions-out $$(TOP_ISA)/$(1)/regions.txt
	@$$(TOP_MODEL_full) $$(TOP_SIM_FLAGS) +name=isa-cluster-$(1) $(call top_cov_file,isa-qemu-$(1),full) +config=full +max_cycles=400000 \
	  +image=$$(TOP_ISA)/$(1)/random.bin +commitlog=$$(TOP_ISA)/$(1)/logs \
	  +dump=$$(TOP_ISA)/$(1)/regions.txt +dump_out=$$(TOP_ISA)/$(1)/memory.txt \
	  >$$(TOP_ISA)/$(1)/sim.log 2>&1 && rc=0 || rc=$$$$?; \
	  grep -E '^ERROR' $$(TOP_ISA)/$(1)/sim.log | head -8 || true; tail -1 $$(TOP_ISA)/$(1)/sim.log; \
	  python3 $$(TOP_SCRIPTS)/alp_qemu_compare.py --elf $$(TOP_ISA)/$(1)/random.elf \
	    --sym $$(TOP_ISA)/$(1)/random.sym --work $$(TOP_ISA)/$(1) --rtl-logs $$(TOP_ISA)/$(1)/logs \
	    --rtl-dump $$(TOP_ISA)/$(1)/memory.txt || rc=1; \
	  $(call top_cov_rc,isa-qemu-$(1),full) exit $$$$rc
endef

# the expected values of the kernels and atomics, held against the reference alone
define top_refcheck
.PHONY: isa-ref-$(1)
isa-ref-$(1): dv/tests/cases/$(1).c $$(TOP_SW_DEPS)
	@mkdir -p $$(TOP_ISA)/ref-$(1)
	@$$(TOP_SCRIPTS)/alp_build_prog.sh $$(TOP_ISA)/ref-$(1)/$(1) 32 $$<
	@python3 $$(TOP_SCRIPTS)/alp_expect.py $(1) --sym $$(TOP_ISA)/ref-$(1)/$(1).sym --out $$(TOP_ISA)/ref-$(1)/checks.txt
	@python3 $$(TOP_SCRIPTS)/alp_qemu_compare.py --elf $$(TOP_ISA)/ref-$(1)/$(1).elf --sym $$(TOP_ISA)/ref-$(1)/$(1).sym \
	  --work $$(TOP_ISA)/ref-$(1) --checks $$(TOP_ISA)/ref-$(1)/checks.txt
endef

$(foreach s,$(TOP_ISA_SEEDS),$(eval $(call top_isa,$(s))))
TOP_REF_PROGRAMS := stream atomics fft bfs
$(foreach p,$(TOP_REF_PROGRAMS),$(eval $(call top_refcheck,$(p))))

TOP_ISA_TESTS := $(addprefix isa-ref-,$(TOP_REF_PROGRAMS)) $(addprefix isa-qemu-,$(TOP_ISA_SEEDS))

.PHONY: test-isa-qemu
test-isa-qemu: $(TOP_MODEL_full)
	@mkdir -p $(TOP_ISA)
	@{ $(MAKE) --no-print-directory -k -j$(TOP_JOBS) --output-sync=target $(TOP_ISA_TESTS) 2>&1 || true; } \
	  | tee $(TOP_ISA)/test-isa-qemu.log; \
	  passed=$$(grep -cE '^PASS (isa-qemu|reference)' $(TOP_ISA)/test-isa-qemu.log || true); \
	  total=$(words $(TOP_ISA_TESTS)); \
	  echo "test-isa-qemu: $$passed passed, $$((total - passed)) failed"; test $$passed -eq $$total

TEST_TARGETS += test-top test-isa-qemu
COV_SUITES += test-top test-isa-qemu
# only the runs on an instrumented model write data
cov_runs_test-top = $(foreach t,$(TOP_TESTS),$(if $(filter $(TOP_BUILD_$(t)),$(TOP_COV_BUILDS)),$(t)))
cov_runs_test-isa-qemu = $(if $(filter full,$(TOP_COV_BUILDS)),$(addprefix isa-qemu-,$(TOP_ISA_SEEDS)))

# The programs, corner cases and reset and mesh scenarios above also run on the reduced build,
# whose model carries the coverage counters in CI, so that the top-level coverage sees them.
# The defect, slice-register and tag-parity corners need memory or slices that the reduced
# build lacks.
TOP_REDUCED_CORNERS := hitmiss repart lrsc barscope poison pmp subword cbo remote icache
$(foreach p,stream atomics,$(eval $(call top_run,$(p)-reduced,reduced,$(p),+max_cycles=400000,)))
$(eval $(call top_run,barrier-reduced,reduced,barrier,+max_cycles=300000,))
$(eval $(call top_run,latency-reduced,reduced,latency,+max_cycles=200000 +threads=0x1 +results=6,))
$(foreach c,$(TOP_REDUCED_CORNERS),$(eval $(call top_run,corner-$(c)-reduced,reduced,$(corner_prog_$(c)),\
  $(TOP_CORNER) $(corner_opts_$(c)),$(corner_expect_$(c)))))
TOP_REDUCED_SCENARIOS := reset_cluster reset_fabric mesh_inject mesh_reset_cluster mesh_reset_fabric
$(foreach n,$(TOP_REDUCED_SCENARIOS),$(eval $(call top_reset,$(n)-reduced,$(n),$(TOP_SEED),reduced)))
TOP_TESTS += $(addsuffix -reduced,top-stream top-atomics top-barrier top-latency)
TOP_TESTS += $(addsuffix -reduced,$(addprefix top-corner-,$(TOP_REDUCED_CORNERS)))
# seeds of the release sweep on which a reduced corner test failed, kept in CI since the fix
TOP_REDUCED_CORNER_SEEDS := repart:5 repart:37
$(foreach p,$(TOP_REDUCED_CORNER_SEEDS),$(eval $(call top_corner_seed,$(word 1,$(subst :, ,$(p))),$(word 2,$(subst :, ,$(p))),reduced,-reduced)))
TOP_TESTS += $(foreach p,$(TOP_REDUCED_CORNER_SEEDS),top-corner-$(word 1,$(subst :, ,$(p)))-reduced-s$(word 2,$(subst :, ,$(p))))
TOP_TESTS += $(addsuffix -reduced,$(addprefix top-,$(TOP_REDUCED_SCENARIOS)))
