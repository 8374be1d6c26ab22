# SLIP SWEEP AND CLEAN LOSS-OF-LOCK GUARD
# Written by dv/tb/gen_slipsweep.py into the top-level suite.
TOP_TESTS += slip_sweep lol_clean_guard

# Known failure (see dv/tb/top.mk for the rules of the list).
# slip_sweep (unerased): all 16 steps are declared as loss of lock with
# LOCK_LOST, every sector finds its mark, and no bit is erased ahead of
# the declaration's reach. The eight 0.35 UI steps and four of the 0.5 UI
# steps deliver no wrong bit unerased. The other four 0.5 UI steps are
# declared too late for the 65 beats that a declaration erases to reach
# the step: +0.5 UI at data symbol 1,245 (-66.3 ppm) leaves 62 wrong bits
# unerased, -0.5 UI at 2,095 (+7.8 ppm) 25, +0.5 UI at 2,259 (+28.0 ppm) 26
# and -0.5 UI at 2,391 (+76.9 ppm) 159. Their erasures start 78 to 590
# data bits after the step.
TOP_KNOWN_FAIL += slip_sweep:unerased
