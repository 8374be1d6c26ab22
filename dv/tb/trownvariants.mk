# RETIMED PASSES WITH EVERY PREAMBLE PAIR FROZEN BY OTHER SATURATION PATTERNS
# Written by dv/tb/gen_trownvariants.py into the top-level suite.
TOP_TESTS += retimed_own_frozen_variants

# Known failure (see dv/tb/top.mk for the rules of the list).
# retimed_own_frozen_variants (apb erased replay_decisions replay_phase
# unerased): 4 of the 14 retimed passes meet the lock rule (var1, var8,
# var10 and var11, worst 0.098 UI). Saturation, with FLT_HOLDOFF in the
# holdoff_7 passes, freezes timing on a beat of every pair up to
# B - 1 = 47 in every pass, so no pair is free up to the set point and the
# set-point rule of the frequency estimate applies.
# - Eight more deliver every byte right with the status due but leave the
#   tolerance by 0.105 to 0.262 UI. Three of them (var6, var12 and var13)
#   also decide 1 or 2 preamble symbols wrong from TR_SWITCH on.
# - var2 (two_lanes, -300 ppm, start -0.06 UI) ends 0.305 UI off with 25
#   preamble decision errors, posts loss of lock (SECT_STATUS 0x297105 where
#   0x215105 is due, LOCK_LOST set) and erases 3,107 bits, and still
#   delivers 55 wrong bits unerased.
# - var9 (every_beat at the peak-sampled point, -300 ppm) ends 0.330 UI off
#   with 26 preamble decision errors, posts loss of lock (0x297113 where
#   0x215113 is due) and erases 3,107 bits, with 40 wrong bits unerased.
# The live passes at 0 ppm of pattern to_46, whose saturation ends on beat
# 46, fire the checks a_timing_released and a_timing_after_holdoff of
# crb_loop_freeze_sva (see live_freeze_acquisition_end for the cause). Every
# one of the 14 live passes delivers every byte right.
TOP_KNOWN_FAIL += retimed_own_frozen_variants:apb retimed_own_frozen_variants:erased \
	retimed_own_frozen_variants:replay_decisions retimed_own_frozen_variants:replay_phase \
	retimed_own_frozen_variants:unerased retimed_own_frozen_variants:sva.a_timing_released \
	retimed_own_frozen_variants:sva.a_timing_after_holdoff
