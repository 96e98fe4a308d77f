rtl/ptg_hash_pkg.sv
rtl/ptg_pkg.sv
rtl/ptg_book_pkg.sv
rtl/ptg_table_layout_pkg.sv
rtl/if/ptg_beat_if.sv
rtl/if/ptg_frame_if.sv
rtl/if/ptg_template_if.sv
rtl/if/ptg_session_if.sv
rtl/if/ptg_record_if.sv
rtl/if/ptg_config_if.sv
rtl/if/ptg_check_if.sv
rtl/if/ptg_verdict_if.sv
rtl/if/ptg_credit_if.sv
rtl/if/ptg_table_if.sv
rtl/if/ptg_ctrl_if.sv
rtl/if/ptg_status_if.sv
rtl/if/ptg_parity_if.sv
rtl/if/ptg_commit_if.sv
rtl/if/ptg_cancel_if.sv
rtl/if/ptg_kill_if.sv
rtl/if/ptg_kill_state_if.sv
rtl/if/ptg_result_if.sv
rtl/if/ptg_book_if.sv
rtl/if/ptg_prefetch_if.sv
rtl/if/ptg_list_if.sv
rtl/if/ptg_kill_host_if.sv
rtl/if/ptg_report_event_if.sv
rtl/if/ptg_cancel_record_if.sv
rtl/if/ptg_cancel_layout_if.sv
rtl/if/ptg_pass_status_if.sv
rtl/if/ptg_drain_if.sv
rtl/if/ptg_cancel_order_if.sv
rtl/if/ptg_account_read_if.sv
rtl/if/ptg_walk_kill_if.sv
rtl/if/ptg_walk_list_if.sv
rtl/if/ptg_walk_order_if.sv
rtl/ptg_ram_sp.sv
rtl/ptg_fifo.sv
rtl/ptg_shift_queue.sv
rtl/ptg_parity_select.sv
rtl/ptg_cancel_builder.sv
rtl/ptg_mul_sat.sv
rtl/ptg_framer.sv
rtl/ptg_hold_line.sv
rtl/ptg_extractor_shift.sv
rtl/ptg_extractor_match.sv
rtl/ptg_extractor_fields.sv
rtl/ptg_extractor.sv
rtl/ptg_lookup.sv
rtl/ptg_collar.sv
rtl/ptg_checks.sv
rtl/ptg_find_first.sv
rtl/ptg_kill_pass.sv
rtl/ptg_kill.sv
rtl/ptg_verdict.sv
rtl/ptg_egress.sv
rtl/ptg_notice.sv
rtl/ptg_audit.sv
rtl/ptg_axil.sv
rtl/ptg_cancel_layout_read.sv
rtl/ptg_table_access.sv
rtl/ptg_shadow_bank.sv
rtl/ptg_parity_log.sv
rtl/ptg_counters.sv
rtl/ptg_control.sv
rtl/ptg_free_list.sv
rtl/ptg_book_index.sv
rtl/ptg_book_store.sv
rtl/ptg_book_lookup.sv
rtl/ptg_book_report.sv
rtl/ptg_book_commit.sv
rtl/ptg_book.sv
rtl/ptg_exposure_store.sv
rtl/ptg_exposure.sv
rtl/ptg_position.sv
rtl/ptg_throttle.sv
rtl/ptg_scope_lists_table.sv
rtl/ptg_scope_lists_update.sv
rtl/ptg_scope_lists_walk.sv
rtl/ptg_scope_lists.sv
rtl/ptg_cancel_gen_marks.sv
rtl/ptg_cancel_gen_visit.sv
rtl/ptg_cancel_gen.sv
rtl/ptg_sequencer.sv
rtl/ptg_gate.sv
