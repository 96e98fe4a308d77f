rtl/chk/ptg_reset_age.sv
rtl/chk/ptg_audit_chk.sv
rtl/chk/ptg_axil_chk.sv
rtl/chk/ptg_book_chk.sv
rtl/chk/ptg_book_commit_chk.sv
rtl/chk/ptg_book_index_chk.sv
rtl/chk/ptg_book_lookup_chk.sv
rtl/chk/ptg_book_report_chk.sv
rtl/chk/ptg_book_store_chk.sv
rtl/chk/ptg_checks_chk.sv
rtl/chk/ptg_shadow_bank_chk.sv
rtl/chk/ptg_parity_log_chk.sv
rtl/chk/ptg_counters_chk.sv
rtl/chk/ptg_control_chk.sv
rtl/chk/ptg_egress_chk.sv
rtl/chk/ptg_exposure_chk.sv
rtl/chk/ptg_exposure_store_chk.sv
rtl/chk/ptg_extractor_chk.sv
rtl/chk/ptg_extractor_shift_chk.sv
rtl/chk/ptg_extractor_match_chk.sv
rtl/chk/ptg_extractor_fields_chk.sv
rtl/chk/ptg_fifo_chk.sv
rtl/chk/ptg_find_first_chk.sv
rtl/chk/ptg_framer_chk.sv
rtl/chk/ptg_free_list_chk.sv
rtl/chk/ptg_hold_line_chk.sv
rtl/chk/ptg_kill_chk.sv
rtl/chk/ptg_kill_pass_chk.sv
rtl/chk/ptg_lookup_chk.sv
rtl/chk/ptg_mul_sat_chk.sv
rtl/chk/ptg_notice_chk.sv
rtl/chk/ptg_parity_select_chk.sv
rtl/chk/ptg_position_chk.sv
rtl/chk/ptg_ram_sp_chk.sv
rtl/chk/ptg_scope_lists_chk.sv
rtl/chk/ptg_scope_lists_walk_chk.sv
rtl/chk/ptg_scope_lists_table_chk.sv
rtl/chk/ptg_sequencer_chk.sv
rtl/chk/ptg_shift_queue_chk.sv
rtl/chk/ptg_state_result_chk.sv
rtl/chk/ptg_verdict_chk.sv
rtl/chk/ptg_throttle_chk.sv
rtl/chk/ptg_cancel_builder_chk.sv
rtl/chk/ptg_cancel_gen_marks_chk.sv
rtl/chk/ptg_cancel_gen_visit_chk.sv
rtl/chk/ptg_cancel_gen_chk.sv
rtl/chk/ptg_cancel_layout_read_chk.sv
