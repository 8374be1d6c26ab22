import numpy as np

import crb_model as cm
import fault_model as fm
import gen_loops as gl
import gen_retry as gr
import gen_slipdecl as gs

COAST_BYTES = 1024
DATA_START = gl.LOCK_PREAMBLE + 32
COAST_DATA_SYMBOL = 1600  # beat 268, far past beat 111, the first that can arm the threshold rule
COAST_BEATS = (30, 100, 200, 400, 400, 400)
LOOPS_COAST_BEATS = (200, 400, 400, 400)
SETTLE_BEATS = 300  # at least, between the end of the longest coast and the end of the sector
WORD_STEPS = range(0, gl.PHASE_STEPS, 8)  # sampling phases over which the fault flags are modelled
DRIFT_SLACK = 3  # symbols: settled phase and the drift of 200 ppm over the sector
MODEL_TAIL = 32  # beats modelled past a fault, far more than a 4-beat saturation window adds
COAST_DRAWS = 4  # draws of a sector before the model gives up

# CHANNELS
# The loop tests' channel at both ends of the offset range, and the channel
# of loop_freeze with every loop closed.
CONDITIONS = (
    ("p200", dict(ppm=200.0, phase=0.3), False, COAST_BEATS),
    ("m200", dict(ppm=-200.0, phase=-0.3), False, COAST_BEATS),
    ("loops", dict(ppm=150.0, phase=0.3, offset=1.0, corner=0.002), True, LOOPS_COAST_BEATS),
)

# FAULTS
# A 3x overdrive leaves some 4-beat windows without a full-scale code at
# some sampling phases, so the saturation rule drops out inside it and the
# clipped bits there go unerased. At 6x every beat of the overdrive has one.
FAULTS = (
    ("dropout", 0.0, gs.SECT_DROPOUT),
    ("overdrive", gl.EDGE_OVERDRIVE, gs.SECT_SATURATION),
)


def coast_setup(stim, loops, phase=0.0):
    """Reset timing gains, lock and loss-of-lock settings, the coast faults armed, no capture."""
    stim.write(gr.top.CTRL, 0)
    delay = gl.program_loops(gr.top_space, stim, timing=True, lms=loops, agc=loops, blw=loops,
                             data_bytes=COAST_BYTES, phase=phase)
    for name in ("FLT_LOL", "FLT_MASK", "FLT_HOLDOFF", "TR_LOCK", "TR_GAIN_ACQ", "TR_GAIN_TRK"):
        stim.write(cm.OFFSETS[name], cm.reset_value(name))
    stim.write(cm.OFFSETS["FLT_DROP"], gs.COAST_DROP)
    stim.write(cm.OFFSETS["FLT_SAT"], gs.COAST_SAT)
    stim.commit()
    stim.write(gr.top.IRQ_STATUS, gs.IRQ_ALL)
    return delay


def fault_settings():
    settings = fm.FaultSettings()
    settings.flt_drop = gs.COAST_DROP
    settings.flt_sat = gs.COAST_SAT
    settings.flt_ta = gr.QUIET[cm.OFFSETS["FLT_TA"]]
    return settings


def flagged_beats(stim, sector):
    """Beats the fault rules flag at any sampling phase, and the kinds seen.

    The live word follows the loop, so the played codes are modelled at
    16 words across the UI and a beat counts when any of them flags it. At
    every word the flagged beats must form one run, so that no bit inside
    the fault is left to the detector unerased.
    """
    modelled = sector.beats
    if sector.channel.events:
        last = max(event[2] for event in sector.channel.events) // cm.LANES
        modelled = min(modelled, last + MODEL_TAIL)
    flagged = np.zeros(sector.beats, dtype=bool)
    kinds = 0
    for steps in WORD_STEPS:
        codes, _ = gl.replica(sector).codes(modelled, steps)
        faults = fm.sector_faults(codes, np.zeros(cm.LANES, dtype=np.int64), False, stim.active,
                                  fault_settings())
        beats = np.flatnonzero(faults.flagged)
        if len(beats) and beats[-1] - beats[0] + 1 != len(beats):
            raise cm.ModelError(f"{sector.name}: the fault rules leave gaps at word {steps}")
        if len(beats) and beats[-1] >= modelled - MODEL_TAIL // 2:
            raise cm.ModelError(f"{sector.name}: flagged up to beat {beats[-1]} of {modelled} modelled")
        flagged[:modelled] |= faults.flagged
        kinds |= faults.kinds
    return flagged, kinds


