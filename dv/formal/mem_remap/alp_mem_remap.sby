[tasks]
full
reduced

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top alp_mem_remap_formal alp_cfg_pkg.sv alp_pkg.sv alp_mem_remap.sv alp_mem_remap_formal.sv
prep -top alp_mem_remap_formal

[files]
full: alp_cfg_pkg.sv ${ALP_FORMAL_RTL}/pkg/alp_cfg_full_pkg.sv
reduced: alp_cfg_pkg.sv ${ALP_FORMAL_RTL}/pkg/alp_cfg_reduced_pkg.sv
alp_pkg.sv ${ALP_FORMAL_RTL}/pkg/alp_pkg.sv
alp_mem_remap.sv ${ALP_FORMAL_RTL}/mem/alp_mem_remap.sv
dv/formal/mem_remap/alp_mem_remap_formal.sv
