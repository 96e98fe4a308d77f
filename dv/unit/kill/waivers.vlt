`verilator_config

// The bench reads only the pass, visit and register view outputs of the kill unit, and drives
// framing fields that the kill unit does not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_kill_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_kill_host_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_frame_if.sv"

// The per-cycle bench step updates its model with blocking assignments.
lint_off -rule BLKSEQ -file "*dv/unit/kill/tb_ptg_kill.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/kill/tb_ptg_kill.sv"
