# vendor tool invocations; the Makefile includes this file

GATESYN ?= gatesyn
LAYPNR ?= $(shell command -v laypnr)
EQCHECK ?= eqcheck
POPPY ?= poppy
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_THREADS ?= 4
# share of the period that synthesis aims at (set_layout_estimate aim)
SYNTH_AIM ?= 0.98
SDC := syn/alp_cluster.sdc
comma := ,
space := $(subst ,, )

macro_models := $(shell cat $(MACROS_F))
elab_ours := $(foreach f,$(macro_models),--ours $(f))

# elab: both builds, refusing latches, loops, undriven and multiply driven nets
elab: elab-full elab-reduced
	@echo "elab: passed"

elab-%:
	@mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches $(elab_ours) \
	  --lists $(BUILD)/elab/$*_ -f $(lint_f_$*) 2>&1 | tee $(BUILD)/elab/$*.log

# slow corner, in the order of the platform; the first library sets the time unit
slow_libs := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
macro_libs := $(foreach m,$(notdir $(basename $(macro_models))),$(ASAP7_LIB_DIR)/$(m).lib)
synth_script := tools/alp_synth.tcl

# synth-unit: one module on its own, full configuration, ports budgeted by the SDC
UNIT ?= alp_thread
UNITS ?= alp_thread alp_quad alp_fpu alp_icache alp_cache_switch alp_slice alp_bank \
  alp_mem_switch alp_barrier alp_ctrl
unit_dir = $(BUILD)/synth_unit/$(1)

define run_synth
	@mkdir -p $(2)
	TMPDIR=/tmp ALP_AIM='$(SYNTH_AIM)' ALP_KEEP='$(4)' ALP_PARAMS='$(5)' ALP_BLACKBOX='$(6)' $(GATESYN) $(synth_script) $(1) $(3) $(SDC) $(2) $(SYNTH_THREADS) \
	  $(slow_libs) $(macro_libs) > $(2)/synth.log 2>&1 || { tail -20 $(2)/synth.log; exit 1; }
	@grep -E "FLOW-04[0-2]|ERROR" $(2)/synth.log || true
	@sed -n '2,6p' $(2)/results.txt
	@grep -m 10 -E "slack -" $(2)/ends.txt || true
endef

synth-unit:
	$(call run_synth,$(UNIT),$(call unit_dir,$(UNIT)),$(RTL_F))

# synth-reduced-unit: one module of the reduced cluster's top level, with the reduced
# configuration package and the parameters of its instance (syn/units.mk)
reduced_unit_dir = $(BUILD)/synth_reduced_unit/$(1)

synth-reduced-unit:
	$(call run_synth,$(UNIT),$(call reduced_unit_dir,$(UNIT)),$(RTL_REDUCED_F),,$(unit_params_$(UNIT)))

synth-units:
	@failed=""; \
	for unit in $(UNITS); do \
	  echo "== $$unit"; \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "synthesis failed:$$failed"; exit 1; fi

# synth: the full cluster, every large array in the macros; the eight quads and eight slices
# are each built once, which keeps the run under 9 GB
FULL_KEEP ?= -ports alp_quad alp_slice

synth: synth-full

# the run fails unless FLOW-040 is found once and says that the clock is met
synth-full:
	$(call run_synth,$(TOP),$(BUILD)/synth_full,$(RTL_F),$(FULL_KEEP))
	@awk '/design hierarchy/ {whole = 1} whole && / fake/ {print "macros:", $$1, $$3; sum += $$1} \
	  END {print "macros: total", sum}' $(BUILD)/synth_full/cells.txt
	@lines=$$(grep -c '\[FLOW-040\]' $(BUILD)/synth_full/synth.log || true); \
	if [ "$$lines" != 1 ]; then \
	  echo "synth: $${lines:-no} FLOW-040 lines in $(BUILD)/synth_full/synth.log, expected one"; exit 1; \
	fi; \
	line=$$(grep '\[FLOW-040\]' $(BUILD)/synth_full/synth.log); \
	met=$$(echo "$$line" | sed -nE 's/.* the clock of ([0-9.]+) ps is met with ([0-9.]+) ps to spare.*/\1 \2/p'); \
	missed=$$(echo "$$line" | sed -nE 's/.* the clock of ([0-9.]+) ps is missed by ([0-9.]+) ps.*/\1 \2/p'); \
	if [ -n "$$met" ] && [ -z "$$missed" ]; then \
	  set -- $$met; echo "synth: slack +$$2 ps at a period of $$1 ps (FLOW-040)"; \
	elif [ -n "$$missed" ] && [ -z "$$met" ]; then \
	  set -- $$missed; echo "synth: slack -$$2 ps at a period of $$1 ps (FLOW-040), the clock is missed"; \
	  exit 1; \
	else \
	  echo "synth: FLOW-040 not understood: $$line"; exit 1; \
	fi

# REDUCED_KEEP='$(FULL_KEEP)' builds the reduced cluster as the full one is built, which shows
# the same loss in the timing of the whole design in less than half the memory
REDUCED_KEEP ?=

synth-reduced:
	$(call run_synth,$(TOP),$(BUILD)/synth_reduced,$(RTL_REDUCED_F),$(REDUCED_KEEP))

# synth-reduced-hier: the reduced cluster built unit by unit, each module of REDUCED_UNITS
# by synth-reduced-unit and the top level apart with those modules as black boxes, joined
# into one netlist that keeps the hierarchy
hier_dir := $(BUILD)/synth_reduced_hier
hier_unit_netlists := $(foreach u,$(REDUCED_UNITS),$(call reduced_unit_dir,$(u))/$(u).v)

# each unit was built with its instance's parameters, so the instances drop them, which the
# equivalence check also needs

