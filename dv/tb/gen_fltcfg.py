import dataclasses

import numpy as np

import crb_model as cm
from crb_model import (
    ADAPT_START, ALT_ERASE_GUARD, ALT_FLT_TA, ALT_SPAN, COMMIT, ERASE_GUARD, FE_AGC, FE_GAIN,
    FLT_AUTOLOCK, FLT_DROP, FLT_HOLDOFF, FLT_LOL, FLT_MASK, FLT_SAT, FLT_SPAN_MERGE, FLT_TA,
    RB_GAIN, TR_CTRL, TR_SWITCH,
)
import fault_model as fm
import gen_retry as gr
import gen_spans as gs

# SECTOR SHAPE
# A 48-symbol preamble keeps the mark clear of the shaped first beats, and
# the widest guard carries their flags onto the first data beats.
BYTES = 24
PREAMBLE = 48
GUARD = 15
SHAPED = 4  # first beats of a probe that carry its fault

# SETTINGS
QUIET = gr.QUIET
SAT_TWO = 0x0102  # two full-scale codes in one-beat windows
SAT_ONE = 0x0101
SAT_WINDOW = 0x0403  # three full-scale codes in four-beat windows
SAT_WINDOW_ZERO = 0x0002  # a window of 0 acts as 1
TA_STEP = (300 << 16) | 450  # clear below 300, set above 450, above any noiseless data beat pair
DROP_ONE = 0x00010010  # envelope below 16 on one beat
DROP_RUN = 0x00030010  # three beats
DROP_TIME_ZERO = 0x00000010  # a time of 0 acts as 1
MASK_NO_SAT_ERASE = 0x1E1F1F0F
MERGE_NEAR = 8
HOLDOFF_LONG = 255
LOL_EARLY = 0x0004FFFF  # not locked by beat 4
LOL_LATEST = 24  # latest first beat of the loss-of-lock fault that the erasures allow for
TR_LOOP_EN = 0x1
GAIN_LOW = 0x0C0  # 0.75, so an enabled gain loop pulls the gain up
AGC_ON = 0x108
SPAN_ON = 0xF31  # spans applied with a lead of 3 beats
SPAN_OFF = 0xF30

# Every setting a case may change, with the value it has outside that case.
BASE = {
    FLT_SAT: QUIET[FLT_SAT],
    FLT_TA: QUIET[FLT_TA],
    ALT_FLT_TA: QUIET[ALT_FLT_TA],
    FLT_DROP: QUIET[FLT_DROP],
    FLT_MASK: cm.reset_value("FLT_MASK"),
    FLT_HOLDOFF: cm.reset_value("FLT_HOLDOFF"),
    FLT_SPAN_MERGE: cm.reset_value("FLT_SPAN_MERGE"),
    FLT_LOL: QUIET[FLT_LOL],
    ALT_SPAN: SPAN_OFF,
    TR_CTRL: 0,
    TR_SWITCH: cm.reset_value("TR_SWITCH"),
    FE_GAIN: cm.reset_value("FE_GAIN"),
    FE_AGC: cm.reset_value("FE_AGC"),
    ADAPT_START: cm.reset_value("ADAPT_START"),
}


@dataclasses.dataclass
class Case:
    name: str
    shape: str  # first-beat pattern of the probe
    common: dict  # settings of both sides
    flagging: dict  # the side under which the probe's first beats are flagged
    clean: dict


