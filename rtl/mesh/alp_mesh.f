rtl/mesh/alp_router_input.sv
rtl/mesh/alp_router_output.sv
rtl/mesh/alp_router_alloc.sv
rtl/mesh/alp_router.sv
rtl/mesh/alp_mesh_if_inject.sv
rtl/mesh/alp_mesh_if_line.sv
rtl/mesh/alp_mesh_if_rx_req.sv
rtl/mesh/alp_mesh_if_rx_rsp.sv
rtl/mesh/alp_mesh_if_table.sv
rtl/mesh/alp_mesh_run.sv
rtl/mesh/alp_mesh_if.sv
