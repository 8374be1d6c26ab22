# SPAN OWNERSHIP TEST
# Written by dv/tb/gen_spans_rtl.py into the top-level suite.
TOP_TESTS += spans_short_next
