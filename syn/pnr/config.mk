# reduced cluster for layout, two quads, two slices and two 16 KB banks: its top level
# (DESIGN_NAME alp_cluster) with the modules of REDUCED_UNITS as blocks, or one of those
# modules (DESIGN_NAME) with its own netlist
repo_root := $(abspath $(dir $(DESIGN_CONFIG))/../..)

export DESIGN_NAME ?= alp_cluster
ifeq ($(DESIGN_NAME),alp_cluster)
export DESIGN_NICKNAME = alp_cluster_reduced
else
export DESIGN_NICKNAME = $(DESIGN_NAME)
endif
export PLATFORM = asap7

# the netlist comes from the synthesis step of the repository, not from the flow
export SYNTH_NETLIST_FILES ?= $(repo_root)/build/synth_reduced_hier/top_plain.v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(repo_root)/syn/alp_cluster.sdc

# slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC

export CORE_MARGIN = 4

ifneq ($(DESIGN_NAME),alp_cluster)

# macros behind the RAM wrappers of the reduced build
macros = fakeram7_256x256 fakeram7_128x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(macros),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(macros),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# a unit's supply reaches the top level through M7 straps, its power pins
export PDN_TCL = $(repo_root)/syn/pnr/unit_grid.tcl

export PLACE_DENSITY = 0.55

# a unit gets a square core from its synthesized areas (UNIT_CELL_AREA, UNIT_MACRO_AREA in
# um2): its cells at 40% and three times its macros, which leaves room for the halos. Below
# 20 um the ports no longer fit on the edges
ifneq ($(UNIT_CELL_AREA),)
unit_core := $(shell awk 'BEGIN {side = sqrt($(UNIT_CELL_AREA) / 0.40 + 3 * $(UNIT_MACRO_AREA)); \
  printf "%.2f", (side < 20 ? 20 : side)}')
unit_edge := $(shell awk 'BEGIN {printf "%.2f %.2f", $(unit_core) + $(CORE_MARGIN), \
  $(unit_core) + 2 * $(CORE_MARGIN)}')
export DIE_AREA = 0 0 $(word 2,$(unit_edge)) $(word 2,$(unit_edge))
export CORE_AREA = $(CORE_MARGIN) $(CORE_MARGIN) $(word 1,$(unit_edge)) $(word 1,$(unit_edge))
else
export CORE_UTILIZATION = 40
endif

# the slice's core is its register-file array with the channels beside the pins, and its
# cells at 40% around it. Eight columns of five macros (8.36 um by 33.6 um, eight rows
# apart) with a 12 um channel each, a 4 um halo above and below them, and 12 um of rows
# above and below the array; the width follows from the cell area. A 12 um channel holds
# some 230 free M5 tracks beside the power straps, one for each of a macro's 210 pins
ifeq ($(DESIGN_NAME),alp_slice)
slice_core := $(shell awk 'BEGIN {height = 5 * 33.6 + 4 * 2.16 + 2 * 12; \
  array = 8 * (8.36 + 12) * (5 * 33.6 + 4 * 2.16 + 2 * 4); \
  printf "%.2f %.2f", ($(UNIT_CELL_AREA) / 0.40 + array) / height, height}')
slice_edge := $(shell awk 'BEGIN {split("$(slice_core)", core, " "); \
  printf "%.2f %.2f %.2f %.2f", core[1] + $(CORE_MARGIN), core[2] + $(CORE_MARGIN), \
  core[1] + 2 * $(CORE_MARGIN), core[2] + 2 * $(CORE_MARGIN)}')
export DIE_AREA = 0 0 $(word 3,$(slice_edge)) $(word 4,$(slice_edge))
export CORE_AREA = $(CORE_MARGIN) $(CORE_MARGIN) $(word 1,$(slice_edge)) $(word 2,$(slice_edge))
export MACRO_PLACEMENT_TCL = $(repo_root)/syn/pnr/slice_macros.tcl
export POST_PDN_TCL = $(repo_root)/syn/pnr/macro_pin_keepout.tcl
endif

# each macro has all of its pins on one side, on M4 at a 0.144 um pitch. The horizontal
# halo keeps a channel open on that side, and the rows are cut back to the halo so that
# no cell is placed in it
export MACRO_PLACE_HALO = 12 4
export MACRO_ROWS_HALO_X = 12
export MACRO_ROWS_HALO_Y = 4

# The slice's outer macro columns stand on its left and right core edges, so its pins go on
# the top edge, which faces the memory switch in the top level's plan. The quad's pins go on
# its top and right edges, which face the other quad and the spine.
ifeq ($(DESIGN_NAME),alp_slice)
export PLACE_PINS_ARGS = -exclude left:* -exclude right:* -exclude bottom:*
endif
ifeq ($(DESIGN_NAME),alp_quad)
export PLACE_PINS_ARGS = -exclude left:* -exclude bottom:*
endif

else

