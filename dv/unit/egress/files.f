rtl/ptg_pkg.sv
rtl/if/ptg_beat_if.sv
rtl/if/ptg_frame_if.sv
rtl/if/ptg_check_if.sv
rtl/if/ptg_parity_if.sv
rtl/if/ptg_result_if.sv
rtl/if/ptg_verdict_if.sv
rtl/if/ptg_credit_if.sv
rtl/if/ptg_cancel_if.sv
rtl/if/ptg_cancel_record_if.sv
rtl/if/ptg_drain_if.sv
rtl/ptg_fifo.sv
rtl/ptg_hold_line.sv
rtl/ptg_parity_select.sv
rtl/ptg_verdict.sv
rtl/ptg_egress.sv
rtl/ptg_notice.sv
rtl/ptg_audit.sv
rtl/chk/ptg_reset_age.sv
rtl/chk/ptg_fifo_chk.sv
rtl/chk/ptg_hold_line_chk.sv
rtl/chk/ptg_parity_select_chk.sv
rtl/chk/ptg_verdict_chk.sv
rtl/chk/ptg_egress_chk.sv
rtl/chk/ptg_notice_chk.sv
rtl/chk/ptg_audit_chk.sv
dv/unit/egress/tb_ptg_egress.sv
