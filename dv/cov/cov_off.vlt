`verilator_config

// TESTBENCH AND CHECKERS
// Only the RTL is measured. The cover properties of the checkers still
// count, because coverage_off leaves user coverage in place.
coverage_off -file "dv/*"
