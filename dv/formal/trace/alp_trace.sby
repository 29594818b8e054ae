[tasks]
loss
order
reach

[options]
loss: mode bmc
loss: depth 48
order: mode bmc
order: depth 12
reach: mode cover
reach: depth 16

[engines]
loss: abc bmc3
order: abc bmc3
reach: btor btormc

[script]
loss: read_slang --top alp_trace_formal alp_cfg_pkg.sv alp_pkg.sv alp_fifo.sv alp_rr_arb.sv alp_trace_former.sv alp_trace_queue.sv alp_trace_merge.sv alp_trace_formal.sv
reach: read_slang --top alp_trace_formal alp_cfg_pkg.sv alp_pkg.sv alp_fifo.sv alp_rr_arb.sv alp_trace_former.sv alp_trace_queue.sv alp_trace_merge.sv alp_trace_formal.sv
order: read_slang -G DEPTH=4 -G HOLD_ROOM=4 --top alp_trace_formal alp_cfg_pkg.sv alp_pkg.sv alp_fifo.sv alp_rr_arb.sv alp_trace_former.sv alp_trace_queue.sv alp_trace_merge.sv alp_trace_formal.sv
prep -top alp_trace_formal
loss: chformal -assert -remove c:a_order c:a_no_phantom
order: chformal -assert -remove c:a_no_loss

[files]
alp_cfg_pkg.sv ${ALP_FORMAL_RTL}/pkg/alp_cfg_reduced_pkg.sv
alp_pkg.sv ${ALP_FORMAL_RTL}/pkg/alp_pkg.sv
alp_fifo.sv ${ALP_FORMAL_RTL}/common/alp_fifo.sv
alp_rr_arb.sv ${ALP_FORMAL_RTL}/common/alp_rr_arb.sv
alp_trace_former.sv ${ALP_FORMAL_RTL}/trace/alp_trace_former.sv
alp_trace_queue.sv ${ALP_FORMAL_RTL}/trace/alp_trace_queue.sv
alp_trace_merge.sv ${ALP_FORMAL_RTL}/trace/alp_trace_merge.sv
dv/formal/trace/alp_trace_formal.sv
