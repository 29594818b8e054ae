[tasks]
full
reduced

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top alp_barrier_formal alp_cfg_pkg.sv alp_pkg.sv alp_barrier.sv alp_barrier_formal.sv
prep -top alp_barrier_formal

[files]
full: alp_cfg_pkg.sv ${ALP_FORMAL_RTL}/pkg/alp_cfg_full_pkg.sv
reduced: alp_cfg_pkg.sv ${ALP_FORMAL_RTL}/pkg/alp_cfg_reduced_pkg.sv
alp_pkg.sv ${ALP_FORMAL_RTL}/pkg/alp_pkg.sv
alp_barrier.sv ${ALP_FORMAL_RTL}/barrier/alp_barrier.sv
dv/formal/barrier/alp_barrier_formal.sv
