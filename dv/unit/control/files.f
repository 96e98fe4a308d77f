rtl/ptg_pkg.sv
rtl/ptg_table_layout_pkg.sv
rtl/if/ptg_status_if.sv
rtl/if/ptg_template_if.sv
rtl/if/ptg_session_if.sv
rtl/if/ptg_ctrl_if.sv
rtl/if/ptg_table_if.sv
rtl/if/ptg_parity_if.sv
rtl/if/ptg_verdict_if.sv
rtl/if/ptg_record_if.sv
rtl/if/ptg_report_event_if.sv
rtl/if/ptg_kill_host_if.sv
rtl/if/ptg_kill_if.sv
rtl/if/ptg_kill_state_if.sv
rtl/if/ptg_pass_status_if.sv
rtl/if/ptg_cancel_layout_if.sv
rtl/if/ptg_frame_if.sv
rtl/if/ptg_drain_if.sv
rtl/if/ptg_walk_kill_if.sv
rtl/ptg_axil.sv
rtl/ptg_cancel_layout_read.sv
rtl/ptg_table_access.sv
rtl/ptg_shadow_bank.sv
rtl/ptg_parity_log.sv
rtl/ptg_counters.sv
rtl/ptg_control.sv
rtl/ptg_find_first.sv
rtl/ptg_kill_pass.sv
rtl/ptg_kill.sv
rtl/chk/ptg_reset_age.sv
rtl/chk/ptg_axil_chk.sv
rtl/chk/ptg_cancel_layout_read_chk.sv
rtl/chk/ptg_shadow_bank_chk.sv
rtl/chk/ptg_parity_log_chk.sv
rtl/chk/ptg_counters_chk.sv
rtl/chk/ptg_control_chk.sv
rtl/chk/ptg_kill_chk.sv
rtl/chk/ptg_find_first_chk.sv
rtl/chk/ptg_kill_pass_chk.sv
dv/unit/control/tb_ptg_control.sv
