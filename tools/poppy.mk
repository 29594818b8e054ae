# Unit testbenches and the formal harnesses in Poppy. The source lists come from
# the Verilator fragments in dv/mk, which the Makefile reads first, and every
# run keeps the seed of its Verilator target.
POPPY ?= poppy
POPPY_BUILD := $(BUILD)/poppy
POPPY_SV := $(POPPY_BUILD)/sv
POPPY_CC := $(POPPY_BUILD)/verilate
POPPY_FORMAL := $(POPPY_BUILD)/formal
POPPY_PKG_full := rtl/pkg/alp_cfg_full_pkg.sv rtl/pkg/alp_pkg.sv
POPPY_PKG_reduced := rtl/pkg/alp_cfg_reduced_pkg.sv rtl/pkg/alp_pkg.sv

.PHONY: sim-poppy sim-poppy-sv sim-poppy-cc formal-sim-poppy

# one SystemVerilog run: $(1) name, $(2) top, $(3) seed, $(4) sources and options, $(5) pass line
define poppy_sv_run
.PHONY: poppy-sv-$(1)
poppy-sv-$(1):
	@mkdir -p $(POPPY_SV)/$(1)
	@rc=0; $(POPPY) sim $(4) --top $(2) --seed $(3) > $(POPPY_SV)/$(1)/run.log 2>&1 || rc=$$$$?; \
	  if [ $$$$rc -eq 0 ] && grep -q "$(5)" $(POPPY_SV)/$(1)/run.log; then \
	    echo "PASS poppy-sv-$(1)"; \
	  else \
	    echo "FAIL poppy-sv-$(1) (exit $$$$rc)"; grep -v warning $(POPPY_SV)/$(1)/run.log | tail -8; exit 1; \
	  fi
endef

POPPY_FPU_VECTORS := $(POPPY_SV)/fpu_vectors.txt

$(POPPY_FPU_VECTORS): dv/units/fpu/gen_vectors.py
	@mkdir -p $(@D)
	python3 $< --seed $(FPU_SEED) --scale $(FPU_SCALE) --out $@

# The include file of the control-block cases writes a hex literal with a
# leading underscore (32'h_F000_0F00), which the standard does not allow and
# Poppy refuses. A copy without that underscore is read in its place.
POPPY_CTRL_INC := $(POPPY_SV)/ctrl_inc

$(POPPY_CTRL_INC)/alp_ctrl_tb_cases.svh: dv/units/ctrl/alp_ctrl_tb_cases.svh
	@mkdir -p $(@D)
	sed -e "s/'h_/'h/g" $< > $@

poppy-sv-fpu: $(POPPY_FPU_VECTORS)
poppy-sv-ctrl: $(POPPY_CTRL_INC)/alp_ctrl_tb_cases.svh

$(eval $(call poppy_sv_run,fpu,alp_fpu_tb,$(FPU_SEED),$(FPU_SRCS) +vectors=$(POPPY_FPU_VECTORS) +seed=$(FPU_SEED),^PASS: alp_fpu))
$(eval $(call poppy_sv_run,mem_full,alp_mem_tb,3,$(POPPY_PKG_full) $(TOP_UNITS_MEM) dv/units/mem/alp_mem_tb.sv,^PASS mem))
$(eval $(call poppy_sv_run,mem_reduced,alp_mem_tb,5,$(POPPY_PKG_reduced) $(TOP_UNITS_MEM) dv/units/mem/alp_mem_tb.sv,^PASS mem))
$(eval $(call poppy_sv_run,ctrl,alp_ctrl_tb,7,-I$(POPPY_CTRL_INC) $(POPPY_PKG_full) $(TOP_UNITS_CTRL) dv/units/ctrl/alp_ctrl_tb.sv,^PASS ctrl))
$(eval $(call poppy_sv_run,axi_iso,alp_axi_iso_tb,13,$(POPPY_PKG_full) $(TOP_UNITS_CTRL) dv/units/ctrl/alp_axi_iso_tb.sv,^PASS axi_iso))
$(eval $(call poppy_sv_run,barrier,alp_barrier_tb,9,$(POPPY_PKG_full) $(TOP_UNITS_BARRIER) dv/units/barrier/alp_barrier_tb.sv,^PASS barrier))
$(eval $(call poppy_sv_run,barrier_tree,alp_barrier_tree_tb,17,$(POPPY_PKG_full) $(TOP_UNITS_BARRIER) dv/units/barrier/alp_barrier_tree_tb.sv,^PASS barrier_tree))
$(foreach c,$(SWITCH_CONFIGS),$(foreach s,$(SWITCH_SEEDS),$(eval $(call poppy_sv_run,switch_$(c)_$(s),alp_switch_tb,$(s),$(POPPY_PKG_$(c)) $(SWITCH_RTL) dv/units/switch/alp_switch_tb.sv,switch: PASS))))
$(foreach p,$(ICACHE_PORTS),$(foreach s,$(SWITCH_SEEDS),$(eval $(call poppy_sv_run,icache_$(p)_$(s),alp_icache_tb,$(s),-GPORTS=$(p) $(POPPY_PKG_full) $(ICACHE_RTL) dv/units/icache/alp_icache_tb.sv,icache: PASS))))
$(foreach c,$(MESH_IF_CONFIGS),$(foreach s,$(MESH_IF_SEEDS),$(eval $(call poppy_sv_run,mesh_if_$(c)_$(s),alp_mesh_if_tb,$(s),$(POPPY_PKG_$(c)) $(MESH_IF_RTL) $(MESH_IF_TB),^mesh_if: PASS))))

