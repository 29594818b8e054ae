[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top alp_equiv_router_alloc_miter alp_cfg_full_pkg.sv alp_pkg.sv alp_rr_arb.sv alp_router_alloc.sv alp_router_alloc_gate.sv M38_miter.sv
prep -top alp_equiv_router_alloc_miter
flatten
# power-on values: equal in both copies, except for the mutated register, which is free
setundef -init -zero
setattr -unset init w:u_gate.cur_out_r
async2sync
dffunmap

[files]
gold/rtl/pkg/alp_cfg_full_pkg.sv
gold/rtl/pkg/alp_pkg.sv
gold/rtl/common/alp_rr_arb.sv
gold/rtl/mesh/alp_router_alloc.sv
alp_router_alloc_gate.sv gate/rtl/mesh/alp_router_alloc.sv
M38_miter.sv
