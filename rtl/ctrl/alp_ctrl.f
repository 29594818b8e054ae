rtl/ctrl/alp_axi_iso_lite.sv
rtl/ctrl/alp_axi_iso_master.sv
rtl/ctrl/alp_ctrl_window.sv
rtl/ctrl/alp_ctrl_regs.sv
rtl/ctrl/alp_ctrl.sv