synth-reduced-hier:
	@for unit in $(REDUCED_UNITS); do \
	  test -f $(call reduced_unit_dir,$$unit)/$$unit.v || \
	    $(MAKE) --no-print-directory synth-reduced-unit UNIT=$$unit; \
	done
	$(call run_synth,$(TOP),$(hier_dir)/top,$(RTL_REDUCED_F),,,$(REDUCED_UNITS))
	sed -E 's/^(  ($(subst $(space),|,$(strip $(REDUCED_UNITS))))) #\(.*\) /\1 /' \
	  $(hier_dir)/top/$(TOP).v > $(hier_dir)/top_plain.v
	cat $(hier_dir)/top_plain.v $(hier_unit_netlists) > $(hier_dir)/$(TOP).v

.PHONY: elab synth synth-unit synth-units synth-full synth-reduced synth-reduced-hier

# pnr: every module of REDUCED_UNITS laid out alone, several at a time, then the top level of
# the reduced cluster with those modules as hard blocks, the proofs of the routed netlists and
# the gate-level run. PNR_UNIT lays out one module alone. Each layout gets the netlist and SDC
# as the flow's synthesis results, and -o keeps the flow from redoing them
PNR_UNIT ?=
PNR_CORES ?= 4
PNR_TARGET ?= finish
PNR_JOB_GB ?= 6
PNR_JOBS ?= $(shell awk -v cores=$$(nproc) -v each=$(PNR_CORES) -v size=$(PNR_JOB_GB) \
  '/^MemAvailable:/ {jobs = int(cores / each); memory = int($$2 / 1048576 / size); \
  if (memory < jobs) jobs = memory; print (jobs < 1 ? 1 : jobs)}' /proc/meminfo)

pnr_units_dir := $(BUILD)/pnr_unit
pnr_steps_dir := $(BUILD)/pnr_steps
pnr_top_dir ?= $(BUILD)/pnr_top
PNR_DIR := $(pnr_units_dir)/$(PNR_UNIT)
pnr_work := $(abspath $(PNR_DIR))
pnr_results := $(pnr_work)/results/asap7/$(PNR_UNIT)/base
pnr_reports := $(pnr_work)/reports/asap7/$(PNR_UNIT)/base
pnr_logs := $(pnr_work)/logs/asap7/$(PNR_UNIT)/base
pnr_synth_dir := $(call reduced_unit_dir,$(PNR_UNIT))
pnr_netlist := $(abspath $(pnr_synth_dir)/$(PNR_UNIT).v)
pnr_views := $(addprefix $(pnr_results)/$(PNR_UNIT),.lef _WC.lib _BC.lib)

# creating the file route.stop in the layout folder ends detailed routing early, with the
# violations that are left, so that a long run still reaches the final reports
PNR_ROUTE_ARGS ?= -verbose 1 -drc_report_iter_step 5 -droute_stop_file $(pnr_work)/route.stop

# PNR_TARGET=report ends after the final reports and the routed netlist, without the GDS
ifeq ($(PNR_TARGET),report)
pnr_goal := $(pnr_logs)/6_report.log $(pnr_results)/6_final.v
else
pnr_goal := $(PNR_TARGET)
endif

# the flow's PNR_ALIGN_VIRTUAL_CLOCKS left the virtual clock ideal, so a hook before every
# step that times aligns it
pnr_align_steps := FLOORPLAN GLOBAL_PLACE RESIZE DETAIL_PLACE REPAIR_TIMING_POST_PLACE CTS \
  GLOBAL_ROUTE DETAIL_ROUTE FINAL_REPORT
pnr_hooks := $(foreach step,$(pnr_align_steps),PRE_$(step)_TCL=$(abspath tools/pnr_align.tcl))

# a unit's die follows its cell and macro areas from synthesis
pnr_unit_areas = $(shell awk '$$3 == "cells" && !total {total = $$2} \
  $$3 ~ /^fake/ {macros += $$2} END {printf "UNIT_CELL_AREA=%.3f UNIT_MACRO_AREA=%.3f", \
  total - macros, macros}' $(pnr_synth_dir)/cells.txt)

pnr_flow = MAKEFLAGS= make -C $(pnr_work) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) WORK_HOME=$(pnr_work) DESIGN_NAME=$(PNR_UNIT) \
  $(pnr_unit_areas) SYNTH_NETLIST_FILES=$(pnr_netlist) OPENROAD_EXE=$(LAYPNR) \
  NUM_CORES=$(PNR_CORES) $(pnr_hooks) DETAILED_ROUTE_ARGS='$(PNR_ROUTE_ARGS)'

ifneq ($(PNR_UNIT),)

# The flow's results are made again only when its own inputs change, and -o hides the new
# netlist from it, so a layout over an old one would check the old figures. Each run
# therefore starts from empty synthesis and layout folders.
pnr-unit-synth:
	rm -rf $(pnr_work) $(pnr_synth_dir)
	$(MAKE) --no-print-directory synth-reduced-unit UNIT=$(PNR_UNIT)

pnr: pnr-unit-synth
	@mkdir -p $(pnr_results)
	cp $(pnr_netlist) $(pnr_results)/1_2_yosys.v
	cp $(SDC) $(pnr_results)/1_2_yosys.sdc
	$(pnr_flow) -o $(pnr_results)/1_2_yosys.v -o $(pnr_results)/1_2_yosys.sdc $(pnr_goal) \
	  2>&1 | tee $(pnr_work)/pnr_$(PNR_TARGET).log
	@if [ "$(PNR_TARGET)" != finish ] && [ "$(PNR_TARGET)" != report ]; then \
	  echo "pnr: stopped at $(PNR_TARGET), figures not checked and no views written"; exit 0; fi; \
	status=0; python3 syn/check_pnr.py --signoff $(pnr_reports)/6_signoff.rpt \
	  --route-drc $(pnr_reports)/5_route_drc.rpt --corners WC BC > $(pnr_work)/check.txt || status=$$?; \
	cat $(pnr_work)/check.txt; \
	if [ $$status -ne 0 ]; then echo "pnr $(PNR_UNIT): FAIL, no views written"; exit $$status; fi; \
	$(pnr_flow) ABSTRACT_SOURCE=6_final do-generate_abstract > $(pnr_work)/pnr_abstract.log 2>&1 || \
	  { tail -20 $(pnr_work)/pnr_abstract.log; echo "pnr $(PNR_UNIT): FAIL, views not written"; exit 1; }; \
	for view in $(pnr_views); do \
	  test -s $$view || { echo "pnr $(PNR_UNIT): FAIL, no view $$view"; exit 1; }; \
	done; \
	echo "pnr $(PNR_UNIT): PASS, views $(notdir $(pnr_views))"

