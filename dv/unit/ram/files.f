rtl/ptg_ram_sp.sv
rtl/chk/ptg_ram_sp_chk.sv
dv/unit/ram/ptg_ram_shape_tb.sv
dv/unit/ram/ptg_ram_tb.sv
