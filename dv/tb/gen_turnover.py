import types

import numpy as np

import channel as ch
import crb_model as cm
from crb_model import (
    ADAPT_START, ALT_EQ_ADAPT_MASK, ALT_EQ_LMS, ALT_FE_AGC, ALT_FE_BLW, ALT_TR_MODE, BUF_CMD,
    BUF_ERR, BUF_STATUS, CAPT_TAIL, CNT_CMD_ERR, CNT_REPLAY, CNT_SECTORS, CTRL, EQ_ADAPT_MASK,
    EQ_LMS, FE_AGC, FE_BLW, FLT_AUTOLOCK, FLT_SAT, RB_BASELINE, RB_COEF0, RB_FREQ, RB_GAIN,
    RB_PHASE, TR_CTRL, TR_FREQ, TR_GAIN_TRK, TR_SWITCH,
)
import gen_fest as gf
import gen_loops as gl
import gen_retry as gr
import gen_slip as gs
import gen_trv as gt

# gen_top's namespace, filled by register()
top = types.SimpleNamespace()

RESPONSE = (1.0, 0.4, -0.1)
SCALE = 16.0  # codes for a response of 1.0
MIN_GAP_LOW = 7  # gate-low clocks between two sectors at the minimum gap
IDLE = 150  # clocks between cases, past every status and tail
PHASE_MASK = (1 << 23) - 1
FREQ_MASK = (1 << 20) - 1
GAIN_MASK = 0x3FF
BASELINE_MASK = 0x3FF
COEF_MASK = 0x3FF
RESET_TABLE = (0, 0, 0, 102, 0, 0, 0, 0, 0, 0)
CAPTURE_EN = 0x1
AUTO_RELEASE = 0x4
LOCK = 1
REPLAY = 2
RELEASE = 3
HELD = 2
LOCKED = 3
ERR_TAG = 0x1
STATE_AND_TAG = 0xFF07