else

# every unit at once as far as cores and memory allow, the largest first; each job writes
# its exit code, and its wall time and largest process in seconds and KB
pnr_all_units := $(REDUCED_UNITS) $(PNR_ONLY_UNITS)
pnr_unit_jobs := $(addprefix pnr-job-,$(pnr_all_units))
pnr_fresh := $(pnr_units_dir) $(pnr_steps_dir) $(pnr_top_dir) $(hier_dir) $(BUILD)/synth_reduced_parts \
  $(foreach u,$(pnr_all_units) $(foreach u,$(REDUCED_UNITS),$(unit_parts_$(u))),$(call reduced_unit_dir,$(u)))

pnr-job-%:
	@echo "pnr: $* started $$(date +%T)"
	@status=0; env time -f '%e %M' -o $(pnr_units_dir)/$*.time \
	  $(MAKE) --no-print-directory pnr PNR_UNIT=$* > $(pnr_units_dir)/$*.log 2>&1 || status=$$?; \
	echo $$status > $(pnr_units_dir)/$*.rc; \
	echo "pnr: $* ended $$(date +%T), $$(tail -1 $(pnr_units_dir)/$*.log)"

# the other steps of make pnr in the same way
pnr_step = status=0; env time -f '%e %M' -o $(pnr_steps_dir)/$(1).time \
  $(MAKE) --no-print-directory $(2) > $(pnr_steps_dir)/$(1).log 2>&1 || status=$$?; \
  echo $$status > $(pnr_steps_dir)/$(1).rc; echo "pnr: $(1) ended $$(date +%T) with exit code $$status"

pnr-step-equiv-%:
	@$(call pnr_step,equiv-$*,equiv-routed-unit EQ_UNIT=$* EQ_RSS_GB=$(PNR_JOB_GB))

pnr-step-gls:
	@$(call pnr_step,gls,gls-pnr)

pnr_summary = python3 syn/pnr_summary.py --units-dir $(pnr_units_dir) --units $(pnr_all_units)

pnr-units-run:
	@echo "pnr: removing the results of the last run"
	@rm -rf $(pnr_fresh)
	@mkdir -p $(pnr_units_dir) $(pnr_steps_dir)
	@echo "pnr: $(words $(pnr_all_units)) units, $(PNR_JOBS) at a time with $(PNR_CORES) cores each"
	@$(MAKE) --no-print-directory -j $(PNR_JOBS) $(pnr_unit_jobs)

pnr-units: pnr-units-run
	@$(pnr_summary)

# The top level with the units as hard blocks (pnr-top) is not part of make pnr: the paths
# between units miss the clock there (known issues). The netlist of synth-reduced-hier is made
# once here for the gate-level run, so that the steps after it do not race for it
pnr: pnr-units-run
	@$(call pnr_step,synth-hier,synth-reduced-hier)
	@$(MAKE) --no-print-directory -j $(PNR_JOBS) \
	  $(addprefix pnr-step-equiv-,$(pnr_all_units)) pnr-step-gls
	@$(pnr_summary) --steps-dir $(pnr_steps_dir) \
	  --steps synth-hier $(addprefix equiv-,$(pnr_all_units)) gls

endif

.PHONY: pnr pnr-units pnr-units-run pnr-unit-synth pnr-step-gls

# pnr-top: the top level of the reduced build with every module of REDUCED_UNITS as a block,
# from the LEF and WC/BC Liberty views that each unit's layout wrote below PNR_UNIT_VIEWS;
# the top netlist is that of synth-reduced-hier, built here alone if it is missing
PNR_UNIT_VIEWS ?= $(BUILD)/pnr_unit
top_work := $(abspath $(BUILD)/pnr_top)
top_results := $(top_work)/results/asap7/alp_cluster_reduced/base
top_reports := $(top_work)/reports/asap7/alp_cluster_reduced/base
top_netlist := $(abspath $(hier_dir)/top_plain.v)
top_views := $(foreach u,$(REDUCED_UNITS),$(foreach v,.lef _WC.lib _BC.lib,\
  $(abspath $(PNR_UNIT_VIEWS))/$(u)/results/asap7/$(u)/base/$(u)$(v)))
ifeq ($(PNR_TARGET),report)
top_goal := $(top_work)/logs/asap7/alp_cluster_reduced/base/6_report.log $(top_results)/6_final.v
else
top_goal := $(PNR_TARGET)
endif

$(top_netlist):
	$(call run_synth,$(TOP),$(hier_dir)/top,$(RTL_REDUCED_F),,,$(REDUCED_UNITS))
	sed -E 's/^(  ($(subst $(space),|,$(strip $(REDUCED_UNITS))))) #\(.*\) /\1 /' \
	  $(hier_dir)/top/$(TOP).v > $@

