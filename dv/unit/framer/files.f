dv/unit/framer/lint.vlt
rtl/ptg_pkg.sv
rtl/if/ptg_status_if.sv
rtl/if/ptg_credit_if.sv
rtl/if/ptg_beat_if.sv
rtl/if/ptg_frame_if.sv
rtl/ptg_framer.sv
rtl/ptg_hold_line.sv
rtl/chk/ptg_reset_age.sv
rtl/chk/ptg_framer_chk.sv
rtl/chk/ptg_hold_line_chk.sv
dv/unit/framer/tb_ptg_framer.sv
