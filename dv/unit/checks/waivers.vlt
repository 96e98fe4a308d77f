`verilator_config

// The testbench drives every member of the unit's interfaces, and the unit reads only some.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"

// The package holds constants for the whole block.
lint_off -rule UNUSEDPARAM -file "*rtl/ptg_pkg.sv"

// The config interface names a member "reference", which Verilator flags as a C++ word only.
lint_off -rule SYMRSVDWORD -file "*rtl/if/ptg_config_if.sv"
