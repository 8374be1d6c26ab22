# RETIMED PASS OVER A RECORDED SPAN ON THE PREAMBLE
# Written by dv/tb/gen_trspan.py into the top-level suite.
TOP_TESTS += retimed_span_preamble
