# RECOVERY AND SLIP ERASURE TESTS
# Written by dv/tb/gen_recover.py into the top-level suite.
TOP_TESTS += asperity_lol_recovery asperity_lol_recovery_blw_off slip_erased

# Known failures, listed in the README's known issues.
# slip_erased (unerased): every one of the 16 steps of 0.35 and 0.5 UI is declared as
# loss of lock, and 14 sectors deliver no wrong bit unerased. Two +0.5 UI
# steps (at -0.4 and -30.3 ppm) are declared more than 65 beats after the
# step, beyond the reach of the declaration's erasures: they erase 1,987
# and 1,571 bits, fewer than the 2,004 and 1,726 from the step to the end
# of the data, and leave 5 and 48 wrong bits unerased.
TOP_KNOWN_FAIL += slip_erased:unerased
