# REPLAY CONTROLLER PROOF
# The sequencer, buffer controller, capture packer and replay reader run with
# a two-word buffer (ten beats), 3-bit beats, a 2-bit live phase for each
# beat and a 2-bit frequency seed chosen by the environment, a framing stage
# that holds up to three sectors and posts them in order when it chooses,
# and an interpolator that takes raw beats when it chooses. Task prove is a
# bounded proof of depth 30 (smtbmc with bitwuzla); task cover shows that a
# complete pass, a pre-emption with its rerun, an overflow with a
# cancellation, a kept frequency seed and a raw beat of a word that keeps
# its slew beat's live phase are reached.
REPLAY_FORMAL_DIR := $(BUILD)/formal/replay
REPLAY_FORMAL_SBY := dv/formal/replay/crb_frc_replay.sby
REPLAY_FORMAL_SOURCES := $(REPLAY_FORMAL_SBY) dv/formal/replay/crb_frc_replay_proof.sv \
	rtl/include/crb_defs.vh rtl/include/crb_regmap.vh rtl/crb_frc_seq.v rtl/crb_frc_buf.v \
	rtl/crb_frc_buf_capt.v rtl/crb_frc_buf_read.v
REPLAY_FORMAL_TASKS := prove cover

FORMAL_TARGETS += formal-replay

.PHONY: formal-replay $(addprefix formal-replay-,$(REPLAY_FORMAL_TASKS))

formal-replay: $(addprefix formal-replay-,$(REPLAY_FORMAL_TASKS))

# sby exits non-zero on FAIL, ERROR, UNKNOWN or TIMEOUT; the status file must
# also read PASS.
$(addprefix formal-replay-,$(REPLAY_FORMAL_TASKS)): formal-replay-%: $(REPLAY_FORMAL_SOURCES)
	@mkdir -p $(REPLAY_FORMAL_DIR)
	sby -f --prefix $(REPLAY_FORMAL_DIR)/replay $(REPLAY_FORMAL_SBY) $* \
		> $(REPLAY_FORMAL_DIR)/$*.log 2>&1 || { tail -20 $(REPLAY_FORMAL_DIR)/$*.log; exit 1; }
	grep -q '^PASS' $(REPLAY_FORMAL_DIR)/replay_$*/status
	@grep 'summary: Elapsed clock time' $(REPLAY_FORMAL_DIR)/$*.log
	@echo "formal-replay $*: PASS"
