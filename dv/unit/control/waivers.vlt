`verilator_config

// the unit bench holds only the control side of each interface and uses only part of the
// package, so members and parameters used by the other units are unused here
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ptg_pkg.sv"

// bench helpers take int arguments and read whole registers, then use only some of the bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/control/tb_ptg_control.sv"
