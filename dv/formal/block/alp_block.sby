[tasks]
timeout
data

[options]
mode bmc
timeout: depth 20
data: depth 20

[engines]
abc bmc3

[script]
timeout: read_slang -G TICKS=1 --top alp_block_formal -f alp_block_formal.f alp_block_formal.sv
data: read_slang -G TICKS=0 --top alp_block_formal -f alp_block_formal.f alp_block_formal.sv
prep -top alp_block_formal

[files]
alp_block_formal.f dv/formal/block/alp_block_formal.f
alp_cfg_pkg.sv ${ALP_FORMAL_RTL}/pkg/alp_cfg_reduced_pkg.sv
alp_pkg.sv ${ALP_FORMAL_RTL}/pkg/alp_pkg.sv
alp_fifo.sv ${ALP_FORMAL_RTL}/common/alp_fifo.sv
alp_rr_arb.sv ${ALP_FORMAL_RTL}/common/alp_rr_arb.sv
alp_secded_enc.sv ${ALP_FORMAL_RTL}/common/alp_secded_enc.sv
alp_secded_syn.sv ${ALP_FORMAL_RTL}/common/alp_secded_syn.sv
alp_secded_fix.sv ${ALP_FORMAL_RTL}/common/alp_secded_fix.sv
alp_secded_dec.sv ${ALP_FORMAL_RTL}/common/alp_secded_dec.sv
alp_block_rx.sv ${ALP_FORMAL_RTL}/block/alp_block_rx.sv
alp_block_rows.sv ${ALP_FORMAL_RTL}/block/alp_block_rows.sv
alp_block_axi_write.sv ${ALP_FORMAL_RTL}/block/alp_block_axi_write.sv
alp_block_axi_read.sv ${ALP_FORMAL_RTL}/block/alp_block_axi_read.sv
alp_block_timeout.sv ${ALP_FORMAL_RTL}/block/alp_block_timeout.sv
alp_block_tx.sv ${ALP_FORMAL_RTL}/block/alp_block_tx.sv
alp_block_engine.sv ${ALP_FORMAL_RTL}/block/alp_block_engine.sv
dv/formal/block/alp_block_formal.sv
