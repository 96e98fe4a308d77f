`verilator_config

// the package holds the constants of every unit, and one unit uses only a few of them
lint_off -rule UNUSEDPARAM -file "*rtl/ptg_pkg.sv"
