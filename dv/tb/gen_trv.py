import math

import numpy as np

import crb_model as cm
import fault_model as fm
import gen_fest as gf
import gen_loops as gl
import gen_retry as gr
import gen_slip as gs

ZPS_BYTES = 256
FAR_WORD = 0x56  # 86 steps, 0.33 UI from word 0 the short way
CORDIC_ERROR = 5  # 2^-10 UI, the specified bound for vectors of magnitude 32 or more
ZPS_BEATS = (2, 3)  # beats of a live sector measured for zero-phase start

# RETIMED PASS WITHOUT A SEED
NOSEED_BYTES = 1024
SLEW_BEAT_OFF = 16  # slew beat of a capture with zero-phase start off (a one-clock slew)
SLEW_BEAT_MAX = 19  # slew beat of a capture whose live move takes four clocks
PAIR_OFFSETS = ((1, 2), (17, 18))  # measured beats after the slew beat
MOVED_BEAT = 30  # first beat after the slew beat sampled after a 16-beat second move
SHORT_PREAMBLE = 256  # symbols, an 8-beat estimate at any slew beat
SHORT_SWITCH = SHORT_PREAMBLE - 16
EARLY_BEATS = (12, 26, 34)  # pass lengths that end before, between and inside the pairs
CUT_BEAT = 28  # pass beat at the front end when a live gate cuts it, between the pairs
GATE_DELAY = 2  # clocks from a queued gate beat to the front end
EARLY_INDEX = 20  # FLT_LOL beat index that the two longer early passes reach
EARLY_ROUNDS = 3  # reset FLT_LOL, then EARLY_INDEX with ZPS_EN set and clear
DROPOUT = 0x00040008  # envelope below 8 on 4 beats, which no data run of these sectors reaches
DROPOUT_BEATS = 4
SPAN_LEAD = 2
DROP_KIND = 1 << 18
SECT_FAULT = 1 << 13
SECT_SYNC_MISS = 1 << 9
LOCKED_PASS = gl.SECT_SYNC_FOUND | cm.SECT_REPLAY | gl.SECT_LOCKED | cm.SECT_RETIMED


# ZERO-PHASE START
def preamble_phase(samples):
    """Exact preamble phase of 16 front-end samples, in 2^-10 UI."""
    n = np.arange(len(samples))
    i_sum = float(np.sum(samples * np.cos(math.pi * n / 2)))
    q_sum = -float(np.sum(samples * np.sin(math.pi * n / 2)))
    turn = math.atan2(q_sum, i_sum) / (2 * math.pi)
    return (4.0 * turn % 1.0) * 1024.0


def zps_steps(theta):
    """Steps the CORDIC can round the phase theta to, lowest first.

    The angle is within CORDIC_ERROR of theta and is rounded half up to a
    step of 8 units, so the step is one of at most two neighbours.
    """
    low = math.floor((theta - CORDIC_ERROR) / 8.0 + 0.5)
    high = math.floor((theta + CORDIC_ERROR) / 8.0 + 0.5)
    return low, high


def front_end_codes(sector, word):
    """ADC codes of the first beats of a sector sampled at a held word."""
    head = gl.replica(sector)
    steps = cm.signed(word, 7)
    codes, near = head.codes(max(ZPS_BEATS) + 1, steps=steps)
    return codes, near


def landing_window(sector, word, target):
    """Words in which a zero-phase start from word must leave the accumulator.

    Beats 2 and 3 are sampled at the word the sector before left, and the
    move takes the preamble to the target phase from there.
    """
    codes, near = front_end_codes(sector, word)
    if near[list(ZPS_BEATS)].any():
        raise cm.ModelError(f"{sector.name}: a measured code lies on a rounding boundary")
    samples = 4.0 * codes[list(ZPS_BEATS)].reshape(-1)
    low, high = zps_steps(preamble_phase(samples))
    return (word + target - high) % gl.PHASE_STEPS, (word + target - low) % gl.PHASE_STEPS


def expect_word(stim, low, high):
    """RB_PHASE holds a whole step in [low, high], read the short way round."""
    span = (high - low) % gl.PHASE_STEPS
    if cm.signed(low, 7) + span <= 63:
        first, last, check = cm.signed(low, 7), cm.signed(low, 7) + span, "RRANGES"
    else:
        first, last, check = low, low + span, "RRANGE"
    low_field = (first << 16) & 0x7FFFFF
    high_field = ((last << 16) | 0xFFFF) & 0x7FFFFF
    stim.add(f"{check} {cm.RB_PHASE:03x} {low_field:x} {high_field:x} 7fffff")


