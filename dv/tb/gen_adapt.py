import dataclasses
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import crb_model as cm  # noqa: E402
from crb_model import (  # noqa: E402
    ADAPT_START, ALT_EQ_ADAPT_MASK, ALT_EQ_LMS, ALT_FE_AGC, ALT_FE_BLW, EQ_ADAPT_MASK, FLT_HOLDOFF,
    FLT_MASK, QUIET_FAULTS,
)
import gen_loops as gl  # noqa: E402
import gen_retry as retry  # noqa: E402

# REGISTERS
ADAPT_START_RESET = cm.reset_value("ADAPT_START")
ADAPT_START_BITS = 0x7FF
ADAPT_MASK_RESET = cm.reset_value("EQ_ADAPT_MASK")  # main tap 3 held
ADAPT_MASK_ALL = 0x3FF
SOURCE_LAST = 1 << 5  # EQ_LMS, coefficients from the last adapted values
LOOP_READBACKS = [cm.RB_GAIN, cm.RB_BASELINE] + [cm.RB_COEF0 + 4 * k for k in range(10)]
SECT_FAULT = 1 << 13
SECT_SATURATION = 1 << 16


def centroid(coef):
    weights = np.abs(np.array(coef, dtype=float))
    return float(np.sum(np.arange(len(coef)) * weights) / np.sum(weights))


def start_values(stim, coef, gain):
    """Readbacks at the values a sector starts from: the programmed gain, no
    baseline and the table."""
    stim.read(cm.RB_GAIN, gain, 0x3FF)
    stim.read(cm.RB_BASELINE, 0, 0x3FF)
    for tap, value in enumerate(coef):
        stim.read(cm.RB_COEF0 + 4 * tap, value & 0x3FF, 0x3FF)


def snapshot(stim, addresses, check):
    for addr in addresses:
        stim.add(f"{check} {addr:03x}", 4)


def at_beat(stim, beat):
    stim.add(f"WB {beat:x} 4000", 0)


# ADAPTATION START
START_BYTES = 512
START_SYMBOL = 2000  # beat 250, inside the data field
SHORT_BYTES = 128  # 1,592 symbols, below the largest start
START_GAIN = 0x110  # 6 % high, so the gain loop has somewhere to go


def detuned_table():
    table, _ = gl.equalizer()
    detuned = list(table)
    detuned[2] += 10
    detuned[7] -= 10
    return detuned


