# RECOVERY AND SLIP ERASURE TESTS
# Written by dv/tb/gen_recover.py into the top-level suite.
TOP_TESTS += asperity_lol_recovery asperity_lol_recovery_blw_off slip_erased

# Known failures, listed in the README's known issues.
# slip_erased: every one of the 16 steps of 0.35 and 0.5 UI is declared as
# loss of lock, but 26 to 170 wrong bits per sector decided before the
# declaration reach the decoder unerased.
TOP_KNOWN_FAIL += slip_erased:unerased