def zps_sector(stim, rng, delay, name, ctrl, phase_word, channel_phase):
    """One live sector with the loop off, checked against the written data."""
    stim.write(cm.TR_CTRL, ctrl)
    stim.write(cm.TR_PHASE, phase_word)
    stim.commit()
    channel = gl.Channel(phase=channel_phase, reference=0, seed=int(rng.integers(1, 1 << 30)))
    sector = gl.loop_sector(rng, name, gr.top.random_data(rng, ZPS_BYTES), channel, check_lock=True)
    gl.play(stim, [sector], delay)
    gl.wait_loop_sectors(stim)
    gl.check_loop_status(stim, locked=False)
    return sector


def held_word(stim, rng, delay, name, word):
    """A sector with zero-phase start off leaves the word at TR_PHASE."""
    stim.note(f"{name}: LOOP_EN 0, ZPS_EN 0, TR_PHASE 0x{word:02x}")
    zps_sector(stim, rng, delay, name, 0, word, -cm.signed(word, 7) / gl.PHASE_STEPS)
    stim.read(cm.RB_PHASE, word << 16)


def zps_landing(stim, rng, delay, name, previous, phase_word):
    """A sector with zero-phase start on after one that left the word at previous."""
    stim.note(f"{name}: LOOP_EN 0, ZPS_EN 1, TR_PHASE 0x{phase_word:02x}, word 0x{previous:02x} "
              f"before")
    target = gl.zps_target()
    sector = zps_sector(stim, rng, delay, name, gl.TR_ZPS_EN, phase_word, 0.0)
    low, high = landing_window(sector, previous, target)
    stim.note(f"{name}: preamble at target {target} from word 0x{previous:02x} gives words "
              f"{low} to {high}")
    expect_word(stim, low, high)


# RETIMED PASS HELPERS
def noseed_setup(stim, count=NOSEED_BYTES):
    """Loop channel, retimed passes by request, no auto-lock, spans off."""
    return gf.fest_setup(stim, count)


def noseed_sector(rng, name, ppm, phase, preamble, switch, events=(), count=NOSEED_BYTES):
    data = gr.top.random_data(rng, count)
    channel = gl.Channel(phase=phase, ppm=ppm, seed=int(rng.integers(1, 1 << 30)),
                         events=list(events))
    sector = gl.loop_sector(rng, name, data, channel, preamble=preamble, pattern=gs.MARK)
    sector.lock_from = switch
    return data, sector


def capture(stim, delay, sector, ctrl, switch):
    """A live pass with the loop off that misses the inverted mark and stays held."""
    tag = stim.take_tag()
    channel = sector.channel
    stim.note(f"{sector.name}: disk {channel.ppm:+.0f} ppm, start {channel.phase:+.2f} UI, "
              f"live TR_CTRL {ctrl}, preamble {sector.preamble}, TR_SWITCH {switch}, "
              f"{sector.beats} beats, tag {tag}")
    stim.write(cm.TR_SWITCH, switch)
    gf.live_settings(stim, ctrl)
    gr.play_closed(stim, sector, delay)
    stim.poll(gr.top.SECT_STATUS, tag | gr.top.SECT_SYNC_MISS,
              0xFF | gr.top.SECT_SYNC_MISS | cm.SECT_REPLAY, timeout=8000)
    gr.buffer_is(stim, gr.HELD, tag)
    return tag


def judged_replay(stim, data, sector, tag, status, lock=True, ctrl=gf.REPLAY_CTRL):
    """A retimed pass that must deliver every byte with no erasure and post status.

    With lock set the pass is judged by the lock rule from TR_SWITCH on
    (XRPLLOCK).
    """
    stim.write(cm.TR_CTRL, ctrl)
    stim.write(cm.TR_FREQ, 0)
    stim.write(gr.top.SYNC_PATTERN, gs.MARK)
    stim.commit()
    stim.write(gr.top.IRQ_STATUS, gr.top.IRQ_ALL)
    stim.add("XWCLR")
    gr.expect_written(stim, data, tag, True, [0] * len(data))
    if lock:
        stim.add("XRPLLOCK")
    gr.command(stim, gr.REPLAY, tag)
    stim.add("WXW 6000", sector.beats + 300)
    stim.add("XWCHK 0 0 0")
    if lock:
        stim.add("XRPLLOCKCHK")
    stim.poll(gr.top.SECT_STATUS, tag | cm.SECT_REPLAY, 0xFF | cm.SECT_REPLAY)
    stim.read(gr.top.SECT_STATUS, status | tag, gf.STATUS_FIELDS)
    stim.read(gr.top.SECT_BYTES, len(data))
    lost = gr.top.IRQ_LOCK_LOST if status & gr.SECT_LOL else 0
    stim.read(gr.top.IRQ_STATUS, lost, gr.top.IRQ_LOCK_LOST)
    stim.wait(200)


