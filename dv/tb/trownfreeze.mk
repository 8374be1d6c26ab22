# RETIMED PASS WITH EVERY PREAMBLE PAIR FROZEN BY ITS OWN FAULTS
# Written by dv/tb/gen_trownfreeze.py into the top-level suite.
TOP_TESTS += retimed_own_frozen_preamble

# Known failure (see dv/tb/top.mk for the rules of the list).
# retimed_own_frozen_preamble (apb bytes erased replay_decisions
# replay_phase unerased): none of the ten retimed passes meets the lock
# rule. Saturation freezes timing on beats 17 to 48, so every pair up to
# B - 1 = 47 has a frozen beat, and by the rules of the frequency estimate
# the pass then makes no move and no estimate and starts tracking from F = 0
# at the captured phase. The same draws with nothing clipped all lock (worst
# 0.084 UI) and deliver every byte right. Both live passes of the clipped
# sectors at 0 ppm deliver every byte right with LOCKED set. Of the eight
# passes at the phase-0 operating point:
# - own0 (-300 ppm, +0.36 UI) and own6 (+300 ppm, +0.19 UI) miss the sync
#   mark and deliver no byte (1.021 and 0.339 UI).
# - own3 (-300 ppm, -0.11 UI) slips by a whole symbol, posts loss of lock
#   and delivers 223 wrong bits unerased with 3,107 bits erased.
# - own4, own5 and own7 (+300 ppm) post loss of lock with LOCKED set and
#   erase 3,107 bits, with 4, 1 and 0 wrong bits unerased (0.269, 0.219 and
#   0.196 UI).
# - own1 and own2 (-300 ppm, +0.12 and +0.05 UI) deliver every byte right
#   with the expected status but miss the phase half of the rule (0.107 UI
#   at symbol 799 and 0.137 UI at symbol 631).
# At the peak-sampled operating point own8 (-300 ppm) delivers 341 wrong
# bits unerased after loss of lock, and own9 (+300 ppm) misses the sync mark.
TOP_KNOWN_FAIL += retimed_own_frozen_preamble:apb retimed_own_frozen_preamble:bytes \
	retimed_own_frozen_preamble:erased retimed_own_frozen_preamble:replay_decisions \
	retimed_own_frozen_preamble:replay_phase retimed_own_frozen_preamble:unerased
