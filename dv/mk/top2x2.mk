# four reduced clusters in a 2 x 2 mesh, wired by their barrier tree ports
MESH_BUILD := $(BUILD)/top2x2
MESH_SRC := dv/top2x2
MESH_SEED ?= 11
MESH_MODEL_DIR := $(TOP_MODEL_BUILD)/top2x2/model
MESH_MODEL := $(MESH_MODEL_DIR)/Valp_top2x2__ALL.a
MESH_TB := $(TOP_MODEL_BUILD)/top2x2/alp_top2x2_tb
MESH_TB_SRCS := $(wildcard $(MESH_SRC)/*.cpp)
MESH_SV := $(MESH_SRC)/alp_top2x2_axi_mem.sv $(MESH_SRC)/alp_top2x2.sv
# the reference-model scoreboard of the single-cluster harness, bound into every cluster
MESH_SB_SV := $(wildcard dv/tb/alp_scoreboard*.sv)
MESH_SB_SRCS := dv/tb/alp_scoreboard.cpp dv/tb/alp_bank_access.cpp
MESH_SB_DEPS := dv/tb/alp_scoreboard.h dv/tb/alp_bank_access.h $(wildcard dv/model/*.h dv/model/alp_model_*.cpp)
MESH_RTL_DEPS := $(shell find rtl -name '*.sv' -o -name '*.f' 2>/dev/null)
MESH_SW_DEPS := $(wildcard dv/sw/*) $(MESH_SRC)/alp_mesh.h dv/scripts/alp_build_prog.sh
MESH_VROOT = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)

# the models that CI builds once before its parallel jobs
.PHONY: models top2x2-model
models: $(TOP_MODEL_full) $(TOP_MODEL_reduced) $(MESH_TB)
top2x2-model: $(MESH_TB)

# scenario and the program it runs
MESH_SCENARIOS := global local reset_waiting reset_arrived reset_forwarder traffic fabric latency held \
  reset_forwarding reset_receiving block_remote restart block_reset_receiver reset_crossed
mesh_prog_global := alp_mesh_global
mesh_prog_local := alp_mesh_local
mesh_prog_reset_waiting := alp_mesh_reset
mesh_prog_reset_arrived := alp_mesh_reset
mesh_prog_reset_forwarder := alp_mesh_reset
mesh_prog_traffic := alp_mesh_traffic
mesh_prog_fabric := alp_mesh_traffic
mesh_prog_latency := alp_mesh_latency
mesh_prog_held := alp_mesh_fault
mesh_prog_reset_forwarding := alp_mesh_fault
mesh_prog_reset_receiving := alp_mesh_fault
mesh_prog_block_remote := alp_mesh_traffic
mesh_prog_block_reset_receiver := alp_mesh_traffic
mesh_prog_restart := alp_mesh_restart
mesh_prog_reset_crossed := alp_mesh_cross
MESH_PROGS := $(sort $(foreach s,$(MESH_SCENARIOS),$(mesh_prog_$(s))))

# the model is built as a library, so that a change of the harness recompiles
# only the harness
$(MESH_MODEL): $(MESH_RTL_DEPS) $(MESH_SV) $(MESH_SB_SV)
	@mkdir -p $(MESH_MODEL_DIR)
	$(VERILATOR) --cc --build --top-module alp_top2x2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --build-jobs $(MODEL_JOBS) \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --Mdir $(MESH_MODEL_DIR) \
	  -f $(RTL_REDUCED_F) -f $(MACROS_F) $(MESH_SV) $(MESH_SB_SV) \
	  >$(MESH_MODEL_DIR)/build.log 2>&1 || { tail -40 $(MESH_MODEL_DIR)/build.log; exit 1; }

$(MESH_TB): $(MESH_MODEL) $(MESH_TB_SRCS) $(MESH_SRC)/alp_top2x2_tb.h $(MESH_SB_SRCS) $(MESH_SB_DEPS)
	@mkdir -p $(@D)
	$(CXX) -std=c++20 -O1 -DALP_SCOREBOARD_OWN_HARNESS -I$(MESH_MODEL_DIR) -I$(MESH_VROOT)/include \
	  -I$(MESH_VROOT)/include/vltstd -Idv/tb $(MESH_TB_SRCS) $(MESH_SB_SRCS) $(MESH_MODEL) \
	  $(MESH_MODEL_DIR)/libverilated.a -pthread -latomic -o $@

$(MESH_BUILD)/prog/%.elf: $(MESH_SRC)/%.c $(MESH_SW_DEPS)
	dv/scripts/alp_build_prog.sh $(basename $@) 8 $< -I$(MESH_SRC)

.PRECIOUS: $(MESH_BUILD)/prog/%.elf

# barrier release targets, judged on the scenario logs after the suite
MESH_TARGETS := $(addprefix target-top2x2-,global reset_waiting reset_arrived reset_forwarder restart)

.PHONY: test-top2x2 $(addprefix top2x2-,$(MESH_SCENARIOS))

$(addprefix top2x2-,$(MESH_SCENARIOS)): top2x2-%: $(MESH_TB) \
  $(addprefix $(MESH_BUILD)/prog/,$(addsuffix .elf,$(MESH_PROGS)))
	@mkdir -p $(MESH_BUILD)/run
	@rc=0; $(MESH_TB) +scenario=$* +image=$(MESH_BUILD)/prog/$(mesh_prog_$*).bin +seed=$(MESH_SEED) \
	  +verilator+seed+$(MESH_SEED) +verilator+rand+reset+2 +max_cycles=600000 \
	  >$(MESH_BUILD)/run/$*.log 2>&1 || rc=$$?; \
	  grep -E '^(ERROR|release|latency|traffic|fabric|held|reset_|block_|restart|packets|\[)' $(MESH_BUILD)/run/$*.log | head -40 || true; \
	  tail -1 $(MESH_BUILD)/run/$*.log; exit $$rc

test-top2x2: $(MESH_TB)
	@mkdir -p $(MESH_BUILD)
	@{ $(MAKE) --no-print-directory -k $(addprefix top2x2-,$(MESH_SCENARIOS)) 2>&1 || true; } \
	  | tee $(MESH_BUILD)/test.log; \
	  python3 $(TOP_SCRIPTS)/alp_targets.py $(MESH_BUILD)/run $(MESH_TARGETS) | tee -a $(MESH_BUILD)/test.log; \
	  python3 $(TOP_SCRIPTS)/alp_summary.py --suite test-top2x2 $(MESH_BUILD)/test.log \
	    $(addprefix top2x2-,$(MESH_SCENARIOS)) $(MESH_TARGETS)

TEST_TARGETS += test-top2x2
