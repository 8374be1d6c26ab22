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
	regmap_timing fault_saturation fault_dropout fault_asperity fault_ta_sync fault_recovery fault_dropout_loops \
	retimed_lost_lock retimed_lock retimed_ppm retimed_six_defects retimed_auto_mode retimed_preempt \
	retimed_reset held_acquisition_limit fault_lock_lost
TOP_TESTS += $(RETRY_TESTS)

# Their known failures are listed with the others in top.mk.

$(BUILD)/top/stim/stamp: dv/tb/gen_retry.py
