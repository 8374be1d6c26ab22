# TOP-LEVEL TESTBENCH
# One Verilator build of the whole block with the bound checkers runs every
# test of TOP_TESTS, each selected with +test and fed the stimulus file that
# gen_top.py writes from the Python model. test-top fails if any test fails.
.PHONY: test-top
TEST_TARGETS += test-top

TOP_TESTS += random_sectors back_to_back late_start sync_tolerance sync_miss short_sector \
	full_scale table_write_gate_high commit_with_gate_rise reset_mid_sector apb_first_cycle \
	pslverr fdts_clean tags fir_taps fe_gain_offset stale_tag saturation_fault
TOP_TESTS += head_open_loop head_model_codes lock_target loop_lms loop_lms_detuned loop_gain \
	loop_gain_channel loop_baseline loop_baseline_offset loop_freeze loop_freeze_edges \
	loop_freeze_acquisition loop_back_to_back loop_full_sector loop_reset_faults
TOP_TESTS += lock_status_gap
TOP_TESTS += regmap_settings one_byte_sector commit_on_drain commit_during_replay replay_abort_early \
	zps_half_turn_down late_seed
TOP_SEED := 20261220

# Known failures: tests of features that are not finished. Each stays in the
# suite and is listed in the README's known issues with its reason. An entry
# is test:kind, one per check kind that the test fails, and a listed test
# is a known failure only when it fails exactly its listed kinds (see
# dv/tb/top_verdict.sh). Any other failure of a listed test fails the run,
# and so does a listed kind that passes, so the list cannot go stale. The
# kinds that the testbench reports:
# - apb: a register read differs from its expected value
# - stream, bytes: a decoder beat differs, or an expected beat never came
# - unerased, erased: wrong bits delivered unerased, or bits erased outside
#   the allowed lanes (too_few_wrong: fewer wrong bits than a test demands)
# - decisions, lock, loop: tentative decisions, the live lock rule, the
#   loop measures
# - replay_phase, replay_decisions: the phase half and the decision half of
#   the lock rule of a replay pass
# - reset: outputs after reset; checks: every other testbench check
# - sva.NAME: the bound checker assertion NAME fired (the test then runs
#   with a raised error limit, so that its own checks still finish)
#
# retimed_noseed_ppm (replay_phase apb erased): by the phase half of the rule 2 of the
# 23 passes are not locked (worst excursions 0.102 UI at symbol 7,008 at
# +500 ppm and 0.113 UI at symbol 568 at +1,000 ppm). The Mueller-Muller
# detector's zero still moves by a few hundredths of a UI with the
# interpolator row, which a pass at an offset turns through once per
# raw-sample slip, and the retimed loop amplifies it near 500 ppm. One pass
# (noseed19 at +1,000 ppm) also posts loss of lock and erases 15,539 bits
# with every bit right, which fails its status and erasure checks.
# slip_declared (unerased): fails only on the whole-symbol steps. Steps of
# +1.0 and -1.0 UI leave the sampling phase right and are never declared, so
# every bit after the step comes one symbol early or late (1,257 and 1,267
# wrong bits, none erased). No timing or decision measure can see such a
# step. The steps of 0.25 to 0.6 UI either way and the one-symbol ramps are
# declared, and the declaration erases the bits decided before it, so none
# of them delivers a wrong bit unerased.
# retimed_seed_kept (replay_phase): every pass delivers every byte and
# decides the preamble right from TR_SWITCH on, but the sampling phase of
# all three passes (seeded at +-1,000 ppm) is 0.130 to 0.153 UI from its
# settled value after TR_SWITCH. The seed is the live limit, half the
# offset, and the loop pulls in the rest only after the lock symbol.
# retimed_noseed_next (replay_phase): the -1,000 ppm pass is 0.129 UI from
# its settled phase at symbol 559 before it settles. The +1,000 ppm pass
# meets both halves of the rule.
# retimed_noseed_short_preamble (replay_phase): the six passes whose
# preamble ends at TR_SWITCH = 8 x (b + 19) estimate over 8 beats, the six
# at 8 x (b + 31) over 16 beats, and all twelve deliver every byte. With a
# 256-symbol preamble and TR_SWITCH 240 both passes estimate over 8 beats
# and deliver every bit. The 0 ppm pass locks (worst 0.058 UI), and the
# +1,000 ppm pass misses the phase half of the rule with 0.260 UI at symbol
# 255, on beats that the first move has not reached yet.
# retimed_noseed_freeze (replay_phase apb erased): no pass delivers a wrong bit
# unerased, and four of the five lock (worst 0.059 UI). In the +500 ppm
# pass the recorded span over the dropout freezes the pairs of its low
# beats, so the estimate completes only at pair b + 29 (partner b + 13,
# over 16 beats), whose second move lands after TR_SWITCH. The pass swings
# to 0.112 UI at symbol 455 and posts a late loss of lock (SECT_STATUS
# 0x2c7103 where 0x247103 is due, and LOCK_LOST), whose erasures reach back
# over 395 right bits, which fails its status and erasure checks.
# retimed_noseed_sweep (replay_phase apb erased): the checks of retimed_noseed_ppm on
# 24 passes with seeds of their own at +-500 and +-1,000 ppm. 4 miss the
# phase half of the lock rule (0.101 to 0.114 UI). One of them (sweep0 at
# +500 ppm) also posts loss of lock and erases 1,251 bits with every bit
# right, which fails its status and erasure checks.
# retimed_spare_fallback (replay_phase): the pair 16 after the first is
# frozen in all six passes, so the estimate completes on a later pair.
# Every pass delivers every byte with no preamble decision error from
# TR_SWITCH on, and five lock (worst 0.087 UI). The -200 ppm pass frozen by
# its own fault misses the phase half of the rule with 0.100 UI at symbol
# 647.
# retimed_frozen_pairs (apb bytes replay_phase unerased): lane 3 is
# clipped at the rail of its own sign on every eighth beat from beat 17,
# which freezes timing on one pair in four. Seven of the eight passes at
# -300 and +300 ppm deliver every byte, and all eight decide the preamble
# right from TR_SWITCH on. Each of the seven delivers 43 to 61 wrong bits
# unerased. The 20 of each pass that the log names all lie within four
# bits of a clipped sample (one sample in 64), which saturation does not
# erase with this FLT_MASK. The pass frozen4 at +300 ppm misses the sync
# mark and delivers no byte (SECT_STATUS 0x215204 where 0x215104 is due,
# SECT_BYTES 0). Symbol 523 of the mark is clipped in every pass, in
# frozen4 from -1.0 codes to -32, which makes three wrong bits in a row in
# its mark against an ALT_SYNC_TOL of 2, while that pass stays locked
# (0.081 UI). The other passes find the mark with at most one wrong bit,
# and every wrong bit left unerased lies in the few bits after a clipped
# sample. Seven passes meet the phase half of the lock rule, and frozen6
# at +300 ppm misses it with 0.138 UI at symbol 560.
# retimed_short_estimate (replay_phase): 32 passes that estimate over 8
# beats deliver every byte with no preamble decision error from TR_SWITCH
# on. 26 meet the phase half of the lock rule, and 6 miss it by 0.100 to
# 0.227 UI (three of the eight passes with a 256-symbol preamble).
# Its passes have no clipped sample. The misses are among the passes
# whose F is furthest off, from the phase noise of the pairs.
# retimed_spare_estimate (replay_phase): all 16 passes at +300 ppm with the
# pair 16 after the first frozen deliver every byte right, and one misses
# the phase half of the lock rule (0.102 UI at symbol 391). Lane 3 is
# positive on beats 33 and 34 of every pass, so both samples clip at +31.
# The estimate completes on pair b + 21, so the second move reaches the
# samples one beat after TR_SWITCH, and the miss is on that beat.
# retimed_half_frozen_pair (replay_phase): every pass delivers every byte
# right and decides the preamble right from TR_SWITCH on, but two of the
# eight miss the phase half of the lock rule (0.123 UI at symbol 511 at
# -300 ppm and 0.129 UI at symbol 576 at +300 ppm). Their F is among the
# furthest off of the eight, from the phase noise of the two pairs 16
# beats apart. Lane 3 is positive on beats 17 and 18 of every pass, so the
# clipped sample is at +31.
# asperity_spread_recovery (checks): every sector delivers every byte
# right with no loss of lock and no erasure, and decides right from 64
# symbols after the asperity ends, but mid04 (data symbol 496, -184 ppm)
# strays 0.122 UI from its settled phase after that symbol. F holds about
# 60 % of the offset when the asperity comes, some 650 symbols after
# tracking starts, because acquisition pulls in only about a fifth of it.
# The coast advances the phase by F and drifts by the rest (0.026 UI), and
# in the tail after the fault clears the tracking errors are biased the
# wrong way for about 40 beats, which takes F down to about 30 % and the
# phase 0.13 UI off. A faster acquisition integral (shift 10 at reset)
# with F held through the swing rule's window after an asperity recovered
# all 24 on a copy, and is not in the design.
TOP_KNOWN_FAIL += retimed_noseed_ppm:replay_phase retimed_noseed_ppm:apb retimed_noseed_ppm:erased \
	slip_declared:unerased retimed_noseed_freeze:apb \
	retimed_noseed_freeze:erased \
	retimed_noseed_sweep:apb retimed_noseed_sweep:erased \
	retimed_seed_kept:replay_phase retimed_noseed_next:replay_phase \
	retimed_noseed_short_preamble:replay_phase retimed_noseed_freeze:replay_phase \
	retimed_noseed_sweep:replay_phase retimed_spare_fallback:replay_phase \
	retimed_frozen_pairs:apb retimed_frozen_pairs:bytes retimed_frozen_pairs:replay_phase \
	retimed_frozen_pairs:unerased \
	retimed_short_estimate:replay_phase retimed_spare_estimate:replay_phase \
	retimed_half_frozen_pair:replay_phase \
	asperity_spread_recovery:checks