POPPY_SV_RUNS := fpu mem_full mem_reduced ctrl axi_iso barrier barrier_tree \
  $(foreach c,$(SWITCH_CONFIGS),$(foreach s,$(SWITCH_SEEDS),switch_$(c)_$(s))) \
  $(foreach p,$(ICACHE_PORTS),$(foreach s,$(SWITCH_SEEDS),icache_$(p)_$(s))) \
  $(foreach c,$(MESH_IF_CONFIGS),$(foreach s,$(MESH_IF_SEEDS),mesh_if_$(c)_$(s)))

# C++ harnesses: the Verilator targets themselves, built by Poppy's Verilator front end
POPPY_CC_SUITES := test-csr test-refmodel test-slice-directed test-slice test-thread

$(addprefix poppy-cc-,$(POPPY_CC_SUITES)): poppy-cc-%:
	@mkdir -p $(POPPY_CC)
	@rc=0; $(MAKE) --no-print-directory VERILATOR="$(POPPY) verilate" BUILD=$(POPPY_CC) $* \
	  > $(POPPY_CC)/$*.log 2>&1 || rc=$$?; \
	  if [ $$rc -eq 0 ]; then echo "PASS poppy-cc-$*"; \
	  else echo "FAIL poppy-cc-$* (exit $$rc)"; grep -E 'FAIL|rror' $(POPPY_CC)/$*.log | head -8; exit 1; fi

POPPY_RUNS := $(addprefix poppy-sv-,$(POPPY_SV_RUNS)) $(addprefix poppy-cc-,$(POPPY_CC_SUITES))

# every run, two at a time; a run that fails or does not build fails the target
sim-poppy:
	@mkdir -p $(POPPY_BUILD)
	@{ $(MAKE) --no-print-directory -k -j2 $(POPPY_RUNS) 2>&1 || true; } | tee $(POPPY_BUILD)/sim-poppy.log; \
	  passed=$$(grep -cE '^PASS poppy-' $(POPPY_BUILD)/sim-poppy.log || true); \
	  echo "sim-poppy: $$passed of $(words $(POPPY_RUNS)) runs passed"; \
	  test $$passed -eq $(words $(POPPY_RUNS))

sim-poppy-sv: $(addprefix poppy-sv-,$(POPPY_SV_RUNS))
sim-poppy-cc: $(addprefix poppy-cc-,$(POPPY_CC_SUITES))

# formal harnesses with a random driver each: $(1) name, $(2) driver top, $(3) seed, $(4) sources and options, $(5) pass line
define poppy_formal_run
.PHONY: poppy-formal-$(1)
poppy-formal-$(1):
	@mkdir -p $(POPPY_FORMAL)/$(1)
	@rc=0; $(POPPY) sim $(4) --top $(2) --seed $(3) > $(POPPY_FORMAL)/$(1)/run.log 2>&1 || rc=$$$$?; \
	  if [ $$$$rc -eq 0 ] && grep -q "$(5)" $(POPPY_FORMAL)/$(1)/run.log; then \
	    echo "PASS poppy-formal-$(1)"; \
	  else \
	    echo "FAIL poppy-formal-$(1) (exit $$$$rc)"; grep -v warning $(POPPY_FORMAL)/$(1)/run.log | tail -10; exit 1; \
	  fi
endef

