# COAST TESTS
# Written by dv/tb/gen_coast.py into the top-level suite.
TOP_TESTS += coast_no_false_lol
