rtl/mem/alp_bank.sv
rtl/mem/alp_mem_remap.sv
rtl/mem/alp_mem_switch.sv
