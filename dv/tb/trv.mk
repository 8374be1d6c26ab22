# RETIMED ESTIMATE EDGES AND LIVE ZERO-PHASE START
# Written by dv/tb/gen_trv.py into the top-level suite.
TOP_TESTS += retimed_noseed_short_preamble retimed_noseed_freeze retimed_noseed_ends_early retimed_noseed_sweep \
	retimed_spare_fallback live_zps_loop_off
