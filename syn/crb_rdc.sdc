# CLOCK
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

# The phase word moves by at most 1/8 UI per clock, and our clock follows the
# rotated sampling clock, so one period can be up to 49 ps short.
set_clock_uncertainty -setup 50 [get_clocks clk]

# PORT DELAYS
# Every port but the clock gets a minimum and a maximum delay. The reset is
# timed like any other input here. Pre-placement timing in make synth leaves
# out recovery and removal checks, because the reset net is not buffered
# until placement, and the layout flow checks them after the clock tree.
set io_delay_max [expr {0.30 * $clk_period}]
set io_delay_min 0
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

set_input_delay -clock clk -max $io_delay_max $data_inputs
set_input_delay -clock clk -min $io_delay_min $data_inputs
set_output_delay -clock clk -max $io_delay_max [all_outputs]
set_output_delay -clock clk -min $io_delay_min [all_outputs]
