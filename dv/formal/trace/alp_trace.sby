[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang --top alp_trace_formal alp_cfg_pkg.sv alp_pkg.sv alp_fifo.sv alp_rr_arb.sv alp_trace_former.sv alp_trace_queue.sv alp_trace_merge.sv alp_trace_formal.sv
prep -top alp_trace_formal

[files]
alp_cfg_pkg.sv ${ALP_FORMAL_RTL}/pkg/alp_cfg_reduced_pkg.sv
alp_pkg.sv ${ALP_FORMAL_RTL}/pkg/alp_pkg.sv
alp_fifo.sv ${ALP_FORMAL_RTL}/common/alp_fifo.sv
alp_rr_arb.sv ${ALP_FORMAL_RTL}/common/alp_rr_arb.sv
alp_trace_former.sv ${ALP_FORMAL_RTL}/trace/alp_trace_former.sv
alp_trace_queue.sv ${ALP_FORMAL_RTL}/trace/alp_trace_queue.sv
alp_trace_merge.sv ${ALP_FORMAL_RTL}/trace/alp_trace_merge.sv
dv/formal/trace/alp_trace_formal.sv
