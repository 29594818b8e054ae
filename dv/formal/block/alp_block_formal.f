alp_cfg_pkg.sv
alp_pkg.sv
alp_fifo.sv
alp_rr_arb.sv
alp_secded_enc.sv
alp_secded_syn.sv
alp_secded_fix.sv
alp_secded_dec.sv
alp_block_rx.sv
alp_block_rows.sv
alp_block_axi_write.sv
alp_block_axi_read.sv
alp_block_timeout.sv
alp_block_tx.sv
alp_block_engine.sv
