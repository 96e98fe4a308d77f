../../../rtl/ptg_pkg.sv
../../../rtl/ptg_ram_sp.sv
../../../rtl/ptg_shift_queue.sv
../../../rtl/ptg_free_list.sv
ptg_free_list_equiv.sv