pnr-top: $(top_netlist)
	@missing=""; for view in $(top_views); do test -f $$view || missing="$$missing $$view"; done; \
	  if [ -n "$$missing" ]; then echo "pnr-top: FAIL, no unit view:$$missing"; exit 1; fi
	@rm -rf $(top_work)
	@mkdir -p $(top_results)
	cp $(top_netlist) $(top_results)/1_2_yosys.v
	cp $(SDC) $(top_results)/1_2_yosys.sdc
	MAKEFLAGS= make -C $(top_work) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) WORK_HOME=$(top_work) DESIGN_NAME=$(TOP) \
	  PNR_UNIT_VIEWS=$(abspath $(PNR_UNIT_VIEWS)) PNR_UNITS='$(REDUCED_UNITS)' \
	  SYNTH_NETLIST_FILES=$(top_netlist) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
	  $(pnr_hooks) DETAILED_ROUTE_ARGS='-verbose 1 -drc_report_iter_step 5 -droute_stop_file $(top_work)/route.stop' \
	  -o $(top_results)/1_2_yosys.v -o $(top_results)/1_2_yosys.sdc $(top_goal) \
	  2>&1 | tee $(top_work)/pnr_$(PNR_TARGET).log
	@if [ "$(PNR_TARGET)" = finish ] || [ "$(PNR_TARGET)" = report ]; then \
	  python3 syn/check_pnr.py --signoff $(top_reports)/6_signoff.rpt \
	    --route-drc $(top_reports)/5_route_drc.rpt --corners WC BC \
	    | tee $(top_work)/check.txt; \
	else \
	  echo "pnr-top: stopped at $(PNR_TARGET), figures not checked"; \
	fi

.PHONY: pnr-top

# equiv-unit: the netlist of synth-unit proved against its RTL; eqcheck wants its inputs one
# folder below the real folder it runs in. EQ_FROM=reduced takes instead the netlist of
# synth-reduced-unit, and EQ_FROM=routed the routed netlist of pnr PNR_UNIT=$(EQ_UNIT), both
# against the RTL of the reduced build with the instance's parameters
EQ_UNIT ?= alp_ctrl
EQ_FROM ?= synth
EQ_DIR ?= $(BUILD)/equiv
EQ_UNIT_BUDGET ?= 1200
ifneq ($(filter routed reduced,$(EQ_FROM)),)
eq_dir := $(EQ_DIR)/$(EQ_FROM)/$(EQ_UNIT)
eq_stages := $(call reduced_unit_dir,$(EQ_UNIT))/stages
eq_rtl_f := $(RTL_REDUCED_F)
eq_params := $(foreach p,$(unit_params_$(EQ_UNIT)),-G $(p))
ifeq ($(EQ_FROM),routed)
eq_netlist := $(BUILD)/pnr_unit/$(EQ_UNIT)/results/asap7/$(EQ_UNIT)/base/6_final.v
else
eq_netlist := $(call reduced_unit_dir,$(EQ_UNIT))/$(EQ_UNIT).v
endif
else
eq_dir := $(EQ_DIR)/$(EQ_UNIT)
eq_netlist := $(call unit_dir,$(EQ_UNIT))/$(EQ_UNIT).v
eq_stages := $(call unit_dir,$(EQ_UNIT))/stages
eq_rtl_f := $(RTL_F)
eq_params :=
endif

# An x of the reference (a read past the end of an array of 12 entries, say) is a value that
# synthesis may choose freely, so under golden_x: free the check has to prove such reads
# unreachable, which needs invariants over unreset storage and gave no answer. Where gatesyn
# ref finds x, undriven nets or case pragmas, the x is taken as don't care instead.
EQ_THREADS ?= 2
eq_golden_x = $$(grep -qE '^(x|undriven|full_case|parallel_case) ' $(1) && echo dont_care || echo free)

# time and memory of a job, from its report
eq_figures = sed -nE 's/.*"resources":\{"wall_s":([0-9]+)[0-9.]*,"cpu_s":([0-9]+)[0-9.]*,"peak_rss_mb":([0-9]+).*/eqcheck: \1 s wall, \2 s processor, \3 MB peak/p' report.json;

