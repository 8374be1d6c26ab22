import dataclasses
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import channel as ch  # noqa: E402
import crb_model as cm  # noqa: E402
from crb_model import (  # noqa: E402
    ADAPT_START, CNT_FAULT, CNT_SECTORS, CNT_SYNC_MISS, EQ_ADAPT_MASK, EQ_COEF0, EQ_LMS, FE_AGC,
    FE_BLW, FE_GAIN, FLT_HOLDOFF, FLT_MASK, FLT_SAT, QUIET_FAULTS, RB_BASELINE, RB_COEF0, RB_FREQ,
    RB_GAIN, SECTOR_BYTES, SECT_BYTES, SECT_STATUS, TR_CTRL, TR_FREQ, TR_PHASE, TR_ZPS_TARGET,
)
import head_channel as hc  # noqa: E402

# LOOP CHANNEL
PW50 = 2.0  # UI
AMPLITUDE = 18.0  # codes at an isolated transition peak, +6 dB stays inside the ADC
LOOP_TARGET = (24, 24, -24, -24)  # EPR4, the usual target for a Lorentzian channel
# Operating points. At phase 0 each transition lies midway between two samples.
# PEAK_PHASE samples each transition at its peak instead, where the FIR table
# and the zero-phase-start target differ and the detector margins move.
PEAK_PHASE = -0.5  # UI
NOMINAL_SNR_DB = 24.0  # symbol response energy over noise variance at the ADC
LOCK_SYMBOL = 256
LOCK_TOLERANCE = 0.1  # UI
LOCK_PREAMBLE = 512
ASPERITY_TAU = 500.0  # symbols
ASPERITY_END = 0.1  # of the preamble peak

# HEAD MODEL EVENTS
EVENT_GAIN = 0
EVENT_PHASE = 1
EVENT_ASPERITY = 2
EVENT_CODE = 3

# REGISTER FIELDS
TR_LOOP_EN = 1 << 0
TR_ZPS_EN = 1 << 1
LOOP_ENABLE = 1 << 8  # FE_AGC and FE_BLW
LMS_ENABLE = 1 << 4
SECT_SYNC_FOUND = 1 << 8
SECT_LOCKED = 1 << 14
SECT_FAULT = 1 << 13
SECT_SATURATION = 1 << 16
IRQ_SECTOR_DONE = 1 << 0
ALL = 0xFFFFFFFF
PHASE_STEPS = 128
FREQ_ONE = 1 << 16  # TR_FREQ units per step per clock
MAIN_TAPS_OUT = 0x3FF & ~(1 << 4 | 1 << 5)


@dataclasses.dataclass
class Channel:
    pw50: float = PW50
    amplitude: float = AMPLITUDE
    snr_db: float = NOMINAL_SNR_DB  # None for no noise
    ppm: float = 0.0
    phase: float = 0.0  # UI at the first beat
    reference: int = -1  # word at which phase holds, -1 for the word at the first beat
    gain_db: float = 0.0
    corner: float = 0.0  # high-pass corner, fraction of the symbol rate
    offset: float = 0.0  # codes
    seed: int = 1
    events: list = dataclasses.field(default_factory=list)  # (kind, first, last, a, b)
    taps: tuple = None  # symbol response instead of the Lorentzian, response units
    unit: float = None  # codes for a response of 1.0 with taps, ADC_SCALE when None
    run_on: int = 0  # idle beats after the gate that still read the sector's track


