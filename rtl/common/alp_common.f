rtl/common/alp_fifo.sv
rtl/common/alp_rr_arb.sv
rtl/common/alp_secded_enc.sv
rtl/common/alp_secded_syn.sv
rtl/common/alp_secded_fix.sv
rtl/common/alp_secded_dec.sv
rtl/common/alp_ram_sp.sv
rtl/common/alp_rf_1r1w.sv
rtl/common/alp_reset_pipe.sv
