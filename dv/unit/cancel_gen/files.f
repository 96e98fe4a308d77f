dv/unit/cancel_gen/waivers.vlt
rtl/ptg_pkg.sv
rtl/if/ptg_list_if.sv
rtl/if/ptg_table_if.sv
rtl/if/ptg_parity_if.sv
rtl/if/ptg_ctrl_if.sv
rtl/if/ptg_kill_if.sv
rtl/if/ptg_kill_state_if.sv
rtl/if/ptg_kill_host_if.sv
rtl/if/ptg_frame_if.sv
rtl/if/ptg_drain_if.sv
rtl/if/ptg_pass_status_if.sv
rtl/if/ptg_cancel_order_if.sv
rtl/if/ptg_walk_kill_if.sv
rtl/if/ptg_walk_list_if.sv
rtl/if/ptg_walk_order_if.sv
rtl/ptg_ram_sp.sv
rtl/ptg_fifo.sv
rtl/ptg_scope_lists_table.sv
rtl/ptg_scope_lists_update.sv
rtl/ptg_scope_lists_walk.sv
rtl/ptg_scope_lists.sv
rtl/ptg_find_first.sv
rtl/ptg_kill_pass.sv
rtl/ptg_kill.sv
rtl/ptg_cancel_gen_marks.sv
rtl/ptg_cancel_gen_visit.sv
rtl/ptg_cancel_gen.sv
rtl/chk/ptg_reset_age.sv
rtl/chk/ptg_ram_sp_chk.sv
rtl/chk/ptg_fifo_chk.sv
rtl/chk/ptg_scope_lists_table_chk.sv
rtl/chk/ptg_scope_lists_chk.sv
rtl/chk/ptg_scope_lists_walk_chk.sv
rtl/chk/ptg_kill_chk.sv
rtl/chk/ptg_find_first_chk.sv
rtl/chk/ptg_kill_pass_chk.sv
rtl/chk/ptg_cancel_gen_marks_chk.sv
rtl/chk/ptg_cancel_gen_visit_chk.sv
rtl/chk/ptg_cancel_gen_chk.sv
dv/unit/cancel_gen/tb_ptg_cancel_gen.sv
