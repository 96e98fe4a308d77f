+incdir+dv/unit/book
dv/unit/book/waivers.vlt
rtl/ptg_pkg.sv
rtl/ptg_hash_pkg.sv
rtl/ptg_book_pkg.sv
rtl/if/ptg_record_if.sv
rtl/if/ptg_check_if.sv
rtl/if/ptg_commit_if.sv
rtl/if/ptg_book_if.sv
rtl/if/ptg_prefetch_if.sv
rtl/if/ptg_list_if.sv
rtl/if/ptg_result_if.sv
rtl/if/ptg_table_if.sv
rtl/if/ptg_parity_if.sv
rtl/if/ptg_ctrl_if.sv
rtl/if/ptg_walk_order_if.sv
rtl/ptg_ram_sp.sv
rtl/chk/ptg_reset_age.sv
rtl/chk/ptg_ram_sp_chk.sv
rtl/ptg_mul_sat.sv
rtl/chk/ptg_mul_sat_chk.sv
rtl/ptg_shift_queue.sv
rtl/chk/ptg_shift_queue_chk.sv
rtl/ptg_free_list.sv
rtl/chk/ptg_free_list_chk.sv
rtl/ptg_book_index.sv
rtl/chk/ptg_book_index_chk.sv
rtl/ptg_book_store.sv
rtl/chk/ptg_book_store_chk.sv
rtl/ptg_book_lookup.sv
rtl/chk/ptg_book_lookup_chk.sv
rtl/ptg_book_report.sv
rtl/chk/ptg_book_report_chk.sv
rtl/ptg_book_commit.sv
rtl/chk/ptg_book_commit_chk.sv
rtl/ptg_book.sv
rtl/chk/ptg_book_chk.sv
dv/unit/book/ptg_book_tb_pkg.sv
dv/unit/book/tb_ptg_book.sv
