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
#
# Every input of a unit is launched by a flop of another unit on the same
# clock tree, so an input can change no earlier than the earliest clock
# arrival of any unit plus the fastest clock-to-Q, and no later than the
# latest arrival plus today's 30 % of the period. The arrivals are those
# that CTS gave the laid-out units (make cts of crb_sync, crb_sfe, crb_tr,
# crb_itp, crb_frc, crb_regs, crb_vit and crb_ram_sp on this SDC's earlier
# port delays, reported by report_clock_latency). The earliest is 67.9 ps
# (crb_sync at BC) and the latest 414.0 ps (the RAM macros of crb_ram_sp at
# WC). The fastest clock-to-Q is 32.2 ps (DFFHQNx1, BC library, smallest
# slew and load). Outputs keep 30 % of the period and a minimum of 0.
set clock_arrival_min 67.9
set clock_arrival_max 414.0
set clock_to_q_min 32.2
set input_delay_max [expr {0.30 * $clk_period + $clock_arrival_max}]
set input_delay_min [expr {$clock_arrival_min + $clock_to_q_min}]
set output_delay_max [expr {0.30 * $clk_period}]
set output_delay_min 0
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]