def dropout_events(first_beat, beats):
    """A dropout of beats beats from first_beat, signal gain 0 with the noise left."""
    return [gr.dropout(cm.LANES * first_beat, cm.LANES * beats - 1)]


def expect_one_span(stim, sector, first_beat, beats):
    """The live detectors must record exactly the dropout as one span.

    The live word holds at 0, so the replica of the head model gives the
    captured codes, and the fault model gives their spans.
    """
    codes, _ = gl.replica(sector).codes(sector.beats)
    settings = fm.FaultSettings(flt_sat=gr.QUIET[cm.FLT_SAT], flt_ta=gr.QUIET[cm.FLT_TA],
                                alt_flt_ta=gr.QUIET[cm.ALT_FLT_TA], flt_drop=DROPOUT)
    faults = fm.sector_faults(codes, np.zeros(cm.LANES, dtype=np.int64), False, stim.active,
                              settings)
    want = [(first_beat, first_beat + beats - 1, 1 << fm.DROP)]
    if faults.spans != want:
        raise cm.ModelError(f"{sector.name}: the model records spans {faults.spans}, not {want}")


def short_sector(rng, name, beats, phase):
    """A sector of preamble alone that the read gate ends after beats beats."""
    channel = gl.Channel(phase=phase, seed=int(rng.integers(1, 1 << 30)))
    sector = gl.loop_sector(rng, name, np.zeros(0, dtype=np.uint8), channel)
    sector.bits = sector.bits[: cm.LANES * beats]
    return sector


# TESTS
def test_live_zps_loop_off(stim, rng):
    """Zero-phase start with the timing loop off, after sectors that left the word far off."""
    g = gr.top_space
    delay = gl.program_loops(g, stim, timing=False, data_bytes=ZPS_BYTES)

    # Word far off, then the move from there
    held_word(stim, rng, delay, "far_word", FAR_WORD)
    zps_landing(stim, rng, delay, "zps_from_far", FAR_WORD, 0)

    # TR_PHASE far off, word at 0 before
    held_word(stim, rng, delay, "near_word", 0)
    zps_landing(stim, rng, delay, "zps_far_phase", 0, FAR_WORD)

    # A held word after a move
    held_word(stim, rng, delay, "after_move", FAR_WORD)
    stim.check_irq()


def switch_after(beat):
    """Smallest TR_SWITCH that leaves beat below it."""
    return cm.LANES * (beat + 1)


# Disk ppm, start phase, live zero-phase start, zero-phase start in the pass
SHORT_CASES = (
    (-1000.0, 0.30, False, True),
    (-500.0, -0.20, True, True),
    (0.0, 0.45, False, True),
    (500.0, -0.40, True, True),
    (1000.0, 0.15, False, True),
    (1000.0, -0.35, False, False),
)
FALLBACK_CASES = (
    (0.0, 0.25, False),
    (1000.0, -0.30, True),
)


def short_passes(stim, rng, delay, last_beat, suffix):
    """The SHORT_CASES passes with TR_SWITCH just above last_beat after the slew beat."""
    for index, (ppm, phase, live_zps, pass_zps) in enumerate(SHORT_CASES):
        slew_beat = SLEW_BEAT_MAX if live_zps else SLEW_BEAT_OFF
        switch = switch_after(slew_beat + last_beat)
        name = f"short{index}{suffix}_{int(ppm):+d}"
        data, sector = noseed_sector(rng, name, ppm, phase, switch, switch)
        tag = capture(stim, delay, sector, gl.TR_ZPS_EN if live_zps else 0, switch)
        ctrl = gf.REPLAY_CTRL if pass_zps else gl.TR_LOOP_EN
        judged_replay(stim, data, sector, tag, LOCKED_PASS, lock=False, ctrl=ctrl)


