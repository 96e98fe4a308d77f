`verilator_config

// Waivers for verilator --lint-only -Wall. Every lint_off names its file and its reason.

// Some package constants serve only the testbench or the checkers, and a few only name figures
// of the specification.
lint_off -rule UNUSEDPARAM -file "*rtl/ptg_pkg.sv"

// The LENGTH and LOCATE present bits reach the checks through their own record fields, and no
// unit of this build reads the session layout of the record.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_record_if.sv" -match "*present*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_record_if.sv" -match "*layout*"

// No unit of this build reads the side of a verdict.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_verdict_if.sv" -match "*side*"

// Verdict fields of the audit record, which the build without the audit stream leaves unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_verdict_if.sv" -match "*account*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_verdict_if.sv" -match "*instrument*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_verdict_if.sv" -match "*quantity*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_verdict_if.sv" -match "*price*"

// Exposure and position take the account, instrument and side of an operation from their own
// keys and prefetch, so only their checkers read these fields of the book result. Only the book
// testbench reads its source and kind.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_book_if.sv" -match "*'source'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_book_if.sv" -match "*'kind'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_book_if.sv" -match "*'account'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_book_if.sv" -match "*'instrument'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_book_if.sv" -match "*'side'*"

// A result is valid, and for the operation of the commit schedule, in every C0 + 2 by
// construction, so only the bound checkers read these strobes (the build without checkers reports
// them).
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_result_if.sv" -match "*'valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_result_if.sv" -match "*'source'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_book_if.sv" -match "*'valid'*"

// The book passes whole lookup contexts, entries and candidates between its modules and
// functions, and each reader takes only the fields that its own operation kinds need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ptg_book_commit.sv" -match "*'order'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ptg_book_commit.sv" -match "*'report'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ptg_book_commit.sv" -match "*'held'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ptg_book_pkg.sv" -match "*'candidate'*"


// Each lookup serves orders or reports and leaves open the outputs the other kind needs, and the
// fill multipliers carry no tag and need no saturation flag.
lint_off -rule PINCONNECTEMPTY -file "*rtl/ptg_book.sv"
lint_off -rule PINCONNECTEMPTY -file "*rtl/ptg_book_report.sv"

// KILL_CONTROL bits 15 to 4 are reserved, and without mass cancel bit 3 (MASS_CANCEL) is ignored.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_kill_host_if.sv" -match "*write_data*"

// Without the mass-cancel generator the walker, the builder and their ports are absent, so the
// fields of their interfaces are tied off and unread (and the audit record fields as well
// without the audit stream). With it, the builder takes only the order fields that a cancel
// carries and the field layout, side codes and kind of the cancel template, and only the
// checkers read the strobe and session layout of the layout answer.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_walk_kill_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_walk_list_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_walk_order_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_cancel_order_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_cancel_record_if.sv"

// The cancel-layout read is tied off without the mass-cancel generator. With it, the builder takes
// the answer at its fixed latency, so only the checkers read the response strobe and the layout,
// and it uses only the field descriptors, kind and side codes of the cancel template.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_cancel_layout_if.sv"

// The report-side config read carries the whole account number, and the lookup uses its index
// bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ptg_account_read_if.sv" -match "*'account'*"
