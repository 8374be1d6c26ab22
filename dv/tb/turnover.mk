# SECTOR TURNOVER TESTS
# Written by dv/tb/gen_turnover.py into the top-level suite. This file sorts
# after top.mk, so its known failures are added to the list set there.
TOP_TESTS += tr_restart_next loop_owner_short loop_owner_preempt tail_discard_held drift_cut_late

# Known failures, each with no fix yet:
# tr_restart_next: from c0 + 2 of a sector that starts at the minimum gap
# RB_FREQ reads TR_FREQ plus the integral step of the previous sector's last
# tracking error, and RB_PHASE takes that sector's proportional step in
# c0 + 1.
# loop_owner_short, loop_owner_preempt: the errors of a sector of 1 to 4
# beats, or of a retimed pass cut within its first beats, update the gain,
# baseline and LMS loops of the sector after it (a_gain_offered_only,
# a_blw_offered_only, a_lms_offered_only), and RB_GAIN, RB_BASELINE and
# RB_COEF read off their restart values in that sector's first clocks.
# tail_discard_held: a LOCK or REPLAY of the held sector that discards a
# capture waiting in its tail also stops the held sector's tail
# (a_stream_beat), and a later capture has not yet reached the held
# sector's first word at a beat where it has with the whole tail written.
# drift_cut_late: a_drift_second_move fires on retimed passes cut 55 to 60
# clocks after their start, while every byte of the live sector and the
# rerun is delivered.
TOP_KNOWN_FAIL += tr_restart_next loop_owner_short loop_owner_preempt tail_discard_held \
	drift_cut_late
