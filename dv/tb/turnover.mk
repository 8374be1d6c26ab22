# SECTOR TURNOVER TESTS
# Written by dv/tb/gen_turnover.py into the top-level suite.
TOP_TESTS += tr_restart_next loop_owner_short loop_owner_preempt tail_discard_held drift_cut_late
