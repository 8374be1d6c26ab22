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
# suite and is listed in the README's known issues with its reason. A listed
# test that passes fails the run, so the list cannot go stale.
# retimed_noseed_ppm: every pass delivers every bit right (no unerased wrong
# bit) and decides the preamble right from TR_SWITCH on, but one of the 23
# passes posts loss of lock and erases from it (noseed19 at +1,000 ppm,
# 15,539 bits), and by the phase half of the rule 2 are not locked (worst
# excursions 0.105 UI at symbol 7,064 at +500 ppm and 0.113 UI at symbol
# 568 at +1,000 ppm). The Mueller-Muller detector's zero still moves by a few
# hundredths of a UI with the interpolator row, which a pass at an offset
# turns through once per raw-sample slip, and the retimed loop amplifies
# it near 500 ppm.
# slip_declared: fails only on the whole-symbol steps. Steps of +1.0 and
# -1.0 UI leave the sampling phase right and are never declared, so every
# bit after the step comes one symbol early or late (1,257 and 1,267 wrong
# bits, none erased). The steps of 0.25 to 0.6 UI either way and the
# one-symbol ramps are declared, and the declaration erases the bits decided
# before it, so none of them delivers a wrong bit unerased.
# slip_after_coast: a 0.5 UI step inside a 30-beat dropout or overdrive that
# freezes timing is declared as loss of lock once the loop is out of the
# coast. A declaration erases only the 65 beats ahead of it, and two of the
# four steps are declared later than that after the fault ends: the +0.5 UI
# step in the dropout leaves 200 wrong bits unerased and the -0.5 UI step in
# the overdrive 3. The other two steps and the faults without a step deliver
# every unerased bit right.
# retimed_seed_kept: every pass delivers every byte and decides the
# preamble right from TR_SWITCH on, but the sampling phase of all three
# passes (seeded at +-1,000 ppm) is 0.130 to 0.153 UI from its settled value
# after TR_SWITCH. The seed is the live limit, half the offset, and the
# loop pulls in the rest only after the lock symbol.
# retimed_noseed_next: the -1,000 ppm pass is 0.129 UI from its settled
# phase at symbol 559 before it settles. The +1,000 ppm pass meets both
# halves of the rule.
# retimed_noseed_short_preamble: the six passes whose preamble ends at
# TR_SWITCH = 8 x (b + 19) estimate over 8 beats, the six at 8 x (b + 31)
# over 16 beats, and all twelve deliver every byte and lock. With a
# 256-symbol preamble and TR_SWITCH 240 both passes estimate over 8 beats
# and deliver every bit, but neither meets the phase half of the lock rule.
# At 0 ppm the 8-beat drift comes out at 26 (about 400 ppm) and the pass
# swings to 0.147 UI at symbol 520. At +1,000 ppm the worst point is
# 0.250 UI at symbol 255, on beats that the first move has not reached yet.
# retimed_noseed_freeze: no pass delivers a wrong bit unerased, and a
# freeze on the first pair moves the estimate to the next free pairs. With a
# freeze on the second pair the estimate falls back to the 8-beat spare,
# whose drift is too noisy for two of the passes. At +500 ppm it comes out
# at 0 where about 33 is due, and the pass swings to 0.124 UI at symbol 551
# and posts a late loss of lock. At 0 ppm with ZPS_EN clear it comes out at
# -40 (about +600 ppm), and the pass swings to 0.151 UI at symbol 448.
# retimed_noseed_sweep: the checks of retimed_noseed_ppm on 24 passes with
# seeds of their own at +-500 and +-1,000 ppm. 5 miss the lock rule (0.101
# to 0.136 UI), and one of them posts loss of lock and erases 1,251 bits.
# Two of the misses are +500 ppm passes with slew beats 19 and 18, which
# estimate over 8 beats and are 0.136 UI off at symbol 512 and 0.105 UI off
# at symbol 440.
# retimed_spare_fallback: all six passes estimate from the spare and deliver
# every byte with no preamble decision error from TR_SWITCH on, and five
# lock (worst 0.066 UI). The -200 ppm pass that starts at +0.45 UI and
# freezes through the span misses the phase half of the rule. Its spare
# drift comes out at +14 where about -13 is due, so F starts at -14,336
# (about +210 ppm), and the pass swings to 0.182 UI at symbol 535.
TOP_KNOWN_FAIL += retimed_noseed_ppm slip_declared slip_after_coast \
	retimed_seed_kept retimed_noseed_next retimed_noseed_short_preamble retimed_noseed_freeze \
	retimed_noseed_sweep retimed_spare_fallback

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
	python3 dv/tb/gen_top.py --out $(TOP_STIM)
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
	  +stim=$(TOP_STIM)/$*.stim 2>&1 | tee $(TOP_BUILD)/$*.log
	grep -q "^TEST $* PASS" $(TOP_BUILD)/$*.log
