[tasks]
answers
resets
egress

[options]
mode bmc
answers: depth 9
resets: depth 11
egress: depth 12

[engines]
abc dc2; bmc3

[script]
answers: read_slang -G SCOPE=1 -G TABLE_ENTRIES=4 -G SLICE_CAP=2 --top alp_mesh_if_formal alp_cfg_pkg.sv alp_pkg.sv alp_fifo.sv alp_rr_arb.sv alp_mesh_if_inject.sv alp_mesh_if_line.sv alp_mesh_if_rx_req.sv alp_mesh_if_rx_rsp.sv alp_mesh_if_table.sv alp_mesh_if.sv alp_mesh_if_formal.sv
resets: read_slang -G SCOPE=1 -G TABLE_ENTRIES=2 -G SLICE_CAP=1 --top alp_mesh_if_formal alp_cfg_pkg.sv alp_pkg.sv alp_fifo.sv alp_rr_arb.sv alp_mesh_if_inject.sv alp_mesh_if_line.sv alp_mesh_if_rx_req.sv alp_mesh_if_rx_rsp.sv alp_mesh_if_table.sv alp_mesh_if.sv alp_mesh_if_formal.sv
egress: read_slang -G SCOPE=2 --top alp_mesh_if_formal alp_cfg_pkg.sv alp_pkg.sv alp_fifo.sv alp_rr_arb.sv alp_mesh_if_inject.sv alp_mesh_if_line.sv alp_mesh_if_rx_req.sv alp_mesh_if_rx_rsp.sv alp_mesh_if_table.sv alp_mesh_if.sv alp_mesh_if_formal.sv
prep -top alp_mesh_if_formal

[files]
alp_cfg_pkg.sv ${ALP_FORMAL_RTL}/pkg/alp_cfg_reduced_pkg.sv
alp_pkg.sv ${ALP_FORMAL_RTL}/pkg/alp_pkg.sv
alp_fifo.sv ${ALP_FORMAL_RTL}/common/alp_fifo.sv
alp_rr_arb.sv ${ALP_FORMAL_RTL}/common/alp_rr_arb.sv
alp_mesh_if_inject.sv ${ALP_FORMAL_RTL}/mesh/alp_mesh_if_inject.sv
alp_mesh_if_line.sv ${ALP_FORMAL_RTL}/mesh/alp_mesh_if_line.sv
alp_mesh_if_rx_req.sv ${ALP_FORMAL_RTL}/mesh/alp_mesh_if_rx_req.sv
alp_mesh_if_rx_rsp.sv ${ALP_FORMAL_RTL}/mesh/alp_mesh_if_rx_rsp.sv
alp_mesh_if_table.sv ${ALP_FORMAL_RTL}/mesh/alp_mesh_if_table.sv
alp_mesh_if.sv ${ALP_FORMAL_RTL}/mesh/alp_mesh_if.sv
dv/formal/mesh_if/alp_mesh_if_formal.sv
