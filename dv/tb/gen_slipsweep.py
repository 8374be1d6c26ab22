import numpy as np

import crb_model as cm
import fault_model as fm
import gen_loops as gl
import gen_recover as rv
import gen_retry as gr
import gen_slipdecl as gs

SECTOR_DATA_BYTES = rv.SECTOR_DATA_BYTES
NOISE_CODES = 0.6  # RMS at the ADC
WORD_STEPS = range(0, gl.PHASE_STEPS, 32)  # sampling phases at which the fault rules are modelled

# SLIP SWEEP
SLIP_STEPS_UI = (0.35, -0.35, 0.5, -0.5)
SLIP_DRAWS_PER_STEP = 4
SLIP_PPM = 100.0  # either way
SLIP_FIRST = (1200, 2400)  # data symbols

# CLEAN GUARD
GUARD_PPM = 200.0  # either way
GUARD_DRAWS = 12
GUARD_NOISY_DRAWS = 4
GUARD_NOISY_CODES = 1.0

# STATUS AND INTERRUPT FIELDS
SECT_KINDS = 0xF << 16
STATUS_MASK = 0xFF | gr.top.SECT_SYNC_FOUND | gs.SECT_SYNC_MISS | gs.SECT_SHORT | cm.SECT_REPLAY


def unflagged(stim, sector):
    """Raise unless the reset fault rules leave every beat unflagged at every word.

    The head model's codes are taken at four words across the UI, because the
    live word follows the loop. Only loss of lock may then flag a beat.
    """
    for steps in WORD_STEPS:
        codes, _ = gl.replica(sector).codes(sector.beats, steps)
        faults = fm.sector_faults(codes, np.zeros(cm.LANES, dtype=np.int64), False, stim.active,
                                  fm.FaultSettings())
        if faults.flagged.any() or faults.kinds:
            raise cm.ModelError(f"{sector.name}: the fault rules flag beat "
                                f"{int(np.flatnonzero(faults.flagged)[0])} at word {steps}")


def draw_sector(stim, rng, name, ppm, noise, events, check_lock=False, phase=0.0):
    channel = rv.draw_channel(rng, ppm, events, phase)
    channel.snr_db = rv.noise_snr_db(noise)
    data = gr.top.random_data(rng, SECTOR_DATA_BYTES)
    sector = gl.loop_sector(rng, name, data, channel, pad=rv.SECTOR_PAD, check_lock=check_lock)
    if sector.mark_end + 1 != rv.DATA_START:
        raise cm.ModelError(f"{name}: data start at symbol {sector.mark_end + 1}, "
                            f"not {rv.DATA_START}")
    unflagged(stim, sector)
    return data, sector


def judged_sector(stim, delay, data, sector, allowed, lost):
    """Play one sector and judge its bits, status and interrupts.

    Every byte must come framed after the mark with no wrong bit unerased
    and no erasure outside the allowed lanes. With lost set the sector must
    post the loss-of-lock kind and LOCK_LOST, and otherwise no fault kind,
    no FAULT and no interrupt but SECTOR_DONE.
    """
    tag = stim.take_tag()
    stim.add("XWCLR")
    gr.expect_written(stim, data, tag, False, allowed)
    rv.play_sector(stim, sector, delay)
    stim.add("WXW 8000", 4000)
    stim.add("XWCHK 0 0 0")

    stim.sectors_done += 1
    stim.poll(gr.top.SECT_STATUS, tag | gr.top.SECT_SYNC_FOUND, STATUS_MASK, timeout=4000)
    stim.add(f"RRANGE {gr.top.SECT_STATUS:03x} 0 {gl.ALL:x} {gl.ALL:x}", 4)
    if lost:
        stim.read(gr.top.SECT_STATUS, gs.SECT_LOL, gs.SECT_LOL)
        stim.read(gr.top.IRQ_STATUS, gs.IRQ_LOCK_LOST, gs.IRQ_LOCK_LOST)
    else:
        stim.read(gr.top.SECT_STATUS, 0, SECT_KINDS | gs.SECT_FAULT)
        stim.read(gr.top.IRQ_STATUS, gs.IRQ_SECTOR_DONE, gs.IRQ_ALL)
    stim.read(gr.top.SECT_BYTES, SECTOR_DATA_BYTES)
    stim.read(gr.top.CNT_SECTORS, stim.sectors_done)
    stim.write(gr.top.IRQ_STATUS, gs.IRQ_ALL)


# TESTS
def test_slip_sweep(stim, rng):
    """Phase steps of 0.35 and 0.5 UI either way at 0.6 codes of noise, each declared and erased.

    A declaration erases the 65 beats ahead of it and cannot come before the
    step, so erasures may start that far ahead of the step's beat, less the
    equalizer delay.
    """
    delay = rv.reset_setup(stim, blw=False, adapt_start=None)
    earliest_ahead = cm.LANES * (max(stim.active.erase_guard, cm.LOL_REACH) + 1) + delay
    for draw in range(SLIP_DRAWS_PER_STEP):
        for step in SLIP_STEPS_UI:
            name = f"sweep_{'p' if step > 0 else 'm'}{int(round(abs(step) * 100)):03d}_{draw}"
            position = int(rng.integers(SLIP_FIRST[0], SLIP_FIRST[1] + 1))
            first = rv.DATA_START + position
            ppm = float(rng.uniform(-SLIP_PPM, SLIP_PPM))
            events = [(gl.EVENT_PHASE, first, first, step, 0.0)]
            data, sector = draw_sector(stim, rng, name, ppm, NOISE_CODES, events)
            earliest = first - earliest_ahead
            allowed = gr.defect_lanes(SECTOR_DATA_BYTES, sector.mark_end, earliest,
                                      len(sector.bits), 0)
            stim.note(f"{name}: start {sector.channel.phase:+.3f} UI, {ppm:+.1f} ppm, step of "
                      f"{step:+.2f} UI at data symbol {position} (symbol {first}), erasures "
                      f"allowed from symbol {earliest}")
            judged_sector(stim, delay, data, sector, allowed, lost=True)


def test_lol_clean_guard(stim, rng):
    """Clean sectors at up to 200 ppm from up to 0.5 UI, never declared lost.

    The sectors at 0.6 codes of noise are also held to the lock rule.
    """
    delay = rv.reset_setup(stim, blw=False, adapt_start=None)
    draws = [NOISE_CODES] * GUARD_DRAWS + [GUARD_NOISY_CODES] * GUARD_NOISY_DRAWS
    for index, noise in enumerate(draws):
        name = f"guard{index}_n{int(round(noise * 10)):02d}"
        ppm = float(rng.uniform(-GUARD_PPM, GUARD_PPM))
        data, sector = draw_sector(stim, rng, name, ppm, noise, [],
                                   check_lock=noise == NOISE_CODES)
        stim.note(f"{name}: start {sector.channel.phase:+.3f} UI, {ppm:+.1f} ppm, "
                  f"{noise:.1f} codes of noise, no step")
        judged_sector(stim, delay, data, sector, [0] * SECTOR_DATA_BYTES, lost=False)


TESTS = {
    "slip_sweep": test_slip_sweep,
    "lol_clean_guard": test_lol_clean_guard,
}


def register(space):
    """Add the slip sweep and the clean loss-of-lock guard to gen_top's table."""
    space["TESTS"].update(TESTS)
