import math

import channel as ch
import crb_model as cm
import gen_loops as gl
import gen_retry as gr
import gen_slipdecl as gs

SECTOR_DATA_BYTES = 512
SECTOR_PAD = 64
DATA_START = gl.LOCK_PREAMBLE + 32  # first data symbol after the preamble and mark
START_PHASE = 0.5  # UI either way

# ASPERITY DRAWS
ASPERITY_PPM = -21.0
ASPERITY_NOISE_CODES = 0.6  # RMS at the ADC, as the recovery target states
ASPERITY_FIRST = (1000, 1150)  # data symbols
ASPERITY_RISE = 8  # symbols
RECOVERY_SYMBOLS = 64
RECOVERY_MARGIN = 2  # symbols between a sample index and its written symbol
CLEAN_AHEAD = 64  # symbols before the asperity whose bits must already be right
BLW_ON_DRAWS = 32
BLW_ON_AMPLITUDE = 40.0
BLW_ON_TAU = 300.0
BLW_OFF_DRAWS = 12
BLW_OFF_AMPLITUDES = (48.0, 64.0)
BLW_OFF_TAU = 500.0

# SLIP DRAWS
SLIP_STEPS_UI = (0.35, -0.35, 0.5, -0.5)
SLIP_DRAWS_PER_STEP = 4
SLIP_PPM = 100.0  # either way
SLIP_FIRST = (1200, 2400)  # data symbols

# The loop setup quiets the fault detectors, so these go back to reset.
RESET_REGISTERS = ("FLT_SAT", "FLT_TA", "FLT_DROP", "FLT_LOL", "FLT_MASK", "FLT_HOLDOFF",
                   "FLT_TA_COMP", "ALT_FLT_TA", "ERASE_GUARD", "TR_LOCK", "TR_GAIN_ACQ",
                   "TR_GAIN_TRK", "TR_SWITCH", "TR_FREQ", "TR_PHASE")
ALL = 0xFFFFFFFF


def reset_setup(stim, blw, adapt_start, phase=0.0):
    """The loop channel at the reset fault, lock and timing settings, no capture.
    phase is the operating point (see gen_loops.PEAK_PHASE)."""
    stim.write(gr.top.CTRL, 0)
    delay = gl.program_loops(gr.top_space, stim, timing=True, blw=blw,
                             data_bytes=SECTOR_DATA_BYTES, adapt_start=adapt_start, phase=phase)
    for name in RESET_REGISTERS:
        stim.write(cm.OFFSETS[name], cm.reset_value(name))
    stim.commit()
    stim.write(gr.top.IRQ_STATUS, gs.IRQ_ALL)
    stim.sectors_done = 0
    return delay


def play_sector(stim, sector, delay, tau=None):
    """One sector between idle beats, with its own asperity decay constant when given."""
    stim.add(f"I {gr.LEAD:x}", gr.LEAD)
    sector.channel.run_on = gr.CLOSED_IDLE
    hook = None if tau is None else (lambda: stim.add(f"HC ta_tau {float(tau):.17g}"))
    gl.emit_sector(stim, sector, delay, hook=hook)
    stim.add(f"I {gr.CLOSED_IDLE:x}", gr.CLOSED_IDLE)


def noise_snr_db(noise):
    """SNR of the loop channel that gives noise codes RMS at the ADC."""
    nominal = ch.lorentzian_sigma(gl.PW50, gl.AMPLITUDE, gl.NOMINAL_SNR_DB)
    return gl.NOMINAL_SNR_DB + 20.0 * math.log10(nominal / noise)


def draw_channel(rng, ppm, events, phase=0.0):
    """A channel at the operating point phase, from a start drawn within START_PHASE of it."""
    start = float(rng.uniform(-START_PHASE, START_PHASE))
    return gl.Channel(phase=phase + start, ppm=ppm, seed=int(rng.integers(1, 1 << 30)),
                      events=events)


