# REPLAY BUFFER RACE TESTS
# Written by dv/tb/gen_races.py into the top-level suite.
TOP_TESTS += buf_lol_carry release_at_capture_end lock_at_capture_start \
	commit_between_preempt_rerun cancel_at_pending_start alt_write_during_pass \
	shadow_write_at_commit preempt_blank_close
