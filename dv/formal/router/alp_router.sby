[tasks]
credits bounded two
order bounded two
full two
credits_d1 bounded one
order_d1 bounded one
credits_d4 induction
order_d4 induction
full_d4

[options]
bounded: mode bmc
full: mode cover
two: depth 9
one: depth 13
induction: mode prove
induction: depth 4
full_d4: mode cover
full_d4: depth 13

[engines]
bounded: smtbmc bitwuzla
full: btor btormc
induction: smtbmc bitwuzla
full_d4: smtbmc yices

[script]
credits: read_slang -G DEPTH=2 -G LINK_DOWN=1 --top alp_router_formal alp_cfg_pkg.sv alp_pkg.sv alp_fifo.sv alp_rr_arb.sv alp_router_input.sv alp_router_output.sv alp_router_alloc.sv alp_router.sv alp_router_formal.sv
order: read_slang -G DEPTH=2 -G LINK_DOWN=0 --top alp_router_formal alp_cfg_pkg.sv alp_pkg.sv alp_fifo.sv alp_rr_arb.sv alp_router_input.sv alp_router_output.sv alp_router_alloc.sv alp_router.sv alp_router_formal.sv
full: read_slang -G DEPTH=2 -G LINK_DOWN=0 --top alp_router_formal alp_cfg_pkg.sv alp_pkg.sv alp_fifo.sv alp_rr_arb.sv alp_router_input.sv alp_router_output.sv alp_router_alloc.sv alp_router.sv alp_router_formal.sv
credits_d1: read_slang -G DEPTH=1 -G LINK_DOWN=1 --top alp_router_formal alp_cfg_pkg.sv alp_pkg.sv alp_fifo.sv alp_rr_arb.sv alp_router_input.sv alp_router_output.sv alp_router_alloc.sv alp_router.sv alp_router_formal.sv
order_d1: read_slang -G DEPTH=1 -G LINK_DOWN=0 --top alp_router_formal alp_cfg_pkg.sv alp_pkg.sv alp_fifo.sv alp_rr_arb.sv alp_router_input.sv alp_router_output.sv alp_router_alloc.sv alp_router.sv alp_router_formal.sv
credits_d4: read_slang -G DEPTH=4 -G LINK_DOWN=1 -G INVARIANTS=1 --top alp_router_formal alp_cfg_pkg.sv alp_pkg.sv alp_fifo.sv alp_rr_arb.sv alp_router_input.sv alp_router_output.sv alp_router_alloc.sv alp_router.sv alp_router_formal.sv
order_d4: read_slang -G DEPTH=4 -G LINK_DOWN=0 -G INVARIANTS=1 --top alp_router_formal alp_cfg_pkg.sv alp_pkg.sv alp_fifo.sv alp_rr_arb.sv alp_router_input.sv alp_router_output.sv alp_router_alloc.sv alp_router.sv alp_router_formal.sv
full_d4: read_slang -G DEPTH=4 -G LINK_DOWN=0 --top alp_router_formal alp_cfg_pkg.sv alp_pkg.sv alp_fifo.sv alp_rr_arb.sv alp_router_input.sv alp_router_output.sv alp_router_alloc.sv alp_router.sv alp_router_formal.sv
prep -top alp_router_formal

[files]
alp_cfg_pkg.sv ${ALP_FORMAL_RTL}/pkg/alp_cfg_full_pkg.sv
alp_pkg.sv ${ALP_FORMAL_RTL}/pkg/alp_pkg.sv
alp_fifo.sv ${ALP_FORMAL_RTL}/common/alp_fifo.sv
alp_rr_arb.sv ${ALP_FORMAL_RTL}/common/alp_rr_arb.sv
alp_router_input.sv ${ALP_FORMAL_RTL}/mesh/alp_router_input.sv
alp_router_output.sv ${ALP_FORMAL_RTL}/mesh/alp_router_output.sv
alp_router_alloc.sv ${ALP_FORMAL_RTL}/mesh/alp_router_alloc.sv
alp_router.sv ${ALP_FORMAL_RTL}/mesh/alp_router.sv
dv/formal/router/alp_router_formal.sv
