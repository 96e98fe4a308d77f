rtl/ptg_fifo.sv
rtl/chk/ptg_reset_age.sv
rtl/chk/ptg_fifo_chk.sv
dv/unit/fifo/ptg_fifo_shape_tb.sv
dv/unit/fifo/ptg_fifo_tb.sv
