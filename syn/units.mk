# modules instantiated by the reduced cluster's top level, each synthesized and laid out on
# its own, the largest first, and black boxes of synth-reduced-hier
REDUCED_UNITS ?= alp_quad alp_slice alp_router alp_trace alp_icache alp_cache_switch \
  alp_mem_switch alp_mesh_if alp_block_engine alp_ctrl alp_axi_iso_master alp_bank alp_barrier \
  alp_axi_iso_lite alp_barrier_tree

# the top level's other modules, laid out and proved alone but built inside the top level by
# synth-reduced-hier, where its two reset pipes differ in their number of leaves. The cluster's
# pipe, with 16 leaves in the reduced build, stands for both
PNR_ONLY_UNITS ?= alp_reset_pipe alp_mesh_run
unit_params_alp_reset_pipe := LEAVES=16

# parameters that the reduced cluster gives an instance where they differ from the default
unit_params_alp_bank := TAG_W=7

# modules of a unit that the equivalence check takes part by part, because it cannot take
# the unit whole
unit_parts_alp_quad := alp_thread alp_fpu
