rtl/ptg_pkg.sv
rtl/if/ptg_beat_if.sv
rtl/if/ptg_frame_if.sv
rtl/if/ptg_template_if.sv
rtl/if/ptg_session_if.sv
rtl/if/ptg_record_if.sv
rtl/ptg_mul_sat.sv
rtl/ptg_extractor_shift.sv
rtl/ptg_extractor_match.sv
rtl/ptg_extractor_fields.sv
rtl/ptg_extractor.sv
rtl/chk/ptg_reset_age.sv
rtl/chk/ptg_extractor_chk.sv
rtl/chk/ptg_extractor_shift_chk.sv
rtl/chk/ptg_extractor_match_chk.sv
rtl/chk/ptg_extractor_fields_chk.sv
dv/unit/extractor/tb_ptg_extractor.sv
