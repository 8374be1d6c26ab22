# RECOVERY AND SLIP ERASURE TESTS
# Written by dv/tb/gen_recover.py into the top-level suite.
TOP_TESTS += asperity_lol_recovery asperity_lol_recovery_blw_off slip_erased

# Known failures, listed in the README's known issues.
# asperity_lol_recovery: with every fault, lock and timing register at its
# reset value, 14 of the 32 sectors declare loss of lock and erase every
# bit from 64 symbols after the asperity ends to the end of the sector
# (1,824 to 1,968 bits). The baseline loop then stays frozen on the
# asperity's tail, and 4 of the 14 also lose the sampling phase (0.23
# to 0.65 UI). In a scratch copy of the stimulus with FLT_LOL out of reach
# all 32 sectors were right and unerased from that point.
# asperity_lol_recovery_blw_off: with the baseline loop off, 10 of the 12
# sectors declare loss of lock and erase 904 to 1,184 bits after the point
# from which every bit must be right. With FLT_LOL out of reach in a scratch
# copy all 12 passed.
# slip_erased: every one of the 16 steps of 0.35 and 0.5 UI is declared as
# loss of lock, and 14 sectors deliver no wrong bit unerased. Two +0.5 UI
# steps (at -0.4 and -30.3 ppm) are declared more than 65 beats after the
# step, beyond the reach of the declaration's erasures: they erase 1,987
# and 1,571 bits, fewer than the 2,004 and 1,726 from the step to the end
# of the data, and leave 5 and 48 wrong bits unerased.
TOP_KNOWN_FAIL += asperity_lol_recovery asperity_lol_recovery_blw_off slip_erased
