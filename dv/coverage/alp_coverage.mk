# Coverage builds and runs. The Makefile reads this file after every fragment,
# so that the other fragments' source lists and programs are known here.
.PHONY: coverage-builds coverage-runs coverage-report

# run binary $(2) as run $(1) with plusargs $(3); a run that writes no data fails, and so
# does one whose log lacks the pass line $(4) where its testbench ends with exit 0 either way
define cov_run
COV_RUNS += $(COV_DAT)/$(1).dat
COV_BINS += $(2)
$(COV_DAT)/$(1).dat: $(2)
	@mkdir -p $(COV_DAT) $(COV_LOG)
	@rm -f $$@; rc=0; $(2) $(3) +verilator+coverage+file+$$@ >$(COV_LOG)/$(1).log 2>&1 || rc=$$$$?; \
	  $(if $(4),[ $$$$rc -ne 0 ] || grep -q "$(4)" $(COV_LOG)/$(1).log || rc=1;) \
	  echo $$$$rc >$(COV_LOG)/$(1).rc; echo "coverage run $(1): exit $$$$rc"; test -f $$@
endef

# same, for a testbench that writes coverage.dat into its working directory
define cov_run_cwd
COV_RUNS += $(COV_DAT)/$(1).dat
COV_BINS += $(2)
$(COV_DAT)/$(1).dat: $(2)
	@mkdir -p $(COV_DAT) $(COV_LOG) $(COV_BUILD)/cwd/$(1)
	@rm -f $$@ $(COV_BUILD)/cwd/$(1)/coverage.dat; rc=0; \
	  ( cd $(COV_BUILD)/cwd/$(1) && $(abspath $(2)) $(3) ) >$(COV_LOG)/$(1).log 2>&1 || rc=$$$$?; \
	  echo $$$$rc >$(COV_LOG)/$(1).rc; echo "coverage run $(1): exit $$$$rc"; \
	  mv $(COV_BUILD)/cwd/$(1)/coverage.dat $$@
endef

COV_RUNS :=
COV_BINS :=

# thread unit and quad
COV_THREAD_TB := $(COV_BUILD)/thread/tb
COV_QUAD_TB := $(COV_BUILD)/quad/tb

