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
# latest arrival plus 30 % of the period. The arrivals are those that CTS
# gave the laid-out units (make cts of crb_sync, crb_sfe, crb_tr, crb_itp,
# crb_frc, crb_regs, crb_vit and crb_ram_sp on this SDC's earlier port
# delays, reported by report_clock_latency). The earliest is 67.9 ps
# (crb_sync at BC) and the latest 414.0 ps (the RAM macros of crb_ram_sp at
# WC). The fastest clock-to-Q is 32.2 ps (DFFHQNx1, BC library, smallest
# slew and load).
set clock_arrival_min 67.9
set clock_arrival_max 414.0
set clock_to_q_min 32.2
set input_delay_max [expr {0.30 * $clk_period + $clock_arrival_max}]
set input_delay_min [expr {$clock_arrival_min + $clock_to_q_min}]

# Outputs are given the window that the receiving unit's inputs assume, so
# a sender must settle by the input's maximum delay and hold until its
# minimum. This covers the unit outputs that leave through logic (the
# request, raw beat, fault and status outputs of crb_frc and the read data
# mux of crb_ram_sp) as well as the registered ones. The RAM requests are
# taken by falling-edge registers in crb_ram_sp, so that unit's layout
# times the half clock from the input delay to those registers.
set output_delay_max [expr {$clk_period - $input_delay_max}]
set output_delay_min [expr {-$input_delay_min}]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# BUDGET SPLIT
# These nets cross crb_frc through logic to an output in the clock they
# arrive (the beat erasure, the RAM write strobe and the buffer events),
# where the window above leaves no time, or, for the beat sideband, select
# the equalizer's coefficients ahead of its multipliers in the clock they
# arrive. Each leaves a flop of its sender with no logic after it, so the
# sender must settle by 8 % of the period after the latest clock arrival,
# and every receiver takes the input that much earlier. The senders are
# crb_sfe (sfe_sb, sfe_envelope, sfe_baseline), crb_tr (tr_lol), crb_sync
# (sector status) and crb_regs (buffer command, auto-lock mask).
set split_input_delay_max [expr {0.08 * $clk_period + $clock_arrival_max}]
set split_inputs {
  sfe_sb* sfe_envelope* sfe_baseline* tr_lol sync_done sync_miss sync_replay sync_tag* sync_abort
  regs_cmd_valid regs_cmd_op* regs_cmd_tag* regs_flt_autolock*
}

foreach port [get_ports -quiet $split_inputs] {
  if {[get_property $port direction] == "input"} {
    set_input_delay -clock clk -max $split_input_delay_max $port
  } else {
    set_output_delay -clock clk -max [expr {$clk_period - $split_input_delay_max}] $port
  }
}

# PORT DRIVE AND LOAD
# Inputs are driven like the port buffers the flow places at every unit
# output, and outputs carry the platform's synthesis load of four BUF_X1
# inputs (ABC_LOAD_IN_FF), for the receiving port buffer and the wire to it.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]