# HELPERS
def scaled_sector(rng, data, preamble, noise=0.0, pad=24):
    """A sector through {16, 6.4, -1.6} codes with Gaussian noise in codes."""
    bits, mark_end = ch.sector_layout(np.asarray(data, dtype=np.uint8), preamble, 0xDDE14975, 32, pad)
    total = -(-len(bits) // cm.LANES) * cm.LANES
    bits = np.concatenate((bits, np.resize(np.array(ch.PREAMBLE_UNIT, dtype=np.uint8), total - len(bits))))
    return bits_sector(rng, bits, noise, data=data, mark_end=mark_end)


def bits_sector(rng, bits, noise=0.0, data=None, mark_end=-1):
    history = np.resize(np.array(ch.PREAMBLE_UNIT, dtype=np.uint8), 8)
    signal = ch.response_output(bits, RESPONSE, history) * SCALE
    if noise:
        signal = signal + rng.normal(0.0, noise, size=signal.shape)
    codes = np.clip(np.floor(signal + 0.5), ch.ADC_MIN, ch.ADC_MAX).astype(np.int64)
    data = np.zeros(0, dtype=np.uint8) if data is None else np.asarray(data, dtype=np.uint8)
    return top.Sector(data, bits, codes.reshape(-1, cm.LANES), mark_end, check_data=False)


def random_beats(rng, beats):
    return bits_sector(rng, rng.integers(0, 2, size=cm.LANES * beats).astype(np.uint8))


def timed_read(stim, rise, offset, addr, value, mask, mode=0):
    stim.add(f"RAT {rise} {offset} {addr:03x} {value & 0xFFFFFFFF:08x} {mask:08x} {mode}", 4)


# TIMING LOOP RESTART
TR_FREQ_VALUE = 0x123
# Clocks after c0 of the second sector, all before its first tracking error
# is used, and which register each reads first.
RESTART_READS = (
    (range(2, 27, 3), RB_FREQ),
    (range(1, 26, 3), RB_PHASE),
)


def test_tr_restart_next(stim, rng):
    """Two live sectors at the minimum gap with the timing loop tracking from symbol 0.

    The first sector's last tracking errors are still in flight when the
    second starts, and errors formed from its c0 on are the second sector's.
    From c0 + 1 F must be TR_FREQ and A must add exactly TR_FREQ per clock
    until the second sector's own first tracking error is used, which with
    ZPS_EN clear is formed no earlier than c0 + 30. Every other pair keeps
    A at c0 + 1, so a step of the first sector in that clock shows too.
    """
    stim.quiet_faults()
    stim.write(FLT_SAT, 0)
    stim.write(TR_CTRL, 1)
    stim.write(TR_SWITCH, 0)
    stim.write(TR_GAIN_TRK, 0x0A05)
    stim.write(TR_FREQ, TR_FREQ_VALUE)
    top.set_bytes(stim, 60)
    rises = 0
    for pair in range(4):
        stim.note(f"pair {pair}: 60-byte sectors with a 40-symbol preamble, 6 codes of noise")
        first = scaled_sector(rng, top.random_data(rng, 60), 40, noise=6.0)
        second = scaled_sector(rng, top.random_data(rng, 60), 40, noise=6.0)
        stim.segment([first, ("low", MIN_GAP_LOW), second], tail=IDLE)
        rises += 2
        phase_kept = False
        offsets, first_read = RESTART_READS[pair % 2]
        for k, offset in enumerate(offsets):
            if (k % 2 == 0) == (first_read == RB_FREQ):
                timed_read(stim, rises, offset, RB_FREQ, TR_FREQ_VALUE, FREQ_MASK)
            elif not phase_kept:
                timed_read(stim, rises, offset, RB_PHASE, 0, PHASE_MASK, mode=2)
                phase_kept = True
            else:
                timed_read(stim, rises, offset, RB_PHASE, 6 * TR_FREQ_VALUE, PHASE_MASK, mode=1)
        stim.wait_sectors()
        stim.wait(IDLE)


# FRONT-END AND LMS LOOPS AFTER A SHORT SECTOR
NEXT_BEATS = 24
# Timed reads of the next sector, as clock after c0 and state. A beat that
# enters the front end from c0 - 2 to c0 + 12 must see the restarted gain
# and baseline, and the LMS accumulators hold the table up to the update of
# the sector's own first error beat at the end of c0 + 11.
OWNER_READS = (
    ((4, "coef"), (7, "gain"), (10, "baseline")),
    ((4, "coef"), (7, "baseline"), (10, "gain")),
    ((4, "gain"), (7, "coef"), (10, "baseline")),
    ((4, "baseline"), (7, "coef"), (10, "gain")),
)
LMS_TAPS = (0, 1, 2, 4, 5, 6, 7, 8, 9)  # every tap of EQ_ADAPT_MASK 0x3F7


def owner_settings(stim):
    stim.quiet_faults()
    stim.write(FE_AGC, 0x106)
    stim.write(FE_BLW, 0x106)
    stim.write(EQ_LMS, 0x16)
    stim.write(EQ_ADAPT_MASK, 0x3F7)
    stim.write(ADAPT_START, 0)
    stim.commit()


def restart_reads(stim, rng, rise, case):
    """Timed reads of the next sector's restarted loop states."""
    gain = cm.reset_value("FE_GAIN")
    for offset, what in OWNER_READS[case % len(OWNER_READS)]:
        if what == "gain":
            timed_read(stim, rise, offset, RB_GAIN, gain, GAIN_MASK)
        elif what == "baseline":
            timed_read(stim, rise, offset, RB_BASELINE, 0, BASELINE_MASK)
        else:
            tap = LMS_TAPS[int(rng.integers(0, len(LMS_TAPS)))]
            timed_read(stim, rise, offset, RB_COEF0 + 4 * tap, RESET_TABLE[tap], COEF_MASK)


def test_loop_owner_short(stim, rng):
    """Live sectors of 1 to 4 beats, each followed at the minimum gap by a longer one.

    The gain, baseline and LMS loops adapt from symbol 0. The short
    sector's error beats all arrive after the next sector has started, so
    they are dropped, and the next sector starts from FE_GAIN, a zero
    baseline and the reset table, which timed reads check before its own
    first error can reach them.
    """
    owner_settings(stim)
    rises = 0
    for case in range(24):
        short_beats = 1 + case % 4
        stim.note(f"case {case}: {short_beats}-beat sector, then {NEXT_BEATS} beats at the minimum gap")
        stim.segment([random_beats(rng, short_beats), ("low", MIN_GAP_LOW),
                      random_beats(rng, NEXT_BEATS)], tail=IDLE)
        rises += 2
        restart_reads(stim, rng, rises, case)
        stim.wait_sectors()
        stim.wait(IDLE)


# Clocks from frc_pass_start to the first gate-high sample of the pre-empting sector
PREEMPT_CUTS = (5, 6, 8, 11, 14, 17, 20, 23, 25)
CAPTURED_BEATS = 100
LIVE_BEATS = 40


def emit_raw(stim, codes, gate):
    for row in codes:
        stim.add(f"B {gate:x} {cm.adc_word(row):012x}", 1)


def test_loop_owner_preempt(stim, rng):
    """Retimed passes with every adaptive loop on, pre-empted within their first beats.

    The pass ends with its zero-code close or a few beats, and the live
    sector starts late at the end of the gap. The pass's error beats arrive
    after that start and are dropped, so the live sector's gain, baseline
    and LMS states start from FE_GAIN, zero and the reset table. Its c0 is
    taken where its first beat leaves the front end, because a late start
    is not set by the gate.
    """
    owner_settings(stim)
    stim.write(ALT_FE_AGC, 0x106)
    stim.write(ALT_FE_BLW, 0x106)
    stim.write(ALT_EQ_LMS, 0x16)
    stim.write(ALT_EQ_ADAPT_MASK, 0x3F7)
    stim.write(ALT_TR_MODE, cm.TR_MODE_RETIMED)
    stim.write(FLT_AUTOLOCK, 0)
    stim.write(CTRL, CAPTURE_EN | AUTO_RELEASE)
    stim.commit()
    passes = 0
    lives = 0
    for case, cut in enumerate(PREEMPT_CUTS):
        tag = stim.next_tag
        stim.note(f"case {case}: capture of {CAPTURED_BEATS} beats, its retimed pass cut by a live "
                  f"gate {cut} clocks after the pass starts")
        stim.add(f"I {IDLE:x}", IDLE)
        emit_raw(stim, random_beats(rng, CAPTURED_BEATS).codes, 1)
        stim.add(f"I {IDLE:x}", IDLE)
        stim.counts["sectors"] += 1
        lives += 1
        stim.next_tag = (tag + 1) % cm.TAG_MOD
        stim.poll(CNT_SECTORS, stim.counts["sectors"], 0xFFFFFFFF, 2000)
        buffer_is(stim, HELD, tag)
        stim.add("WQ", 1)
        stim.write(BUF_CMD, REPLAY | tag << 8)
        passes += 1
        stim.add(f"WPS {passes} {cut}", cut)
        emit_raw(stim, random_beats(rng, LIVE_BEATS).codes, 1)
        stim.add(f"I {IDLE:x}", IDLE)
        lives += 1
        stim.next_tag = (stim.next_tag + 1) % cm.TAG_MOD
        restart_reads(stim, rng, -lives, case)
        passes += 1
        stim.counts["sectors"] += 3
        stim.poll(CNT_SECTORS, stim.counts["sectors"], 0xFFFFFFFF, 4000)
        stim.poll(CNT_REPLAY, case + 1, 0xFFFFFFFF, 2000)
        buffer_is(stim, HELD, tag)
        stim.wait(IDLE)


# TAIL OF A HELD SECTOR
TAIL_BEATS = 31
HELD_BEATS = 12
WORD_BEATS = 5
BUFFER_WORDS = 1024
FILL_BEATS = 5110  # fits the buffer from slot 0
LOCK_AT = 5087  # beat of the filling capture that enters the front end as the LOCK arrives


def buffer_is(stim, state, tag, pending=False):
    value = state | (cm.BUF_PENDING if pending else 0) | tag << 8
    stim.read(BUF_STATUS, value, STATE_AND_TAG | cm.BUF_PENDING)


def tail_settings(stim):
    stim.quiet_faults()
    stim.write(FLT_AUTOLOCK, 0)
    stim.write(ALT_TR_MODE, cm.TR_MODE_HELD)
    stim.write(CTRL, CAPTURE_EN)
    stim.write(CAPT_TAIL, TAIL_BEATS)
    top.set_bytes(stim, 6)
    stim.read(CAPT_TAIL, TAIL_BEATS, 0x1F)


def reach_control(stim, rng, rises, early):
    """A alone with its whole tail, then the filling capture and a LOCK of A.

    The LOCK is accepted when it arrives 12 beats before the filling capture
    reaches A's first word (beat 5,075) and rejected with BUF_ERR.TAG at
    LOCK_AT, which bounds the reach that the discard cases rely on.
    """
    lock_at = 5063 if early else LOCK_AT
    stim.reset()
    tail_settings(stim)
    held_tag = stim.next_tag
    stim.note(f"A of {HELD_BEATS} beats alone, capture of {FILL_BEATS} beats, LOCK of A with its "
              f"beat {lock_at}")
    stim.segment([random_beats(rng, HELD_BEATS)], tail=IDLE)
    rises += 1
    stim.wait_sectors()
    buffer_is(stim, HELD, held_tag)
    fill_tag = stim.next_tag
    stim.segment([random_beats(rng, FILL_BEATS)], tail=IDLE)
    rises += 1
    stim.add(f"WAT {rises} {lock_at - 2}", 0)
    stim.write(BUF_CMD, LOCK | held_tag << 8)
    if early:
        stim.read(BUF_ERR, 0)
        buffer_is(stim, LOCKED, held_tag)
        stim.wait_sectors(40000)
        buffer_is(stim, LOCKED, held_tag)
    else:
        stim.read(BUF_ERR, ERR_TAG)
        stim.read(CNT_CMD_ERR, 1)
        stim.wait_sectors(40000)
        buffer_is(stim, HELD, fill_tag)
    stim.wait(IDLE)
    return rises


def test_tail_discard_held(stim, rng):
    """A LOCK or REPLAY of the held sector discards a short capture waiting in its tail.

    Sector A of 12 beats is captured from slot 0 of an empty buffer and
    held. Sector B of 1 to 3 beats starts at the minimum gap inside A's
    31-beat tail, is captured from there and waits for A's status, and A is
    then locked or replayed before that status is posted. A's tail must run to its end, so A and
    its tail take 43 beats, words 0 to 8 counted from A's first word, and
    the next capture starts in word 9. After A is released, a capture of
    5,110 beats from word 9 reaches A's first word with its beat 5,075, so
    a LOCK of A that arrives with its beat 5,087 is rejected with
    BUF_ERR.TAG. A tail cut at B's discard would leave that word unwritten
    and the LOCK accepted. Two cases of A alone bound that reach first.
    """
    words = -(-(HELD_BEATS + TAIL_BEATS) // WORD_BEATS)
    reach = WORD_BEATS * (BUFFER_WORDS - words)
    if not reach + WORD_BEATS <= LOCK_AT < reach + 2 * WORD_BEATS + 8 or LOCK_AT + 8 > FILL_BEATS:
        raise cm.ModelError("tail_discard_held: the LOCK does not fall after the reach")
    rises = 0
    for early in (True, False):
        rises = reach_control(stim, rng, rises, early)
    for short_beats, op in ((1, LOCK), (2, REPLAY), (3, LOCK), (1, REPLAY)):
        # Each case starts from reset, so A is captured from slot 0 of an empty buffer.
        stim.reset()
        tail_settings(stim)
        name = "LOCK" if op == LOCK else "REPLAY"
        held_tag = stim.next_tag
        stim.note(f"A of {HELD_BEATS} beats, B of {short_beats} at the minimum gap, {name} of A "
                  "while B waits")
        stim.segment([random_beats(rng, HELD_BEATS), ("low", MIN_GAP_LOW),
                      random_beats(rng, short_beats)], tail=IDLE)
        rises += 2
        stim.add(f"WAT {rises} {short_beats + 2}", 0)
        stim.write(BUF_CMD, op | held_tag << 8)
        stim.read(BUF_ERR, 0)
        buffer_is(stim, LOCKED, held_tag, pending=op == REPLAY)
        stim.wait_sectors()
        if op == REPLAY:
            stim.counts["sectors"] += 1
            stim.poll(CNT_REPLAY, 1, 0xFFFFFFFF, 4000)
            stim.poll(CNT_SECTORS, stim.counts["sectors"], 0xFFFFFFFF, 2000)
        buffer_is(stim, LOCKED, held_tag)
        stim.write(BUF_CMD, RELEASE)
        buffer_is(stim, HELD, held_tag)

        stim.note(f"capture of {FILL_BEATS} beats, LOCK of A with its beat {LOCK_AT}")
        fill_tag = stim.next_tag
        stim.segment([random_beats(rng, FILL_BEATS)], tail=IDLE)
        rises += 1
        stim.add(f"WAT {rises} {LOCK_AT - 2}", 0)
        stim.write(BUF_CMD, LOCK | held_tag << 8)
        stim.read(BUF_ERR, ERR_TAG)
        stim.read(CNT_CMD_ERR, 1)
        stim.write(BUF_ERR, 0xF)
        stim.wait_sectors(40000)
        buffer_is(stim, HELD, fill_tag)
        stim.wait(IDLE)


# PASS CUT AFTER THE SECOND PAIR
DRIFT_BYTES = 64
# Clocks from frc_pass_start to the first gate-high sample, disk ppm, start phase in UI
DRIFT_CUTS = (
    (55, -300.0, 0.20),
    (56, 300.0, -0.35),
    (57, -300.0, 0.40),
    (58, 300.0, 0.10),
    (59, -300.0, -0.15),
    (60, 300.0, 0.30),
    (57, 300.0, -0.45),
    (58, -300.0, 0.05),
)


def test_drift_cut_late(stim, rng):
    """Retimed passes without a seed cut by a live gate just after their estimate.

    The captures are taken with the live loop off at -300 and +300 ppm, so
    the passes estimate over 16 beats from the pairs at beats 17/18 and
    33/34. A live sector pre-empts each pass 55 to 60 clocks after
    frc_pass_start. The live sector and the rerun must each deliver every
    written byte with no erasure.
    """
    delay = gt.noseed_setup(stim, DRIFT_BYTES)
    passes = 0
    for index, (offset, ppm, phase) in enumerate(DRIFT_CUTS):
        data, sector = gt.noseed_sector(rng, f"drift_cut{index}_{int(ppm):+d}", ppm, phase,
                                        gl.LOCK_PREAMBLE, gf.SWITCH_SYMBOL, count=DRIFT_BYTES)
        tag = gt.capture(stim, delay, sector, 0, gf.SWITCH_SYMBOL)
        live_data, live_sector = gt.noseed_sector(rng, f"drift_live{index}", 0.0, 0.0,
                                                  gl.LOCK_PREAMBLE, gf.SWITCH_SYMBOL,
                                                  count=DRIFT_BYTES)
        live_tag = stim.take_tag()
        stim.note(f"drift_live{index}: a live gate {offset} clocks after the start of the pass "
                  f"of tag {tag}, tag {live_tag}")
        stim.write(cm.TR_CTRL, gf.REPLAY_CTRL)
        stim.write(gr.top.SYNC_PATTERN, gs.MARK)
        stim.commit()
        stim.add("WQ", 1)
        stim.add("XWCLR")
        gr.expect_written(stim, live_data, live_tag, False, [0] * DRIFT_BYTES)
        gr.expect_written(stim, data, tag, True, [0] * DRIFT_BYTES)
        gr.command(stim, gr.REPLAY, tag)
        passes += 1
        stim.add(f"WPS {passes} {offset}", offset)
        gl.emit_sector(stim, live_sector, delay)
        stim.add(f"I {gr.CLOSED_IDLE:x}", gr.CLOSED_IDLE)
        cut = tag | cm.SECT_REPLAY | cm.SECT_RETIMED | cm.SECT_ABORT
        stim.poll(gr.top.SECT_STATUS, cut, 0xFF | cm.SECT_REPLAY | cm.SECT_ABORT)
        stim.read(gr.top.SECT_BYTES, 0)
        passes += 1
        stim.add("WXW 8000", 8000)
        stim.add("XWCHK 0 0 0")
        done = tag | cm.SECT_REPLAY | cm.SECT_RETIMED | gl.SECT_SYNC_FOUND
        stim.poll(gr.top.SECT_STATUS, tag | cm.SECT_REPLAY, 0xFF | cm.SECT_REPLAY | cm.SECT_ABORT)
        stim.read(gr.top.SECT_STATUS, done,
                  0xFF | cm.SECT_REPLAY | cm.SECT_RETIMED | cm.SECT_ABORT | gl.SECT_SYNC_FOUND
                  | gr.top.SECT_SYNC_MISS | gr.top.SECT_SHORT)
        stim.read(gr.top.SECT_BYTES, DRIFT_BYTES)
        gr.buffer_is(stim, gr.HELD, tag)
        stim.wait(200)


TESTS = {
    "tr_restart_next": test_tr_restart_next,
    "loop_owner_short": test_loop_owner_short,
    "loop_owner_preempt": test_loop_owner_preempt,
    "tail_discard_held": test_tail_discard_held,
    "drift_cut_late": test_drift_cut_late,
}


def register(space):
    """Add the sector turnover tests to gen_top's table."""
    for name, value in space.items():
        setattr(top, name, value)
    space["TESTS"].update(TESTS)
