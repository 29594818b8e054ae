[tasks]
req requests unbounded
req_reach requests bounded
req_live requests bounded
rsp responses bounded
rsp_live responses bounded
rsp_paths responses unbounded
rsp_src unbounded
rsp_dst unbounded
rsp_dst_mesh unbounded

[options]
unbounded: mode prove
bounded: mode bmc
req_reach: depth 24
rsp: depth 11
req_live: depth 22
rsp_live: depth 20

[engines]
unbounded: abc pdr
req_reach: smtbmc bitwuzla
req_live: smtbmc bitwuzla
rsp: smtbmc bitwuzla
rsp_live: abc dc2; bmc3

[script]
req: read_slang --top alp_switch_req_formal -f alp_switch_formal.f alp_switch_req_formal.sv
req_reach: read_slang -G CHECK=1 --top alp_switch_req_formal -f alp_switch_formal.f alp_switch_req_formal.sv
req_live: read_slang -G CHECK=2 -G STALL=0 -G WAIT=16 -G DELIVER=8 --top alp_switch_req_formal -f alp_switch_formal.f alp_switch_req_formal.sv
rsp: read_slang --top alp_switch_rsp_formal -f alp_switch_formal.f alp_switch_rsp_formal.sv
rsp_live: read_slang -G LIVE=1 --top alp_switch_rsp_formal -f alp_switch_formal.f alp_switch_rsp_formal.sv
rsp_paths: read_slang -G QUEUES=0 --top alp_switch_rsp_formal -f alp_switch_formal.f alp_switch_rsp_formal.sv
rsp_src: read_slang --top alp_switch_rsp_src_formal -f alp_switch_formal.f alp_switch_rsp_src_formal.sv
rsp_dst: read_slang --top alp_switch_rsp_dst_formal -f alp_switch_formal.f alp_switch_rsp_dst_formal.sv
rsp_dst_mesh: read_slang -G OUTPUTS=1 --top alp_switch_rsp_dst_formal -f alp_switch_formal.f alp_switch_rsp_dst_formal.sv
requests: prep -top alp_switch_req_formal
responses: prep -top alp_switch_rsp_formal
rsp_src: prep -top alp_switch_rsp_src_formal
rsp_dst: prep -top alp_switch_rsp_dst_formal
rsp_dst_mesh: prep -top alp_switch_rsp_dst_formal

[files]
alp_switch_formal.f dv/formal/switch/alp_switch_formal.f
alp_cfg_pkg.sv ${ALP_FORMAL_RTL}/pkg/alp_cfg_reduced_pkg.sv
alp_pkg.sv ${ALP_FORMAL_RTL}/pkg/alp_pkg.sv
alp_rr_arb.sv ${ALP_FORMAL_RTL}/common/alp_rr_arb.sv
alp_switch_buf.sv ${ALP_FORMAL_RTL}/switch/alp_switch_buf.sv
alp_switch_conc.sv ${ALP_FORMAL_RTL}/switch/alp_switch_conc.sv
alp_switch_target.sv ${ALP_FORMAL_RTL}/switch/alp_switch_target.sv
alp_switch_rsp_src.sv ${ALP_FORMAL_RTL}/switch/alp_switch_rsp_src.sv
alp_switch_rsp_dst.sv ${ALP_FORMAL_RTL}/switch/alp_switch_rsp_dst.sv
alp_cache_switch.sv ${ALP_FORMAL_RTL}/switch/alp_cache_switch.sv
dv/formal/switch/alp_switch_req_formal.sv
dv/formal/switch/alp_switch_rsp_formal.sv
dv/formal/switch/alp_switch_rsp_src_formal.sv
dv/formal/switch/alp_switch_rsp_dst_formal.sv