POPPY_FORMAL_SEEDS := 1 2
# watched input, thread and barrier bit of each seed (reduced modulo their counts)
POPPY_WATCH_1 := 3
POPPY_WATCH_2 := 30
POPPY_FIFO_F := rtl/common/alp_fifo.sv dv/formal/fifo/alp_fifo_formal.sv dv/formal/fifo/sim/alp_fifo_formal_sim.sv
POPPY_ARB_F := rtl/common/alp_rr_arb.sv dv/formal/rr_arb/alp_rr_arb_formal.sv dv/formal/rr_arb/sim/alp_rr_arb_formal_sim.sv
POPPY_REMAP_F := rtl/mem/alp_mem_remap.sv dv/formal/mem_remap/alp_mem_remap_formal.sv \
  dv/formal/mem_remap/sim/alp_mem_remap_formal_sim.sv
POPPY_BARRIER_F := rtl/barrier/alp_barrier.sv dv/formal/barrier/alp_barrier_formal.sv \
  dv/formal/barrier/sim/alp_barrier_formal_sim.sv
POPPY_ROUTER_F := rtl/common/alp_fifo.sv rtl/common/alp_rr_arb.sv $(filter rtl/mesh/alp_router%,$(shell cat rtl/mesh/alp_mesh.f)) \
  dv/formal/router/alp_router_formal.sv dv/formal/router/sim/alp_router_formal_sim.sv
POPPY_MESH_IF_F := rtl/common/alp_fifo.sv rtl/common/alp_rr_arb.sv $(filter rtl/mesh/alp_mesh_if%,$(shell cat rtl/mesh/alp_mesh.f)) \
  dv/formal/mesh_if/alp_mesh_if_formal.sv dv/formal/mesh_if/sim/alp_mesh_if_formal_sim.sv
POPPY_TRACE_F := $(POPPY_PKG_reduced) rtl/common/alp_fifo.sv rtl/common/alp_rr_arb.sv \
  $(addprefix rtl/trace/,alp_trace_former.sv alp_trace_queue.sv alp_trace_merge.sv) \
  dv/formal/trace/alp_trace_formal.sv dv/formal/trace/sim/alp_trace_formal_sim.sv
POPPY_BLOCK_F := $(addprefix rtl/common/,alp_fifo.sv alp_rr_arb.sv alp_secded_enc.sv alp_secded_syn.sv \
  alp_secded_fix.sv alp_secded_dec.sv) $(shell cat rtl/block/alp_block.f) \
  dv/formal/block/alp_block_formal.sv dv/formal/block/sim/alp_block_formal_sim.sv

POPPY_SWITCH_REQ_F := $(POPPY_PKG_reduced) $(SWITCH_RTL) dv/formal/switch/alp_switch_req_formal.sv \
  dv/formal/switch/sim/alp_switch_req_formal_sim.sv
POPPY_SWITCH_RSP_F := $(POPPY_PKG_reduced) $(SWITCH_RTL) dv/formal/switch/alp_switch_rsp_formal.sv \
  dv/formal/switch/sim/alp_switch_rsp_formal_sim.sv
POPPY_SWITCH_SRC_F := $(POPPY_PKG_reduced) $(SWITCH_RTL) dv/formal/switch/alp_switch_rsp_src_formal.sv \
  dv/formal/switch/sim/alp_switch_rsp_src_formal_sim.sv
POPPY_SWITCH_DST_F := $(POPPY_PKG_reduced) $(SWITCH_RTL) dv/formal/switch/alp_switch_rsp_dst_formal.sv \
  dv/formal/switch/sim/alp_switch_rsp_dst_formal_sim.sv
POPPY_MEM_SWITCH_F := $(POPPY_PKG_reduced) rtl/common/alp_fifo.sv rtl/common/alp_rr_arb.sv rtl/mem/alp_mem_remap.sv \
  rtl/mem/alp_mem_switch.sv dv/formal/mem_switch/alp_mem_switch_formal.sv \
  dv/formal/mem_switch/sim/alp_mem_switch_formal_sim.sv

# cache and memory switch runs: name and harness options, with the watched pair of each
POPPY_SWITCH_REQ := switched:-GWATCH_SRC=6+-GWATCH_TGT=0 direct:-GWATCH_SRC=1+-GWATCH_TGT=0 \
  mesh:-GWATCH_SRC=8+-GWATCH_TGT=1 reach:-GCHECK=1+-GWATCH_SRC=2+-GWATCH_TGT=1 \
  live:-GCHECK=2+-GSTALL=0+-GWAIT=16+-GDELIVER=8+-GWATCH_SRC=4+-GWATCH_TGT=2
