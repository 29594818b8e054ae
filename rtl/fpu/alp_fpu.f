rtl/fpu/alp_fpu_pkg.sv
rtl/fpu/alp_fpu_issue.sv
rtl/fpu/alp_fpu_cmp.sv
rtl/fpu/alp_fpu_f2i.sv
rtl/fpu/alp_fpu_mul.sv
rtl/fpu/alp_fpu_round.sv
rtl/fpu/alp_fpu_pipe.sv
rtl/fpu/alp_fpu_divsqrt.sv
rtl/fpu/alp_fpu_idiv.sv
rtl/fpu/alp_fpu.sv