# eq_job: the job file of eqcheck; $(1) top, $(2) budget in seconds, $(3) further lines,
# $(4) the findings of gatesyn ref
define eq_job
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: $(1)"; \
	  echo "verilog_design2_top: $(1)"; \
	  echo "liberty_files: [$(subst $(space),$(comma) ,$(strip $(slow_libs) $(macro_libs)))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $(call eq_golden_x,$(4))"; \
	  echo "coarse_cells: true"; \
	  echo "clock: [i_clk]"; \
	  echo "hints: [in/stages]"; \
	  echo "threads: $(EQ_THREADS)"; \
	  echo "budget_wall_s: $(2)"; \
	  $(3) \
	  echo "report_json: report.json"; }
endef

equiv-unit:
	@if [ "$(EQ_FROM)" = routed ] || [ "$(EQ_FROM)" = reduced ]; then \
	  test -f $(eq_netlist) || { echo "equiv-unit: FAIL, no $(EQ_FROM) netlist of $(EQ_UNIT)"; exit 1; }; \
	else \
	  $(MAKE) --no-print-directory synth-unit UNIT=$(EQ_UNIT); \
	fi
	@rm -rf $(eq_dir) && mkdir -p $(eq_dir)/in
	cp $(eq_netlist) $(eq_dir)/in/net.v
	cp -r $(eq_stages) $(eq_dir)/in/stages
	$(GATESYN) ref --top $(EQ_UNIT) $(foreach l,$(slow_libs) $(macro_libs),--lib $(l)) \
	  --ignore-assertions -o $(eq_dir)/in/ref.v --findings $(eq_dir)/in/ref.found \
	  $(eq_params) -f $(eq_rtl_f) > $(eq_dir)/ref.log 2>&1
	$(call eq_job,$(EQ_UNIT),$(EQ_UNIT_BUDGET),echo "budget_rss_gb: $(EQ_RSS_GB)";,$(eq_dir)/in/ref.found) > $(eq_dir)/job.yaml
	cd $(eq_dir) && { status=0; $(EQCHECK) --config job.yaml > eqcheck.log 2>&1 || status=$$?; }; \
	  grep -m 1 "Verdict" eqcheck.log || true; $(eq_figures) \
	  if [ $$status -eq 0 ]; then echo "equiv-unit $(EQ_UNIT): PASS"; else \
	    echo "equiv-unit $(EQ_UNIT): FAIL, exit code $$status"; exit 1; fi

# eq_netlists: $(1) proved against the golden netlist $(2), both of top $(3), in the folder
# $(4), with no reference and no hints; $(5) names the target in its pass line
define eq_netlists
	@test -f $(1) || { echo "$(5): FAIL, no netlist $(1)"; exit 1; }
	@test -f $(2) || { echo "$(5): FAIL, no netlist $(2)"; exit 1; }
	@rm -rf $(4) && mkdir -p $(4)/in
	cp $(2) $(4)/in/golden.v
	cp $(1) $(4)/in/net.v
	@{ echo "input_paths: [in/golden.v, in/net.v]"; \
	  echo "verilog_design1_top: $(3)"; \
	  echo "verilog_design2_top: $(3)"; \
	  echo "liberty_files: [$(subst $(space),$(comma) ,$(strip $(slow_libs) $(macro_libs)))]"; \
	  echo "mode: replace"; \
	  echo "clock: [i_clk]"; \
	  echo "threads: $(EQ_THREADS)"; \
	  echo "budget_wall_s: $(EQ_UNIT_BUDGET)"; \
	  echo "budget_rss_gb: $(EQ_RSS_GB)"; \
	  echo "report_json: report.json"; } > $(4)/job.yaml
	cd $(4) && { status=0; $(EQCHECK) --config job.yaml > eqcheck.log 2>&1 || status=$$?; }; \
	  grep -m 1 "Verdict" eqcheck.log || true; $(eq_figures) \
	  if [ $$status -eq 0 ]; then echo "$(5): PASS"; else \
	    echo "$(5): FAIL, exit code $$status"; exit 1; fi
endef

# equiv-routed-synth: the routed netlist of a unit against the netlist of its own synthesis,
# the second half of the proof of a unit whose stages this checker cannot read (alp_quad);
# the first half is equiv-unit EQ_FROM=reduced or equiv-reduced-parts
equiv-routed-synth:
	$(call eq_netlists,$(BUILD)/pnr_unit/$(EQ_UNIT)/results/asap7/$(EQ_UNIT)/base/6_final.v,$(call reduced_unit_dir,$(EQ_UNIT))/$(EQ_UNIT).v,$(EQ_UNIT),$(EQ_DIR)/routed_synth/$(EQ_UNIT),equiv-routed-synth $(EQ_UNIT))

# synth-reduced-parts: a unit of the reduced build (UNIT) built again from its parts, as
# synth-reduced-hier builds the cluster: each module of unit_parts_<unit> (syn/units.mk) by
# synth-reduced-unit, the unit's own logic with those as black boxes, and the netlists joined.
# PARTS_BUILD keeps the parts and the joined netlist in another build than the unit's layout
PARTS_BUILD ?= $(BUILD)
parts_dir = $(PARTS_BUILD)/synth_reduced_parts/$(1)
part_netlist = $(PARTS_BUILD)/synth_reduced_unit/$(1)/$(1).v
unit_parts = $(unit_parts_$(1))

synth-reduced-parts:
	@test -n "$(call unit_parts,$(UNIT))" || { echo "synth-reduced-parts: FAIL, $(UNIT) has no parts"; exit 1; }
	@for part in $(call unit_parts,$(UNIT)); do \
	  test -f $(call part_netlist,$$part) || \
	    $(MAKE) --no-print-directory synth-reduced-unit UNIT=$$part BUILD=$(PARTS_BUILD); \
	done
	$(call run_synth,$(UNIT),$(call parts_dir,$(UNIT))/glue,$(RTL_REDUCED_F),,$(unit_params_$(UNIT)),$(call unit_parts,$(UNIT)))
	sed -E 's/^(  ($(subst $(space),|,$(strip $(call unit_parts,$(UNIT)))))) #\(.*\) /\1 /' \
	  $(call parts_dir,$(UNIT))/glue/$(UNIT).v > $(call parts_dir,$(UNIT))/glue_plain.v
	cat $(call parts_dir,$(UNIT))/glue_plain.v \
	  $(foreach p,$(call unit_parts,$(UNIT)),$(call part_netlist,$(p))) \
	  > $(call parts_dir,$(UNIT))/$(UNIT).v

# equiv-reduced-parts: the unit built from its parts proved part by part (equiv-unit
# EQ_FROM=reduced on each), its own logic against its RTL with the parts as black boxes on
# both sides, and the joined netlist against the unit's flat netlist of synth-reduced-unit
eq_glue_dir = $(EQ_DIR)/parts/$(EQ_UNIT)/glue

equiv-reduced-parts-glue:
	@test -f $(call parts_dir,$(EQ_UNIT))/glue/$(EQ_UNIT).v || { echo "equiv-reduced-parts-glue: FAIL, no netlist"; exit 1; }
	@rm -rf $(eq_glue_dir) && mkdir -p $(eq_glue_dir)/in
	cp $(call parts_dir,$(EQ_UNIT))/glue/$(EQ_UNIT).v $(eq_glue_dir)/in/net.v
	cp -r $(call parts_dir,$(EQ_UNIT))/glue/stages $(eq_glue_dir)/in/stages
	$(GATESYN) ref --top $(EQ_UNIT) $(foreach l,$(slow_libs) $(macro_libs),--lib $(l)) \
	  --ignore-assertions -o $(eq_glue_dir)/in/ref.v --findings $(eq_glue_dir)/in/ref.found \
	  $(foreach p,$(unit_params_$(EQ_UNIT)),-G $(p)) \
	  $(foreach p,$(call unit_parts,$(EQ_UNIT)),--blackbox $(p)) -f $(RTL_REDUCED_F) > $(eq_glue_dir)/ref.log 2>&1
	$(call eq_job,$(EQ_UNIT),$(EQ_UNIT_BUDGET),echo "budget_rss_gb: $(EQ_RSS_GB)";,$(eq_glue_dir)/in/ref.found) > $(eq_glue_dir)/job.yaml
	cd $(eq_glue_dir) && { status=0; $(EQCHECK) --config job.yaml > eqcheck.log 2>&1 || status=$$?; }; \
	  grep -m 1 "Verdict" eqcheck.log || true; $(eq_figures) \
	  if [ $$status -eq 0 ]; then echo "equiv-reduced-parts-glue $(EQ_UNIT): PASS"; else \
	    echo "equiv-reduced-parts-glue $(EQ_UNIT): FAIL, exit code $$status"; exit 1; fi

equiv-reduced-parts-flat:
	$(call eq_netlists,$(call reduced_unit_dir,$(EQ_UNIT))/$(EQ_UNIT).v,$(call parts_dir,$(EQ_UNIT))/$(EQ_UNIT).v,$(EQ_UNIT),$(EQ_DIR)/parts/$(EQ_UNIT)/flat,equiv-reduced-parts-flat $(EQ_UNIT))

equiv-reduced-parts:
	@failed=""; \
	for part in $(call unit_parts,$(EQ_UNIT)); do \
	  $(MAKE) --no-print-directory equiv-unit EQ_FROM=reduced EQ_UNIT=$$part BUILD=$(PARTS_BUILD) \
	    EQ_DIR=$(EQ_DIR) || failed="$$failed $$part"; \
	done; \
	$(MAKE) --no-print-directory equiv-reduced-parts-glue || failed="$$failed glue"; \
	$(MAKE) --no-print-directory equiv-reduced-parts-flat || failed="$$failed flat"; \
	if [ -n "$$failed" ]; then echo "equiv-reduced-parts $(EQ_UNIT): FAIL:$$failed"; exit 1; fi; \
	echo "equiv-reduced-parts $(EQ_UNIT): PASS"

.PHONY: equiv-routed-synth synth-reduced-parts equiv-reduced-parts equiv-reduced-parts-glue \
  equiv-reduced-parts-flat

# equiv-reduced: the reduced cluster's netlist, the routed one unless EQ_NETLIST names
# another, proved whole against its RTL with the stages of its synthesis as hints
EQ_NETLIST ?= $(pnr_results)/6_final.v
EQ_BUDGET ?= 5400
EQ_RSS_GB ?= 8
eq_reduced_dir := $(EQ_DIR)/reduced

equiv-reduced:
	@test -f $(EQ_NETLIST) || { echo "equiv-reduced: FAIL, no netlist $(EQ_NETLIST)"; exit 1; }
	@test -d $(BUILD)/synth_reduced/stages || { echo "equiv-reduced: FAIL, no synthesis stages"; exit 1; }
	@rm -rf $(eq_reduced_dir) && mkdir -p $(eq_reduced_dir)/in
	cp $(EQ_NETLIST) $(eq_reduced_dir)/in/net.v
	cp -r $(BUILD)/synth_reduced/stages $(eq_reduced_dir)/in/stages
	$(GATESYN) ref --top $(TOP) $(foreach l,$(slow_libs) $(macro_libs),--lib $(l)) \
	  --ignore-assertions -o $(eq_reduced_dir)/in/ref.v --findings $(eq_reduced_dir)/in/ref.found \
	  -f $(RTL_REDUCED_F) > $(eq_reduced_dir)/ref.log 2>&1
	$(call eq_job,$(TOP),$(EQ_BUDGET),echo "budget_rss_gb: $(EQ_RSS_GB)";,$(eq_reduced_dir)/in/ref.found) > $(eq_reduced_dir)/job.yaml
	@echo "equiv-reduced: $(EQ_NETLIST)" > $(eq_reduced_dir)/netlist.txt
	cd $(eq_reduced_dir) && { $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; status=$$?; }; \
	  grep -m 1 "Verdict" eqcheck.log || true; $(eq_figures) \
	  if [ $$status -eq 0 ]; then echo "equiv-reduced: PASS"; else \
	    echo "equiv-reduced: FAIL, exit code $$status"; exit 1; fi

.PHONY: equiv-reduced

# equiv-reduced-units: the netlist of synth-reduced-hier proved part by part, each module of
# REDUCED_UNITS as equiv-unit EQ_FROM=reduced, then the top level against its RTL with
# those modules as black boxes on both sides

# eq_top: the top level's netlist $(1), its modules of REDUCED_UNITS left as black boxes,
# against the RTL with the same black boxes, in the folder $(2); $(3) names the target
define eq_top
	@test -f $(1) || { echo "$(3): FAIL, no netlist $(1)"; exit 1; }
	@test -d $(hier_dir)/top/stages || { echo "$(3): FAIL, no stages of the top level"; exit 1; }
	@rm -rf $(2) && mkdir -p $(2)/in
	cp $(1) $(2)/in/net.v
	cp -r $(hier_dir)/top/stages $(2)/in/stages
	$(GATESYN) ref --top $(TOP) $(foreach l,$(slow_libs) $(macro_libs),--lib $(l)) \
	  --ignore-assertions -o $(2)/in/ref.v --findings $(2)/in/ref.found \
	  $(foreach u,$(REDUCED_UNITS),--blackbox $(u)) -f $(RTL_REDUCED_F) > $(2)/ref.log 2>&1
	$(call eq_job,$(TOP),$(EQ_UNIT_BUDGET),echo "budget_rss_gb: $(EQ_RSS_GB)";,$(2)/in/ref.found) > $(2)/job.yaml
	cd $(2) && { status=0; $(EQCHECK) --config job.yaml > eqcheck.log 2>&1 || status=$$?; }; \
	  grep -m 1 "Verdict" eqcheck.log || true; $(eq_figures) \
	  if [ $$status -eq 0 ]; then echo "$(3): PASS"; else \
	    echo "$(3): FAIL, exit code $$status"; exit 1; fi
endef

equiv-reduced-top:
	$(call eq_top,$(hier_dir)/top_plain.v,$(EQ_DIR)/reduced_top,equiv-reduced-top)

# a unit with parts in syn/units.mk is proved by equiv-reduced-parts, built first if need be
parted_units := $(foreach u,$(REDUCED_UNITS),$(if $(unit_parts_$(u)),$(u)))

equiv-reduced-units:
	@failed=""; \
	for unit in $(REDUCED_UNITS); do \
	  case " $(parted_units) " in \
	  *" $$unit "*) \
	    { test -f $(call parts_dir,$$unit)/$$unit.v || \
	        $(MAKE) --no-print-directory synth-reduced-parts UNIT=$$unit; } && \
	    $(MAKE) --no-print-directory equiv-reduced-parts EQ_UNIT=$$unit || failed="$$failed $$unit";; \
	  *) \
	    $(MAKE) --no-print-directory equiv-unit EQ_FROM=reduced EQ_UNIT=$$unit || failed="$$failed $$unit";; \
	  esac; \
	done; \
	$(MAKE) --no-print-directory equiv-reduced-top || failed="$$failed top"; \
	if [ -n "$$failed" ]; then echo "equiv-reduced-units: FAIL:$$failed"; exit 1; fi; \
	echo "equiv-reduced-units: PASS"