def test_adapt_start(g, stim, rng):
    """ADAPT_START register, and no gain, baseline or LMS update from an
    error beat whose first symbol is below it. The channel has a gain error,
    an offset and a detuned table, so every loop moves once it may. Timing
    is not held by the start."""
    stim.note("reset value, writable bits and byte strobes")
    stim.read(ADAPT_START, ADAPT_START_RESET)
    stim.write(ADAPT_START, gl.ALL)
    stim.read(ADAPT_START, ADAPT_START_BITS)
    held = 0
    stim.write(ADAPT_START, 0)
    for strb, value in ((0x1, 0xA5A5A5A5), (0x2, 0x5A5A5A5A), (0x3, 0x3C3C3C3C), (0xC, gl.ALL),
                        (0x0, gl.ALL)):
        stim.write(ADAPT_START, value, strb)
        held = g["merge_bytes"](held, value, strb) & ADAPT_START_BITS
        stim.read(ADAPT_START, held)
    stim.write(ADAPT_START, ADAPT_START_RESET)

    coef = detuned_table()
    delay = gl.program_loops(g, stim, coef=coef, lms=True, agc=True, blw=True,
                             data_bytes=START_BYTES)
    stim.write(cm.FE_GAIN, START_GAIN)
    stim.write(ADAPT_START, START_SYMBOL)
    stim.commit()
    first_beat = -(-START_SYMBOL // cm.LANES)

    stim.note(f"ADAPT_START {START_SYMBOL}: readbacks hold until beat {first_beat}, then move")
    channel = gl.Channel(phase=0.25, ppm=150.0, offset=1.0, seed=int(rng.integers(1, 1 << 30)))
    sector = gl.loop_sector(rng, "start_2000", g["random_data"](rng, START_BYTES), channel)
    gl.play(stim, [sector], delay, loose=True)
    at_beat(stim, 16)
    start_values(stim, coef, START_GAIN)
    snapshot(stim, LOOP_READBACKS + [cm.RB_FREQ], "RS")

    # A new start written and committed with the gate high waits for the
    # drained clock, and the sector in flight keeps its own.
    stim.write(ADAPT_START, 0)
    stim.write(g["COMMIT"], 1)
    stim.read(g["COMMIT"], 1)
    stim.read(ADAPT_START, 0)
    at_beat(stim, first_beat - 80)
    snapshot(stim, LOOP_READBACKS, "RSAME")
    stim.add(f"RDIFF {cm.RB_FREQ:03x}", 4)
    at_beat(stim, first_beat + 200)
    stim.add(f"RDIFF {cm.RB_GAIN:03x}", 4)
    stim.add(f"RDIFF {cm.RB_BASELINE:03x}", 4)
    stim.add(f"XRDIFFANY {cm.RB_COEF0:03x} a", 40)
    gl.wait_loop_sectors(stim)
    stim.poll(g["COMMIT"], 0, 1)
    gl.check_loop_status(stim)
    stim.check_irq()

    stim.note("the committed start of 0 adapts from the first beats")
    sector = gl.loop_sector(rng, "start_0", g["random_data"](rng, START_BYTES), channel)
    gl.play(stim, [sector], delay, loose=True)
    at_beat(stim, 2)
    stim.add(f"RS {cm.RB_GAIN:03x}", 4)
    at_beat(stim, 100)
    stim.add(f"RDIFF {cm.RB_GAIN:03x}", 4)
    gl.wait_loop_sectors(stim)
    gl.check_loop_status(stim)
    stim.check_irq()

    stim.note(f"ADAPT_START {ADAPT_START_BITS} past the end of a {SHORT_BYTES}-byte sector")
    stim.write(ADAPT_START, ADAPT_START_BITS)
    stim.write(cm.SECTOR_BYTES, SHORT_BYTES)
    stim.commit()
    sector = gl.loop_sector(rng, "start_past_end", g["random_data"](rng, SHORT_BYTES), channel)
    if len(sector.bits) > ADAPT_START_BITS:
        raise cm.ModelError("adapt_start: the short sector reaches the start")
    gl.play(stim, [sector], delay, loose=True)
    at_beat(stim, sector.beats - 60)
    start_values(stim, coef, START_GAIN)
    gl.wait_loop_sectors(stim)
    gl.check_loop_status(stim)
    start_values(stim, coef, START_GAIN)
    stim.check_irq()

    # The replay pass runs its loops on the alternate settings, and the
    # start has no alternate copy.
    stim.note(f"a held replay pass holds its loops until symbol {START_SYMBOL} too")
    stim.write(ADAPT_START, START_SYMBOL)
    stim.write(cm.SECTOR_BYTES, START_BYTES)
    stim.write(cm.ALT_FLT_TA, retry.QUIET[cm.ALT_FLT_TA])
    stim.write(cm.ALT_TR_MODE, cm.TR_MODE_HELD)
    stim.write(cm.ALT_FE_GAIN, START_GAIN)
    stim.write(ALT_FE_AGC, 0x8 | gl.LOOP_ENABLE)
    stim.write(ALT_FE_BLW, 0x8 | gl.LOOP_ENABLE)
    stim.write(ALT_EQ_LMS, 0x8 | gl.LMS_ENABLE)
    stim.write(ALT_EQ_ADAPT_MASK, gl.MAIN_TAPS_OUT)
    stim.commit()
    data = g["random_data"](rng, START_BYTES)
    sector = gl.loop_sector(rng, "start_replayed", data, channel)
    gl.play(stim, [sector], delay, loose=True)
    gl.wait_loop_sectors(stim)
    gl.check_loop_status(stim)
    tag, _ = stim.loop_last
    stim.add("XWCLR")
    retry.expect_written(stim, data, tag, True)
    retry.command(stim, retry.REPLAY, tag)
    stim.add("WRPLSTART 1 4000", 400)
    stim.wait(40)
    snapshot(stim, LOOP_READBACKS, "RS")
    stim.wait(60)
    start_values(stim, coef, START_GAIN)
    stim.wait(150)
    stim.add(f"RDIFF {cm.RB_GAIN:03x}", 4)
    stim.add(f"RDIFF {cm.RB_BASELINE:03x}", 4)
    stim.add(f"XRDIFFANY {cm.RB_COEF0:03x} a", 40)
    stim.add("WXW 8000", 8000)
    stim.add("XWCHK 0 0 0")
    stim.counts["sectors"] += 1
    stim.poll(g["CNT_SECTORS"], stim.counts["sectors"], gl.ALL, 2000)
    stim.read(g["CNT_REPLAY"], 1)
    stim.irq |= gl.IRQ_SECTOR_DONE | retry.IRQ_REPLAY_DONE
    stim.check_irq()


# EQUALIZER DELAY OVER THE LONGEST SECTOR
LONG_BYTES = 4864
CENTROID_LIMIT = 0.25  # taps
PHASE_FROM = 256  # symbol
PHASE_LIMIT = 0.1  # UI
CENTROID_BEATS = (1000, 2000, 3000, 4000)
JUDGED_CASES = ((200.0, 0.25), (-200.0, -0.25), (200.0, 0.5), (200.0, -0.5), (-200.0, 0.5),
                (-200.0, -0.5))  # ppm, start phase in UI
REPORTED_CASES = ((200.0, 0.25), (-200.0, -0.25))
DELAY_LMS = 0x18  # step 8, enabled


def delay_sector(g, stim, rng, delay, name, ppm, phase, reference, check):
    channel = gl.Channel(phase=phase, ppm=ppm, seed=int(rng.integers(1, 1 << 30)))
    data = g["random_data"](rng, LONG_BYTES)
    sector = gl.loop_sector(rng, name, data, channel)
    if check:
        gl.play(stim, [sector], delay)
    else:
        tag = stim.take_tag()
        stim.counts["sectors"] += 1
        stim.irq |= gl.IRQ_SECTOR_DONE
        stim.loop_last = (tag, LONG_BYTES)
        stim.add("XWCLR")
        retry.expect_written(stim, data, tag, False)
        retry.play_closed(stim, sector, delay)
    for beat in CENTROID_BEATS:
        at_beat(stim, beat)
        stim.add(f"ACENT {reference:.6f} {CENTROID_LIMIT} {int(check)}", 40)
    if not check:
        stim.add("WXW 12000", 12000)
        stim.add(f"XWCHK {gl.ALL:x} {gl.ALL:x} 0")
    gl.wait_loop_sectors(stim, timeout=12000)
    gl.check_loop_status(stim)
    stim.check_irq()
    stim.add(f"ACENT {reference:.6f} {CENTROID_LIMIT} {int(check)}", 40)
    stim.add(f"APHASE {PHASE_FROM} {PHASE_LIMIT} {int(check)}")


def test_eq_delay_long(g, stim, rng):
    """Equalizer delay bound over the longest sector at +200 and -200 ppm on
    the loop channel at its nominal SNR, with the reset adapt mask and
    EQ_LMS 0x18, from start phases of +-0.25 and +-0.5 UI: the centroid of
    the coefficient magnitudes, read during and after the sector, stays
    within 0.25 tap of the table's, the sampling phase stays within 0.1 UI
    of its settled value from symbol 256 to the end of the sector (the lock
    rule), and the data are delivered. Two of the sectors with every tap
    adapting follow, reported and not judged.

    The reset table (102 at tap 3) cannot equalize this channel, so the
    sectors start from the loop channel's table and its centroid is the
    reference."""
    stim.note("reset adapt masks")
    stim.read(EQ_ADAPT_MASK, ADAPT_MASK_RESET)
    stim.read(ALT_EQ_ADAPT_MASK, ADAPT_MASK_RESET)
    table, _ = gl.equalizer()
    reference = centroid(table)
    delay = gl.program_loops(g, stim, lms=True, data_bytes=LONG_BYTES)
    stim.read(cm.EQ_LMS, DELAY_LMS)
    for mask, check, cases in ((ADAPT_MASK_RESET, True, JUDGED_CASES),
                               (ADAPT_MASK_ALL, False, REPORTED_CASES)):
        stim.write(EQ_ADAPT_MASK, mask)
        stim.commit()
        for ppm, phase in cases:
            name = (f"delay_{mask:03x}_{'p' if ppm > 0 else 'm'}200_"
                    f"{'p' if phase > 0 else 'm'}{round(abs(phase) * 100):03d}")
            stim.note(f"{name}: EQ_ADAPT_MASK 0x{mask:03x}, {ppm:+.0f} ppm, "
                      f"{'judged' if check else 'reported only'}, table centroid {reference:.3f}")
            delay_sector(g, stim, rng, delay, name, ppm, phase, reference, check)


# LMS SOURCE AFTER RESET AND AFTER A COMMITTED TABLE
SHAPED_TABLE = (3, -5, 8, 98, -7, 4, -2, 1, -1, 2)  # decodes the main-path channel
RELOAD_BYTES = 512
RELOAD_READ_BEAT = 16  # well before ADAPT_START


def read_coef(stim, coef):
    for tap, value in enumerate(coef):
        stim.read(gl.RB_COEF0 + 4 * tap, value & 0x3FF, 0x3FF)


def test_lms_source_reset(g, stim, rng):
    """With EQ_LMS [5] set after a reset, the first sector starts from the
    reset table, or from the table committed before it: it delivers the
    model's data and RB_COEF reads that table, with the LMS loop disabled and
    then enabled with an empty adapt mask. With adaptation running, the first
    sector after a committed table starts from it, and the next sectors go
    on from the adapted values, after no commit and after a commit that
    leaves the table unwritten."""
    cases = ((cm.reset_value("EQ_LMS") | SOURCE_LAST, None),
             (cm.reset_value("EQ_LMS") | SOURCE_LAST | gl.LMS_ENABLE, 0))
    for lms, mask in cases:
        for committed in (False, True):
            stim.reset()
            stim.note(f"after reset: EQ_LMS 0x{lms:02x}, adapt mask "
                      f"{'at reset' if mask is None else hex(mask)}, "
                      f"{'another table committed' if committed else 'reset table'}")
            for addr, value in QUIET_FAULTS:
                stim.write(addr, value)
            stim.write(cm.EQ_LMS, lms)
            if mask is not None:
                stim.write(EQ_ADAPT_MASK, mask)
            if committed:
                for tap, value in enumerate(SHAPED_TABLE):
                    stim.write(g["EQ_COEF0"] + 4 * tap, value & 0x3FF)
            g["set_bytes"](stim, 200)
            table = stim.active.eq_coef

            # The coefficients are read before the decoder wait, so a sector
            # that misses its mark still shows what it ran with.
            for _ in range(2):
                stim.segment([g["make_sector"](rng, g["random_data"](rng, 200))])
                stim.wait(300)
                read_coef(stim, table)
                stim.wait_sectors(2000)
                stim.check_status()
                stim.check_irq()

    stim.reset()
    coef = detuned_table()
    delay = gl.program_loops(g, stim, coef=coef, lms=True, data_bytes=RELOAD_BYTES,
                             adapt_start=START_SYMBOL)
    stim.write(cm.EQ_LMS, cm.reset_value("EQ_LMS") | gl.LMS_ENABLE | SOURCE_LAST)
    stim.commit()
    coef_readbacks = LOOP_READBACKS[2:]
    seed = int(rng.integers(1, 1 << 30))
    for index, note in enumerate((
            "first sector after the committed table starts from it",
            "no commit: the next sector starts from the adapted values",
            "a commit without a table write keeps the adapted values")):
        stim.note(f"adapting, EQ_LMS [5] set: {note}")
        if index == 2:
            stim.write(cm.FE_GAIN, cm.reset_value("FE_GAIN"))
            stim.commit()
        channel = gl.Channel(phase=0.25, ppm=150.0, seed=seed + index)
        sector = gl.loop_sector(rng, f"reload_{index}", g["random_data"](rng, RELOAD_BYTES),
                                channel)
        gl.play(stim, [sector], delay, loose=True)
        at_beat(stim, RELOAD_READ_BEAT)
        if index == 0:
            read_coef(stim, coef)
            snapshot(stim, coef_readbacks, "RS")
        else:
            snapshot(stim, coef_readbacks, "RSAME")
        gl.wait_loop_sectors(stim)
        gl.check_loop_status(stim)
        stim.check_irq()

        # Each sector must move the coefficients, or the next start could
        # not tell the adapted values from the table.
        stim.add(f"XRDIFFANY {cm.RB_COEF0:03x} a", 40)
        snapshot(stim, coef_readbacks, "RS")


# LMS SOURCE OF A REPLAY PASS AFTER A COMMITTED TABLE
SECOND_TABLE = (0, 2, -6, 100, 5, -3, 1, 0, 0, -1)  # decodes the main-path channel


def test_lms_source_replay(g, stim, rng):
    """With EQ_LMS [5] and ALT_EQ_LMS [5] set and the LMS loop disabled, a
    table committed while a replay is pending is applied first and the pass
    starts from it. A table committed while a pass runs waits for the pass,
    which keeps its coefficients, and the next live sector starts from it.
    Each sector and pass delivers the model's data."""
    source = cm.reset_value("EQ_LMS") | SOURCE_LAST
    stim.write(cm.EQ_LMS, source)
    stim.write(ALT_EQ_LMS, source)
    retry.setup(stim, 300)

    stim.note("a table committed while a replay waits for the capture to drain")
    first = retry.sector(stim, rng, 300)
    [(captured, codes)] = retry.live(stim, first)
    stim.wait(60)
    retry.command(stim, retry.REPLAY, captured.tag)
    for tap, value in enumerate(SHAPED_TABLE):
        stim.write(g["EQ_COEF0"] + 4 * tap, value & 0x3FF)
    stim.write(g["COMMIT"], 1)
    stim.read(g["COMMIT"], 1)
    stim.active = dataclasses.replace(stim.shadow)
    retry.replay_pass(stim, codes, captured.tag, first.data)
    retry.wait_replays(stim)
    stim.add("XCOMMIT")
    read_coef(stim, SHAPED_TABLE)
    retry.buffer_is(stim, retry.LOCKED, captured.tag)
    retry.check_all(stim)

    stim.note("a table committed while the pass runs waits for the next live sector")
    retry.replay_pass(stim, codes, captured.tag, first.data)
    retry.command(stim, retry.REPLAY, captured.tag)
    stim.add("WRPL 4000", 200)
    for tap, value in enumerate(SECOND_TABLE):
        stim.write(g["EQ_COEF0"] + 4 * tap, value & 0x3FF)
    stim.write(g["COMMIT"], 1)
    pending = 0x1 | retry.STATUS_REPLAYING
    stim.read(g["STATUS"], pending, pending)
    read_coef(stim, SHAPED_TABLE)
    retry.wait_replays(stim)
    stim.poll(g["COMMIT"], 0, 1)
    stim.active = dataclasses.replace(stim.shadow)
    read_coef(stim, SHAPED_TABLE)
    retry.check_all(stim)
    retry.command(stim, retry.RELEASE, captured.tag)
    second = retry.sector(stim, rng, 300)
    retry.live(stim, second)
    stim.wait_sectors()
    read_coef(stim, SECOND_TABLE)
    retry.check_all(stim)


# FREEZE ALIGNMENT
FREEZE_BYTES = 768
SATURATION = 0x0101  # one full-scale code in one-beat windows
OVERDRIVE = 6.0
OVERDRIVE_FIRST = 150  # beats
OVERDRIVE_LAST = 268
READ_LAG = 24  # beats from an error beat to a safe readback
MOVE_LAG = 200
BUMP_LAG = 40  # beats from the release to a baseline bump
BUMP = 5.0  # codes, decays below the head model's floor in about 88 beats
BUMP_READ = 30  # beats into the bump
SAT_MASK = 0x1E1F1F1F  # reset, every loop frozen on saturation
SAT_MASK_GAIN_FREE = 0x1E1F1F1B  # the same without the gain freeze
RELEASE_LIMIT = 4  # gain LSB


def overdrive_sector(g, rng, name, bump_beat=None):
    """A sector overdriven on known beats, flagged by saturation on those
    beats and the one after (the window before it ended with a full-scale
    code)."""
    events = [(gl.EVENT_GAIN, cm.LANES * OVERDRIVE_FIRST,
               cm.LANES * OVERDRIVE_LAST + cm.LANES - 1, OVERDRIVE, 0.0)]
    if bump_beat is not None:
        events.append((gl.EVENT_ASPERITY, cm.LANES * bump_beat, 0, BUMP, 8.0))
    channel = gl.Channel(phase=0.3, ppm=150.0, seed=int(rng.integers(1, 1 << 30)), events=events)
    sector = gl.loop_sector(rng, name, g["random_data"](rng, FREEZE_BYTES), channel)

    # The replica, at its held phase, must flag exactly those beats.
    codes, _ = gl.replica(sector).codes(sector.beats)
    full = ((codes == 31) | (codes == -32)).any(axis=1)
    flagged = np.flatnonzero(full | np.concatenate(([False], full[:-1])))
    if list(flagged) != list(range(OVERDRIVE_FIRST, OVERDRIVE_LAST + 2)):
        raise cm.ModelError(f"freeze_alignment: the replica flags beats {flagged.tolist()}")
    return sector, OVERDRIVE_FIRST, OVERDRIVE_LAST + 1


def play_overdrive(g, stim, rng, delay, name, holdoff, mask=SAT_MASK, bump_beat=None):
    stim.write(FLT_HOLDOFF, holdoff)
    stim.write(FLT_MASK, mask)
    stim.commit()
    sector, first, last = overdrive_sector(g, rng, name, bump_beat)
    stim.note(f"{name}: saturation on beats {first} to {last}, FLT_MASK 0x{mask:08x}, "
              f"holdoff {holdoff} beats")
    gl.play(stim, [sector], delay, loose=True)
    return first, last


def sector_done(g, stim):
    gl.wait_loop_sectors(stim)
    tag, _ = stim.loop_last
    stim.read(cm.SECT_STATUS, tag | gl.SECT_SYNC_FOUND | SECT_FAULT | SECT_SATURATION,
              0xFF | gl.SECT_SYNC_FOUND | SECT_FAULT | (0xF << 16))
    stim.irq |= g["IRQ_FAULT"]
    stim.check_irq()


def test_freeze_alignment(g, stim, rng):
    """Loop freeze on saturation flagged on known beats, seen through the
    readbacks. With a long holdoff, every loop holds bit for bit from the
    first readback that the flagged beats can reach to the last one that the
    holdoff still covers, and moves again after it (a small baseline bump
    gives the baseline loop something to follow). With a short holdoff the
    gain read just after the release is within 4 LSB of its frozen value, so
    the errors of the overdriven beats did not reach it. The same sector
    without the gain freeze shows that a few of those errors move the gain
    by more than that."""
    delay = gl.program_loops(g, stim, lms=True, agc=True, blw=True, data_bytes=FREEZE_BYTES)
    stim.write(cm.FLT_SAT, SATURATION)
    every = LOOP_READBACKS + [cm.RB_FREQ]

    holdoff = 96
    bump = OVERDRIVE_LAST + 1 + holdoff + BUMP_LAG
    first, last = play_overdrive(g, stim, rng, delay, "freeze_hold", holdoff, bump_beat=bump)
    at_beat(stim, first + READ_LAG)
    snapshot(stim, every, "RS")
    at_beat(stim, last + READ_LAG)
    snapshot(stim, every, "RSAME")
    at_beat(stim, bump + BUMP_READ)
    stim.add(f"RDIFF {cm.RB_BASELINE:03x}", 4)
    at_beat(stim, last + holdoff + MOVE_LAG)
    stim.add(f"RDIFF {cm.RB_GAIN:03x}", 4)
    stim.add(f"RDIFF {cm.RB_FREQ:03x}", 4)
    stim.add(f"XRDIFFANY {cm.RB_COEF0:03x} a", 40)
    sector_done(g, stim)

    holdoff = 4
    first, last = play_overdrive(g, stim, rng, delay, "freeze_release", holdoff)
    at_beat(stim, first + READ_LAG)
    snapshot(stim, [cm.RB_GAIN], "RS")
    at_beat(stim, last)
    snapshot(stim, [cm.RB_GAIN], "RSAME")
    at_beat(stim, last + holdoff + READ_LAG)
    stim.add(f"RNEAR {cm.RB_GAIN:03x} {RELEASE_LIMIT:x} 3ff", 4)
    sector_done(g, stim)

    first, last = play_overdrive(g, stim, rng, delay, "gain_not_frozen", holdoff,
                                 SAT_MASK_GAIN_FREE)
    at_beat(stim, first)
    stim.add(f"RS {cm.RB_GAIN:03x}", 4)
    at_beat(stim, first + READ_LAG)
    stim.add(f"RFAR {cm.RB_GAIN:03x} {RELEASE_LIMIT:x} 3ff", 4)
    sector_done(g, stim)


TESTS = {
    "adapt_start": test_adapt_start,
    "eq_delay_long": test_eq_delay_long,
    "lms_source_reset": test_lms_source_reset,
    "lms_source_replay": test_lms_source_replay,
    "freeze_alignment": test_freeze_alignment,
}


def register(g):
    """Add the adaptation tests to the generator's table."""
    for name, test in TESTS.items():
        g["TESTS"][name] = lambda stim, rng, test=test: test(g, stim, rng)
