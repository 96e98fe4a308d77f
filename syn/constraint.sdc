# 390.625 MHz, in ps
# The flow reads the synthesis delay target from a line of exactly this form (set clk_period).
set clk_period 2560
create_clock -name clk -period $clk_period [get_ports clk]

# external budgets, in ps
set input_max 640
set input_min 60
set output_max 640
set output_min 0

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk $outputs
set_output_delay -min $output_min -clock clk $outputs
