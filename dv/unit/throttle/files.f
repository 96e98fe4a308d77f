dv/unit/throttle/waivers.vlt
rtl/ptg_hash_pkg.sv
rtl/ptg_pkg.sv
rtl/if/ptg_record_if.sv
rtl/if/ptg_config_if.sv
rtl/if/ptg_check_if.sv
rtl/if/ptg_session_if.sv
rtl/if/ptg_prefetch_if.sv
rtl/if/ptg_account_read_if.sv
rtl/if/ptg_commit_if.sv
rtl/if/ptg_result_if.sv
rtl/if/ptg_table_if.sv
rtl/if/ptg_ctrl_if.sv
rtl/if/ptg_status_if.sv
rtl/ptg_ram_sp.sv
rtl/chk/ptg_reset_age.sv
rtl/chk/ptg_ram_sp_chk.sv
rtl/ptg_lookup.sv
rtl/chk/ptg_lookup_chk.sv
rtl/ptg_exposure_store.sv
rtl/chk/ptg_exposure_store_chk.sv
rtl/ptg_throttle.sv
rtl/chk/ptg_throttle_chk.sv
dv/unit/throttle/tb_ptg_throttle.sv
