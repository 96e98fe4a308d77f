rtl/chk/ptg_audit_chk.sv
rtl/chk/ptg_axil_chk.sv
rtl/chk/ptg_checks_chk.sv
rtl/chk/ptg_control_chk.sv
rtl/chk/ptg_egress_chk.sv
rtl/chk/ptg_extractor_chk.sv
rtl/chk/ptg_fifo_chk.sv
rtl/chk/ptg_framer_chk.sv
rtl/chk/ptg_hold_line_chk.sv
rtl/chk/ptg_lookup_chk.sv
rtl/chk/ptg_mul_sat_chk.sv
rtl/chk/ptg_notice_chk.sv
rtl/chk/ptg_ram_sp_chk.sv
rtl/chk/ptg_verdict_chk.sv
