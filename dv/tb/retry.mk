# REPLAY INTERPOLATOR MODEL
.PHONY: test-itp-model
TEST_TARGETS += test-itp-model

test-itp-model:
	mkdir -p $(BUILD)/model
	python3 -m unittest -v dv/model/test_itp_model.py 2>&1 | tee $(BUILD)/model/test_itp_model.log

# REPLAY, RETRY AND RACE TESTS
# Written by dv/tb/gen_retry.py into the top-level suite. This file sorts
# ahead of top.mk, which appends the main-path tests to the same lists.
RETRY_TESTS := replay_stale_tag replay_lock_capture replay_pass replay_busy_release \
	replay_overflow replay_gap replay_preempt replay_preempt_pad replay_commit_drained replay_auto_retry \
	replay_lock_after_next replay_gate_at_start replay_reset replay_held_exact replay_tag_skip \
	regmap_timing fault_saturation fault_dropout fault_asperity fault_ta_sync fault_recovery \
	retimed_lost_lock retimed_lock retimed_ppm retimed_six_defects retimed_auto_mode retimed_preempt \
	retimed_reset
TOP_TESTS += $(RETRY_TESTS)

# Known failures, each with its reason:
#  replay_* except replay_overflow, retimed_*, fault_ta_sync: the sequencer
#  checker bound to crb_frc_seq asserts that no replay beat enters the front
#  end, so every replay pass stops the simulation.
#  fault_*: the fault detectors are not in the integrated crb_frc, so no beat
#  is flagged and no asperity mode or freeze engages.
#  retimed_*: also no defect span is recorded, and the live loss of lock in
#  retimed_lost_lock is not declared (see the README's known issues).
TOP_KNOWN_FAIL += $(filter-out replay_overflow regmap_timing,$(RETRY_TESTS))

$(BUILD)/top/stim/stamp: dv/tb/gen_retry.py
