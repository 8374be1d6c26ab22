# TAIL DISCARD SWEEP
# Written by dv/tb/gen_tailsweep.py into the top-level suite.
TOP_TESTS += tail_discard_sweep