.PHONY: equiv-reduced-units equiv-reduced-top

# equiv-routed-unit: the routed netlist of one unit (EQ_UNIT) proved against its RTL. A unit
# with parts is proved as equiv-reduced-parts and equiv-routed-synth, its parts and the joined
# netlist built first if need be
equiv-routed-unit:
	@start=$$(date +%s); status=0; \
	case " $(parted_units) " in \
	*" $(EQ_UNIT) "*) \
	  { test -f $(call parts_dir,$(EQ_UNIT))/$(EQ_UNIT).v || \
	      $(MAKE) --no-print-directory synth-reduced-parts UNIT=$(EQ_UNIT); } && \
	  $(MAKE) --no-print-directory equiv-reduced-parts && \
	  $(MAKE) --no-print-directory equiv-routed-synth || status=1;; \
	*) \
	  $(MAKE) --no-print-directory equiv-unit EQ_FROM=routed || status=1;; \
	esac; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ]; then echo "equiv-routed-unit $(EQ_UNIT): PASS, $$seconds s"; else \
	  echo "equiv-routed-unit $(EQ_UNIT): FAIL, $$seconds s"; exit 1; fi

# equiv-routed-top: the top level's routed netlist, with every module of REDUCED_UNITS a hard
# block, against the RTL with those modules as black boxes
EQ_TOP_NETLIST ?= $(BUILD)/pnr_top/results/asap7/alp_cluster_reduced/base/6_final.v

