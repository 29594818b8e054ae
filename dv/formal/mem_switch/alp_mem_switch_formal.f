alp_cfg_pkg.sv
alp_pkg.sv
alp_fifo.sv
alp_rr_arb.sv
alp_mem_remap.sv
alp_mem_switch.sv