def sector_done(stim, tag):
    """Every byte framed after the mark, and the status logged."""
    stim.sectors_done += 1
    stim.poll(gr.top.SECT_STATUS, tag | gr.top.SECT_SYNC_FOUND,
              0xFF | gr.top.SECT_SYNC_FOUND | gs.SECT_SYNC_MISS | gs.SECT_SHORT | cm.SECT_REPLAY,
              timeout=4000)
    stim.read(gr.top.SECT_BYTES, SECTOR_DATA_BYTES)
    stim.read(gr.top.CNT_SECTORS, stim.sectors_done)
    stim.add(f"RRANGE {gr.top.SECT_STATUS:03x} 0 {ALL:x} {ALL:x}", 4)
    stim.add(f"RRANGE {gr.top.SECT_STATUS:03x} 0 {gs.SECT_LOL:x} {gs.SECT_LOL:x}", 4)
    stim.write(gr.top.IRQ_STATUS, gs.IRQ_ALL)


# RECOVERY AFTER AN ASPERITY
def recovery_sector(stim, rng, delay, name, amplitude, tau, phase=0.0):
    """One asperity sector judged from 64 symbols after the asperity ends.

    Bits up to CLEAN_AHEAD symbols before the asperity must be right. From
    the end of the asperity plus 64 symbols (and the margin) every decoder
    bit must be right and unerased. The byte that holds that symbol is
    judged on its later lanes for the written bits alone, and every byte
    after it for bits and erasures. The tentative decisions and the
    sampling phase are judged from the same point by the recovery monitor.
    """
    position = int(rng.integers(ASPERITY_FIRST[0], ASPERITY_FIRST[1] + 1))
    first = DATA_START + position
    events = [(gl.EVENT_ASPERITY, first, first, amplitude, ASPERITY_RISE)]
    channel = draw_channel(rng, ASPERITY_PPM, events, phase)
    channel.snr_db = noise_snr_db(ASPERITY_NOISE_CODES)
    data = gr.top.random_data(rng, SECTOR_DATA_BYTES)
    sector = gl.loop_sector(rng, name, data, channel, pad=SECTOR_PAD)
    if sector.mark_end + 1 != DATA_START:
        raise cm.ModelError(f"{name}: data start at symbol {sector.mark_end + 1}, not {DATA_START}")
    floor = gl.ASPERITY_END * ch.preamble_peak(channel.pw50, channel.amplitude)
    end = gr.asperity_end(first, amplitude, floor, ASPERITY_RISE, tau)
    judged = end + RECOVERY_SYMBOLS + RECOVERY_MARGIN
    if judged + 256 > DATA_START + 8 * SECTOR_DATA_BYTES:
        raise cm.ModelError(f"{name}: the asperity ends too late in the sector")
    stim.note(f"{name}: start {channel.phase:+.3f} UI, {channel.ppm:+.0f} ppm, asperity of "
              f"{amplitude:.0f} codes decaying over {tau:.0f} symbols from data symbol {position}, "
              f"ends at symbol {end}, bits judged from symbol {judged}")

    tag = stim.take_tag()
    stim.add("XWCLR")
    for k, byte in enumerate(data):
        care = 0
        for lane in range(cm.LANES):
            symbol = DATA_START + cm.LANES * k + lane
            if symbol < first - CLEAN_AHEAD or symbol >= judged:
                care |= 1 << lane
        flags = int(k == 0) | int(k == SECTOR_DATA_BYTES - 1) << 1
        if DATA_START + cm.LANES * k < judged:
            stim.add(f"XE {int(byte):02x} {care:02x} {flags:x} {tag:02x}")
        else:
            stim.add(f"XW {int(byte):02x} 00 {flags:x} {tag:02x}")
    play_sector(stim, sector, delay, tau)
    stim.add("WXE 8000", 4000)
    stim.add("WXW 8000", 4000)
    stim.add("XWCHK 0 0 0")
    sector_done(stim, tag)