def test_retimed_noseed_short_preamble(stim, rng):
    """Retimed passes without a seed whose preamble ends at TR_SWITCH.

    The slew beat b is 16 with the live zero-phase start off and at most 19
    with it on, and TR_SWITCH is set for b = 19 there. The first six passes
    end the preamble at 8 x (b + 19), where the second beat of the pair 16
    beats on is just below TR_SWITCH but its move is not, so they estimate
    over 8 beats. Six more with the same channels end it at 8 x (b + 31),
    the shortest with which beat b + 30, the first sampled after the 16-beat
    second move, is below TR_SWITCH, so they estimate over 16 beats. No
    preamble symbol is left after TR_SWITCH for XRPLLOCK to compare, so
    these passes are judged by their data and status alone. Two passes with
    a 256-symbol preamble and TR_SWITCH 240 estimate over 8 beats and are
    judged by XRPLLOCK as well.
    """
    delay = noseed_setup(stim)
    short_passes(stim, rng, delay, PAIR_OFFSETS[-1][-1], "")

    # Fallback
    for index, (ppm, phase, live_zps) in enumerate(FALLBACK_CASES):
        name = f"fallback{index}_{int(ppm):+d}"
        data, sector = noseed_sector(rng, name, ppm, phase, SHORT_PREAMBLE, SHORT_SWITCH)
        tag = capture(stim, delay, sector, gl.TR_ZPS_EN if live_zps else 0, SHORT_SWITCH)
        judged_replay(stim, data, sector, tag, LOCKED_PASS)

    # Shortest 16-beat estimate
    # These run after the fallback passes so that the earlier passes keep their noise and data.
    short_passes(stim, rng, delay, MOVED_BEAT, "_d16")
    stim.add(f"XLIVE {2 * len(SHORT_CASES) + len(FALLBACK_CASES):x}")


SWEEP_PPM = (500.0, -500.0, 1000.0, -1000.0)
SWEEP_PASSES = 6  # per offset, live zero-phase start on every other one


def test_retimed_noseed_sweep(stim, rng):
    """Retimed passes without a seed at the reset TR_SWITCH and a 512-symbol preamble.

    The checks of retimed_noseed_ppm on passes of their own: 1,024-byte
    sectors at +-500 and +-1,000 ppm with start phases drawn within 0.48 UI
    either way, each with its own noise seed and data.
    """
    delay = noseed_setup(stim)
    index = 0
    for ppm in SWEEP_PPM:
        for count in range(SWEEP_PASSES):
            phase = float(np.round(rng.uniform(-0.48, 0.48), 2))
            name = f"sweep{index}_{int(ppm):+d}"
            data, sector = noseed_sector(rng, name, ppm, phase, gl.LOCK_PREAMBLE,
                                         gf.SWITCH_SYMBOL)
            tag = capture(stim, delay, sector, gl.TR_ZPS_EN if count % 2 else 0,
                          gf.SWITCH_SYMBOL)
            judged_replay(stim, data, sector, tag, LOCKED_PASS)
            index += 1
    stim.add(f"XLIVE {index:x}")


# Disk ppm, start phase, measured pair, freeze by the recorded span (else by the pass's own
# fault), zero-phase start in the pass
FREEZE_CASES = (
    (0.0, 0.30, 0, True, True),
    (0.0, -0.25, 1, True, True),
    (0.0, 0.40, 1, False, True),
    (500.0, 0.20, 1, True, True),
    (0.0, -0.10, 1, True, False),
)


def frozen_pair_pass(stim, rng, delay, name, ppm, phase, pair, by_span, ctrl):
    """Capture a sector with a dropout on one measured pair and judge its retimed pass.

    The dropout starts a beat ahead of the pair, so the interpolator taps of
    the measured samples see no signal either. With the span applied the
    freeze covers the recorded span from its lead on. Without it the pass's
    own dropout detector freezes timing only from the last of DROPOUT_BEATS
    low beats, so that dropout starts DROPOUT_BEATS - 1 beats earlier.
    """
    stim.write(cm.ALT_SPAN, (0x101 | SPAN_LEAD << 4) if by_span else 0)
    first = SLEW_BEAT_OFF + PAIR_OFFSETS[pair][0] - 1
    beats = DROPOUT_BEATS
    if not by_span:
        first -= DROPOUT_BEATS - 1
        beats += DROPOUT_BEATS - 1
    data, sector = noseed_sector(rng, name, ppm, phase, gl.LOCK_PREAMBLE, gf.SWITCH_SYMBOL,
                                 dropout_events(first, beats))
    expect_one_span(stim, sector, first, beats)
    tag = capture(stim, delay, sector, 0, gf.SWITCH_SYMBOL)
    stim.read(gr.top.BUF_STATUS, 1 << 18, 0x7 << 18)
    judged_replay(stim, data, sector, tag, LOCKED_PASS | SECT_FAULT | DROP_KIND, ctrl=ctrl)