POPPY_SWITCH_RSP := own:-GWATCH_SRC=0+-GWATCH_DST=2 switched:-GWATCH_SRC=1+-GWATCH_DST=1 \
  ctrl:-GWATCH_SRC=2+-GWATCH_DST=8 meg:-GWATCH_SRC=3+-GWATCH_DST=6 live:-GLIVE=1+-GWATCH_SRC=0+-GWATCH_DST=8
POPPY_SWITCH_SRC := small:-GWATCH=1 full:-GDESTS=9+-GDEPTH=8+-GWATCH=5
POPPY_SWITCH_DST := quad:-GSOURCES=10+-GWATCH_SRC=7+-GWATCH_OUT=3 mesh:-GSOURCES=10+-GOUTPUTS=1+-GWATCH_SRC=2
POPPY_MEM_SWITCH := paths0:-GWATCH_REQ=0+-GWATCH_BANK=1 paths2:-GWATCH_REQ=2+-GWATCH_BANK=0 \
  live:-GLIVE=1+-GDELIVER=12+-GWATCH_REQ=1+-GWATCH_BANK=1
run_name = $(word 1,$(subst :, ,$(1)))
run_opts = $(subst +, ,$(word 2,$(subst :, ,$(1))))

$(foreach d,1 3 4,$(foreach s,$(POPPY_FORMAL_SEEDS),$(eval $(call poppy_formal_run,fifo_depth$(d)_$(s),alp_fifo_formal_sim,$(s),-GDEPTH=$(d) $(POPPY_FIFO_F),^PASS fifo_formal))))
$(foreach n,4 5 9,$(foreach s,$(POPPY_FORMAL_SEEDS),$(eval $(call poppy_formal_run,rr_arb_n$(n)_$(s),alp_rr_arb_formal_sim,$(s),-GN=$(n) -GWATCH=$(POPPY_WATCH_$(s)) $(POPPY_ARB_F),^PASS rr_arb_formal))))
$(foreach c,full reduced,$(foreach d,0 1,$(foreach s,$(POPPY_FORMAL_SEEDS),$(eval $(call poppy_formal_run,mem_remap_$(c)_defects$(d)_$(s),alp_mem_remap_formal_sim,$(s),-GDEFECTS=$(d) $(POPPY_PKG_$(c)) $(POPPY_REMAP_F),^PASS mem_remap_formal)))))
$(foreach c,full reduced,$(foreach s,$(POPPY_FORMAL_SEEDS),$(eval $(call poppy_formal_run,barrier_$(c)_$(s),alp_barrier_formal_sim,$(s),-GWATCH_THREAD=$(POPPY_WATCH_$(s)) -GWATCH_BIT=$(POPPY_WATCH_$(s)) $(POPPY_PKG_$(c)) $(POPPY_BARRIER_F),^PASS barrier_formal))))
$(foreach l,0 1,$(foreach s,$(POPPY_FORMAL_SEEDS),$(eval $(call poppy_formal_run,router_down$(l)_$(s),alp_router_formal_sim,$(s),-GLINK_DOWN=$(l) -GWATCH=$(POPPY_WATCH_$(s)) $(POPPY_PKG_full) $(POPPY_ROUTER_F),^PASS router_formal))))
$(foreach r,$(POPPY_SWITCH_REQ),$(foreach s,$(POPPY_FORMAL_SEEDS),$(eval $(call poppy_formal_run,switch_req_$(call run_name,$(r))_$(s),alp_switch_req_formal_sim,$(s),$(call run_opts,$(r)) $(POPPY_SWITCH_REQ_F),^PASS switch_req_formal))))
$(foreach r,$(POPPY_SWITCH_RSP),$(foreach s,$(POPPY_FORMAL_SEEDS),$(eval $(call poppy_formal_run,switch_rsp_$(call run_name,$(r))_$(s),alp_switch_rsp_formal_sim,$(s),$(call run_opts,$(r)) $(POPPY_SWITCH_RSP_F),^PASS switch_rsp_formal))))
$(foreach r,$(POPPY_SWITCH_SRC),$(foreach s,$(POPPY_FORMAL_SEEDS),$(eval $(call poppy_formal_run,switch_rsp_src_$(call run_name,$(r))_$(s),alp_switch_rsp_src_formal_sim,$(s),$(call run_opts,$(r)) $(POPPY_SWITCH_SRC_F),^PASS switch_rsp_src_formal))))
$(foreach r,$(POPPY_SWITCH_DST),$(foreach s,$(POPPY_FORMAL_SEEDS),$(eval $(call poppy_formal_run,switch_rsp_dst_$(call run_name,$(r))_$(s),alp_switch_rsp_dst_formal_sim,$(s),$(call run_opts,$(r)) $(POPPY_SWITCH_DST_F),^PASS switch_rsp_dst_formal))))
$(foreach r,$(POPPY_MEM_SWITCH),$(foreach s,$(POPPY_FORMAL_SEEDS),$(eval $(call poppy_formal_run,mem_switch_$(call run_name,$(r))_$(s),alp_mem_switch_formal_sim,$(s),$(call run_opts,$(r)) $(POPPY_MEM_SWITCH_F),^PASS mem_switch_formal))))
$(foreach c,full reduced,$(foreach s,$(POPPY_FORMAL_SEEDS),$(eval $(call poppy_formal_run,mesh_if_$(c)_$(s),alp_mesh_if_formal_sim,$(s),-GWATCH=$(POPPY_WATCH_$(s)) $(POPPY_PKG_$(c)) $(POPPY_MESH_IF_F),^PASS mesh_if_formal))))
$(foreach k,0 1,$(foreach s,$(POPPY_FORMAL_SEEDS),$(eval $(call poppy_formal_run,block_ticks$(k)_$(s),alp_block_formal_sim,$(s),-GTICKS=$(k) $(POPPY_PKG_reduced) $(POPPY_BLOCK_F),^PASS block_formal))))
$(foreach k,0 1,$(foreach s,$(POPPY_FORMAL_SEEDS),$(eval $(call poppy_formal_run,trace_stall$(k)_$(s),alp_trace_formal_sim,$(s),-GSTALL=$(k) -GWATCH=$(POPPY_WATCH_$(s)) $(POPPY_TRACE_F),^PASS trace_formal))))

