dv/unit/checks/waivers.vlt
rtl/ptg_pkg.sv
rtl/if/ptg_record_if.sv
rtl/if/ptg_config_if.sv
rtl/if/ptg_frame_if.sv
rtl/if/ptg_kill_if.sv
rtl/if/ptg_parity_if.sv
rtl/if/ptg_check_if.sv
rtl/ptg_mul_sat.sv
rtl/chk/ptg_reset_age.sv
rtl/chk/ptg_mul_sat_chk.sv
rtl/ptg_collar.sv
rtl/ptg_checks.sv
rtl/chk/ptg_checks_chk.sv
dv/unit/checks/tb_ptg_checks.sv