def test_retimed_noseed_freeze(stim, rng):
    """A dropout on the beats of one measured pair, so timing is frozen there in the pass.

    The estimate is dropped, F starts from 0, and the pass must still lock
    and deliver every byte.
    """
    delay = noseed_setup(stim)
    stim.write(cm.FLT_DROP, DROPOUT)
    stim.commit()
    for index, (ppm, phase, pair, by_span, pass_zps) in enumerate(FREEZE_CASES):
        name = f"freeze{index}_pair{pair}_{'span' if by_span else 'fault'}_{int(ppm):+d}"
        ctrl = gf.REPLAY_CTRL if pass_zps else gl.TR_LOOP_EN
        frozen_pair_pass(stim, rng, delay, name, ppm, phase, pair, by_span, ctrl)
    stim.add(f"XLIVE {len(FREEZE_CASES):x}")


# Disk ppm, start phase, freeze by the recorded span (else by the pass's own fault)
SPARE_CASES = (
    (0.0, 0.15, True),
    (200.0, -0.35, True),
    (-200.0, 0.45, True),
    (0.0, -0.40, False),
    (200.0, 0.05, False),
    (-200.0, -0.20, False),
)
SPARE_PAIR = 1


def test_retimed_spare_fallback(stim, rng):
    """A freeze on the second pair at small offsets, so the estimate comes from the spare.

    The dropouts are those of the second-pair cases of retimed_noseed_freeze
    and leave the spare at b + 9 and b + 10 free. Every pass has ZPS_EN set
    and must lock and deliver every byte.
    """
    delay = noseed_setup(stim)
    stim.write(cm.FLT_DROP, DROPOUT)
    stim.commit()
    for index, (ppm, phase, by_span) in enumerate(SPARE_CASES):
        name = f"spare{index}_{'span' if by_span else 'fault'}_{int(ppm):+d}"
        frozen_pair_pass(stim, rng, delay, name, ppm, phase, SPARE_PAIR, by_span, gf.REPLAY_CTRL)
    stim.add(f"XLIVE {len(SPARE_CASES):x}")


def early_passes(stim, rng, delay, index_beat, ctrl):
    """Passes of preamble-only captures that end before the second pair is complete.

    They use no detector error, so tr_lock stays low. Loss of lock comes
    only from the beat-index rule, in a pass that reaches beat index_beat.
    """
    for beats in EARLY_BEATS:
        sector = short_sector(rng, f"early_{beats}_index{index_beat}_ctrl{ctrl}", beats, 0.35)
        tag = capture(stim, delay, sector, 0, gf.SWITCH_SYMBOL)
        stim.write(cm.TR_CTRL, ctrl)
        stim.write(gr.top.SYNC_PATTERN, gs.MARK)
        stim.commit()
        stim.write(gr.top.IRQ_STATUS, gr.top.IRQ_ALL)
        gr.command(stim, gr.REPLAY, tag)
        stim.poll(gr.top.SECT_STATUS, tag | cm.SECT_REPLAY, 0xFF | cm.SECT_REPLAY)
        status = tag | SECT_SYNC_MISS | cm.SECT_REPLAY | cm.SECT_RETIMED
        lost = beats > index_beat
        if lost:
            status |= SECT_FAULT | gr.SECT_LOL
        stim.read(gr.top.SECT_STATUS, status, gf.STATUS_FIELDS)
        stim.read(gr.top.SECT_BYTES, 0)
        stim.read(gr.top.IRQ_STATUS, gr.top.IRQ_LOCK_LOST if lost else 0, gr.top.IRQ_LOCK_LOST)
        gr.buffer_is(stim, gr.HELD, tag)
        stim.wait(200)


