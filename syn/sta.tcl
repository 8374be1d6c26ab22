# SETUP
if {[llength $::env(CRB_STA_LIBS)] == 0} {
  puts "Error: no libraries"
  exit 1
}
foreach lib $::env(CRB_STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(CRB_STA_NETLIST)

# OpenSTA would make a missing cell an empty black box, with only a warning,
# and the paths through it would go untimed.
if {![link_design -no_black_boxes crb_rdc]} {
  puts "Error: crb_rdc does not link"
  exit 1
}
read_sdc $::env(CRB_STA_SDC)

# The reset net is one unbuffered net until placement, so recovery and
# removal checks are left to the layout flow and only data pins are timed.
set sta_recovery_removal_checks_enabled 0

# REPORTS
puts "CRB_STA_BEGIN"
report_checks -path_delay max -group_path_count 5 -fields {slew cap fanout} -digits 1
# Hold is shown for reference only. It is met after the clock tree is built.
report_checks -path_delay min -group_path_count 1 -digits 1
report_worst_slack -max -digits 1
report_tns -max -digits 1
puts "CRB_STA_END"
exit
