rtl/block/alp_block_rx.sv
rtl/block/alp_block_rows.sv
rtl/block/alp_block_axi_write.sv
rtl/block/alp_block_axi_read.sv
rtl/block/alp_block_timeout.sv
rtl/block/alp_block_tx.sv
rtl/block/alp_block_engine.sv
