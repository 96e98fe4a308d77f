[tasks]
depth1
depth2
depth4
depth8

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
depth1: read_slang -D SYNTHESIS -G WIDTH=8 -G DEPTH=1 --top ptg_fifo_formal ptg_fifo.sv ptg_formal_reset.sv ptg_fifo_formal.sv
depth2: read_slang -D SYNTHESIS -G WIDTH=8 -G DEPTH=2 --top ptg_fifo_formal ptg_fifo.sv ptg_formal_reset.sv ptg_fifo_formal.sv
depth4: read_slang -D SYNTHESIS -G WIDTH=8 -G DEPTH=4 --top ptg_fifo_formal ptg_fifo.sv ptg_formal_reset.sv ptg_fifo_formal.sv
depth8: read_slang -D SYNTHESIS -G WIDTH=8 -G DEPTH=8 --top ptg_fifo_formal ptg_fifo.sv ptg_formal_reset.sv ptg_fifo_formal.sv
prep -top ptg_fifo_formal

[files]
rtl/ptg_fifo.sv
dv/formal/ptg_formal_reset.sv
dv/formal/fifo/ptg_fifo_formal.sv
