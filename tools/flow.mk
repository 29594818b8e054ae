# vendor tool invocations; the Makefile includes this file

GATESYN ?= gatesyn
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_THREADS ?= 8

macro_models := $(shell cat $(MACROS_F))
elab_ours := $(foreach f,$(macro_models),--ours $(f))

# elab: both builds, refusing latches, loops, undriven and multiply driven nets
elab: elab-full elab-reduced
	@echo "elab: passed"

elab-%:
	@mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches $(elab_ours) \
	  --lists $(BUILD)/elab/$*_ -f $(lint_f_$*) 2>&1 | tee $(BUILD)/elab/$*.log

# synth: the full cluster at the slow corner
slow_libs := $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_*_RVT_SS_nldm_*.lib*) \
             $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib)
macro_libs := $(foreach m,$(notdir $(basename $(macro_models))),$(ASAP7_LIB_DIR)/$(m).lib)

synth-%:
	@mkdir -p $(BUILD)/synth_$*
	TMPDIR=/tmp $(GATESYN) --top $(TOP) $(foreach l,$(slow_libs) $(macro_libs),--lib $(l)) \
	  --sdc syn/alp_cluster.sdc --same-polarity --threads $(SYNTH_THREADS) \
	  -o $(BUILD)/synth_$*/$(TOP).v -f $(lint_f_$*) 2>&1 | tee $(BUILD)/synth_$*/synth.log

synth: synth-full

.PHONY: elab synth
