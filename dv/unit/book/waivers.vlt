`verilator_config

// The testbench drives every member of the book's interfaces, and the book reads only some.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
