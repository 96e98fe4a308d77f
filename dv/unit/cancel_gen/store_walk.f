dv/unit/cancel_gen/waivers.vlt
rtl/ptg_pkg.sv
rtl/ptg_hash_pkg.sv
rtl/ptg_book_pkg.sv
rtl/ptg_ram_sp.sv
rtl/chk/ptg_reset_age.sv
rtl/chk/ptg_ram_sp_chk.sv
rtl/ptg_shift_queue.sv
rtl/chk/ptg_shift_queue_chk.sv
rtl/ptg_book_store.sv
rtl/chk/ptg_book_store_chk.sv
dv/unit/cancel_gen/tb_ptg_book_store_walk.sv
