[tasks]
paths
live

[options]
mode bmc
paths: depth 16
live: depth 24

[engines]
paths: abc dc2; bmc3
live: smtbmc bitwuzla

[script]
paths: read_slang --top alp_mem_switch_formal -f alp_mem_switch_formal.f alp_mem_switch_formal.sv
live: read_slang -G LIVE=1 -G DELIVER=12 --top alp_mem_switch_formal -f alp_mem_switch_formal.f alp_mem_switch_formal.sv
prep -top alp_mem_switch_formal

[files]
alp_mem_switch_formal.f dv/formal/mem_switch/alp_mem_switch_formal.f
alp_cfg_pkg.sv ${ALP_FORMAL_RTL}/pkg/alp_cfg_reduced_pkg.sv
alp_pkg.sv ${ALP_FORMAL_RTL}/pkg/alp_pkg.sv
alp_fifo.sv ${ALP_FORMAL_RTL}/common/alp_fifo.sv
alp_rr_arb.sv ${ALP_FORMAL_RTL}/common/alp_rr_arb.sv
alp_mem_remap.sv ${ALP_FORMAL_RTL}/mem/alp_mem_remap.sv
alp_mem_switch.sv ${ALP_FORMAL_RTL}/mem/alp_mem_switch.sv
dv/formal/mem_switch/alp_mem_switch_formal.sv
