dv/unit/kill/waivers.vlt
rtl/ptg_pkg.sv
rtl/if/ptg_kill_if.sv
rtl/if/ptg_kill_state_if.sv
rtl/if/ptg_kill_host_if.sv
rtl/if/ptg_frame_if.sv
rtl/if/ptg_drain_if.sv
rtl/if/ptg_walk_kill_if.sv
rtl/if/ptg_pass_status_if.sv
rtl/ptg_find_first.sv
rtl/ptg_kill_pass.sv
rtl/ptg_kill.sv
rtl/chk/ptg_reset_age.sv
rtl/chk/ptg_kill_chk.sv
rtl/chk/ptg_find_first_chk.sv
rtl/chk/ptg_kill_pass_chk.sv
dv/unit/kill/tb_ptg_kill.sv