CASES = (
    Case("saturation", "saturate", {}, {FLT_SAT: SAT_TWO}, {}),
    Case("saturation window", "saturate", {}, {FLT_SAT: SAT_WINDOW}, {}),
    Case("saturation window 0", "saturate", {}, {FLT_SAT: SAT_WINDOW_ZERO}, {}),
    Case("asperity", "asperity", {}, {FLT_TA: TA_STEP}, {}),
    Case("dropout", "dropout", {}, {FLT_DROP: DROP_ONE}, {}),
    Case("dropout run", "dropout run", {}, {FLT_DROP: DROP_RUN}, {}),
    Case("dropout time 0", "dropout", {}, {FLT_DROP: DROP_TIME_ZERO}, {}),
    Case("span merge", "two dropouts", {FLT_DROP: DROP_ONE}, {FLT_SPAN_MERGE: MERGE_NEAR},
         {FLT_SPAN_MERGE: 0}),
    # Tracking never starts, so only the acquisition limit can declare the loss.
    Case("loss of lock", "none", {TR_CTRL: TR_LOOP_EN, TR_SWITCH: 0x7FF}, {FLT_LOL: LOL_EARLY}, {}),
    Case("holdoff", "saturate",
         {FLT_SAT: SAT_ONE, FE_GAIN: GAIN_LOW, FE_AGC: AGC_ON, ADAPT_START: 0},
         {FLT_HOLDOFF: HOLDOFF_LONG}, {FLT_HOLDOFF: 0}),
    Case("erase mask", "saturate", {FLT_SAT: SAT_ONE}, {}, {FLT_MASK: MASK_NO_SAT_ERASE}),
)


def side(case, flagging):
    values = dict(BASE)
    values.update(case.common)
    values.update(case.flagging if flagging else case.clean)
    return values


def fault_settings(values):
    return fm.FaultSettings(values[FLT_SAT], values[FLT_TA], values[ALT_FLT_TA], values[FLT_DROP],
                            values[FLT_MASK], values[FLT_HOLDOFF], values[FLT_SPAN_MERGE])


def program(stim, values):
    """Shadow writes of every case setting; the model follows at the copy."""
    for addr, value in values.items():
        stim.write(addr, value)


def adopt(stim, values):
    stim.active = dataclasses.replace(stim.shadow)
    stim.faults = fault_settings(values)
    stim.alt_span = values[ALT_SPAN]
    stim.values = values


# PROBE SECTORS
def shaped_codes(codes, shape):
    """Codes of a sector whose first beats carry one fault pattern."""
    codes = np.array(codes, dtype=np.int64)
    if shape == "saturate":
        # The two largest codes of beats 0 and 1 go to full scale, sign kept.
        for beat in (0, 1):
            for lane in np.argsort(-np.abs(codes[beat]))[:2]:
                codes[beat, lane] = cm.ADC_MAX if codes[beat, lane] >= 0 else cm.ADC_MIN
    elif shape == "full beat":
        codes[0] = np.where(codes[0] >= 0, cm.ADC_MAX, cm.ADC_MIN)
    elif shape == "asperity":
        # Beat 0 keeps the measure of beats 0 and 1 far below 450 whatever
        # beat precedes it, and the full-scale step on beats 1 and 2 raises
        # the fault on beat 2 alone.
        codes[0] = -20
        codes[1:3] = cm.ADC_MAX
    elif shape == "dropout":
        codes[0:2] = 0
    elif shape == "dropout run":
        codes[0:3] = 0
    elif shape == "two dropouts":
        codes[0:2] = 0
        codes[4:6] = 0
    return codes


def previous_free(stim, codes, replay):
    """Faults of a sector, the same for any beat ahead of it in the stream.

    The head drives random codes while the gate is low, and the baseline
    measure of beat 0 adds the beat before it. The measure grows with that
    beat's sum, so the two extremes bound every case.
    """
    readings = []
    for code in (cm.ADC_MIN, 0, cm.ADC_MAX):
        previous = np.full(cm.LANES, code, dtype=np.int64)
        readings.append(fm.sector_faults(codes, previous, replay, stim.active, stim.faults))
    if any(not np.array_equal(reading.active, readings[1].active) for reading in readings):
        raise cm.ModelError("fault of beat 0 depends on the idle beat before the sector")
    return readings[1]


def lost_lock_frames(stim, codes, tag, first):
    """Model result with the loss-of-lock fault active from beat first to the end."""
    faults = fm.sector_faults(codes, np.zeros(cm.LANES, dtype=np.int64), False, stim.active,
                              stim.faults)
    stream, valid, sos, eos = gr.lone_stream(codes)
    flagged = faults.flagged.copy()
    flagged[first:] = True
    fault = np.zeros_like(valid)
    fault[12 : 12 + len(codes)] = flagged
    sb = cm.sb_pack(valid, sos, eos, 0, fault, tag * valid)
    [result], _ = cm.main_path(stream, sb, stim.active)
    return result, faults


