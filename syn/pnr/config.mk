# reduced cluster for layout: two quads, two slices and two 16 KB banks
repo_root := $(abspath $(dir $(DESIGN_CONFIG))/../..)

export DESIGN_NAME = alp_cluster
export DESIGN_NICKNAME = alp_cluster_reduced
export PLATFORM = asap7

# the netlist comes from the synthesis step of the repository, not from the flow
export SYNTH_NETLIST_FILES ?= $(repo_root)/build/synth_reduced/alp_cluster.v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(repo_root)/syn/alp_cluster.sdc

# macros behind the RAM wrappers of the reduced build
macros = fakeram7_256x256 fakeram7_128x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(macros),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(macros),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export CORE_MARGIN = 4
export PLACE_DENSITY = 0.55

# each macro has all of its pins on one side, on M4 at a 0.144 um pitch. The horizontal
# halo keeps a channel open on that side, and the rows are cut back to the halo so that
# no cell is placed in it
export MACRO_PLACE_HALO = 12 4
export MACRO_ROWS_HALO_X = 12
export MACRO_ROWS_HALO_Y = 4

# the macro placer sets the register-file macros along the left edge, where they block
# M4, the layer of the pins on that edge, so no pin is placed there or beside the
# I-cache macros at the foot of the right edge
export PLACE_PINS_ARGS = -exclude left:* -exclude right:0-160

export TNS_END_PERCENT = 100

export POST_FINAL_REPORT_TCL = $(repo_root)/syn/pnr/signoff_report.tcl
