# SLIP DECLARATION TESTS
# Written by dv/tb/gen_slipdecl.py into the top-level suite.
TOP_TESTS += slip_declared slip_after_coast