def expect_lost_lock(stim, codes, tag):
    """A live sector that loses lock on its first beats.

    The specification leaves the first beat of the fault a few clocks after
    the limit beat, so the expectation must be the same for any first beat
    from 1 to LOL_LATEST.
    """
    results = [lost_lock_frames(stim, codes, tag, first) for first in (1, LOL_LATEST)]
    frames = [result.frame for result, _ in results]
    if not all(np.array_equal(a, b) for a, b in ((frames[0].nrz, frames[1].nrz),
                                                  (frames[0].erasure, frames[1].erasure))):
        raise cm.ModelError("loss of lock: the erasures depend on the first lost beat")
    result, faults = results[0]
    gr.expect_beats(stim, result.frame, tag, False)
    stim.count(result)
    status, frame = stim.last_status
    status |= gr.SECT_LOL | faults.kinds << 16
    if result.fault:
        status |= gr.SECT_FAULT
    stim.last_status = (status, frame)
    if cm.counts_as_fault(status):
        stim.fault_count += 1
        stim.irq |= gr.IRQ_FAULT
    return result, faults


def expect_live(stim, codes, tag, idle_before):
    """Queue the model's beats and status of a live sector; returns its faults.

    With idle_before the beat ahead of the sector is the head's random idle
    beat, otherwise a beat of code 0.
    """
    lost = stim.values[TR_CTRL] & TR_LOOP_EN and stim.values[FLT_LOL] == LOL_EARLY
    if idle_before:
        previous_free(stim, codes, False)
    if lost:
        result, faults = expect_lost_lock(stim, codes, tag)
    else:
        result, faults = gr.expect_faulty(stim, codes, tag, False)
    return result, faults, lost


def first_beats_flagged(faults, lost):
    return lost or bool(faults.flagged[:SHAPED].any())


def judge_probe(stim, case, codes):
    """Model faults of the probe under both sides, which must differ on its first beats."""
    outcome = {}
    for flagging in (True, False):
        values = side(case, flagging)
        saved = (stim.faults, stim.values)
        stim.faults, stim.values = fault_settings(values), values
        faults = previous_free(stim, codes, False)
        stim.faults, stim.values = saved
        lost = bool(values[TR_CTRL] & TR_LOOP_EN and values[FLT_LOL] == LOL_EARLY)
        outcome[flagging] = (first_beats_flagged(faults, lost), len(faults.spans), faults)
    flagged, spans, faults = outcome[True]
    flagged_clean, spans_clean, _ = outcome[False]
    if case.shape == "two dropouts":
        if (spans, spans_clean) != (1, 2):
            raise cm.ModelError(f"{case.name}: spans {spans} and {spans_clean}, not 1 and 2")
    elif FLT_HOLDOFF in case.flagging:
        if not faults.active[:3, fm.SAT].all() or faults.active[3:].any():
            raise cm.ModelError(f"{case.name}: saturation must be active on beats 0 to 2 alone")
    elif not flagged or flagged_clean:
        raise cm.ModelError(f"{case.name}: the first beats are not flagged on one side alone")


# LIVE CASES
def check_probe_extras(stim, case, tag, spans):
    if case.shape == "two dropouts":
        gs.buffer_shows(stim, gr.HELD, tag, spans)
    if FLT_HOLDOFF in case.flagging:
        # The model has no gain loop, so these follow the freeze rule alone:
        # frozen from beat 0 to the end the gain never leaves FE_GAIN, and
        # released from beat 3 it must have moved up.
        if stim.values[FLT_HOLDOFF] == HOLDOFF_LONG:
            stim.read(RB_GAIN, GAIN_LOW, 0x3FF)
        else:
            stim.add(f"RRANGE {RB_GAIN:03x} {GAIN_LOW + 1:x} 3ff 3ff", 4)


