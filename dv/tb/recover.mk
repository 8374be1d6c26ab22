# RECOVERY AND SLIP ERASURE TESTS
# Written by dv/tb/gen_recover.py into the top-level suite.
TOP_TESTS += asperity_lol_recovery asperity_lol_recovery_blw_off slip_erased
