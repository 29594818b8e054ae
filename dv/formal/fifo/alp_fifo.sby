[tasks]
depth3
depth4
depth1

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -G DEPTH=3 --top alp_fifo_formal alp_fifo.sv alp_fifo_formal.sv
depth4: read_slang -G DEPTH=4 --top alp_fifo_formal alp_fifo.sv alp_fifo_formal.sv
depth1: read_slang -G DEPTH=1 --top alp_fifo_formal alp_fifo.sv alp_fifo_formal.sv
prep -top alp_fifo_formal

[files]
alp_fifo.sv ${ALP_FORMAL_RTL}/common/alp_fifo.sv
dv/formal/fifo/alp_fifo_formal.sv
