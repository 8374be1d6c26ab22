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
	regmap_timing
TOP_TESTS += $(RETRY_TESTS)

# Known failures, each with its reason:
#  replay_* : the replay buffer, capture, buffer commands and retry are not built.
#  regmap_timing: TR_LOCK, ALT_TR_MODE, ALT_TR_GAIN_ACQ/TRK and ALT_SPAN are not built.
#  pslverr, reset_mid_sector: the reset map and the unmapped list include the
#  new registers, which answer PSLVERR until they are built.
TOP_KNOWN_FAIL += $(RETRY_TESTS) pslverr reset_mid_sector

$(BUILD)/top/stim/stamp: dv/tb/gen_retry.py