def play_probe(stim, case, codes, data, idle_before, check):
    """Queue the probe, play it and check it with the settings the model holds."""
    tag = stim.next_tag
    stim.next_tag = (tag + 1) % cm.TAG_MOD
    result, faults, lost = expect_live(stim, codes, tag, idle_before)
    if not lost:
        gr.data_check(result, data, faults, case.name, expect_errors=False)
    if not idle_before:
        gr.zero_beats(stim, gr.LEAD)
    gr.emit_beats(stim, codes, 1)
    gr.zero_beats(stim, 12)
    stim.wait_sectors()
    if check:
        stim.add(check)
    stim.poll(COMMIT, 0, 1)
    gr.check_faulty(stim)
    check_probe_extras(stim, case, tag, faults.spans)


def live_edge(stim, rng, case, old, new, at_copy):
    """A carrier sector with a COMMIT pending, then the probe at the copy or a clock early.

    A probe a clock early keeps the old side, and the same codes played
    once more after the copy must be judged with the new side.
    """
    program(stim, old)
    stim.commit()
    adopt(stim, old)

    carrier = gr.fault_sector(rng, gr.top.random_data(rng, BYTES), preamble=PREAMBLE)
    data = gr.top.random_data(rng, BYTES)
    probe = gr.fault_sector(rng, data, preamble=PREAMBLE)
    codes = shaped_codes(probe.codes, case.shape)
    judge_probe(stim, case, codes)

    tag = stim.next_tag
    stim.next_tag = (tag + 1) % cm.TAG_MOD
    result, faults, lost = expect_live(stim, carrier.codes, tag, False)
    if faults.kinds:
        raise cm.ModelError(f"{case.name}: the carrier sector has a fault")
    if not lost:
        gr.data_check(result, carrier.data, faults, "carrier", expect_errors=False)
    gr.zero_beats(stim, gr.LEAD)
    gr.emit_beats(stim, carrier.codes, 1)
    gr.zero_beats(stim, 12)
    stim.wait(16)
    program(stim, new)
    stim.write(COMMIT, 1)
    stim.read(COMMIT, 1)
    stim.add("WQ", 0)

    if at_copy:
        stim.add("WDRAIN 2000", 400)
        adopt(stim, new)
        play_probe(stim, case, codes, data, True, "CHKCOMMIT")
    else:
        stim.add("WOFF 1", 400)
        play_probe(stim, case, codes, data, True, "CHKAFTER")
        adopt(stim, new)
        stim.note(f"{case.name}: the same probe after the copy")
        play_probe(stim, case, codes, data, False, None)


def fault_setup(stim, alt_guard=False):
    gr.fault_setup(stim, BYTES)
    stim.write(FLT_AUTOLOCK, 0)
    stim.write(ERASE_GUARD, GUARD)
    if alt_guard:
        stim.write(ALT_ERASE_GUARD, GUARD)
    stim.commit()


def test_fault_settings_commit_edge(stim, rng):
    """Each fault setting of the active set, changed by a COMMIT at the edge of a sector.

    A carrier sector runs with a COMMIT pending, and the probe that follows
    is flagged on its first beats under one side of the setting only. When
    its first beat is sampled in the clock of the copy it must be judged
    with the new side, and when its gate rises one clock earlier the copy
    waits for it and it keeps the old side. Every case runs both ways round.
    The span merge case is judged by the span count of the held probe, and
    the holdoff case by the gain loop, which stays at FE_GAIN while the
    holdoff covers the whole probe.
    """
    fault_setup(stim)
    stim.values = dict(BASE)
    for case in CASES:
        for flagging_new in (True, False):
            old, new = side(case, not flagging_new), side(case, flagging_new)
            for at_copy in (True, False):
                when = "in the clock of the copy" if at_copy else "one clock before the copy"
                towards = "flagging" if flagging_new else "clean"
                stim.note(f"{case.name}: COMMIT to the {towards} side, probe sampled {when}")
                live_edge(stim, rng, case, old, new, at_copy)
    program(stim, BASE)
    stim.commit()


