dv/unit/exposure/waivers.vlt
rtl/ptg_hash_pkg.sv
rtl/ptg_pkg.sv
rtl/if/ptg_record_if.sv
rtl/if/ptg_config_if.sv
rtl/if/ptg_check_if.sv
rtl/if/ptg_table_if.sv
rtl/if/ptg_ctrl_if.sv
rtl/if/ptg_commit_if.sv
rtl/if/ptg_result_if.sv
rtl/if/ptg_book_if.sv
rtl/if/ptg_prefetch_if.sv
rtl/ptg_ram_sp.sv
rtl/chk/ptg_reset_age.sv
rtl/chk/ptg_ram_sp_chk.sv
rtl/ptg_exposure_store.sv
rtl/ptg_exposure.sv
rtl/ptg_position.sv
rtl/chk/ptg_exposure_store_chk.sv
rtl/chk/ptg_exposure_chk.sv
rtl/chk/ptg_position_chk.sv
rtl/chk/ptg_state_result_chk.sv
dv/unit/exposure/tb_ptg_exposure.sv
