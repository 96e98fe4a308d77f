`verilator_config

// the model and testbench mix int, longint and enum operands in arithmetic on purpose
lint_off -rule WIDTHEXPAND -file "*dv/model/*"
lint_off -rule WIDTHTRUNC -file "*dv/model/*"
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"
