# modules instantiated by the reduced cluster's top level, each synthesized and laid out on
# its own, the largest first. The reset pipes and the run register (alp_reset_pipe,
# alp_mesh_run) are small and stay in the top level's own logic
REDUCED_UNITS ?= alp_quad alp_slice alp_router alp_trace alp_icache alp_cache_switch \
  alp_mem_switch alp_mesh_if alp_block_engine alp_ctrl alp_axi_iso_master alp_bank alp_barrier \
  alp_axi_iso_lite alp_barrier_tree

# parameters that the reduced cluster gives an instance where they differ from the default
unit_params_alp_bank := TAG_W=7

# modules of a unit that the equivalence check takes part by part, because it cannot take
# the unit whole
unit_parts_alp_quad := alp_thread alp_fpu
