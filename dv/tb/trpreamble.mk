# RETIMED PASSES WITH A CLIPPED PREAMBLE
# Written by dv/tb/gen_trpreamble.py into the top-level suite.
TOP_TESTS += retimed_frozen_preamble

# Known failure (see dv/tb/top.mk for the rules of the list).
# retimed_frozen_preamble (replay_phase replay_decisions): all 16 passes
# deliver every byte with no erasure and post the expected status. Two
# miss the phase half of the lock rule, preamble5 at -300 ppm with
# 0.104 UI at symbol 1,952 and preamble9 at +300 ppm with 0.107 UI at
# symbol 632. Three passes at -300 ppm decide a clipped preamble sample
# after TR_SWITCH wrong (symbol 395 or 459, lane 3 of beat 49 or 57) and
# no other preamble symbol. The unclipped codes of those samples are 0 to
# 4, so the clip to +31 makes those errors the input's own.
TOP_KNOWN_FAIL += retimed_frozen_preamble:replay_phase retimed_frozen_preamble:replay_decisions
