[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top alp_equiv_late_miter alp_cfg_full_pkg.sv alp_pkg.sv alp_thread_pkg.sv alp_thread_late.sv alp_thread_late_gate.sv M28_miter.sv
prep -top alp_equiv_late_miter
flatten
# power-on values: equal in both copies, except for the mutated register, which is free
setundef -init -zero
setattr -unset init w:u_gate.age_r
async2sync
dffunmap

[files]
gold/rtl/pkg/alp_cfg_full_pkg.sv
gold/rtl/pkg/alp_pkg.sv
gold/rtl/thread/alp_thread_pkg.sv
gold/rtl/thread/alp_thread_late.sv
alp_thread_late_gate.sv gate/rtl/thread/alp_thread_late.sv
M28_miter.sv
