dv/unit/checks/waivers.vlt
rtl/ptg_pkg.sv
rtl/if/ptg_record_if.sv
rtl/if/ptg_config_if.sv
rtl/if/ptg_status_if.sv
rtl/if/ptg_ctrl_if.sv
rtl/if/ptg_table_if.sv
rtl/if/ptg_account_read_if.sv
rtl/ptg_ram_sp.sv
rtl/chk/ptg_reset_age.sv
rtl/chk/ptg_ram_sp_chk.sv
rtl/ptg_lookup.sv
rtl/chk/ptg_lookup_chk.sv
dv/unit/checks/tb_ptg_lookup.sv
