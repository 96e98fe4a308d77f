dv/unit/lists/waivers.vlt
rtl/ptg_pkg.sv
rtl/if/ptg_list_if.sv
rtl/if/ptg_table_if.sv
rtl/if/ptg_parity_if.sv
rtl/if/ptg_ctrl_if.sv
rtl/if/ptg_walk_list_if.sv
rtl/ptg_ram_sp.sv
rtl/ptg_scope_lists_table.sv
rtl/ptg_scope_lists_update.sv
rtl/ptg_scope_lists_walk.sv
rtl/ptg_scope_lists.sv
rtl/chk/ptg_reset_age.sv
rtl/chk/ptg_ram_sp_chk.sv
rtl/chk/ptg_scope_lists_table_chk.sv
rtl/chk/ptg_scope_lists_chk.sv
rtl/chk/ptg_scope_lists_walk_chk.sv
dv/unit/lists/tb_ptg_scope_lists.sv
