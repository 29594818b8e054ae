[tasks]
n4
n5
n9

[options]
mode prove

[engines]
abc pdr

[script]
n4: read_slang -G N=4 --top alp_rr_arb_formal alp_rr_arb.sv alp_rr_arb_formal.sv
n5: read_slang -G N=5 --top alp_rr_arb_formal alp_rr_arb.sv alp_rr_arb_formal.sv
n9: read_slang -G N=9 --top alp_rr_arb_formal alp_rr_arb.sv alp_rr_arb_formal.sv
prep -top alp_rr_arb_formal

[files]
alp_rr_arb.sv ${ALP_FORMAL_RTL}/common/alp_rr_arb.sv
dv/formal/rr_arb/alp_rr_arb_formal.sv
