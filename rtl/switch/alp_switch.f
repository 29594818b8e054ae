rtl/switch/alp_switch_buf.sv
rtl/switch/alp_switch_conc.sv
rtl/switch/alp_switch_target.sv
rtl/switch/alp_switch_rsp_src.sv
rtl/switch/alp_switch_rsp_dst.sv
rtl/switch/alp_cache_switch.sv
