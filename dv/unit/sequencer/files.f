rtl/ptg_pkg.sv
rtl/if/ptg_frame_if.sv
rtl/if/ptg_table_if.sv
rtl/if/ptg_verdict_if.sv
rtl/if/ptg_result_if.sv
rtl/if/ptg_commit_if.sv
rtl/if/ptg_report_event_if.sv
rtl/if/ptg_parity_if.sv
rtl/if/ptg_kill_host_if.sv
rtl/ptg_parity_select.sv
rtl/chk/ptg_reset_age.sv
rtl/chk/ptg_parity_select_chk.sv
rtl/ptg_sequencer.sv
rtl/chk/ptg_sequencer_chk.sv
dv/unit/sequencer/tb_ptg_sequencer.sv