def erasure_window(stim, sector, flagged, delay):
    """Per data byte, the lanes that a flagged beat and the erasure guard can reach."""
    guard = stim.active.erase_guard
    allowed = [0] * COAST_BYTES
    for beat in np.flatnonzero(flagged):
        first = cm.LANES * (int(beat) - guard) - delay - DRIFT_SLACK
        last = cm.LANES * (int(beat) + guard) + cm.LANES - 1 - delay + DRIFT_SLACK
        lanes = gr.defect_lanes(COAST_BYTES, sector.mark_end, first, last, 0)
        allowed = [x | y for x, y in zip(allowed, lanes)]
    return allowed


def coast_sector(stim, rng, delay, name, condition, fault=None, phase=0.0):
    """One live sector with a harmless coast, or none, at the reset lock settings.

    The coast must not be taken for a loss of lock: no loss-of-lock kind or
    interrupt, the sector locked at its end, every bit right that is not
    erased, and erasures only within the guard of a beat the fault rules flag.
    """
    events = []
    kind_bit = 0
    if fault is not None:
        factor, kind_bit, beats = fault
        first = DATA_START + COAST_DATA_SYMBOL
        events = [(gl.EVENT_GAIN, first, first + cm.LANES * beats - 1, factor, 0.0)]
    settings = dict(condition, phase=phase + condition.get("phase", 0.0))
    expected_kinds = kind_bit >> 16

    # Draws
    # Ordinary data can dip below the dropout threshold at some words, which
    # would flag beats apart from the coast. Such a draw is drawn again, since
    # the erasures and kinds it is judged by would no longer be the coast's.
    for attempt in range(COAST_DRAWS):
        channel = gl.Channel(seed=int(rng.integers(1, 1 << 30)), events=events, **settings)
        data = gr.top.random_data(rng, COAST_BYTES)
        sector = gl.loop_sector(rng, name, data, channel)
        if sector.mark_end + 1 != DATA_START:
            raise cm.ModelError(f"{name}: data start at symbol {sector.mark_end + 1}, "
                                f"not {DATA_START}")
        try:
            flagged, kinds = flagged_beats(stim, sector)
            if kinds != expected_kinds:
                raise cm.ModelError(f"{name}: the fault rules give kinds {kinds:x}, "
                                    f"not {expected_kinds:x}")
            break
        except cm.ModelError as error:
            if attempt == COAST_DRAWS - 1:
                raise
            stim.note(f"{error}, so the sector is drawn again")
    if fault is not None:
        runs = np.flatnonzero(flagged)
        if sector.beats - 1 - runs[-1] < SETTLE_BEATS:
            raise cm.ModelError(f"{name}: flagged to beat {runs[-1]}, too near the sector end")
        stim.note(f"{name}: coast on beats {first // cm.LANES} to {first // cm.LANES + beats - 1}, "
                  f"flagged at some phase on beats {runs[0]} to {runs[-1]} ({len(runs)} beats)")
    else:
        stim.note(f"{name}: no fault")
    allowed = erasure_window(stim, sector, flagged, delay)
    tag = stim.take_tag()

    stim.add("XWCLR")
    gr.expect_written(stim, data, tag, False, allowed)
    gr.play_closed(stim, sector, delay)
    stim.add("WXW 10000", 10000)
    stim.add("XWCHK 0 0 0")
    stim.coast_sectors += 1

    # Status
    status = tag | gr.top.SECT_SYNC_FOUND | gs.SECT_LOCKED | kind_bit
    mask = (0xFF | gr.top.SECT_SYNC_FOUND | gs.SECT_SYNC_MISS | gs.SECT_SHORT | cm.SECT_REPLAY
            | gs.SECT_FAULT | gs.SECT_LOCKED | 0xF << 16)
    irq = gs.IRQ_SECTOR_DONE
    if kind_bit:
        status |= gs.SECT_FAULT
        irq |= gs.IRQ_FAULT
    stim.poll(gr.top.SECT_STATUS, status, mask, timeout=4000)
    stim.read(gr.top.SECT_BYTES, COAST_BYTES)
    stim.read(gr.top.CNT_SECTORS, stim.coast_sectors)
    stim.read(gr.top.IRQ_STATUS, irq, gs.IRQ_ALL)
    stim.write(gr.top.IRQ_STATUS, gs.IRQ_ALL)
    stim.read(gr.top.IRQ_STATUS, 0)
    return data, sector, tag


