`verilator_config

// The scope lists own one read-only table without banks, so the bench drives the inject and bank
// members of the table interface for nobody.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_table_if.sv"

// The bench reads none of the pipeline kill view and drives the framing fields nobody reads.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_kill_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_frame_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_kill_host_if.sv"

// The per-cycle bench tasks update their own state with blocking assignments.
lint_off -rule BLKSEQ -file "*dv/unit/cancel_gen/tb_ptg_cancel_gen.sv"
lint_off -rule BLKSEQ -file "*dv/unit/cancel_gen/tb_ptg_book_store_walk.sv"

// The benches read only the fields of an order entry and of the store outputs that they check.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/cancel_gen/tb_ptg_cancel_gen.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/cancel_gen/tb_ptg_book_store_walk.sv"