equiv-routed-top:
	$(call eq_top,$(EQ_TOP_NETLIST),$(EQ_DIR)/routed_top,equiv-routed-top)

# equiv-routed: every unit and the top level, each proved even after a failure
equiv-routed:
	@failed=""; \
	for unit in $(REDUCED_UNITS); do \
	  $(MAKE) --no-print-directory equiv-routed-unit EQ_UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	$(MAKE) --no-print-directory equiv-routed-top || failed="$$failed top"; \
	if [ -n "$$failed" ]; then echo "equiv-routed: FAIL:$$failed"; exit 1; fi; \
	echo "equiv-routed: PASS"

.PHONY: equiv-routed-unit equiv-routed-top equiv-routed

# gls: the control block and the reduced cluster, synthesized, from unknown state in the
# simulator with the cell models and no timing
GLS_UNIT := alp_ctrl
stdcell_models := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gls: gls-ctrl gls-cluster

gls-ctrl:
	$(MAKE) --no-print-directory synth-unit UNIT=$(GLS_UNIT)
	@mkdir -p $(BUILD)/gls
	$(POPPY) sim $(stdcell_models) $(call unit_dir,$(GLS_UNIT))/$(GLS_UNIT).v \
	  syn/gls/$(GLS_UNIT)_gls_tb.sv --top $(GLS_UNIT)_gls_tb --timescale 1ns/1ps -nospecify --seed 1 \
	  2>&1 | tee $(BUILD)/gls/$(GLS_UNIT).log

# the same run on a copy of the testbench that never asserts reset must end with unknown
# control outputs, or the pass of gls-ctrl does not show that reset sets them
gls_noreset_tb := $(BUILD)/gls/$(GLS_UNIT)_noreset_tb.sv
gls_noreset_log := $(BUILD)/gls/$(GLS_UNIT)_noreset.log

gls-ctrl-noreset:
	$(MAKE) --no-print-directory synth-unit UNIT=$(GLS_UNIT)
	@mkdir -p $(BUILD)/gls
	sed "s/^    i_rst_n = 1'b0;/    i_rst_n = 1'b1;/" syn/gls/$(GLS_UNIT)_gls_tb.sv > $(gls_noreset_tb)
	@if cmp -s syn/gls/$(GLS_UNIT)_gls_tb.sv $(gls_noreset_tb); then \
	  echo "gls-ctrl-noreset: FAIL, no reset line to take out of the testbench"; exit 1; fi
	status=0; $(POPPY) sim $(stdcell_models) $(call unit_dir,$(GLS_UNIT))/$(GLS_UNIT).v \
	  $(gls_noreset_tb) --top $(GLS_UNIT)_gls_tb --timescale 1ns/1ps -nospecify --seed 1 \
	  > $(gls_noreset_log) 2>&1 || status=$$?; \
	grep -m 1 "gls $(GLS_UNIT): " $(gls_noreset_log) || true; \
	if [ $$status -ne 0 ] && grep -q "gls $(GLS_UNIT): FAIL, unknown control outputs" $(gls_noreset_log); then \
	  echo "gls-ctrl-noreset: PASS, unknown control outputs without reset"; else \
	  echo "gls-ctrl-noreset: FAIL, exit code $$status without the expected unknown outputs"; exit 1; fi

