../../../rtl/ptg_hash_pkg.sv
../../../rtl/ptg_pkg.sv
../../../rtl/ptg_book_pkg.sv
../../../rtl/ptg_table_layout_pkg.sv
../../../rtl/if/ptg_beat_if.sv
../../../rtl/if/ptg_frame_if.sv
../../../rtl/if/ptg_template_if.sv
../../../rtl/if/ptg_session_if.sv
../../../rtl/if/ptg_record_if.sv
../../../rtl/if/ptg_config_if.sv
../../../rtl/if/ptg_check_if.sv
../../../rtl/if/ptg_verdict_if.sv
../../../rtl/if/ptg_credit_if.sv
../../../rtl/if/ptg_table_if.sv
../../../rtl/if/ptg_ctrl_if.sv
../../../rtl/if/ptg_status_if.sv
../../../rtl/if/ptg_parity_if.sv
../../../rtl/if/ptg_commit_if.sv
../../../rtl/if/ptg_cancel_if.sv
../../../rtl/if/ptg_kill_if.sv
../../../rtl/if/ptg_result_if.sv
../../../rtl/if/ptg_book_if.sv
../../../rtl/if/ptg_prefetch_if.sv
../../../rtl/if/ptg_list_if.sv
../../../rtl/if/ptg_kill_host_if.sv
../../../rtl/if/ptg_report_event_if.sv
../../../rtl/if/ptg_cancel_record_if.sv
../../../rtl/if/ptg_cancel_layout_if.sv
../../../rtl/if/ptg_pass_status_if.sv
../../../rtl/if/ptg_drain_if.sv
../../../rtl/if/ptg_cancel_order_if.sv
../../../rtl/if/ptg_account_read_if.sv
../../../rtl/if/ptg_walk_kill_if.sv
../../../rtl/if/ptg_walk_list_if.sv
../../../rtl/if/ptg_walk_order_if.sv
../../../rtl/ptg_ram_sp.sv
../../../rtl/ptg_shift_queue.sv
../../../rtl/ptg_exposure_store.sv
../../../rtl/ptg_throttle.sv