def replay_setup(stim, phase=0.0):
    """The live settings of the coast sectors, captures on and retimed passes by request."""
    delay = coast_setup(stim, False, phase)
    stim.write(cm.ALT_FLT_TA, gr.QUIET[cm.ALT_FLT_TA])
    stim.write(cm.ALT_TR_MODE, cm.TR_MODE_RETIMED)
    for name in ("ALT_SPAN", "ALT_TR_GAIN_ACQ", "ALT_TR_GAIN_TRK", "ALT_ERASE_GUARD"):
        stim.write(cm.OFFSETS[name], cm.reset_value(name))
    stim.commit()
    stim.write(gr.top.CTRL, gr.CAPTURE_EN)
    return delay


def retimed_replay(stim, data, sector, tag):
    """A retimed pass of a captured coast sector, judged as the live one.

    The recorded span freezes every loop over the overdrive with its lead,
    and the testbench bounds the erasures by the saturation rule's spans
    of the played codes with lead and guard (XSPANCHK).
    """
    lead = (cm.reset_value("ALT_SPAN") >> 4) & 0xF
    stim.add("XWCLR")
    gr.expect_written(stim, data, tag, True)
    gr.command(stim, gr.REPLAY, tag)
    stim.add("WXW 12000", 12000)
    stim.add("XWCHK 0 ffff 0")
    stim.add(f"XSPANCHK {sector.mark_end:x} {gs.COAST_SAT:x} {lead:x} "
             f"{stim.active.alt_erase_guard:x}")
    stim.coast_sectors += 1

    # Status
    status = (tag | gr.top.SECT_SYNC_FOUND | cm.SECT_REPLAY | cm.SECT_RETIMED | gs.SECT_LOCKED
              | gs.SECT_FAULT | gs.SECT_SATURATION)
    mask = (0xFF | gr.top.SECT_SYNC_FOUND | gs.SECT_SYNC_MISS | gs.SECT_SHORT | cm.SECT_REPLAY
            | cm.SECT_RETIMED | cm.SECT_ABORT | gs.SECT_FAULT | gs.SECT_LOCKED | 0xF << 16)
    stim.poll(gr.top.SECT_STATUS, status, mask, timeout=4000)
    stim.read(gr.top.SECT_BYTES, COAST_BYTES)
    stim.read(gr.top.CNT_SECTORS, stim.coast_sectors)
    stim.read(gr.top.IRQ_STATUS, 0, gs.IRQ_LOCK_LOST)
    stim.write(gr.top.IRQ_STATUS, gs.IRQ_ALL)
    gr.command(stim, gr.RELEASE, tag)


def test_coast_no_false_lol(stim, rng, phase=0.0):
    """Dropouts and overdrives that freeze timing in locked live sectors, at the reset lock settings.

    phase is the operating point (see gen_loops.PEAK_PHASE).
    """
    stim.coast_sectors = 0
    for label, condition, loops, lengths in CONDITIONS:
        delay = coast_setup(stim, loops, phase)
        coast_sector(stim, rng, delay, f"{label}_clean", condition, phase=phase)
        for kind, factor, bit in FAULTS:
            if loops and kind == "dropout":
                # The baseline loop takes out the channel offset that the
                # model of the envelope does not see, so only the overdrive,
                # whose full-scale flags come from the raw codes, is modelled
                # exactly here.
                continue
            for index, beats in enumerate(lengths):
                repeat = lengths[:index].count(beats)
                name = f"{label}_{kind}_{beats}" + (f"_{repeat}" if repeat else "")
                coast_sector(stim, rng, delay, name, condition, (factor, bit, beats), phase)

    # Retimed replays of the longest overdrive
    delay = replay_setup(stim, phase)
    for label, condition, _, _ in CONDITIONS[:2]:
        fault = (gl.EDGE_OVERDRIVE, gs.SECT_SATURATION, max(COAST_BEATS))
        data, sector, tag = coast_sector(stim, rng, delay, f"{label}_replay_overdrive",
                                         condition, fault, phase)
        retimed_replay(stim, data, sector, tag)


TESTS = {
    "coast_no_false_lol": test_coast_no_false_lol,
}


def register(space):
    """Add the coast tests to gen_top's table."""
    space["TESTS"].update(TESTS)