POPPY_FORMAL_RUNS := $(foreach d,1 3 4,$(foreach s,$(POPPY_FORMAL_SEEDS),fifo_depth$(d)_$(s))) \
  $(foreach n,4 5 9,$(foreach s,$(POPPY_FORMAL_SEEDS),rr_arb_n$(n)_$(s))) \
  $(foreach c,full reduced,$(foreach d,0 1,$(foreach s,$(POPPY_FORMAL_SEEDS),mem_remap_$(c)_defects$(d)_$(s)))) \
  $(foreach c,full reduced,$(foreach s,$(POPPY_FORMAL_SEEDS),barrier_$(c)_$(s))) \
  $(foreach l,0 1,$(foreach s,$(POPPY_FORMAL_SEEDS),router_down$(l)_$(s))) \
  $(foreach r,$(POPPY_SWITCH_REQ),$(foreach s,$(POPPY_FORMAL_SEEDS),switch_req_$(call run_name,$(r))_$(s))) \
  $(foreach r,$(POPPY_SWITCH_RSP),$(foreach s,$(POPPY_FORMAL_SEEDS),switch_rsp_$(call run_name,$(r))_$(s))) \
  $(foreach r,$(POPPY_SWITCH_SRC),$(foreach s,$(POPPY_FORMAL_SEEDS),switch_rsp_src_$(call run_name,$(r))_$(s))) \
  $(foreach r,$(POPPY_SWITCH_DST),$(foreach s,$(POPPY_FORMAL_SEEDS),switch_rsp_dst_$(call run_name,$(r))_$(s))) \
  $(foreach r,$(POPPY_MEM_SWITCH),$(foreach s,$(POPPY_FORMAL_SEEDS),mem_switch_$(call run_name,$(r))_$(s))) \
  $(foreach c,full reduced,$(foreach s,$(POPPY_FORMAL_SEEDS),mesh_if_$(c)_$(s))) \
  $(foreach k,0 1,$(foreach s,$(POPPY_FORMAL_SEEDS),block_ticks$(k)_$(s))) \
  $(foreach k,0 1,$(foreach s,$(POPPY_FORMAL_SEEDS),trace_stall$(k)_$(s)))

formal-sim-poppy:
	@mkdir -p $(POPPY_BUILD)
	@{ $(MAKE) --no-print-directory -k -j2 $(addprefix poppy-formal-,$(POPPY_FORMAL_RUNS)) 2>&1 || true; } \
	  | tee $(POPPY_BUILD)/formal-sim-poppy.log; \
	  passed=$$(grep -cE '^PASS poppy-formal-' $(POPPY_BUILD)/formal-sim-poppy.log || true); \
	  echo "formal-sim-poppy: $$passed of $(words $(POPPY_FORMAL_RUNS)) runs passed"; \
	  test $$passed -eq $(words $(POPPY_FORMAL_RUNS))

# second-simulator runs that CI takes as jobs of their own
CI_TARGETS += sim-poppy-sv formal-sim-poppy $(addprefix poppy-cc-,$(POPPY_CC_SUITES))
