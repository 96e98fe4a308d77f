`verilator_config

// coverage counts the RTL units only
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/model/*"
coverage_off -file "*dv/models/*"
coverage_off -file "*rtl/chk/*"
coverage_off -file "*verilated_std.sv"
