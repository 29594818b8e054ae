# modules instantiated by the reduced cluster, smallest first, each laid out on its own
REDUCED_UNITS ?= alp_barrier alp_axi_iso_lite alp_barrier_tree alp_axi_iso_master alp_bank \
  alp_ctrl alp_trace alp_router alp_mesh_if alp_block_engine alp_icache alp_mem_switch alp_slice \
  alp_cache_switch alp_quad

# parameters that the reduced cluster gives an instance where they differ from the default
unit_params_alp_bank := TAG_W=7

# modules of a unit that the equivalence check takes part by part, because it cannot take
# the unit whole
unit_parts_alp_quad := alp_thread alp_fpu