@dataclasses.dataclass
class LoopSector:
    name: str
    data: np.ndarray
    bits: np.ndarray
    mark_end: int
    preamble: int
    channel: Channel
    check_lock: bool = False
    lock_from: int = LOCK_SYMBOL
    tolerance: float = LOCK_TOLERANCE

    @property
    def beats(self):
        return -(-len(self.bits) // cm.LANES)


# TABLES
_TABLES = {}


def fdts_image(target):
    """FDTS register image of a target, with the target word, from the model."""
    if target not in _TABLES:
        import fdts_tables

        table = fdts_tables.derive(target)
        _TABLES[target] = fdts_tables.register_image(table, with_target=True)
    return _TABLES[target]


def equalizer(pw50=PW50, amplitude=AMPLITUDE, target=LOOP_TARGET, phase=0.0):
    coef, delay, _ = ch.equalizer_table(pw50, amplitude, target, phase=phase)
    return coef, delay


def zps_target(pw50=PW50, amplitude=AMPLITUDE, phase=0.0):
    """Preamble phase at the nominal sampling phase, in phase-word steps.

    The zero-phase-start phase of two preamble beats of front-end samples
    s(n), lane 0 of the first beat at n = 0: I = sum s(n) cos(pi n / 2),
    Q = -sum s(n) sin(pi n / 2), phase = atan2(Q, I) / (2 pi) of the 4 UI
    period, in steps of 1/128 UI modulo 1 UI.
    """
    bits = np.resize(np.array(ch.PREAMBLE_UNIT, dtype=np.uint8), 64)
    s = 4.0 * ch.lorentzian_signal(bits, np.arange(32, 48, dtype=float) + phase, pw50, amplitude)
    n = np.arange(16)
    i_sum = float(np.sum(s * np.cos(math.pi * n / 2)))
    q_sum = -float(np.sum(s * np.sin(math.pi * n / 2)))
    turn = math.atan2(q_sum, i_sum) / (2 * math.pi)
    return int(round(turn * 4 * PHASE_STEPS)) % PHASE_STEPS


# SECTORS
def loop_sector(rng, name, data, channel, preamble=LOCK_PREAMBLE, pattern=0xDDE14975, length=32,
                pad=24, check_lock=False):
    data = np.asarray(data, dtype=np.uint8)
    bits, mark_end = ch.sector_layout(data, preamble, pattern, length, pad)
    total = -(-len(bits) // cm.LANES) * cm.LANES
    unit = np.array(ch.PREAMBLE_UNIT, dtype=np.uint8)
    bits = np.concatenate((bits, np.resize(unit, total - len(bits))))
    return LoopSector(name, data, bits, mark_end, preamble, channel, check_lock)


def channel_values(channel):
    """Head model settings of a channel, as sent and as the replica uses them."""
    c = channel
    if c.taps:
        unit = ch.ADC_SCALE if c.unit is None else c.unit
        sigma = 0.0 if c.snr_db is None else ch.noise_sigma(np.asarray(c.taps) * unit, c.snr_db)
        amplitude = float(unit)
        peak = unit * float(np.max(np.abs(ch.response_output(
            np.resize(np.array(ch.PREAMBLE_UNIT, dtype=np.uint8), 64), c.taps)[16:])))
    else:
        amplitude = c.amplitude
        sigma = 0.0 if c.snr_db is None else ch.lorentzian_sigma(c.pw50, c.amplitude, c.snr_db)
        peak = ch.preamble_peak(c.pw50, c.amplitude)
    gain = 10.0 ** (c.gain_db / 20.0)
    values = dict(pw50=c.pw50, amplitude=amplitude, noise=sigma, ppm=c.ppm, phase=c.phase,
                  reference=c.reference, gain=gain, corner=c.corner, offset=c.offset,
                  seed=c.seed, ta_tau=ASPERITY_TAU, ta_floor=ASPERITY_END * peak * gain)
    for j, tap in enumerate(c.taps or ()):
        values[f"tap{j}"] = float(tap)
    if c.run_on:
        values["run_on"] = c.run_on
    return values


def replica(sector):
    """Python copy of the head model for the sector, at the word it holds."""
    v = channel_values(sector.channel)
    taps = [v.get(f"tap{j}", 0.0) for j in range(4)] if sector.channel.taps else None
    return hc.HeadChannel(sector.bits, pw50=v["pw50"], amplitude=v["amplitude"], noise=v["noise"],
                          ppm=v["ppm"], phase=v["phase"], gain=v["gain"], corner=v["corner"],
                          offset=v["offset"], seed=v["seed"], ta_tau=v["ta_tau"],
                          ta_floor=v["ta_floor"], taps=taps, events=sector.channel.events)


def emit_sector(stim, sector, delay, hook=None, target=LOOP_TARGET, expect=None):
    """Head model commands of one sector, played by HS.

    Values go out with 17 significant digits, so the head model and the
    replica compute with the same doubles. expect, when given, is the
    replica's (codes, near) pair, checked beat by beat.
    """
    stim.add(f"HN {sector.name}")
    values = channel_values(sector.channel)
    values.update(check_lock=int(sector.check_lock), lock_from=sector.lock_from,
                  preamble=sector.preamble, eq_delay=delay, tolerance=sector.tolerance)
    if stim.centre:
        values["centre"] = stim.centre
    for j, tap in enumerate(cm.taps4(target)):
        values[f"target{j}"] = tap
    for key, value in values.items():
        stim.add(f"HC {key} {float(value):.17g}")
    for first in range(0, len(sector.bits), 256):
        chunk = sector.bits[first : first + 256]
        word = sum(int(b) << k for k, b in enumerate(chunk))
        stim.add(f"HB {len(chunk)} {word:x}")
    for kind, first, last, a, b in sector.channel.events:
        stim.add(f"HE {kind} {first} {last} {float(a):.17g} {float(b):.17g}")
    if expect is not None:
        codes, near = expect
        for beat in range(len(codes)):
            word = cm.adc_word(codes[beat])
            skip = sum(int(near[beat, lane]) << lane for lane in range(cm.LANES))
            stim.add(f"HX {word:012x} {skip:02x}")
    if hook is not None:
        hook()
    stim.add("HS", sector.beats)


def play(stim, sectors, delay, gap=40, lead=10, tail=12, loose=False, hook=None,
         target=LOOP_TARGET, expect=None):
    """Play modelled sectors with gaps and queue the written data as the decoder output.

    With loose set, only the framing flags and the tag of the decoder beats
    are compared. hook adds commands to each sector before it is played.
    """
    for sector in sectors:
        tag = stim.take_tag()
        count = len(sector.data)
        for k, byte in enumerate(sector.data):
            flags = int(k == 0) | int(k == count - 1) << 1 | int(loose) << 4
            stim.add(f"E {int(byte):02x} 00 {flags:x} {tag:02x}")
        stim.counts["sectors"] += 1
        stim.irq |= IRQ_SECTOR_DONE
        stim.loop_last = (tag, count)
    stim.add(f"I {lead:x}", lead)
    for k, sector in enumerate(sectors):
        if k:
            stim.add(f"I {gap:x}", gap)
        emit_sector(stim, sector, delay, hook, target, expect)
    stim.add(f"I {tail:x}", tail)


def wait_loop_sectors(stim, timeout=4000):
    """Wait for the detector and the decoder. A sector whose mark is missed
    delivers nothing, so the wait is kept short."""
    stim.add(f"WL {timeout:x}", 400)
    stim.wait_sectors(timeout)


def check_loop_status(stim, locked=None):
    """Status of the last modelled sector: mark found, every byte delivered, no fault."""
    tag, count = stim.loop_last
    mask = ALL & ~(0xFFFF << 16) & ~SECT_LOCKED
    value = tag | SECT_SYNC_FOUND
    if locked is not None:
        mask |= SECT_LOCKED
        value |= SECT_LOCKED if locked else 0
    stim.read(SECT_STATUS, value, mask)
    stim.read(SECT_BYTES, count)
    stim.read(CNT_SECTORS, stim.counts["sectors"])
    stim.read(CNT_SYNC_MISS, stim.counts["miss"])
    stim.read(CNT_FAULT, 0)


# SETUP
def program_loops(g, stim, target=LOOP_TARGET, coef=None, timing=True, lms=False, agc=False,
                  blw=False, data_bytes=128, adapt_start=None, phase=0.0):
    """Quiet faults, the target's FDTS tables, the FIR table and the loop enables.
    ADAPT_START keeps its reset value unless adapt_start is given. The FIR table
    and the zero-phase-start target are those of the operating point phase."""
    for addr, value in QUIET_FAULTS:
        stim.write(addr, value)
    for addr, value in fdts_image(target):
        stim.write(addr, value)
    table, delay = equalizer(target=target, phase=phase)
    # The head model aligns its decision checks to this operating point.
    stim.centre = phase
    for tap, value in enumerate(coef or table):
        stim.write(EQ_COEF0 + 4 * tap, value & 0x3FF)
    stim.write(TR_CTRL, (TR_LOOP_EN | TR_ZPS_EN) if timing else 0)
    stim.write(TR_ZPS_TARGET, zps_target(phase=phase))
    stim.write(FE_AGC, 0x8 | (LOOP_ENABLE if agc else 0))
    stim.write(FE_BLW, 0x8 | (LOOP_ENABLE if blw else 0))
    stim.write(EQ_LMS, 0x8 | (LMS_ENABLE if lms else 0))
    # The gain and LMS loops both set the signal scale, so with both running
    # the two main taps of the table stay out of the adaptation.
    stim.write(EQ_ADAPT_MASK, MAIN_TAPS_OUT if (lms and agc) else 0x3FF)
    if adapt_start is not None:
        stim.write(ADAPT_START, adapt_start)
    stim.write(SECTOR_BYTES, data_bytes)
    stim.commit()
    return delay


# TESTS
def test_head_open_loop(g, stim, rng):
    """Model self-check with the timing loop off.

    The channel phase holds at word 0, and the programmed phase and frequency
    cancel the channel's phase and frequency offsets, so every sector must
    meet the lock rule and deliver the written data.
    """
    delay = program_loops(g, stim, timing=False)
    cases = ((0.0, 0.0), (0.25, 0.0), (-0.375, 0.0), (0.0, 200.0), (0.125, -200.0))
    for index, (phase, ppm) in enumerate(cases):
        stim.note(f"open loop: start {phase:+.3f} UI, {ppm:+.0f} ppm")
        steps = int(round(-phase * PHASE_STEPS)) % PHASE_STEPS
        freq = int(round(-ppm * 1e-6 * cm.LANES * PHASE_STEPS * FREQ_ONE))
        stim.write(TR_PHASE, steps)
        stim.write(TR_FREQ, freq & 0xFFFFF)
        stim.commit()
        channel = Channel(phase=phase, ppm=ppm, reference=0, seed=int(rng.integers(1, 1 << 30)))
        sector = loop_sector(rng, f"open_{index}", g["random_data"](rng, 128), channel,
                             check_lock=True)
        play(stim, [sector], delay)
        wait_loop_sectors(stim)
        check_loop_status(stim)
        stim.check_irq()


LOCK_DATA_BYTES = 512


def test_lock_target(g, stim, rng):
    """Lock within 256 preamble symbols from +-0.5 UI at +-200 ppm, five seeds each.

    The data field is long enough that 200 ppm left untracked drifts by over
    0.8 UI after symbol 256, so a loop that only makes the zero-phase-start
    move cannot pass.
    """
    delay = program_loops(g, stim, data_bytes=LOCK_DATA_BYTES)
    for phase in (0.5, -0.5):
        for ppm in (200.0, -200.0):
            for seed in range(5):
                name = f"lock_{'p' if phase > 0 else 'm'}05_{'p' if ppm > 0 else 'm'}200_s{seed}"
                channel = Channel(phase=phase, ppm=ppm, seed=int(rng.integers(1, 1 << 30)))
                sector = loop_sector(rng, name, g["random_data"](rng, LOCK_DATA_BYTES), channel,
                                     check_lock=True)
                play(stim, [sector], delay)
                wait_loop_sectors(stim)
                check_loop_status(stim)
                stim.check_irq()


def model_mse(coef, sector, delay, first, last, target=LOOP_TARGET):
    """Mean squared detector error of the bit-true front end and FIR at phase 0.

    The channel is sampled at the nominal phase with the sector's noise
    level, quantized as the ADC does, and the error is the equalized sample
    minus the target output of the written bits, over samples first to last.
    """
    c = sector.channel
    sigma = 0.0 if c.snr_db is None else ch.lorentzian_sigma(c.pw50, c.amplitude, c.snr_db)
    noise_rng = np.random.default_rng(c.seed)
    times = np.arange(len(sector.bits), dtype=float)
    signal = ch.lorentzian_signal(sector.bits, times, c.pw50, c.amplitude)
    codes = ch.adc_codes(signal / ch.ADC_SCALE, noise_rng, sigma / ch.ADC_SCALE)
    y = cm.equalizer(4 * codes.reshape(-1, cm.LANES), [v & 0x3FF for v in coef]).reshape(-1)
    symbols = ch.symbols(sector.bits)
    ideal = np.zeros(len(y))
    for j, tap in enumerate(target):
        ideal[delay + j :] += tap * symbols[: len(y) - delay - j]
    error = y[first : last + 1] - ideal[first : last + 1]
    return float(np.mean(error * error))


def set_mse_window(stim, first, last, limit):
    stim.add(f"HC mse_from {first}")
    stim.add(f"HC mse_to {last + 1}")
    stim.add(f"HC mse_limit {limit:.6g}")


LMS_STEP = 4
LMS_DATA_BYTES = 1024
LMS_WINDOW = 2048  # samples at the end of the sector
LMS_MARGIN = 2.0  # adapted error power over the table's, at most
LMS_DETUNE = 3.0  # detuned start over the table's, at least


def test_loop_lms_detuned(g, stim, rng):
    """Sign-LMS from a far detuned FIR start, with the timing loop closed,
    reaches the error level of the least-squares table: the mean squared
    detector error over the last 2,048 samples is at most twice what the
    model gives for the table at the nominal phase, where the detuned start
    gives at least three times."""
    table, delay = equalizer()
    detuned = list(table)
    detuned[3] = int(table[3] * 0.75)
    detuned[6] = int(table[6] * 0.75)
    detuned[4] = int(table[4] * 1.15)
    detuned[2] += 12
    delay = program_loops(g, stim, coef=detuned, lms=True, data_bytes=LMS_DATA_BYTES)
    stim.write(EQ_LMS, LMS_STEP | LMS_ENABLE)
    stim.commit()
    for index, (phase, ppm) in enumerate(((0.2, 100.0), (-0.3, -150.0))):
        channel = Channel(phase=phase, ppm=ppm, seed=int(rng.integers(1, 1 << 30)))
        sector = loop_sector(rng, f"lms_{index}", g["random_data"](rng, LMS_DATA_BYTES), channel)
        last = len(sector.bits) - 1
        first = last - LMS_WINDOW + 1
        reference = model_mse(table, sector, delay, first, last)
        start = model_mse(detuned, sector, delay, first, last)
        if start < LMS_DETUNE * reference:
            raise cm.ModelError(f"loop_lms: detuned table gives {start:.2f}, table {reference:.2f}")
        stim.note(f"LMS: table error power {reference:.2f}, detuned {start:.2f}")
        play(stim, [sector], delay,
             hook=lambda: set_mse_window(stim, first, last, LMS_MARGIN * reference))
        wait_loop_sectors(stim)
        check_loop_status(stim)
        stim.check_irq()


GAIN_TOLERANCE = 0.06  # of the expected gain


GAIN_LOCK_SYMBOL = 512
GAIN_PREAMBLE = 768


def test_loop_gain_channel(g, stim, rng):
    """With the timing loop closed, the gain loop takes the front-end gain
    from 1.0 to the inverse of a +6 dB or -6 dB channel gain error, within
    6 %, and every sector locks and delivers its data. The lock target holds
    at the nominal gain only, and at -6 dB the preamble decisions need the
    gain loop first, so the lock rule is applied from symbol 512 of a
    768-symbol preamble. The gain loop has to act on the preamble, ahead of
    tracking, so ADAPT_START is 0."""
    delay = program_loops(g, stim, agc=True, data_bytes=512, adapt_start=0)
    for index, gain_db in enumerate((6.0, -6.0, 6.0, -6.0)):
        channel = Channel(phase=0.25 if index % 2 else -0.25, ppm=100.0 * (1 - 2 * (index // 2)),
                          gain_db=gain_db, seed=int(rng.integers(1, 1 << 30)))
        sector = loop_sector(rng, f"gain_{index}", g["random_data"](rng, 512), channel,
                             preamble=GAIN_PREAMBLE, check_lock=True)
        sector.lock_from = GAIN_LOCK_SYMBOL
        play(stim, [sector], delay)
        wait_loop_sectors(stim)
        check_loop_status(stim)
        want = 256.0 / 10.0 ** (gain_db / 20.0)
        stim.add(f"RRANGE {RB_GAIN:03x} {int(math.ceil(want * (1 - GAIN_TOLERANCE))):x} "
                 f"{int(math.floor(want * (1 + GAIN_TOLERANCE))):x} 3ff", 4)
        stim.check_irq()


BASELINE_TOLERANCE = 3  # quarter codes


def test_loop_baseline_offset(g, stim, rng):
    """With the timing loop closed, the baseline loop removes a DC offset
    behind a high-pass channel: the estimate ends within 3 quarter codes of
    four times the offset, and every sector locks and delivers its data."""
    delay = program_loops(g, stim, blw=True, data_bytes=512)
    for index, (offset, corner) in enumerate(((3.0, 0.002), (-4.0, 0.005), (2.0, 0.01))):
        channel = Channel(offset=offset, corner=corner, phase=0.1 * index, ppm=-80.0,
                          seed=int(rng.integers(1, 1 << 30)))
        sector = loop_sector(rng, f"baseline_{index}", g["random_data"](rng, 512), channel,
                             check_lock=True)
        play(stim, [sector], delay)
        wait_loop_sectors(stim)
        check_loop_status(stim)
        want = int(round(4 * offset))
        stim.add(f"RRANGES {RB_BASELINE:03x} {(want - BASELINE_TOLERANCE) & 0x3FF:x} "
                 f"{(want + BASELINE_TOLERANCE) & 0x3FF:x} 3ff", 4)
        stim.check_irq()


OVERDRIVE_FIRST = 1600  # symbols
OVERDRIVE_LAST = 4799
OVERDRIVE = 3.0
FROZEN = [RB_GAIN, RB_FREQ, RB_BASELINE] + [RB_COEF0 + 4 * k for k in range(10)]


def test_loop_freeze(g, stim, rng):
    """A saturation fault with every loop in its freeze mask holds the gain,
    frequency, baseline and every coefficient exactly: two readbacks taken
    inside a 3x overdrive, 120 beats apart, are equal. The same sector with
    the freeze bits cleared first shows that the gain loop does move there."""
    delay = program_loops(g, stim, lms=True, agc=True, blw=True, data_bytes=768)
    stim.write(FLT_SAT, 0x1008)  # 8 full-scale codes in a 16-beat window
    stim.write(FLT_HOLDOFF, 0x8)
    first_beat = OVERDRIVE_FIRST // cm.LANES + 40
    for index, mask in enumerate((0x1E1F1F10, 0x1E1F1F1F)):
        stim.write(FLT_MASK, mask)
        stim.commit()
        channel = Channel(phase=0.3, ppm=150.0, offset=1.0, corner=0.002,
                          seed=int(rng.integers(1, 1 << 30)),
                          events=[(EVENT_GAIN, OVERDRIVE_FIRST, OVERDRIVE_LAST, OVERDRIVE, 0.0)])
        sector = loop_sector(rng, f"freeze_{index}", g["random_data"](rng, 768), channel)
        play(stim, [sector], delay, loose=True)
        stim.add(f"WB {first_beat:x} 4000", 0)
        for addr in FROZEN if index else [RB_GAIN]:
            stim.add(f"RS {addr:03x}", 4)
        stim.add(f"WB {first_beat + 120:x} 4000", 0)
        for addr in FROZEN if index else [RB_GAIN]:
            stim.add(f"{'RSAME' if index else 'RDIFF'} {addr:03x}", 4)
        wait_loop_sectors(stim)
        tag, count = stim.loop_last
        stim.read(SECT_STATUS, tag | SECT_SYNC_FOUND | (1 << 13) | (1 << 16),
                  (0x0001FFFF | (1 << 13)) & ~SECT_LOCKED)
        stim.read(CNT_FAULT, index + 1)
        stim.irq |= 1 << 4
        stim.check_irq()


# FREEZE EDGES
EDGE_BYTES = 768
EDGE_SATURATION = 0x0101  # one full-scale code in one-beat windows
EDGE_OVERDRIVE = 6.0
EDGE_FIRST = 200  # beats, past ADAPT_START and TR_SWITCH at their reset values
EDGE_LAST = 215
EDGE_HOLDOFFS = (8, 0)
ACQ_EDGE_FIRST = 26  # beats, inside timing acquisition
ACQ_EDGE_LAST = 29
ACQ_EDGE_HOLDOFFS = (4, 3)


def freeze_edge_sectors(g, stim, rng, name, first, last, holdoffs):
    """One sector per holdoff, overdriven on beats first to last, with every
    loop closed and named by the saturation mask. The replica must flag
    exactly those beats and the one after them, and the status reports the
    saturation alone."""
    delay = program_loops(g, stim, lms=True, agc=True, blw=True, data_bytes=EDGE_BYTES)
    stim.write(FLT_SAT, EDGE_SATURATION)
    stim.write(FLT_MASK, cm.reset_value("FLT_MASK"))
    for index, holdoff in enumerate(holdoffs):
        stim.write(FLT_HOLDOFF, holdoff)
        stim.commit()
        events = [(EVENT_GAIN, cm.LANES * first, cm.LANES * last + cm.LANES - 1, EDGE_OVERDRIVE, 0.0)]
        channel = Channel(phase=0.3, ppm=150.0, seed=int(rng.integers(1, 1 << 30)), events=events)
        sector = loop_sector(rng, f"{name}_{index}", g["random_data"](rng, EDGE_BYTES), channel)
        codes, _ = replica(sector).codes(sector.beats)
        full = ((codes == cm.ADC_MAX) | (codes == cm.ADC_MIN)).any(axis=1)
        flagged = np.flatnonzero(full | np.concatenate(([False], full[:-1])))
        if list(flagged) != list(range(first, last + 2)):
            raise cm.ModelError(f"{name}: the replica flags beats {flagged.tolist()}")
        stim.note(f"{name}: saturation on beats {first} to {last + 1}, holdoff {holdoff}, "
                  f"updates expected from beats {first - 1} and {last + holdoff + 2}")
        play(stim, [sector], delay, loose=True)
        wait_loop_sectors(stim)
        tag, _ = stim.loop_last
        stim.read(SECT_STATUS, tag | SECT_SYNC_FOUND | SECT_FAULT | SECT_SATURATION,
                  0xFF | SECT_SYNC_FOUND | SECT_FAULT | (0xF << 16))
        stim.read(CNT_FAULT, index + 1)
        stim.irq |= g["IRQ_FAULT"]
        stim.check_irq()


def test_loop_freeze_edges(g, stim, rng):
    """A short overdrive after ADAPT_START, once with the reset holdoff and
    once with none. The freeze checker sees, for each loop, the update of
    the beat before the first flagged beat and of the first beat after the
    holdoff."""
    freeze_edge_sectors(g, stim, rng, "freeze_edges", EDGE_FIRST, EDGE_LAST, EDGE_HOLDOFFS)


def test_loop_freeze_acquisition(g, stim, rng):
    """The same on preamble beats that timing acquisition uses, before
    ADAPT_START, so only the timing loop is offered the beats around the
    freeze. Both holdoffs end inside the acquisition errors of the reset
    TR_SWITCH (beats 20 to 47), so both ends of the frozen run are checked
    at the acquisition stage."""
    if (ACQ_EDGE_LAST + 1 + max(ACQ_EDGE_HOLDOFFS)) * cm.LANES >= cm.reset_value("TR_SWITCH"):
        raise cm.ModelError("freeze_acquisition: the holdoff reaches the tracking errors")
    freeze_edge_sectors(g, stim, rng, "freeze_acquisition", ACQ_EDGE_FIRST, ACQ_EDGE_LAST,
                        ACQ_EDGE_HOLDOFFS)


def test_loop_back_to_back(g, stim, rng):
    """Sectors at the minimum gap, each from its own phase and frequency
    offset, each meeting the lock rule and delivering its data."""
    delay = program_loops(g, stim, lms=True, agc=True, blw=True, data_bytes=384)
    sectors = []
    for index, (phase, ppm, gain_db) in enumerate(
        ((0.5, 200.0, 0.0), (-0.5, -200.0, 3.0), (0.25, -200.0, -3.0), (-0.375, 200.0, 1.0))
    ):
        channel = Channel(phase=phase, ppm=ppm, gain_db=gain_db, seed=int(rng.integers(1, 1 << 30)))
        sectors.append(loop_sector(rng, f"b2b_{index}", g["random_data"](rng, 384), channel,
                                   check_lock=True))
    play(stim, sectors, delay, gap=7)
    wait_loop_sectors(stim)
    check_loop_status(stim)
    stim.check_irq()


def test_loop_full_sector(g, stim, rng):
    """Full 4,096-byte sectors end to end with every loop closed, at the
    nominal SNR, checked against the written data, with timing lock in the
    status at the end. The channel gain is 2 dB and -3 dB off, which the
    gain loop must take out on the preamble, so ADAPT_START is 0."""
    delay = program_loops(g, stim, lms=True, agc=True, blw=True, data_bytes=4096, adapt_start=0)
    for index, (phase, ppm, gain_db, offset, corner) in enumerate(
        ((0.3, -150.0, 2.0, 2.0, 0.002), (-0.45, 180.0, -3.0, -1.0, 0.005))
    ):
        channel = Channel(phase=phase, ppm=ppm, gain_db=gain_db, offset=offset, corner=corner,
                          seed=int(rng.integers(1, 1 << 30)))
        sector = loop_sector(rng, f"full_{index}", g["random_data"](rng, 4096), channel,
                             check_lock=True)
        play(stim, [sector], delay)
        wait_loop_sectors(stim, timeout=12000)
        check_loop_status(stim, locked=True)
        stim.check_irq()


# MEASURES OF THE SPECIFICATION
# These run with the timing loop off and the word held at 0, where the
# replica gives the exact codes, so the least-squares references are
# computed on the very samples the block sees.
def program_held(g, stim, data_bytes, target=LOOP_TARGET, coef=None, agc=0x8, blw=0x8,
                 lms=0x8, gain=0x100, adapt_start=None):
    for addr, value in QUIET_FAULTS:
        stim.write(addr, value)
    for addr, value in fdts_image(target):
        stim.write(addr, value)
    for tap, value in enumerate(coef or cm.Settings().eq_coef):
        stim.write(EQ_COEF0 + 4 * tap, value & 0x3FF)
    stim.write(TR_CTRL, 0)
    stim.write(TR_PHASE, 0)
    stim.write(TR_FREQ, 0)
    stim.write(FE_GAIN, gain)
    stim.write(FE_AGC, agc)
    stim.write(FE_BLW, blw)
    stim.write(EQ_LMS, lms)
    stim.write(EQ_ADAPT_MASK, 0x3FF)
    if adapt_start is not None:
        stim.write(ADAPT_START, adapt_start)
    stim.write(SECTOR_BYTES, data_bytes)
    stim.commit()


def ideal_samples(head, count, delay, target):
    symbols = np.array([head.symbol(n) for n in range(-delay - 4, count)])
    ideal = np.zeros(count)
    for j, tap in enumerate(target):
        ideal += tap * symbols[4 - j : 4 - j + count]
    return ideal


def bit_true_error(codes, coef, gain, ideal):
    """Equalized minus ideal with the bit-true front end (no offset, no baseline) and FIR."""
    x = cm.sat8((4 * codes.reshape(-1).astype(np.int64) * gain + 128) >> 8)
    y = cm.equalizer(x.reshape(-1, cm.LANES), [c & 0x3FF for c in coef]).reshape(-1)
    return y - ideal


def test_head_model_codes(g, stim, rng):
    """The head model's codes equal the Python replica's, with the word held,
    for a Lorentzian sector with every impairment and event and for a
    sector through a symbol response with a high-pass corner. The events lie
    after the sync mark, and only the framing of the decoder beats is
    compared."""
    cases = (
        (LOOP_TARGET, Channel(phase=0.1, ppm=60.0, gain_db=2.0, corner=0.005, offset=1.5,
                              reference=0, seed=int(rng.integers(1, 1 << 30)),
                              events=[(EVENT_ASPERITY, 400, 0, 60.0, 6.0),
                                      (EVENT_GAIN, 1000, 1150, 0.05, 0.0),
                                      (EVENT_PHASE, 1500, 1700, 0.4, 0.0),
                                      (EVENT_GAIN, 2000, 2100, 2.5, 0.0),
                                      (EVENT_CODE, 2400, 2900, 0.0, 29.0)])),
        (cm.Settings().target, Channel(taps=(1.0, 0.4, -0.1), corner=0.0005, offset=-0.7,
                                       reference=0, ppm=-50.0,
                                       seed=int(rng.integers(1, 1 << 30)))),
    )
    for index, (target, channel) in enumerate(cases):
        coef, delay = equalizer() if channel.taps is None else (None, 3)
        program_held(g, stim, 384, target=target, coef=coef)
        sector = loop_sector(rng, f"codes_{index}", g["random_data"](rng, 384), channel,
                             preamble=128)
        head = replica(sector)
        codes, near = head.codes(sector.beats)
        if index == 0:
            if head.ta_end < 0:
                raise cm.ModelError("head_model_codes: the asperity does not end in the sector")
            stim.note(f"replica: asperity ends at symbol {head.ta_end}, "
                      f"{int(near.sum())} samples at a rounding boundary")
        play(stim, [sector], delay, loose=True, target=target, expect=(codes, near))
        wait_loop_sectors(stim)


SPEC_LMS_BYTES = 4096  # more than 32,768 symbols with the preamble
SPEC_LMS_RATIO = 1.2
SPEC_WINDOW = 8192  # last symbols of the sector


def test_loop_lms(g, stim, rng):
    """LMS measure of the specification: from a table within 16 LSB of the
    least-squares coefficients, with EQ_LMS = 0x18, the coefficients read
    after the sector give at most 1.2 times the mean squared error of the
    rounded least-squares coefficients over the last 8,192 symbols."""
    channel = Channel(reference=0, seed=int(rng.integers(1, 1 << 30)))
    sector = loop_sector(rng, "lms_spec", g["random_data"](rng, SPEC_LMS_BYTES), channel)
    head = replica(sector)
    codes, _ = head.codes(sector.beats)
    _, delay = equalizer()
    count = len(codes.reshape(-1))
    x = 4.0 * codes.reshape(-1)
    matrix = np.zeros((count, 10))
    for k in range(10):
        matrix[k:, k] = x[: count - k]
    ideal = ideal_samples(head, count, delay, LOOP_TARGET)
    solution, *_ = np.linalg.lstsq(matrix / 256.0, ideal, rcond=None)
    least = [int(c) for c in np.clip(np.round(solution), -512, 511)]
    start = [c + s for c, s in zip(least, (16, -16, 12, -16, 16, -12, 16, -16, 14, -16))]
    window = slice(count - SPEC_WINDOW, count)
    reference = float(np.mean(bit_true_error(codes, least, 256, ideal)[window] ** 2))
    detuned = float(np.mean(bit_true_error(codes, start, 256, ideal)[window] ** 2))
    if count < 32768 or detuned <= SPEC_LMS_RATIO * reference:
        raise cm.ModelError(f"loop_lms: start {detuned:.3f} against least squares {reference:.3f}")
    stim.note(f"LMS measure: least-squares coefficients {least} give {reference:.3f}, "
              f"the start table {detuned:.3f}")
    program_held(g, stim, SPEC_LMS_BYTES, coef=start, lms=0x18)
    play(stim, [sector], delay, loose=True)
    wait_loop_sectors(stim, timeout=12000)
    stim.add(f"LMSMSE {count - SPEC_WINDOW} {count - 1} {SPEC_LMS_RATIO * reference:.17g}", 60)


SPEC_GAIN_BYTES = 2048  # more than 16,384 symbols with the preamble
SPEC_GAIN_TOLERANCE = 0.04


def test_loop_gain(g, stim, rng):
    """Gain measure of the specification: from FE_GAIN 512 or 128 on a
    channel at the nominal scale, with FE_AGC = 0x108, RB_GAIN after the
    sector is within 4 % of the least-squares gain over the last 8,192
    symbols. The sync mark after the 512-symbol preamble is found only once
    the gain loop has acted on the preamble, so ADAPT_START is 0."""
    coef, delay = equalizer()
    for index, start in enumerate((512, 128)):
        channel = Channel(reference=0, seed=int(rng.integers(1, 1 << 30)))
        sector = loop_sector(rng, f"gain_spec_{index}", g["random_data"](rng, SPEC_GAIN_BYTES),
                             channel)
        head = replica(sector)
        codes, _ = head.codes(sector.beats)
        count = len(codes.reshape(-1))
        ideal = ideal_samples(head, count, delay, LOOP_TARGET)
        window = slice(count - SPEC_WINDOW, count)
        errors = [float(np.mean(bit_true_error(codes, coef, gain, ideal)[window] ** 2))
                  for gain in range(1024)]
        best = int(np.argmin(errors))
        stim.note(f"gain measure from {start}: least-squares gain {best}")
        program_held(g, stim, SPEC_GAIN_BYTES, coef=coef, agc=0x108, gain=start, adapt_start=0)
        play(stim, [sector], delay)
        wait_loop_sectors(stim, timeout=8000)
        check_loop_status(stim)
        low = int(math.ceil(best * (1 - SPEC_GAIN_TOLERANCE)))
        high = int(math.floor(best * (1 + SPEC_GAIN_TOLERANCE)))
        stim.add(f"RRANGE {RB_GAIN:03x} {low:x} {high:x} 3ff", 4)
        stim.check_irq()


SPEC_BLW_BYTES = 4096
SPEC_BLW_CORNER = 1.0 / 2000.0
SPEC_BLW_FROM = 4096
SPEC_BLW_WINDOW = 2048
SPEC_BLW_LIMIT = 0.4


def test_loop_baseline(g, stim, rng):
    """Baseline measure of the specification: {1.0, 0.4, -0.1} at the nominal
    scale behind a high-pass corner at 1/2,000 of the symbol rate, reset
    coefficients and FE_BLW = 0x106; the detector error averaged over each
    2,048-symbol window from symbol 4,096 has an RMS over the windows of at
    most 0.4. The model first shows that without the loop the same sector
    misses it."""
    target = cm.Settings().target
    channel = Channel(taps=(1.0, 0.4, -0.1), corner=SPEC_BLW_CORNER, reference=0,
                      seed=int(rng.integers(1, 1 << 30)))
    sector = loop_sector(rng, "baseline_spec", g["random_data"](rng, SPEC_BLW_BYTES), channel)
    head = replica(sector)
    codes, _ = head.codes(sector.beats)
    count = len(codes.reshape(-1))
    error = bit_true_error(codes, cm.Settings().eq_coef, 256, ideal_samples(head, count, 3, target))
    means = [float(np.mean(error[first : first + SPEC_BLW_WINDOW]))
             for first in range(SPEC_BLW_FROM, count - SPEC_BLW_WINDOW + 1, SPEC_BLW_WINDOW)]
    open_loop = math.sqrt(float(np.mean(np.square(means))))
    if open_loop <= SPEC_BLW_LIMIT:
        raise cm.ModelError(f"loop_baseline: {open_loop:.3f} without the loop, the case is not real")
    stim.note(f"baseline measure: {open_loop:.3f} in the model without the loop")
    program_held(g, stim, SPEC_BLW_BYTES, target=target, blw=0x106)

    def windows():
        stim.add(f"HC drift_from {SPEC_BLW_FROM}")
        stim.add(f"HC drift_window {SPEC_BLW_WINDOW}")
        stim.add(f"HC drift_limit {SPEC_BLW_LIMIT}")

    play(stim, [sector], 3, hook=windows, target=target)
    wait_loop_sectors(stim, timeout=12000)
    check_loop_status(stim)
    stim.check_irq()


def test_loop_reset_faults(g, stim, rng):
    """Clean full sectors with every fault detector at its reset settings:
    no fault may be raised and the written data are delivered."""
    delay = program_loops(g, stim, lms=True, data_bytes=4096)
    for name in ("FLT_SAT", "FLT_TA", "FLT_DROP", "FLT_LOL", "FLT_MASK", "ALT_FLT_TA"):
        stim.write(cm.OFFSETS[name], cm.reset_value(name))
    stim.commit()
    for index, (phase, ppm) in enumerate(((0.2, 150.0), (-0.4, -180.0))):
        channel = Channel(phase=phase, ppm=ppm, seed=int(rng.integers(1, 1 << 30)))
        sector = loop_sector(rng, f"reset_faults_{index}", g["random_data"](rng, 4096), channel,
                             check_lock=True)
        play(stim, [sector], delay)
        wait_loop_sectors(stim, timeout=12000)
        check_loop_status(stim, locked=True)
        stim.check_irq()


TESTS = {
    "head_open_loop": test_head_open_loop,
    "lock_target": test_lock_target,
    "head_model_codes": test_head_model_codes,
    "loop_lms": test_loop_lms,
    "loop_lms_detuned": test_loop_lms_detuned,
    "loop_gain": test_loop_gain,
    "loop_gain_channel": test_loop_gain_channel,
    "loop_baseline": test_loop_baseline,
    "loop_baseline_offset": test_loop_baseline_offset,
    "loop_freeze": test_loop_freeze,
    "loop_freeze_edges": test_loop_freeze_edges,
    "loop_freeze_acquisition": test_loop_freeze_acquisition,
    "loop_back_to_back": test_loop_back_to_back,
    "loop_full_sector": test_loop_full_sector,
    "loop_reset_faults": test_loop_reset_faults,
}


def register(g):
    """Add the loop tests to the generator's table."""
    for name, test in TESTS.items():
        g["TESTS"][name] = lambda stim, rng, test=test: test(g, stim, rng)