def test_asperity_lol_recovery(stim, rng):
    """Asperities of 40 codes decaying over 300 symbols, baseline loop on, loss of lock at reset."""
    delay = reset_setup(stim, blw=True, adapt_start=0)
    stim.add("XREC")
    for draw in range(BLW_ON_DRAWS):
        recovery_sector(stim, rng, delay, f"ta40_{draw:02d}", BLW_ON_AMPLITUDE, BLW_ON_TAU)
    stim.add(f"XRECCHK {BLW_ON_DRAWS:x}")


def test_asperity_lol_recovery_blw_off(stim, rng):
    """Asperities of 48 and 64 codes decaying over 500 symbols with the baseline loop off."""
    delay = reset_setup(stim, blw=False, adapt_start=0)
    stim.add("XREC")
    for draw in range(BLW_OFF_DRAWS):
        amplitude = BLW_OFF_AMPLITUDES[draw % len(BLW_OFF_AMPLITUDES)]
        recovery_sector(stim, rng, delay, f"ta{int(amplitude)}_{draw:02d}", amplitude, BLW_OFF_TAU)
    stim.add(f"XRECCHK {BLW_OFF_DRAWS:x}")


# PHASE STEPS
def slip_sector(stim, rng, delay, name, step=None):
    """One live sector with a phase step in its data, or none.

    No bit may reach the decoder wrong and unerased, and every byte must
    come framed after the mark. A declaration cannot come before the step,
    so erasures may reach back only as far as a declaration's own reach
    ahead of the step, and a sector without a step may have none.
    """
    position = int(rng.integers(SLIP_FIRST[0], SLIP_FIRST[1] + 1))
    first = DATA_START + position
    events = [] if step is None else [(gl.EVENT_PHASE, first, first, step, 0.0)]
    channel = draw_channel(rng, float(rng.uniform(-SLIP_PPM, SLIP_PPM)), events)
    data = gr.top.random_data(rng, SECTOR_DATA_BYTES)
    sector = gl.loop_sector(rng, name, data, channel, pad=SECTOR_PAD)
    if sector.mark_end + 1 != DATA_START:
        raise cm.ModelError(f"{name}: data start at symbol {sector.mark_end + 1}, not {DATA_START}")
    if step is None:
        allowed = [0] * SECTOR_DATA_BYTES
        stim.note(f"{name}: start {channel.phase:+.3f} UI, {channel.ppm:+.1f} ppm, no step")
    else:
        guard = stim.active.erase_guard
        earliest = gs.erase_start(first, delay, guard)
        allowed = gs.erasable_from(sector, first, delay, guard, SECTOR_DATA_BYTES)
        stim.note(f"{name}: start {channel.phase:+.3f} UI, {channel.ppm:+.1f} ppm, step of "
                  f"{step:+.2f} UI at data symbol {position} (symbol {first}), erasures allowed from "
                  f"symbol {earliest}")

    tag = stim.take_tag()
    stim.add("XWCLR")
    gr.expect_written(stim, data, tag, False, allowed)
    play_sector(stim, sector, delay)
    stim.add("WXW 8000", 4000)
    stim.add("XWCHK 0 0 0")
    sector_done(stim, tag)


def test_slip_erased(stim, rng):
    """Phase steps of 0.35 and 0.5 UI either way in live sectors at -100 to +100 ppm."""
    delay = reset_setup(stim, blw=False, adapt_start=None)
    slip_sector(stim, rng, delay, "no_step")
    for draw in range(SLIP_DRAWS_PER_STEP):
        for step in SLIP_STEPS_UI:
            name = f"step_{'p' if step > 0 else 'm'}{int(round(abs(step) * 100)):03d}_{draw}"
            slip_sector(stim, rng, delay, name, step)


TESTS = {
    "asperity_lol_recovery": test_asperity_lol_recovery,
    "asperity_lol_recovery_blw_off": test_asperity_lol_recovery_blw_off,
    "slip_erased": test_slip_erased,
}


def register(space):
    """Add the recovery and slip erasure tests to gen_top's table."""
    space["TESTS"].update(TESTS)