# RESET
def test_fault_settings_after_reset(stim, rng):
    """A sector right after reset is judged with the reset fault settings.

    FLT_SAT is committed to a value other than its reset value, the block
    is reset, and the first sector after the release carries full-scale
    codes on beat 0. Eight of them are flagged by the reset value (8 codes
    in 16-beat windows) and were not by the quiet value before the reset.
    Two are flagged by the one-code value before the reset and not by the
    reset value.
    """
    reset_values = {addr: cm.reset_value(name) for name, addr, _ in cm.RESET_TABLE
                    if addr in BASE}
    for before, shape in ((QUIET[FLT_SAT], "full beat"), (SAT_ONE, "saturate")):
        fault_setup(stim)
        stim.write(FLT_SAT, before)
        stim.commit()
        data = gr.top.random_data(rng, BYTES)
        probe = gr.fault_sector(rng, data, preamble=PREAMBLE)
        codes = shaped_codes(probe.codes, shape)
        stim.faults = fault_settings({**BASE, FLT_SAT: before})
        flagged_before = bool(previous_free(stim, codes, False).flagged.any())

        stim.note(f"reset with FLT_SAT 0x{before:04x} active, then a sector with {shape} codes")
        stim.reset(3)
        stim.fault_count = 0
        stim.replays = 0
        stim.values = reset_values
        stim.faults = fault_settings(reset_values)
        tag = stim.next_tag
        stim.next_tag = (tag + 1) % cm.TAG_MOD
        result, faults, _ = expect_live(stim, codes, tag, False)
        if flagged_before == bool(faults.flagged.any()) or not result.frame.found:
            raise cm.ModelError("after reset: the probe is judged alike before and after the reset")

        # The gate rises in the second clock after the release, because a
        # gate high in the first one counts as already high.
        gr.zero_beats(stim, 1)
        gr.emit_beats(stim, codes, 1)
        gr.zero_beats(stim, 12)
        stim.wait_sectors()
        gr.check_faulty(stim)


# REPLAY CASES
@dataclasses.dataclass
class ReplayCase:
    name: str
    shape: str
    live_ta: int  # FLT_TA of the captured sector
    flagging: dict
    clean: dict


REPLAY_CASES = (
    ReplayCase("ALT_FLT_TA", "asperity", QUIET[FLT_TA], {ALT_FLT_TA: TA_STEP}, {}),
    ReplayCase("FLT_DROP", "dropout", QUIET[FLT_TA], {FLT_DROP: DROP_ONE}, {}),
    ReplayCase("ALT_SPAN", "asperity", TA_STEP, {ALT_SPAN: SPAN_ON}, {}),
)


def replay_side(case, flagging):
    values = dict(BASE)
    values[FLT_TA] = case.live_ta
    values.update(case.flagging if flagging else case.clean)
    return values


def judge_pass(stim, case, codes, old, new):
    """The pass's first beats must be flagged on one side alone."""
    outcome = {}
    saved = (stim.faults, stim.alt_span)
    for values in (old, new):
        stim.faults, stim.alt_span = fault_settings(values), values[ALT_SPAN]
        faults = previous_free(stim, codes, True)
        spans_apply = stim.alt_span & 1 and stim.live_spans
        outcome[values is new] = bool(faults.flagged[:SHAPED].any()) or bool(spans_apply)
    stim.faults, stim.alt_span = saved
    if outcome[True] == outcome[False]:
        raise cm.ModelError(f"{case.name}: the pass is judged alike on both sides")


def expect_pass(stim, case, codes, data, tag, check):
    replay, _ = gr.expect_faulty(stim, codes, tag, True)
    gr.data_check(replay, data, None, f"{case.name} pass", expect_errors=False)
    gr.wait_replays(stim)
    if check:
        stim.add(check)
    stim.poll(COMMIT, 0, 1)
    gr.buffer_is(stim, gr.LOCKED, tag)
    gr.check_faulty(stim)


