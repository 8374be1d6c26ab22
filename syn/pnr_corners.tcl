# PER-CORNER SLACK
# The finish report gives the worst path over both corners only, so each
# corner is reported again here, after extraction, for the layout summary.
# The asynchronous group holds the recovery and removal checks of the reset.
# Every report of this file ends in a CRB_END line, so the summary can tell
# a finished report from one cut short.
set corner_report $::env(REPORTS_DIR)/6_finish_corners.rpt
set report_channel [open $corner_report w]
puts $report_channel "CRB_DESIGN $::env(DESIGN_NAME)"
close $report_channel

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set report_channel [open $corner_report a]
    puts $report_channel "\nCRB_CORNER $corner $delay"
    close $report_channel
    report_checks -scenes $corner -path_delay $delay -format end \
      -group_path_count 1 -digits 2 >> $corner_report
    report_checks -scenes $corner -path_delay $delay -group_path_count 1 \
      -fields {slew cap fanout} -digits 2 >> $corner_report
  }
}

set report_channel [open $corner_report a]
puts $report_channel "\nCRB_END"
close $report_channel

# CLOCK ARRIVAL
# The input delays of the SDC assume the earliest and latest clock arrival
# of the laid-out units, so each unit's own arrival is reported beside them.
set latency_report $::env(REPORTS_DIR)/6_finish_latency.rpt
set report_channel [open $latency_report w]
puts $report_channel "CRB_DESIGN $::env(DESIGN_NAME)"
close $report_channel

foreach corner $::env(CORNERS) {
  set report_channel [open $latency_report a]
  puts $report_channel "\nCRB_LATENCY $corner"
  close $report_channel
  report_clock_latency -scenes $corner -digits 2 >> $latency_report
}

set report_channel [open $latency_report a]
puts $report_channel "\nCRB_END"
close $report_channel

# TIMED CONSTRAINTS
# OpenSTA has no query for the delays set on a port, so the constraints in
# force are written out and replayed in a safe interpreter, where the delay
# commands fill a table and every other command is ignored. Commands that
# can drop or relax a path check are listed whole.
set constraint_copy $::env(OBJECTS_DIR)/6_finish_constraints.sdc
write_sdc -no_timestamp $constraint_copy
set sdc_channel [open $constraint_copy r]
set sdc_text [read $sdc_channel]
close $sdc_channel

set replay [interp create -safe]
$replay eval {
  array set port_delay {}
  set exceptions {}
  set pin_delays {}

  proc unknown {args} {}
  proc get_ports {args} { lmap name [lindex $args end] { string cat port: $name } }
  proc get_pins {args} { lmap name [lindex $args end] { string cat pin: $name } }
  proc get_clocks {args} { lmap name [lindex $args end] { string cat clock: $name } }

  proc record_delay {kind command arguments} {
    global port_delay pin_delays
    set edges {rise fall}
    set bounds {min max}
    set clock none
    set edge_of_clock rise
    set value {}
    set objects {}
    for {set index 0} {$index < [llength $arguments]} {incr index} {
      set argument [lindex $arguments $index]
      switch -exact -- $argument {
        -clock { incr index; set clock [lindex $arguments $index] }
        -reference_pin { incr index }
        -rise { set edges rise }
        -fall { set edges fall }
        -min { set bounds min }
        -max { set bounds max }
        -clock_fall { set edge_of_clock fall }
        -add_delay - -network_latency_included - -source_latency_included {}
        default {
          if {[string is double -strict $argument]} {
            set value $argument
          } else {
            lappend objects {*}$argument
          }
        }
      }
    }
    foreach object $objects {
      if {![string match port:* $object]} {
        lappend pin_delays "$command $arguments"
        continue
      }
      set name [string range $object 5 end]
      foreach edge $edges {
        foreach bound $bounds {
          set port_delay($kind,$name,$edge,$bound) \
            [list $value [string map {clock: {}} $clock] $edge_of_clock]
        }
      }
    }
  }

  proc set_input_delay {args} { record_delay input set_input_delay $args }
  proc set_output_delay {args} { record_delay output set_output_delay $args }

  foreach command {
    set_false_path set_multicycle_path set_max_delay set_min_delay
    set_disable_timing set_case_analysis set_clock_groups set_clock_sense
    set_sense set_data_check set_logic_zero set_logic_one set_logic_dc
    set_max_time_borrow group_path
  } {
    proc $command {args} "lappend ::exceptions \[concat $command \$args\]"
  }
}
$replay eval $sdc_text
array set port_delay [$replay eval {array get port_delay}]
set exceptions [$replay eval {set exceptions}]
set pin_delays [$replay eval {set pin_delays}]
interp delete $replay

set constraint_report $::env(REPORTS_DIR)/6_finish_constraints.rpt
set report_channel [open $constraint_report w]
puts $report_channel "CRB_DESIGN $::env(DESIGN_NAME)"

# Clocks
foreach clock [all_clocks] {
  set waveform {}
  foreach edge_time [$clock waveform] {
    lappend waveform [sta::format_time $edge_time 4]
  }
  set sources [lmap source [get_property $clock sources] { get_full_name $source }]
  puts $report_channel [list CRB_CLOCK [get_property $clock full_name] \
    [get_property $clock period] $waveform $sources \
    [get_property $clock is_generated] [get_property $clock is_virtual]]
}

# Port delays
# Every signal port but the clock must have a minimum and a maximum delay
# on both edges. An inout port needs an input and an output delay.
set port_count 0
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name eq "clk"} {
    continue
  }
  set direction [get_property $port direction]
  if {$direction in {power ground}} {
    puts $report_channel [list CRB_SUPPLY $name $direction]
    continue
  }
  set kinds [expr {$direction eq "inout" ? {input output} : [list $direction]}]
  foreach kind $kinds {
    set line [list CRB_PORT $name $direction $kind]
    foreach edge {rise fall} {
      foreach bound {min max} {
        set key $kind,$name,$edge,$bound
        if {[info exists port_delay($key)]} {
          lassign $port_delay($key) value clock edge_of_clock
          lappend line $bound/$edge $value $clock $edge_of_clock
        } else {
          lappend line $bound/$edge none none none
        }
      }
    }
    puts $report_channel $line
  }
  incr port_count
}
puts $report_channel [list CRB_PORT_COUNT $port_count]

# Exceptions and pin delays
foreach command $exceptions {
  puts $report_channel [list CRB_EXCEPTION $command]
}
foreach command $pin_delays {
  puts $report_channel [list CRB_PIN_DELAY $command]
}
puts $report_channel [list CRB_EXCEPTION_COUNT [expr {[llength $exceptions] + [llength $pin_delays]}]]

puts $report_channel "CRB_END"
close $report_channel

# SETUP CHECKS
# check_setup prints nothing when the constraints are complete, so its
# return value is written too. Unconstrained endpoints, ports without a
# delay, combinational loops and clock problems all clear it.
set setup_report $::env(REPORTS_DIR)/6_finish_setup.rpt
set report_channel [open $setup_report w]
puts $report_channel "CRB_DESIGN $::env(DESIGN_NAME)"
close $report_channel

set setup_clean [check_setup -verbose >> $setup_report]

set report_channel [open $setup_report a]
puts $report_channel "CRB_CHECK_SETUP $setup_clean"
close $report_channel

# Parasitics
# A net whose route misses a pin leaves that load out of its extracted
# network, which OpenSTA counts as a partially unannotated driver.
report_parasitic_annotation -report_unannotated >> $setup_report

set report_channel [open $setup_report a]
puts $report_channel "CRB_END"
close $report_channel
