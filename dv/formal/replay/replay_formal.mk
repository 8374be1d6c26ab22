# REPLAY CONTROLLER PROOF
# The sequencer, buffer controller, capture packer and replay reader run with
# a two-word buffer (ten beats), 3-bit beats, a 2-bit live phase for each
# beat and a 2-bit frequency seed chosen by the environment, a framing stage
# that holds up to three sectors and posts them in order, and an
# interpolator that takes raw beats when it is ready.
# - prove: the request and data properties, bounded to depth 30 from reset
#   (smtbmc with bitwuzla), with the times of the framing stage and the
#   interpolator free.
# - lemmas and bound: the pass bound by induction (abc pdr), with the
#   framing stage posting each sector at the latest 4 clocks after its end
#   and an interpolator that holds off raw beats in at most 2 clocks of a
#   pass and ends it at the latest 3 clocks after its last raw beat. lemmas
#   proves the progress lemmas and bound proves the bound from them.
# - cover: a complete pass, a pre-emption with its rerun, an overflow with a
#   cancellation, a kept frequency seed, a raw beat of a word that keeps its
#   slew beat's live phase, a capture taken after it waited for the held
#   sector's status and a pass whose status comes at the bound. The times of
#   the framing stage and the interpolator are free here as in prove, since a
#   capture can wait only when a status comes late.
# - induct, outside CI (make formal-replay-induct): the request and data
#   properties by induction (abc pdr), stopped after 30 minutes.
REPLAY_FORMAL_DIR := $(BUILD)/formal/replay
REPLAY_FORMAL_SBY := dv/formal/replay/crb_frc_replay.sby
REPLAY_FORMAL_SOURCES := $(REPLAY_FORMAL_SBY) dv/formal/replay/crb_frc_replay_proof.sv \
	rtl/include/crb_defs.vh rtl/include/crb_regmap.vh rtl/crb_frc_seq.v rtl/crb_frc_buf.v \
	rtl/crb_frc_buf_capt.v rtl/crb_frc_buf_read.v rtl/crb_frc_buf_seed.v rtl/crb_frc_buf_tail.v
REPLAY_FORMAL_TASKS := prove lemmas bound cover
REPLAY_FORMAL_ALL := $(REPLAY_FORMAL_TASKS) induct

FORMAL_TARGETS += formal-replay

.PHONY: formal-replay $(addprefix formal-replay-,$(REPLAY_FORMAL_ALL))

formal-replay: $(addprefix formal-replay-,$(REPLAY_FORMAL_TASKS))

# sby exits non-zero on FAIL, ERROR, UNKNOWN or TIMEOUT; the status file must
# also read PASS.
$(addprefix formal-replay-,$(REPLAY_FORMAL_ALL)): formal-replay-%: $(REPLAY_FORMAL_SOURCES)
	@mkdir -p $(REPLAY_FORMAL_DIR)
	sby -f --prefix $(REPLAY_FORMAL_DIR)/replay $(REPLAY_FORMAL_SBY) $* \
		> $(REPLAY_FORMAL_DIR)/$*.log 2>&1 || { tail -20 $(REPLAY_FORMAL_DIR)/$*.log; exit 1; }
	grep -q '^PASS' $(REPLAY_FORMAL_DIR)/replay_$*/status
	@grep 'summary: Elapsed clock time' $(REPLAY_FORMAL_DIR)/$*.log
	@echo "formal-replay $*: PASS"