# the reduced cluster boots over AXI4-Lite and runs one program on all eight threads, and
# the words that the program's definition expects are read back; GLS_NETLIST may name the
# routed netlist instead
GLS_PROGRAM ?= atomics
GLS_NETLIST ?= $(abspath $(BUILD)/synth_reduced/$(TOP).v)
GLS_SEED ?= 1
GLS_LOG ?= $(BUILD)/gls/alp_cluster.log
gls_prog := $(BUILD)/gls/prog/$(GLS_PROGRAM)
gls_cluster_pkgs := rtl/pkg/alp_cfg_reduced_pkg.sv rtl/pkg/alp_pkg.sv
gls_cluster_args = syn/gls/alp_cluster_gls_tb.sv --top alp_cluster_gls_tb --timescale 1ns/1ps \
  --seed $(GLS_SEED) --threads 2 +image=$(gls_prog).hex +checks=$(gls_prog).checks

gls-program:
	@mkdir -p $(dir $(gls_prog))
	dv/scripts/alp_build_prog.sh $(gls_prog) 8 dv/tests/cases/$(GLS_PROGRAM).c
	od -An -v -tx4 -w4 --endian=little $(gls_prog).bin | tr -d ' ' > $(gls_prog).hex
	python3 dv/scripts/alp_expect.py $(GLS_PROGRAM) --sym $(gls_prog).sym --config reduced \
	  --out $(gls_prog).checks

gls-cluster: gls-program
	@test -f $(GLS_NETLIST) || $(MAKE) --no-print-directory synth-reduced
	@mkdir -p $(BUILD)/gls
	$(POPPY) sim $(stdcell_models) -f $(MACROS_F) $(gls_cluster_pkgs) $(GLS_NETLIST) \
	  $(gls_cluster_args) -nospecify \
	  2>&1 | tee $(GLS_LOG)
	@grep -q "gls alp_cluster: PASS" $(GLS_LOG)

# the same netlist on a copy of the testbench that never asserts either reset must end on
# unknown control outputs, or the pass of gls-cluster does not show that reset sets them
gls_cluster_noreset_tb := $(BUILD)/gls/alp_cluster_noreset_tb.sv
gls_cluster_noreset_log := $(basename $(GLS_LOG))_noreset.log

gls-cluster-noreset: gls-program
	@test -f $(GLS_NETLIST) || { echo "gls-cluster-noreset: FAIL, no netlist $(GLS_NETLIST)"; exit 1; }
	@mkdir -p $(BUILD)/gls
	sed -e "s/^    i_rst_n = 1'b0;/    i_rst_n = 1'b1;/" \
	  -e "s/^    i_axi_rst_n = 1'b0;/    i_axi_rst_n = 1'b1;/" \
	  syn/gls/alp_cluster_gls_tb.sv > $(gls_cluster_noreset_tb)
	@if [ $$(diff syn/gls/alp_cluster_gls_tb.sv $(gls_cluster_noreset_tb) | grep -c '^>') -ne 2 ]; then \
	  echo "gls-cluster-noreset: FAIL, the two reset lines were not found in the testbench"; exit 1; fi
	status=0; $(POPPY) sim $(stdcell_models) -f $(MACROS_F) $(gls_cluster_pkgs) $(GLS_NETLIST) \
	  $(subst syn/gls/alp_cluster_gls_tb.sv,$(gls_cluster_noreset_tb),$(gls_cluster_args)) -nospecify \
	  > $(gls_cluster_noreset_log) 2>&1 || status=$$?; \
	grep -m 1 "gls alp_cluster: " $(gls_cluster_noreset_log) || true; \
	if [ $$status -ne 0 ] && grep -q "gls alp_cluster: FAIL, unknown control outputs" $(gls_cluster_noreset_log); then \
	  echo "gls-cluster-noreset: PASS, unknown control outputs without reset"; else \
	  echo "gls-cluster-noreset: FAIL, exit code $$status without the expected unknown outputs"; exit 1; fi

# gls-pnr: both runs on the netlist of synth-reduced-hier, whose units and top level are the
# netlists that are laid out. The netlists are joined again on every call, so that the run
# never takes a stale join, and only what is missing is synthesized
gls_hier_netlist := $(abspath $(hier_dir)/$(TOP).v)

gls-pnr:
	@start=$$(date +%s); status=0; mkdir -p $(BUILD)/gls; rm -f $(BUILD)/gls/alp_cluster_hier*.log; \
	missing=""; for netlist in $(hier_dir)/top_plain.v $(hier_unit_netlists); do \
	  test -f $$netlist || missing=yes; done; \
	if [ -n "$$missing" ]; then $(MAKE) --no-print-directory synth-reduced-hier; else \
	  cat $(hier_dir)/top_plain.v $(hier_unit_netlists) > $(gls_hier_netlist); fi && \
	$(MAKE) --no-print-directory gls-cluster GLS_NETLIST=$(gls_hier_netlist) \
	  GLS_LOG=$(BUILD)/gls/alp_cluster_hier.log > $(BUILD)/gls/gls-pnr.log 2>&1 || \
	  { status=1; tail -20 $(BUILD)/gls/gls-pnr.log; }; \
	grep -m 1 "gls alp_cluster: " $(BUILD)/gls/alp_cluster_hier.log || true; \
	$(MAKE) --no-print-directory gls-cluster-noreset GLS_NETLIST=$(gls_hier_netlist) \
	  GLS_LOG=$(BUILD)/gls/alp_cluster_hier.log || status=1; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ]; then echo "gls-pnr: PASS, $$seconds s"; else \
	  echo "gls-pnr: FAIL, $$seconds s"; exit 1; fi

# the same testbench on the RTL, to tell a testbench fault from a netlist fault
gls-cluster-rtl: gls-program
	@mkdir -p $(BUILD)/gls
	$(POPPY) sim -f $(RTL_REDUCED_F) -f $(MACROS_F) $(gls_cluster_args) \
	  2>&1 | tee $(BUILD)/gls/alp_cluster_rtl.log
	@grep -q "gls alp_cluster: PASS" $(BUILD)/gls/alp_cluster_rtl.log

.PHONY: equiv-unit gls gls-ctrl gls-ctrl-noreset gls-cluster gls-cluster-rtl gls-program \
  gls-cluster-noreset gls-pnr
