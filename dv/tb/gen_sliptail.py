import numpy as np

import channel as ch
import crb_model as cm
import fault_model as fm
import gen_loops as gl
import gen_recover as rv
import gen_retry as gr
import gen_slipdecl as gs
import gen_slipsweep as ss

SECTOR_DATA_BYTES = rv.SECTOR_DATA_BYTES
NOISE_CODES = 0.6  # RMS at the ADC
START_PHASE = 0.3  # UI either way
SLIP_PPM = 100.0  # either way

# SLIP IN AN ASPERITY TAIL
TAIL_STEPS_UI = (0.5, -0.5, 0.35, -0.35)
TAIL_DRAWS_PER_STEP = 4
TAIL_CLEAN_DRAWS = 4
TAIL_AMPLITUDE = 40.0  # codes
TAIL_TAU = 300.0  # symbols
TAIL_STEP_AFTER = (450, 850)  # symbols after the asperity starts

# HALF-UI STEPS
HALF_STEPS_UI = (0.5, -0.5)
HALF_DRAWS = 28
HALF_FIRST = (1200, 2400)  # data symbols


def draw_channel(rng, events, phase=0.0):
    start = float(rng.uniform(-START_PHASE, START_PHASE))
    ppm = float(rng.uniform(-SLIP_PPM, SLIP_PPM))
    channel = gl.Channel(phase=phase + start, ppm=ppm, seed=int(rng.integers(1, 1 << 30)),
                         events=events)
    channel.snr_db = rv.noise_snr_db(NOISE_CODES)
    return channel


def draw_sector(rng, name, events, phase=0.0):
    data = gr.top.random_data(rng, SECTOR_DATA_BYTES)
    sector = gl.loop_sector(rng, name, data, draw_channel(rng, events, phase), pad=rv.SECTOR_PAD)
    if sector.mark_end + 1 != rv.DATA_START:
        raise cm.ModelError(f"{name}: data start at symbol {sector.mark_end + 1}, "
                            f"not {rv.DATA_START}")
    return data, sector


def asperity_faults(stim, sector, first):
    """Fault kinds of an asperity sector at every modelled word.

    Returns the kinds raised at every word and those raised at any word,
    and the widest span of flagged beats. The asperity kind must be raised
    at every word, and no beat ahead of the asperity may be flagged.
    """
    every, some = 0x7, 0
    flagged_first, flagged_last = None, None
    for steps in ss.WORD_STEPS:
        head = gl.replica(sector)
        head.ta_tau = TAIL_TAU
        codes, _ = head.codes(sector.beats, steps)
        faults = fm.sector_faults(codes, np.zeros(cm.LANES, dtype=np.int64), False, stim.active,
                                  fm.FaultSettings())
        if not faults.active[:, fm.TA].any():
            raise cm.ModelError(f"{sector.name}: no asperity fault at word {steps}")
        beats = np.flatnonzero(faults.flagged)
        if cm.LANES * int(beats[0]) < first - cm.LANES:
            raise cm.ModelError(f"{sector.name}: beat {int(beats[0])} is flagged ahead of the "
                                f"asperity at word {steps}")
        every &= faults.kinds
        some |= faults.kinds
        low, high = int(beats[0]), int(beats[-1])
        flagged_first = low if flagged_first is None else min(flagged_first, low)
        flagged_last = high if flagged_last is None else max(flagged_last, high)
    return every, some, (flagged_first, flagged_last)


def tail_status(stim, tag, every, some, clean):
    """Status of an asperity sector.

    The asperity kind, FAULT and its interrupt are due, and a fault kind is
    judged only where the model gives it at every word or at none. Loss of
    lock is forbidden in a clean sector and read for the log otherwise.
    """
    stim.sectors_done += 1
    stim.poll(gr.top.SECT_STATUS, tag | gr.top.SECT_SYNC_FOUND, ss.STATUS_MASK, timeout=4000)
    stim.add(f"RRANGE {gr.top.SECT_STATUS:03x} 0 {gl.ALL:x} {gl.ALL:x}", 4)
    judged = 0
    for kind in (fm.SAT, fm.TA, fm.DROP):
        if (every ^ some) >> kind & 1 == 0:
            judged |= 1 << (16 + kind)
    status = (every << 16) | gs.SECT_FAULT
    mask = judged | gs.SECT_FAULT
    irq_mask = gs.IRQ_ALL
    if clean:
        mask |= gs.SECT_LOL
    else:
        irq_mask &= ~gs.IRQ_LOCK_LOST
        stim.add(f"RRANGE {gr.top.SECT_STATUS:03x} 0 {gs.SECT_LOL:x} {gs.SECT_LOL:x}", 4)
    stim.read(gr.top.SECT_STATUS, status, mask)
    stim.read(gr.top.IRQ_STATUS, gs.IRQ_SECTOR_DONE | gs.IRQ_FAULT, irq_mask)
    stim.read(gr.top.SECT_BYTES, SECTOR_DATA_BYTES)
    stim.read(gr.top.CNT_SECTORS, stim.sectors_done)
    stim.write(gr.top.IRQ_STATUS, gs.IRQ_ALL)


