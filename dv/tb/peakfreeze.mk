# OWN SATURATION IN THE PREAMBLE AT THE PEAK-SAMPLED POINT
# Written by dv/tb/gen_peakfreeze.py into the top-level suite.
TOP_TESTS += retimed_own_frozen_peak retimed_late_pairs_free live_freeze_end_peak

# Known failures (see dv/tb/top.mk for the rules of the list).
# retimed_own_frozen_peak (apb erased replay_decisions replay_phase
# unerased): every live pass and every retimed pass delivers all 512
# bytes, but only 8 of the 32 retimed passes meet the lock rule, and at
# least one of each draw of four fails. Saturation freezes timing on beats
# 17 to 48, so no pair up to B - 1 = 47 is free, and each pass makes its
# one move and its 16-beat estimate on the set point, pair B - 12 = 36,
# from pairs whose phases carry the clipped samples. No detector error can
# be used before TR_SWITCH, so tracking starts from a phase that the
# clipping has moved.
# - Four passes post loss of lock and erase 3,107 bits (SECT_STATUS
#   0x2971xx where 0x2151xx is due, LOCK_LOST set). Two of them still
#   deliver 10 and 111 wrong bits unerased (peak_own10 and peak_own24 at
#   -300 ppm), and peak_own20 delivers 1 without loss of lock.
# - The others leave the tolerance by 0.102 to 0.338 UI, and 10 passes
#   decide 1 to 19 preamble symbols wrong from TR_SWITCH on.
# retimed_late_pairs_free (apb erased replay_decisions replay_phase
# sva.a_timing_released): lane 3 is clipped on beats 17 to 35 only, so
# pairs 38 to 47 are free, but the set-point rule still takes the frozen
# pairs up to 36 as free and moves there. 8 of the 32 retimed passes meet
# the lock rule. Every pass delivers all 512 bytes with no wrong bit
# unerased, two post loss of lock and erase 3,107 right bits, 13 decide 1
# to 4 preamble symbols wrong from TR_SWITCH on, and the rest leave the
# tolerance by 0.135 to 0.389 UI. The live pass of each draw, whose
# saturation ends on beat 36, fires a_timing_released once (see
# live_freeze_end_peak for the cause) and delivers every byte right.
# live_freeze_end_peak (sva.a_timing_after_holdoff sva.a_timing_released):
# every pass delivers every byte right and unerased and meets the live lock
# rule, but the loop-freeze checker fires in all 48, 112 and 16 times in
# all. crb_tr switches from the acquisition to the tracking detector by the
# clock in which beat TR_SWITCH / 8 leaves the front end and not by each
# error's own beat. The tracking errors of the twelve beats below TR_SWITCH
# still in the detector are then used in place of their acquisition
# errors, so a freeze that ends on one of those beats is applied to the
# wrong errors and the loop stays frozen where it must be released.
TOP_KNOWN_FAIL += retimed_own_frozen_peak:apb retimed_own_frozen_peak:erased \
	retimed_own_frozen_peak:replay_decisions retimed_own_frozen_peak:replay_phase \
	retimed_own_frozen_peak:unerased
TOP_KNOWN_FAIL += retimed_late_pairs_free:apb retimed_late_pairs_free:erased \
	retimed_late_pairs_free:replay_decisions retimed_late_pairs_free:replay_phase \
	retimed_late_pairs_free:sva.a_timing_released
TOP_KNOWN_FAIL += live_freeze_end_peak:sva.a_timing_after_holdoff \
	live_freeze_end_peak:sva.a_timing_released
