proc fail {message} {
  puts "Error: $message"
  exit 1
}

# LIBRARIES
define_corners WC BC
foreach corner {WC BC} {
  set libraries $::env(CRB_STA_${corner}_LIBS)
  if {[llength $libraries] == 0} {
    fail "no $corner libraries"
  }
  foreach library $libraries {
    if {![file readable $library]} {
      fail "library $library not found"
    }
    read_liberty -corner $corner $library
  }
}
puts "CRB_LIBRARIES_READ"

# DESIGN
read_verilog $::env(CRB_STA_NETLIST)
if {[catch {link_design -no_black_boxes crb_rdc} linked] || !$linked} {
  fail "crb_rdc does not link"
}

# UNITS
# Each routed unit gets the parasitics its own layout run extracted. The
# synthesized units and the nets between units have no wire parasitics.
set routed {}
set synthesized {}
set unit_list [open $::env(CRB_STA_UNITS)]
while {[gets $unit_list line] >= 0} {
  lassign $line instance unit source spef
  if {$source eq "routed"} {
    read_spef -path $instance $spef
    lappend routed $instance
  } else {
    lappend synthesized $instance
  }
}
close $unit_list
puts "routed units: $routed"
puts "synthesized units: $synthesized"

# CONSTRAINTS
# The block has no port budget of its own, so the top ports take the unit
# windows of the SDC.
read_sdc $::env(CRB_STA_SDC)
foreach name {clock_arrival_min clock_arrival_max} {
  if {![info exists ::$name]} {
    fail "the SDC does not set $name"
  }
}
set_propagated_clock [all_clocks]

# Recovery and removal are left to the unit layouts, which check them after
# their own clock tree. Here the reset from crb_reset_sync reaches every flop
# of a synthesized unit as one unbuffered net, as in make synth.
set sta_recovery_removal_checks_enabled 0

# Paths through any unit port but the clock cross a boundary.
set boundary {}
foreach instance [concat $routed $synthesized] {
  set unit_ports($instance) {}
  foreach pin [get_pins $instance/*] {
    if {[get_full_name $pin] ne "$instance/clk"} {
      lappend unit_ports($instance) $pin
    }
  }
  set boundary [concat $boundary $unit_ports($instance)]
}

# REPORTS
# A synthesized unit has no clock tree, so its clock is ideal. Setup is
# timed with that clock at each end of the SDC's window of unit clock
# arrivals, and hold at the earliest arrival only, because a unit layout
# repairs hold at its own flops against the SDC's minimum input delay.
set out $::env(CRB_STA_OUT)
set path_count $::env(CRB_STA_PATHS)
set text_report $out/paths.rpt
close [open $text_report w]
set index [open $out/index.txt w]
foreach {latency delays} [list $::clock_arrival_min {max min} $::clock_arrival_max {max}] {
  foreach instance $synthesized {
    set_clock_latency $latency [get_pins $instance/clk]
  }
  foreach corner {WC BC} {
    foreach delay $delays {
      set name ${latency}_${corner}_${delay}
      puts $index "$latency $corner $delay"
      report_checks -path_delay $delay -scenes $corner -group_path_count 1 \
        -format json > $out/worst_$name.json
      report_checks -path_delay $delay -scenes $corner -through $boundary \
        -group_path_count $path_count -format json > $out/boundary_$name.json
      foreach instance $routed {
        report_checks -path_delay $delay -scenes $corner -through $unit_ports($instance) \
          -group_path_count 1 -format json > $out/unit_${instance}_$name.json
      }

      set channel [open $text_report a]
      puts $channel "\nCRB_PATHS latency $latency corner $corner delay $delay"
      close $channel
      report_checks -path_delay $delay -scenes $corner -group_path_count 1 \
        -fields {slew cap fanout} -digits 2 >> $text_report
      report_checks -path_delay $delay -scenes $corner -through $boundary \
        -group_path_count 1 -fields {slew cap fanout} -digits 2 >> $text_report
    }
  }
}
close $index

check_setup -verbose -unconstrained_endpoints > $out/unconstrained.rpt
puts "CRB_STA_DONE"
exit