# The top level holds the units as blocks, from the views that each unit's own layout wrote
# below PNR_UNIT_VIEWS, one folder per unit as make pnr PNR_UNIT=<unit> leaves it. Their
# models give the units' internal timing at each corner.
unit_base = $(PNR_UNIT_VIEWS)/$(1)/results/asap7/$(1)/base
export ADDITIONAL_LEFS = $(foreach u,$(PNR_UNITS),$(call unit_base,$(u))/$(u).lef)
export ADDITIONAL_LIBS = $(foreach u,$(PNR_UNITS),$(call unit_base,$(u))/$(u)_WC.lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) \
  $(foreach u,$(PNR_UNITS),$(call unit_base,$(u))/$(u)_BC.lib)

# a unit's GDS goes into the top level's where its layout ran to the end, and the others
# stay empty cells
empty :=
space := $(empty) $(empty)
unit_gds := $(wildcard $(foreach u,$(PNR_UNITS),$(call unit_base,$(u))/6_final.gds))
export ADDITIONAL_GDS = $(unit_gds)
export GDS_ALLOW_EMPTY = $(subst $(space),|,$(strip fake.* $(foreach u,$(PNR_UNITS),\
  $(if $(filter $(call unit_base,$(u))/6_final.gds,$(unit_gds)),,$(u)))))

# the core follows from the units' sizes by the plan of top_plan.tcl, which also places them;
# 1 um more on each side leaves room for the snapping of the core to the rows and sites
top_core := $(shell tclsh $(repo_root)/syn/pnr/top_plan.tcl $(ADDITIONAL_LEFS))
ifeq ($(top_core),)
$(error the top level's plan has no size, see the message of top_plan.tcl above)
endif
top_edge := $(shell awk 'BEGIN {split("$(top_core)", core, " "); \
  printf "%.3f %.3f %.3f %.3f", core[1] + 2 + $(CORE_MARGIN), core[2] + 2 + $(CORE_MARGIN), \
  core[1] + 2 + 2 * $(CORE_MARGIN), core[2] + 2 + 2 * $(CORE_MARGIN)}')
export DIE_AREA = 0 0 $(word 3,$(top_edge)) $(word 4,$(top_edge))
export CORE_AREA = $(CORE_MARGIN) $(CORE_MARGIN) $(word 1,$(top_edge)) $(word 2,$(top_edge))
export MACRO_PLACEMENT_TCL = $(repo_root)/syn/pnr/top_macros.tcl
export MACRO_PLACE_HALO = 4 4
export MACRO_ROWS_HALO_X = 4
export MACRO_ROWS_HALO_Y = 4

# the grid reaches the units from M8, and the floorplan fails unless every supply shape,
# the units' pins among them, is joined
export PDN_TCL = $(repo_root)/syn/pnr/top_grid.tcl
export POST_PDN_TCL = $(repo_root)/syn/pnr/power_check.tcl

# wire values of the platform, with the M8 resistance that its IR drop analysis needs
export LAYER_PARASITICS_FILE = $(repo_root)/syn/pnr/top_rc.tcl

endif

export TNS_END_PERCENT = 100

# the slice's register files tie their write masks high
ifeq ($(DESIGN_NAME),alp_slice)
export POST_FLOORPLAN_TCL = $(repo_root)/syn/pnr/share_ties.tcl
endif

# routing took the cache switch 1.4 ps under hold at BC after a repair to a margin of 0,
# so its repair leaves 10 ps for the router
ifeq ($(DESIGN_NAME),alp_cache_switch)
export HOLD_SLACK_MARGIN = 10
endif

# the bank's write data reaches its macros' pins 2.9 ps under hold at BC after a repair to
# a margin of 0, and 0.4 ps over it after one to 10 ps, so its repair leaves 20 ps
ifeq ($(DESIGN_NAME),alp_bank)
export HOLD_SLACK_MARGIN = 20
endif

# the I-cache's write data reaches a data way's pins only 0.3 ps over hold at BC after a
# repair to a margin of 0, on the same kind of path as the bank's, so it gets the bank's 20 ps
ifeq ($(DESIGN_NAME),alp_icache)
export HOLD_SLACK_MARGIN = 20
endif

# the slice's hold repair after the clock tree stops at its buffer limit, and routing left a
# data way's write enable (s3_way_r to wen_in) 0.1 ps under hold at BC after the repair of
# global routing to a margin of 0, so that repair leaves the bank's 20 ps
ifeq ($(DESIGN_NAME),alp_slice)
export HOLD_SLACK_MARGIN = 20
endif

# the quad met hold at BC by 1.5 ps inside a thread's multiplier after a repair to a margin
# of 0, so its repair leaves 10 ps for the router
ifeq ($(DESIGN_NAME),alp_quad)
export HOLD_SLACK_MARGIN = 10
endif

export POST_FINAL_REPORT_TCL = $(repo_root)/syn/pnr/signoff_report.tcl
