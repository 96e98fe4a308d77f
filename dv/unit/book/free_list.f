rtl/ptg_pkg.sv
rtl/ptg_ram_sp.sv
rtl/ptg_shift_queue.sv
rtl/ptg_free_list.sv
dv/unit/book/tb_ptg_free_list_drain.sv
