`verilator_config

// Waivers for verilator --lint-only -Wall. Every lint_off names its file and its reason.

// Package constants also serve the testbench and the state units that are not built yet.
lint_off -rule UNUSEDPARAM -file "*rtl/ptg_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ptg_hash_pkg.sv"

// Table sizes of the book and position units, which are not built yet.
lint_off -rule UNUSEDPARAM -file "*rtl/ptg_gate.sv" -match "*NUM_BOOK_BUCKETS*"
lint_off -rule UNUSEDPARAM -file "*rtl/ptg_gate.sv" -match "*NUM_POSITION_BUCKETS*"

// Interface fields read only by the state units, which are not built yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_check_if.sv" -match "*notional*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_config_if.sv" -match "*account*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_record_if.sv" -match "*present*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_record_if.sv" -match "*layout*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_verdict_if.sv" -match "*side*"

// Staging bits above the widest SRAM entry of the lookup, which the state tables will use.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_table_if.sv" -match "*read_data*"

// Verdict fields of the audit record, which the build without the audit stream leaves unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_verdict_if.sv" -match "*account*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_verdict_if.sv" -match "*instrument*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_verdict_if.sv" -match "*quantity*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_verdict_if.sv" -match "*price*"

// The staging window and the table index are sized for every table, and the lookup's own tables
// use only their low bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_table_if.sv" -match "*write_data*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_table_if.sv" -match "*index*"

// The checks keep their own stage timing, so only the bound checker reads this strobe.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_config_if.sv" -match "*'valid'*"
