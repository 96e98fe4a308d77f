[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top ptg_sequencer_formal ptg_pkg.sv ptg_frame_if.sv ptg_table_if.sv ptg_verdict_if.sv ptg_result_if.sv ptg_commit_if.sv ptg_report_event_if.sv ptg_parity_if.sv ptg_kill_host_if.sv ptg_parity_select.sv ptg_sequencer.sv ptg_formal_reset.sv ptg_sequencer_formal.sv
prep -top ptg_sequencer_formal

[files]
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
rtl/ptg_sequencer.sv
dv/formal/ptg_formal_reset.sv
dv/formal/sequencer/ptg_sequencer_formal.sv
