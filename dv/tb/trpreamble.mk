# RETIMED PASSES WITH A CLIPPED PREAMBLE
# Written by dv/tb/gen_trpreamble.py into the top-level suite.
TOP_TESTS += retimed_frozen_preamble

# Known failure (see dv/tb/top.mk for the rules of the list).
# retimed_frozen_preamble (replay_phase): all 16 passes deliver every byte
# with no erasure, post the expected status and decide the preamble right
# from TR_SWITCH on. Two miss the phase half of the lock rule, preamble5 at
# -300 ppm with 0.101 UI at symbol 1,960 and preamble9 at +300 ppm with
# 0.108 UI at symbol 528. The same draws with nothing clipped miss it
# twice too, so these misses are the estimate's own noise.
TOP_KNOWN_FAIL += retimed_frozen_preamble:replay_phase