def replay_edge(stim, rng, case, old, new, before_start):
    """A captured sector with REPLAY pending, and a COMMIT one clock before or at the pass start.

    The pass starts in the first drained clock after the live sector. A
    COMMIT written a clock before is pending there, so it is applied first
    and the pass starts later with the new side. A COMMIT written in that
    clock finds the pass started, waits for it, and the pass keeps the old
    side. A second REPLAY after it must then run with the new side.
    """
    program(stim, old)
    stim.commit()
    adopt(stim, old)

    data = gr.top.random_data(rng, BYTES)
    sector = gr.fault_sector(rng, data, preamble=PREAMBLE)
    codes = shaped_codes(sector.codes, case.shape)
    tag = stim.next_tag
    stim.next_tag = (tag + 1) % cm.TAG_MOD
    result, live_faults = gr.expect_faulty(stim, codes, tag, False)
    gr.data_check(result, data, live_faults, "captured sector", expect_errors=False)
    judge_pass(stim, case, codes, old, new)
    gr.zero_beats(stim, gr.LEAD)
    gr.emit_beats(stim, codes, 1)
    gr.zero_beats(stim, 12)
    stim.wait(20)
    gr.command(stim, gr.REPLAY, tag)
    program(stim, new)
    stim.add("WQ", 0)

    # An APB write issued after WOFF n has its access phase n - 1 clocks
    # before the first drained clock, one clock after a beat queued there.
    stim.add(f"WOFF {2 if before_start else 1:x}", 400)
    stim.write(COMMIT, 1)
    if before_start:
        adopt(stim, new)
        expect_pass(stim, case, codes, data, tag, "XCOMMIT")
    else:
        stim.read(COMMIT, 1)
        expect_pass(stim, case, codes, data, tag, None)
        adopt(stim, new)
        stim.note(f"{case.name}: a second pass after the copy")
        gr.command(stim, gr.REPLAY, tag)
        expect_pass(stim, case, codes, data, tag, None)
    gr.command(stim, gr.RELEASE, tag)


def test_fault_settings_replay_commit(stim, rng):
    """The alternate fault settings of a replay pass, changed by a COMMIT at the pass start.

    ALT_FLT_TA is judged by the pass's own asperity detector on its first
    beats, and ALT_SPAN by the span that the live pass recorded from beat
    1, applied with its lead. FLT_DROP has no alternate copy, so the pass
    reads the active one, with the same rule. The live sector with REPLAY
    accepted during its capture is played twice per side, once with the
    COMMIT written a clock before the pass would start and once in that
    clock.
    """
    fault_setup(stim, alt_guard=True)
    stim.values = dict(BASE)
    stim.note("first drained clock after a sector of the probe's length")
    measure = gr.fault_sector(rng, gr.top.random_data(rng, BYTES), preamble=PREAMBLE)
    adopt(stim, BASE)
    tag = stim.next_tag
    stim.next_tag = (tag + 1) % cm.TAG_MOD
    gr.expect_faulty(stim, measure.codes, tag, False)
    gr.zero_beats(stim, gr.LEAD)
    gr.emit_beats(stim, measure.codes, 1)
    gr.zero_beats(stim, 12)
    stim.add("WQ", 0)
    stim.add("WDRAIN 2000", 400)
    stim.wait_sectors()
    gr.check_faulty(stim)

    for case in REPLAY_CASES:
        for flagging_new in (True, False):
            old, new = replay_side(case, not flagging_new), replay_side(case, flagging_new)
            for before_start in (True, False):
                when = "a clock before" if before_start else "in the clock of"
                towards = "flagging" if flagging_new else "clean"
                stim.note(f"{case.name}: COMMIT to the {towards} side written {when} the "
                          "pass start")
                replay_edge(stim, rng, case, old, new, before_start)
    program(stim, BASE)
    stim.commit()


TESTS = {
    "fault_settings_commit_edge": test_fault_settings_commit_edge,
    "fault_settings_after_reset": test_fault_settings_after_reset,
    "fault_settings_replay_commit": test_fault_settings_replay_commit,
}


def register(space):
    """Add the fault-setting commit tests to gen_top's table."""
    space["TESTS"].update(TESTS)
