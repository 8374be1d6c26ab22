# RETIMED ESTIMATE EDGES AND LIVE ZERO-PHASE START
# Written by dv/tb/gen_trv.py into the top-level suite.
TOP_TESTS += live_zps_loop_off
