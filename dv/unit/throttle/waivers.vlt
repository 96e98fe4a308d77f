`verilator_config

// The units read only some members of the shared interfaces, and the testbench drives only
// those.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
lint_off -rule UNDRIVEN -file "*rtl/if/*"

// The packages hold constants for the whole block.
lint_off -rule UNUSEDPARAM -file "*rtl/ptg_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ptg_hash_pkg.sv"

// The config interface names a member "reference", which Verilator flags as a C++ word only.
lint_off -rule SYMRSVDWORD -file "*rtl/if/ptg_config_if.sv"
