rtl/block/alp_block_rx.sv
rtl/block/alp_block_engine.sv
