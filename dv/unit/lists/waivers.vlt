`verilator_config

// The scope lists own one read-only table without banks, so the bench drives the inject and bank
// members of the table interface for nobody.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_table_if.sv" -match "*inject*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_table_if.sv" -match "*bank*"

// Bench helpers take int arguments and use only the bits a slot, session or account has.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/lists/tb_ptg_scope_lists.sv"

// The per-cycle bench processes update their own counters with blocking assignments.
lint_off -rule BLKSEQ -file "*dv/unit/lists/tb_ptg_scope_lists.sv"
