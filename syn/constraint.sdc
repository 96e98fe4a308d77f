# 390.625 MHz, in ps
# The flow reads the synthesis delay target from a line of exactly this form (set clk_period).
set clk_period 2560
create_clock -name clk -period $clk_period [get_ports clk]

# A unit laid out alone meets flops of the block on the same clock tree at its ports, so the port
# delays are referenced to a virtual clock that carries the tree's insertion delay. The figure is
# the smallest latency of the hold line's clock tree at the fast corner after the clock tree step
# of make pnr UNIT=hold_line (121 ps, against 199 to 228 ps at the slow corner), so no input gets
# more hold margin than the block gives it, and every unit takes it, however deep its own tree.
# Until the tree is built, clk carries the same figure as ideal latency, so ideal-clock timing is
# as before.
set clock_insertion 120
create_clock -name port_clk -period $clk_period
set_clock_latency -source $clock_insertion [get_clocks port_clk]
set_clock_latency $clock_insertion [get_clocks clk]

# external budgets, in ps
set input_max 640
set input_min 60
set output_max 640
set output_min 0

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay -max $input_max -clock port_clk $inputs
set_input_delay -min $input_min -clock port_clk $inputs
set_output_delay -max $output_max -clock port_clk $outputs
set_output_delay -min $output_min -clock port_clk $outputs