def test_retimed_noseed_ends_early(stim, rng):
    """Retimed passes without a seed that end before the estimate is complete."""
    delay = noseed_setup(stim)
    early_passes(stim, rng, delay, cm.reset_value("FLT_LOL") >> 16, gf.REPLAY_CTRL)
    stim.write(cm.FLT_LOL, EARLY_INDEX << 16 | cm.reset_value("FLT_LOL") & 0xFFFF)
    stim.commit()
    early_passes(stim, rng, delay, EARLY_INDEX, gf.REPLAY_CTRL)
    early_passes(stim, rng, delay, EARLY_INDEX, gl.TR_LOOP_EN)
    stim.write(cm.FLT_LOL, cm.reset_value("FLT_LOL"))
    stim.commit()
    passes = EARLY_ROUNDS * len(EARLY_BEATS)

    # A complete pass after them
    data, sector = noseed_sector(rng, "after_early", 0.0, 0.40, gl.LOCK_PREAMBLE, gf.SWITCH_SYMBOL)
    tag = capture(stim, delay, sector, 0, gf.SWITCH_SYMBOL)
    judged_replay(stim, data, sector, tag, LOCKED_PASS)

    # A pass cut between its pairs, and its rerun
    data, sector = noseed_sector(rng, "cut_capture", 0.0, -0.30, gl.LOCK_PREAMBLE,
                                 gf.SWITCH_SYMBOL)
    tag = capture(stim, delay, sector, 0, gf.SWITCH_SYMBOL)
    live_data, live_sector = noseed_sector(rng, "cut_live", 0.0, 0.0, gl.LOCK_PREAMBLE,
                                           gf.SWITCH_SYMBOL)
    live_tag = stim.take_tag()
    stim.note(f"cut_live: a live gate that pre-empts the pass of tag {tag} near beat {CUT_BEAT}, "
              f"tag {live_tag}")
    stim.write(cm.TR_CTRL, gf.REPLAY_CTRL)
    stim.write(gr.top.SYNC_PATTERN, gs.MARK)
    stim.commit()
    stim.add("XWCLR")
    gr.expect_written(stim, live_data, live_tag, False, [0] * len(live_data))
    gr.expect_written(stim, data, tag, True, [0] * len(data))
    gr.command(stim, gr.REPLAY, tag)
    stim.add(f"WRPLSTART {passes + 2:x} 1000", 100)

    # The cut pass has passed the tentative detector by now, so only the rerun is judged.
    stim.wait(CUT_BEAT - gr.LEAD - GATE_DELAY)
    stim.add("XRPLLOCK")
    stim.add(f"I {gr.LEAD:x}", gr.LEAD)
    gl.emit_sector(stim, live_sector, delay)
    stim.add(f"I {gr.CLOSED_IDLE:x}", gr.CLOSED_IDLE)
    cut = tag | cm.SECT_REPLAY | cm.SECT_RETIMED | cm.SECT_ABORT
    stim.poll(gr.top.SECT_STATUS, cut, 0xFF | cm.SECT_REPLAY | cm.SECT_ABORT)
    stim.read(gr.top.SECT_STATUS, cut, gf.STATUS_FIELDS)
    stim.read(gr.top.SECT_BYTES, 0)
    stim.add("WXW 16000", 16000)
    stim.add("XWCHK 0 0 0")
    stim.add("XRPLLOCKCHK")
    stim.poll(gr.top.SECT_STATUS, tag | cm.SECT_REPLAY, 0xFF | cm.SECT_REPLAY | cm.SECT_ABORT)
    stim.read(gr.top.SECT_STATUS, LOCKED_PASS | tag, gf.STATUS_FIELDS)
    stim.read(gr.top.SECT_BYTES, len(data))
    stim.read(gr.top.CNT_REPLAY, passes + 2)
    gr.buffer_is(stim, gr.HELD, tag)
    stim.add(f"XLIVE {passes + 2:x}")


TESTS = {
    "retimed_noseed_short_preamble": test_retimed_noseed_short_preamble,
    "retimed_noseed_freeze": test_retimed_noseed_freeze,
    "retimed_spare_fallback": test_retimed_spare_fallback,
    "retimed_noseed_ends_early": test_retimed_noseed_ends_early,
    "retimed_noseed_sweep": test_retimed_noseed_sweep,
    "live_zps_loop_off": test_live_zps_loop_off,
}


def register(space):
    """Add the retimed estimate and live zero-phase-start tests to gen_top's table."""
    space["TESTS"].update(TESTS)