$(COV_THREAD_TB): dv/units/thread/tb_thread.cpp $(THREAD_PKG) $(THREAD_RTL)
	@mkdir -p $(@D)
	$(VERILATOR) $(THREAD_VFLAGS) $(COV_FLAGS) --top-module alp_thread_tb_single --Mdir $(@D)/obj -o ../tb \
	  $(THREAD_PKG) $(THREAD_RTL) $(abspath $<) >$(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

$(COV_QUAD_TB): dv/units/thread/tb_thread.cpp $(THREAD_PKG) $(THREAD_QUAD_RTL)
	@mkdir -p $(@D)
	$(VERILATOR) $(THREAD_VFLAGS) $(COV_FLAGS) -CFLAGS -DTB_QUAD --top-module alp_thread_tb_quad \
	  --Mdir $(@D)/obj -o ../tb $(THREAD_PKG) $(THREAD_QUAD_RTL) $(abspath $<) \
	  >$(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

# the plusargs that the thread fragment gives each program
cov_thread_args = $(strip $(if $(filter load_use,$(1)),+load_use) \
  $(if $(filter reset,$(1)),+reset=$(if $(filter 1,$(2)),337,374)) \
  $(if $(filter store_saturate,$(1)),+saturate) $(if $(filter late_answer,$(1)),+late) \
  $(if $(and $(filter random_%,$(1)),$(filter 2,$(2))),+irq=40))

$(foreach n,$(THREAD_QUAD_PROGS),$(eval $(call cov_run,quad_$(n),$(COV_QUAD_TB),\
  +image=$(THREAD_BUILD)/isa/$(n).bin +seed=1)))
$(foreach p,$(THREAD_PROGS),$(foreach s,$(THREAD_SEEDS),$(eval $(call cov_run,thread_$(basename \
  $(notdir $(p)))_$(s),$(COV_THREAD_TB),+image=$(p) +seed=$(s) \
  $(call cov_thread_args,$(basename $(notdir $(p))),$(s))))))
$(filter $(COV_DAT)/thread_% $(COV_DAT)/quad_%,$(COV_RUNS)): $(THREAD_PROGS)

# multiplier, PMP and CSR file
$(foreach u,$(CSR_UNITS),$(eval $(COV_BUILD)/csr_$(u)/tb: dv/units/csr/tb_$(u).cpp $(CSR_PKG) $(CSR_RTL_$(u))))
$(addprefix $(COV_BUILD)/csr_,$(addsuffix /tb,$(CSR_UNITS))): $(COV_BUILD)/csr_%/tb:
	@mkdir -p $(@D)
	$(VERILATOR) $(CSR_VFLAGS) $(COV_FLAGS) --top-module $(CSR_TOP_$*) --Mdir $(@D)/obj -o ../tb \
	  $(CSR_PKG) $(CSR_RTL_$*) $(abspath dv/units/csr/tb_$*.cpp) >$(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; exit 1; }

$(foreach u,$(CSR_UNITS),$(eval $(call cov_run_cwd,csr_$(u),$(COV_BUILD)/csr_$(u)/tb,+verilator+seed+1)))

# quad FPU
COV_FPU_TB := $(COV_BUILD)/fpu/obj/Valp_fpu_tb

$(COV_FPU_TB): $(FPU_SRCS)
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(COV_FLAGS) \
	  --x-assign unique --x-initial unique --build-jobs 2 \
	  --Mdir $(@D) --top-module alp_fpu_tb $(FPU_SRCS) >$(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

$(COV_BUILD)/fpu/vectors.txt: dv/units/fpu/gen_vectors.py
	@mkdir -p $(@D)
	python3 $< --seed $(FPU_SEED) --scale $(FPU_SCALE) --out $@

$(eval $(call cov_run,fpu,$(COV_FPU_TB),+vectors=$(COV_BUILD)/fpu/vectors.txt +seed=$(FPU_SEED) \
  +verilator+rand+reset+2 +verilator+seed+$(FPU_SEED)))
$(COV_DAT)/fpu.dat: $(COV_BUILD)/fpu/vectors.txt

# data cache slice: random testbench against the reference model, and the directed cases
COV_SLICE_TB := $(COV_BUILD)/slice/alp_slice_tb
COV_SLICE_DIR_TB := $(COV_BUILD)/slice_directed/Valp_slice

$(COV_SLICE_TB): $(SLICE_RTL) $(SLICE_RTL_F) $(SLICE_TB_DIR)/alp_slice_tb_top.sv \
    $(SLICE_TB_DIR)/alp_slice_tb.cpp $(MODEL_LIB_SRCS) $(MODEL_HDRS)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build --build-jobs 2 -j 2 --assert $(COV_FLAGS) \
	  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  --top-module alp_slice_tb_top -Mdir $(@D) -o alp_slice_tb \
	  -CFLAGS "-std=c++20 -O1 -I$(CURDIR)/$(MODEL_DIR)" \
	  rtl/pkg/alp_cfg_full_pkg.sv rtl/pkg/alp_pkg.sv $(addprefix -f ,$(SLICE_RTL_F)) \
	  $(SLICE_TB_DIR)/alp_slice_tb_top.sv \
	  $(abspath $(SLICE_TB_DIR)/alp_slice_tb.cpp $(MODEL_LIB_SRCS)) >$(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

$(COV_SLICE_DIR_TB): $(SLICE_DIR_RTL) $(SLICE_DIR_CPP) $(SLICE_DIR_SRC)/slice_tb.h \
    $(COV_DUMP_SV) $(COV_DIR)/alp_cov_bind_slice.sv $(COV_DUMP_CPP)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build --build-jobs 2 -j 2 --assert --public-flat-rw $(COV_FLAGS) \
	  -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
	  --top-module alp_slice -Mdir $(@D) -o Valp_slice \
	  -CFLAGS "-std=c++17 -O1 -I$(CURDIR)/$(SLICE_DIR_SRC)" \
	  $(SLICE_DIR_RTL) $(COV_DUMP_SV) $(COV_DIR)/alp_cov_bind_slice.sv \
	  $(abspath $(SLICE_DIR_CPP)) $(COV_DUMP_CPP) >$(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# the random testbench names its own data file
COV_RUNS += $(COV_DAT)/slice.dat
COV_BINS += $(COV_SLICE_TB)
$(COV_DAT)/slice.dat: $(COV_SLICE_TB)
	@mkdir -p $(COV_DAT) $(COV_LOG)
	@rm -f $@; rc=0; $< +verilator+seed+7 +verilator+rand+reset+2 +cycles=$(SLICE_TB_CYCLES) \
	  $(addprefix +seed=,$(SLICE_TB_SEEDS)) +coverage_file=$@ >$(COV_LOG)/slice.log 2>&1 || rc=$$?; \
	  echo $$rc >$(COV_LOG)/slice.rc; echo "coverage run slice: exit $$rc"; test -f $@

$(eval $(call cov_run,slice_directed,$(COV_SLICE_DIR_TB),+seed=$(SLICE_DIR_SEED) \
  +verilator+seed+$(SLICE_DIR_SEED) +verilator+rand+reset+2))

# cache switch and instruction cache
$(COV_BUILD)/switch_%/Valp_switch_tb: dv/units/switch/alp_switch_tb.sv $(SWITCH_RTL) rtl/pkg/alp_pkg.sv \
    rtl/pkg/alp_cfg_%_pkg.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(SWITCH_VFLAGS) $(COV_FLAGS) --top-module alp_switch_tb --Mdir $(@D) \
	  rtl/pkg/alp_cfg_$*_pkg.sv rtl/pkg/alp_pkg.sv $(SWITCH_RTL) $< >$(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; exit 1; }

$(COV_BUILD)/icache_%/Valp_icache_tb: dv/units/icache/alp_icache_tb.sv $(ICACHE_RTL) rtl/pkg/alp_pkg.sv \
    rtl/pkg/alp_cfg_full_pkg.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(SWITCH_VFLAGS) $(COV_FLAGS) --top-module alp_icache_tb -GPORTS=$* --Mdir $(@D) \
	  rtl/pkg/alp_cfg_full_pkg.sv rtl/pkg/alp_pkg.sv $(ICACHE_RTL) $< >$(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; exit 1; }

$(foreach c,$(SWITCH_CONFIGS),$(foreach s,$(SWITCH_SEEDS),$(eval $(call cov_run,switch_$(c)_$(s),\
  $(COV_BUILD)/switch_$(c)/Valp_switch_tb,+verilator+seed+$(s)))))
$(foreach p,$(ICACHE_PORTS),$(foreach s,$(SWITCH_SEEDS),$(eval $(call cov_run,icache_$(p)_$(s),\
  $(COV_BUILD)/icache_$(p)/Valp_icache_tb,+verilator+seed+$(s)))))

# mesh interface
$(COV_BUILD)/mesh_if_%/Valp_mesh_if_tb: $(MESH_IF_TB) $(MESH_IF_RTL) rtl/pkg/alp_pkg.sv rtl/pkg/alp_cfg_%_pkg.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(MESH_IF_VFLAGS) $(COV_FLAGS) --top-module alp_mesh_if_tb --Mdir $(@D) \
	  rtl/pkg/alp_cfg_$*_pkg.sv rtl/pkg/alp_pkg.sv $(MESH_IF_RTL) $< >$(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; exit 1; }

$(foreach c,$(MESH_IF_CONFIGS),$(foreach s,$(MESH_IF_SEEDS),$(eval $(call cov_run,mesh_if_$(c)_$(s),\
  $(COV_BUILD)/mesh_if_$(c)/Valp_mesh_if_tb,+verilator+seed+$(s),^mesh_if: PASS))))

# router, alone and in a mesh of routers
$(foreach b,$(ROUTER_BENCHES),$(eval $(COV_BUILD)/$(b)/V$(b): dv/units/router/$(b).sv $(ROUTER_RTL)))
$(addprefix $(COV_BUILD)/,$(foreach b,$(ROUTER_BENCHES),$(b)/V$(b))): $(COV_BUILD)/%:
	@mkdir -p $(@D)
	$(VERILATOR) $(ROUTER_VFLAGS) $(COV_FLAGS) --top-module $(notdir $(@D)) --Mdir $(@D) $(ROUTER_RTL) \
	  dv/units/router/$(notdir $(@D)).sv >$(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

$(foreach b,$(ROUTER_BENCHES),$(foreach s,$(ROUTER_SEEDS),$(eval $(call cov_run,$(b)_$(s),\
  $(COV_BUILD)/$(b)/V$(b),+verilator+seed+$(s),router: PASS))))

# block engine
COV_BLOCK_TB := $(COV_BUILD)/block/Valp_block_tb

$(COV_BLOCK_TB): $(BLOCK_SRCS)
	@mkdir -p $(@D)
	$(VERILATOR) $(BLOCK_VFLAGS) $(COV_FLAGS) --top-module alp_block_tb --Mdir $(@D) $(BLOCK_SRCS) \
	  >$(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

$(foreach s,$(BLOCK_SEEDS),$(eval $(call cov_run,block_$(s),$(COV_BLOCK_TB),\
  +verilator+seed+$(s) +verilator+rand+reset+2,^PASS block)))

# memory, control and barrier units: name, configuration, top, sources, included files, seed
define cov_top_unit
$(COV_BUILD)/$(1)_$(2)/V$(3): $(4) $(5) rtl/pkg/alp_pkg.sv rtl/pkg/alp_cfg_$(2)_pkg.sv
	@mkdir -p $$(@D)
	$$(VERILATOR) $$(TOP_UNITS_VFLAGS) $$(COV_FLAGS) --top-module $(3) --Mdir $$(@D) \
	  $(addprefix -I,$(sort $(dir $(5)))) rtl/pkg/alp_cfg_$(2)_pkg.sv rtl/pkg/alp_pkg.sv $(4) \
	  >$$(@D)/build.log 2>&1 || { tail -30 $$(@D)/build.log; exit 1; }

$$(eval $$(call cov_run,$(1)_$(2),$(COV_BUILD)/$(1)_$(2)/V$(3),+verilator+seed+$(6)))
endef

$(eval $(call cov_top_unit,mem,full,alp_mem_tb,$(TOP_UNITS_MEM) dv/units/mem/alp_mem_tb.sv,,3))
$(eval $(call cov_top_unit,mem,reduced,alp_mem_tb,$(TOP_UNITS_MEM) dv/units/mem/alp_mem_tb.sv,,5))
$(eval $(call cov_top_unit,ctrl,full,alp_ctrl_tb,$(TOP_UNITS_CTRL) dv/units/ctrl/alp_ctrl_tb.sv,\
  dv/units/ctrl/alp_ctrl_tb_cases.svh,7))
$(eval $(call cov_top_unit,axi_iso,full,alp_axi_iso_tb,$(TOP_UNITS_CTRL) dv/units/ctrl/alp_axi_iso_tb.sv,,13))
$(eval $(call cov_top_unit,barrier,full,alp_barrier_tb,$(TOP_UNITS_BARRIER) dv/units/barrier/alp_barrier_tb.sv,,9))
$(eval $(call cov_top_unit,barrier_tree,full,alp_barrier_tree_tb,$(TOP_UNITS_BARRIER) \
  dv/units/barrier/alp_barrier_tree_tb.sv,,17))

# reduced cluster with the top-level harness and the cluster cover points
COV_TOP := $(COV_BUILD)/cluster_reduced/V$(TOP)
COV_TOP_PROG := $(TOP_PROG)/reduced
COV_TOP_DEFECT := +bank_defect=0x2 +quad_defect=0x2

# The function that declares the coverage points holds one statement per point, which
# the compiler had not finished after twelve minutes at -O1 and took 20 seconds for at
# -O0. It runs once at start-up, so the start-up code is built at -O0, and the -O1 of the
# harness's flags is dropped because it would override that. The package functions are
# measured here: Verilator removes a package whose functions are all inlined, and their
# points with it, unless its parameters are public.
COV_TOP_FLAGS = $(filter-out -O1,$(TOP_VERILATOR_FLAGS)) -MAKEFLAGS "OPT_SLOW=-O0" --public-params

$(COV_TOP): $(TOP_RTL_DEPS) $(TOP_TB_SRCS) $(TOP_TB_HDRS) $(TOP_TB_SV) $(COV_CLUSTER_SV) $(COV_DUMP_CPP)
	@mkdir -p $(@D)
	$(VERILATOR) $(COV_TOP_FLAGS) $(COV_FLAGS) -Mdir $(@D) \
	  -f $(RTL_REDUCED_F) -f $(MACROS_F) \
	  $(TOP_TB_SV) $(COV_CLUSTER_SV) $(abspath $(TOP_TB_SRCS)) $(COV_DUMP_CPP) >$(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

# With a bank removed the reduced build has 16 KB of memory, which holds a program
# only with the stacks of the four threads that remain.
COV_TOP_PROG_HALF := $(COV_BUILD)/prog

$(COV_TOP_PROG_HALF)/%.elf: dv/tests/cases/%.c $(TOP_SW_DEPS)
	$(TOP_SCRIPTS)/alp_build_prog.sh $(basename $@) 4 $<

# program run on the reduced cluster: name, program, harness options, expected-value
# options, program folder
define cov_top_prog
$(COV_BUILD)/checks/$(1).txt: $(or $(strip $(5)),$(COV_TOP_PROG))/$(2).elf dv/scripts/alp_expect.py
	@mkdir -p $$(@D)
	python3 dv/scripts/alp_expect.py $(2) --sym $(or $(strip $(5)),$(COV_TOP_PROG))/$(2).sym --config reduced $(4) --out $$@

$$(eval $$(call cov_run,top_$(1),$(COV_TOP),$(TOP_SIM_FLAGS) +name=cov-$(1) +config=reduced \
  +image=$(or $(strip $(5)),$(COV_TOP_PROG))/$(2).bin +checks=$(COV_BUILD)/checks/$(1).txt $(3)))
$(COV_DAT)/top_$(1).dat: $(COV_BUILD)/checks/$(1).txt
endef

$(eval $(call cov_top_prog,e2e,e2e,+max_cycles=300000,))
$(eval $(call cov_top_prog,e2e_defect,e2e,+max_cycles=300000 $(COV_TOP_DEFECT),$(COV_TOP_DEFECT),\
  $(COV_TOP_PROG_HALF)))
$(eval $(call cov_top_prog,stream,stream,+max_cycles=400000,))
$(eval $(call cov_top_prog,atomics,atomics,+max_cycles=400000,))
$(eval $(call cov_top_prog,barrier,barrier,+max_cycles=300000,))
$(eval $(call cov_top_prog,latency,latency,+max_cycles=200000 +threads=0x1 +results=6,))
$(eval $(call cov_top_prog,corner_hitmiss,corner_hitmiss,+max_cycles=300000 +scenario=corner_hitmiss,))
$(eval $(call cov_top_prog,corner_repart,corner_repart,+max_cycles=300000 +scenario=corner_repart,))
$(eval $(call cov_top_prog,corner_lrsc,corner_lrsc,+max_cycles=300000,))
$(eval $(call cov_top_prog,corner_barscope,corner_barrier,+max_cycles=300000 +scenario=corner_barscope,))
$(eval $(call cov_top_prog,corner_poison,corner_poison,+max_cycles=300000 +scenario=corner_poison,))
$(eval $(call cov_top_prog,corner_pmp,corner_pmp,+max_cycles=300000 +scenario=corner_pmp,))
$(eval $(call cov_top_prog,corner_subword,corner_subword,+max_cycles=300000,))
$(eval $(call cov_top_prog,corner_cbo,corner_cbo,+max_cycles=300000,))
$(eval $(call cov_top_prog,corner_remote,corner_remote,+max_cycles=300000,))
$(eval $(call cov_top_prog,corner_icache,corner_subword,+max_cycles=300000 +scenario=corner_icache,))

$(eval $(call cov_top_prog,mesh_remote,mesh_remote,+max_cycles=600000 +scenario=mesh_remote,))
$(eval $(call cov_top_prog,block_boot,e2e,+max_cycles=600000 +scenario=block_boot,))

# scenarios that run no program
COV_TOP_SCENARIOS := reset_cluster reset_fabric mesh_inject mesh_reset_cluster mesh_reset_fabric \
  block_moves block_reset block_remote_down

$(foreach n,$(COV_TOP_SCENARIOS),$(eval $(call cov_run,top_$(n),$(COV_TOP),+verilator+seed+$(TOP_SEED) \
  +verilator+rand+reset+2 +seed=$(TOP_SEED) +name=cov-$(n) +config=reduced +scenario=$(n) +max_cycles=600000)))

# The 2 x 2 top is not measured: its instrumented model compiled for over half an hour in
# one compiler process, beyond the time a CI run allows. The barrier tree that it adds over
# the reduced cluster is measured by the tree testbench of test-barrier.

# every model, every run, then the merged report; failing figures, missing data or
# unhit cover points fail the target. The cluster model takes longest to build, so it
# is named first and started first.
coverage-builds: $(COV_TOP) $(sort $(COV_BINS)) $(THREAD_PROGS)

coverage-runs: $(COV_RUNS)

coverage-report:
	@python3 $(COV_DIR)/alp_cov_report.py --min $(COV_MIN) --exclusions $(COV_DIR)/exclusions.txt \
	  --out $(COV_BUILD) --logs $(COV_LOG) $(COV_RUNS)
