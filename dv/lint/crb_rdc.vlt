`verilator_config

// Every module includes the shared localparam files and uses only a few of
// their widths, so unused CRB_ parameters declared there are expected. The
// -match is needed because Verilator 5.052 misses -file alone on the second
// and later inclusions of a file.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "Parameter is not used: 'CRB_*'"
