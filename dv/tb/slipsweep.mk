# SLIP SWEEP AND CLEAN LOSS-OF-LOCK GUARD
# Written by dv/tb/gen_slipsweep.py into the top-level suite.
TOP_TESTS += slip_sweep lol_clean_guard
