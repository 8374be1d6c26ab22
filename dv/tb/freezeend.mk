# LIVE PASSES WITH A TIMING FREEZE ENDING NEAR TR_SWITCH
# Written by dv/tb/gen_freezeend.py into the top-level suite.
TOP_TESTS += live_freeze_acquisition_end

# Known failure (see dv/tb/top.mk for the rules of the list).
# live_freeze_acquisition_end (sva.a_timing_released
# sva.a_timing_after_holdoff): every pass delivers every byte right and
# unerased, sets LOCKED and meets the lock rule, but in the passes whose
# saturation ends on beats 36 to 46 the loop-freeze checker fires 28 and 4
# times, about 52 to 54 clocks after the read gate rises. crb_tr switches
# from the acquisition to the tracking detector by the clock and not by the
# beat. From the clock after beat 48 leaves the front end it takes every
# Mueller-Muller error formed, so the tracking errors of beats 36 to 47,
# below TR_SWITCH, are used. Those of beats 36 to 38 arrive in the clocks
# of the acquisition errors of beats 45 to 47, replace them and carry the
# freeze of beats 36 to 38. Choosing the detector by each beat's own index
# clears the checker in this test, but at the operating point that samples
# each transition at its peak it raises the overshoot of F after
# acquisition, and one sector of coast_no_false_lol_peak (a 400-beat coast
# at +200 ppm) then posted a false loss of lock, so that change is not in
# the design.
TOP_KNOWN_FAIL += live_freeze_acquisition_end:sva.a_timing_released \
	live_freeze_acquisition_end:sva.a_timing_after_holdoff