def tail_sector(stim, rng, delay, name, step, phase=0.0):
    """An asperity at data symbols 1,000 to 1,150 and a phase step in its tail, or none.

    With a step no bit may reach the decoder wrong and unerased anywhere in
    the sector, and erasures may reach back as far as a fault or a
    declaration can from the asperity's first symbol. Without a step the
    sector is judged as the recovery target states: bits right ahead of the
    asperity, and right and unerased from 64 symbols after it ends.
    """
    position = int(rng.integers(rv.ASPERITY_FIRST[0], rv.ASPERITY_FIRST[1] + 1))
    first = rv.DATA_START + position
    events = [(gl.EVENT_ASPERITY, first, first, TAIL_AMPLITUDE, rv.ASPERITY_RISE)]
    step_symbol = None
    if step is not None:
        step_symbol = first + int(rng.integers(TAIL_STEP_AFTER[0], TAIL_STEP_AFTER[1] + 1))
        events.append((gl.EVENT_PHASE, step_symbol, step_symbol, step, 0.0))
    data, sector = draw_sector(rng, name, events, phase)
    channel = sector.channel
    floor = gl.ASPERITY_END * ch.preamble_peak(channel.pw50, channel.amplitude)
    end = gr.asperity_end(first, TAIL_AMPLITUDE, floor, rv.ASPERITY_RISE, TAIL_TAU)
    judged = end + rv.RECOVERY_SYMBOLS + rv.RECOVERY_MARGIN
    if judged + 256 > rv.DATA_START + cm.LANES * SECTOR_DATA_BYTES:
        raise cm.ModelError(f"{name}: the asperity ends too late in the sector")
    every, some, flagged = asperity_faults(stim, sector, first)
    guard = stim.active.erase_guard
    text = (f"{name}: start {channel.phase:+.3f} UI, {channel.ppm:+.1f} ppm, asperity at data "
            f"symbol {position} (symbol {first}), ends at symbol {end}, modelled flags on beats "
            f"{flagged[0]} to {flagged[1]}, kinds 0x{every:x} to 0x{some:x}")

    tag = stim.take_tag()
    stim.add("XWCLR")
    if step is None:
        earliest = min(first - rv.CLEAN_AHEAD, first - cm.LANES * (guard + 1) - delay)
        stim.note(f"{text}, no step, bits judged from symbol {judged}")
        for k, byte in enumerate(data):
            flags = int(k == 0) | int(k == SECTOR_DATA_BYTES - 1) << 1
            care = 0
            for lane in range(cm.LANES):
                symbol = rv.DATA_START + cm.LANES * k + lane
                if symbol < earliest or symbol >= judged:
                    care |= 1 << lane
            if rv.DATA_START + cm.LANES * k < judged:
                stim.add(f"XE {int(byte):02x} {care:02x} {flags:x} {tag:02x}")
            else:
                stim.add(f"XW {int(byte):02x} 00 {flags:x} {tag:02x}")
    else:
        earliest = gs.erase_start(first, delay, guard)
        allowed = gs.erasable_from(sector, first, delay, guard, SECTOR_DATA_BYTES)
        stim.note(f"{text}, step of {step:+.2f} UI at data symbol {step_symbol - rv.DATA_START} "
                  f"(symbol {step_symbol}), {step_symbol - first} symbols after the asperity "
                  f"starts, erasures allowed from symbol {earliest}")
        gr.expect_written(stim, data, tag, False, allowed)
    rv.play_sector(stim, sector, delay, TAIL_TAU)
    stim.add("WXE 8000", 4000)
    stim.add("WXW 8000", 4000)
    stim.add("XWCHK 0 0 0")
    tail_status(stim, tag, every, some, clean=step is None)


# TESTS
def test_slip_asperity_tail(stim, rng):
    """Phase steps of 0.35 and 0.5 UI either way 450 to 850 symbols after a 40-code asperity.

    The clean sectors come last, so the recovery monitor judges them alone.
    """
    delay = rv.reset_setup(stim, blw=True, adapt_start=0)
    for draw in range(TAIL_DRAWS_PER_STEP):
        for step in TAIL_STEPS_UI:
            name = f"tail_{'p' if step > 0 else 'm'}{int(round(abs(step) * 100)):03d}_{draw}"
            tail_sector(stim, rng, delay, name, step)
    stim.add("XREC")
    for draw in range(TAIL_CLEAN_DRAWS):
        tail_sector(stim, rng, delay, f"tail_clean_{draw}", None)
    stim.add(f"XRECCHK {TAIL_CLEAN_DRAWS:x}")


def test_slip_half_ui(stim, rng):
    """Steps of half a UI either way at data symbols 1,200 to 2,400, each declared and erased."""
    delay = rv.reset_setup(stim, blw=False, adapt_start=None)
    for draw in range(HALF_DRAWS):
        step = HALF_STEPS_UI[draw % len(HALF_STEPS_UI)]
        name = f"half_{'p' if step > 0 else 'm'}050_{draw:02d}"
        position = int(rng.integers(HALF_FIRST[0], HALF_FIRST[1] + 1))
        first = rv.DATA_START + position
        data, sector = draw_sector(rng, name, [(gl.EVENT_PHASE, first, first, step, 0.0)])
        ss.unflagged(stim, sector)
        guard = stim.active.erase_guard
        allowed = gs.erasable_from(sector, first, delay, guard, SECTOR_DATA_BYTES)
        stim.note(f"{name}: start {sector.channel.phase:+.3f} UI, {sector.channel.ppm:+.1f} ppm, "
                  f"step of {step:+.2f} UI at data symbol {position} (symbol {first}), erasures "
                  f"allowed from symbol {gs.erase_start(first, delay, guard)}")
        ss.judged_sector(stim, delay, data, sector, allowed, lost=True)


TESTS = {
    "slip_asperity_tail": test_slip_asperity_tail,
    "slip_half_ui": test_slip_half_ui,
}


def register(space):
    """Add the asperity-tail slip and half-UI step tests to gen_top's table."""
    space["TESTS"].update(TESTS)