TOP_BUILD := $(BUILD)/top
TOP_SIM := $(TOP_BUILD)/obj/Vtb_crb_rdc
TOP_STIM := $(TOP_BUILD)/stim
TOP_RTL := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(SIM_LIST))
TOP_SVA := $(wildcard dv/sva/*.sv)
TOP_TB := dv/tb/crb_head_pkg.sv dv/tb/crb_head_model.sv dv/tb/crb_apb_driver.sv dv/tb/crb_scoreboard.sv \
	dv/tb/tb_crb_rdc.sv

# Waivers:
# -Wno-SYNCASYNCNET: the bound checkers use the synchronized reset in
#  disable iff, which Verilator counts as a synchronous use of a net that
#  also resets flops asynchronously.
# -Wno-TICKCOUNT: the Viterbi checker compares its output with its input
#  delayed by the whole unit latency through $past, which Verilator only
#  flags as slow.
TOP_FLAGS := --binary --timing --assert -Wall -Wno-SYNCASYNCNET -Wno-TICKCOUNT --x-initial unique \
	--x-assign unique --timescale 1ps/1ps $(VERILATOR_BUILD) -Irtl/include --top-module tb_crb_rdc \
	$(wildcard dv/lint/crb_rdc.vlt)

$(TOP_SIM): $(TOP_RTL) $(TOP_SVA) $(TOP_TB) $(SIM_LIST) $(wildcard rtl/include/*.vh) dv/tb/top.mk
	mkdir -p $(TOP_BUILD)/obj
	verilator $(TOP_FLAGS) --Mdir $(TOP_BUILD)/obj -f $(SIM_LIST) $(TOP_SVA) $(TOP_TB)

$(TOP_STIM)/stamp: $(wildcard dv/tb/gen_*.py) $(wildcard dv/model/*.py)
	mkdir -p $(TOP_STIM)
	python3 dv/tb/gen_top.py --out $(TOP_STIM) --jobs $(JOBS)
	touch $@

# Every test runs even after a failure, TOP_JOBS at a time, and the summary
# names each result.
TOP_JOBS ?= $(JOBS)

# Shared with test-lock-many and coverage, so make ci makes them first.
CI_SHARED += $(TOP_SIM) $(TOP_STIM)/stamp

test-top: $(TOP_SIM) $(TOP_STIM)/stamp dv/tb/run_top.sh
	@echo "test-top"
	dv/tb/run_top.sh $(TOP_SIM) $(TOP_STIM) $(TOP_BUILD) $(TOP_SEED) $(TOP_JOBS) "$(TOP_KNOWN_FAIL)" no \
	  $(TOP_TESTS)

test-top-%: $(TOP_SIM) $(TOP_STIM)/stamp
	$(TOP_SIM) +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) +test=$* \
	  +stim=$(TOP_STIM)/$*.stim $(if $(filter $*:sva.%,$(TOP_KNOWN_FAIL)),+verilator+error+limit+100000) \
	  2>&1 | tee $(TOP_BUILD)/$*.log
	grep -q "^TEST $* PASS" $(TOP_BUILD)/$*.log
	! grep -q -e "%Error" -e "%Fatal" $(TOP_BUILD)/$*.log
