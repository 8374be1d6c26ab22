# LOSS OF LOCK WITH EACH TRANSITION SAMPLED AT ITS PEAK
# Written by dv/tb/gen_slippeak.py into the top-level suite.
TOP_TESTS += slip_half_ui_peak slip_asperity_tail_peak lol_clean_guard_peak asperity_recovery_peak \
	coast_no_false_lol_peak
