# RETIMED PASS WITH EVERY PREAMBLE PAIR FROZEN BY ITS OWN FAULTS
# Written by dv/tb/gen_trownfreeze.py into the top-level suite.
TOP_TESTS += retimed_own_frozen_preamble

# Known failure (see dv/tb/top.mk for the rules of the list).
# retimed_own_frozen_preamble (apb erased replay_decisions replay_phase):
# every pass delivers every byte with no wrong bit unerased, but only 2 of
# the 10 retimed passes meet the lock rule, own6 (+300 ppm, 0.078 UI) and
# own8 at the peak-sampled operating point (-300 ppm, 0.093 UI). Saturation
# freezes timing on beats 17 to 48, so no pair up to B - 1 = 47 is free, and
# every pass takes its measured pairs as free at its set point, pair
# B - 12 = 36. That pair makes the only move of the pass, aimed by its own
# phase, and the 16-beat estimate against pair 20. The other eight passes
# leave the tolerance by 0.124 to 0.206 UI:
# - The clipped lane-3 code sits 19 to 28 codes above the sample that it
#   replaces at these start phases, which moves the phase of every pair by
#   0.03 to 0.16 UI in the head model. Most of the shift cancels in the
#   drift, but the move takes it whole. No detector error can be used
#   before TR_SWITCH, because every beat up to 48 is frozen, so own1 to
#   own5, own7 and own9 start tracking 0.10 to 0.16 UI from their settled
#   phase. The loop overshoots while it pulls this in (worst excursions at
#   symbols 559 to 1,191).
# - own0 (-300 ppm, +0.36 UI) needs a move of 56 steps, which reaches the
#   samples one beat after beat B (0.206 UI at symbol 391). The move of 58
#   steps of own9 also lands one beat late.
# - own2 (-300 ppm, +0.05 UI) also posts loss of lock, with SECT_STATUS
#   0x297103 where 0x215103 is due and IRQ_STATUS.LOCK_LOST set. It erases
#   3,107 bits, every one right, and decides one preamble symbol wrong after
#   symbol 384.
# The drifts of the ten passes measure 16 to 58 in magnitude (2^-10 UI over
# 16 beats), where 39 is due at 300 ppm.
TOP_KNOWN_FAIL += retimed_own_frozen_preamble:apb retimed_own_frozen_preamble:erased \
	retimed_own_frozen_preamble:replay_decisions retimed_own_frozen_preamble:replay_phase
