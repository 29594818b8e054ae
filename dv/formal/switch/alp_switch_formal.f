alp_cfg_pkg.sv
alp_pkg.sv
alp_rr_arb.sv
alp_switch_buf.sv
alp_switch_conc.sv
alp_switch_target.sv
alp_switch_rsp_src.sv
alp_switch_rsp_dst.sv
alp_cache_switch.sv
