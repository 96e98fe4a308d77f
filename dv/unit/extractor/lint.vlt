`verilator_config
// the shared package holds the constants of every unit, most of which this unit does not use
lint_off -rule UNUSEDPARAM -file "*rtl/ptg_pkg.sv"
