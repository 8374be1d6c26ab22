import dataclasses
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import channel as ch  # noqa: E402
import crb_model as cm  # noqa: E402

# LOOP CHANNEL
PW50 = 2.0  # UI
AMPLITUDE = 18.0  # codes at an isolated transition peak, +6 dB stays inside the ADC
LOOP_TARGET = (24, 24, -24, -24)  # EPR4, the usual target for a Lorentzian channel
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

# REGISTERS
FE_GAIN = 0x100
FE_AGC = 0x108
FE_BLW = 0x10C
EQ_COEF0 = 0x140
EQ_LMS = 0x16C
EQ_ADAPT_MASK = 0x170
TR_CTRL = 0x180
TR_PHASE = 0x184
TR_FREQ = 0x188
TR_GAIN_ACQ = 0x18C
TR_GAIN_TRK = 0x190
TR_SWITCH = 0x194
TR_ZPS_TARGET = 0x198
SECTOR_BYTES = 0x1E0
SECT_STATUS = 0x024
SECT_BYTES = 0x02C
CNT_SECTORS = 0x030
CNT_SYNC_MISS = 0x034
CNT_FAULT = 0x040
RB_GAIN = 0x060
RB_FREQ = 0x064
RB_PHASE = 0x068
RB_BASELINE = 0x06C
RB_COEF0 = 0x080

TR_LOOP_EN = 1 << 0
TR_ZPS_EN = 1 << 1
LOOP_ENABLE = 1 << 8  # FE_AGC and FE_BLW
LMS_ENABLE = 1 << 4
LMS_FROM_ADAPTED = 1 << 5
SECT_SYNC_FOUND = 1 << 8
SECT_LOCKED = 1 << 14
IRQ_SECTOR_DONE = 1 << 0
ALL = 0xFFFFFFFF
PHASE_STEPS = 128
FREQ_ONE = 1 << 16  # TR_FREQ units per step per clock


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


def equalizer(pw50=PW50, amplitude=AMPLITUDE, target=LOOP_TARGET):
    coef, delay, _ = ch.equalizer_table(pw50, amplitude, target)
    return coef, delay


def zps_target(pw50=PW50, amplitude=AMPLITUDE, delay=None):
    """Preamble phase at the nominal sampling phase, in phase-word steps.

    The phase of the preamble fundamental (a quarter of the symbol rate) over
    two beats of front-end samples x(n), I = sum x(n) cos(pi n / 2) and
    Q = sum x(n) sin(pi n / 2), taken as atan2(Q, I) / (2 pi) UI of the 4 UI
    period, in steps of 1/128 UI modulo 1 UI.
    """
    bits = np.resize(np.array(ch.PREAMBLE_UNIT, dtype=np.uint8), 64)
    x = 4.0 * ch.lorentzian_signal(bits, np.arange(32, 48, dtype=float), pw50, amplitude)
    n = np.arange(16)
    i_sum = float(np.sum(x * np.cos(math.pi * n / 2)))
    q_sum = float(np.sum(x * np.sin(math.pi * n / 2)))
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


def emit_sector(stim, sector, delay):
    """Head model commands of one sector, played by HS."""
    c = sector.channel
    sigma = 0.0 if c.snr_db is None else ch.lorentzian_sigma(c.pw50, c.amplitude, c.snr_db)
    peak = ch.preamble_peak(c.pw50, c.amplitude) * 10.0 ** (c.gain_db / 20.0)
    stim.add(f"HN {sector.name}")
    values = [
        ("pw50", c.pw50),
        ("amplitude", c.amplitude),
        ("noise", sigma),
        ("ppm", c.ppm),
        ("phase", c.phase),
        ("reference", c.reference),
        ("gain", 10.0 ** (c.gain_db / 20.0)),
        ("corner", c.corner),
        ("offset", c.offset),
        ("seed", c.seed),
        ("ta_tau", ASPERITY_TAU),
        ("ta_floor", ASPERITY_END * peak),
        ("check_lock", int(sector.check_lock)),
        ("lock_from", sector.lock_from),
        ("preamble", sector.preamble),
        ("eq_delay", delay),
        ("tolerance", sector.tolerance),
    ]
    for key, value in values:
        stim.add(f"HC {key} {value:.12g}")
    for first in range(0, len(sector.bits), 256):
        chunk = sector.bits[first : first + 256]
        word = sum(int(b) << k for k, b in enumerate(chunk))
        stim.add(f"HB {len(chunk)} {word:x}")
    for kind, first, last, a, b in c.events:
        stim.add(f"HE {kind} {first} {last} {a:.12g} {b:.12g}")
    stim.add("HS", sector.beats)


def play(stim, sectors, delay, gap=40, lead=10, tail=12):
    """Play modelled sectors with gaps and queue the written data as the decoder output."""
    for sector in sectors:
        tag = stim.next_tag
        stim.next_tag = (tag + 1) % cm.TAG_MOD
        count = len(sector.data)
        for k, byte in enumerate(sector.data):
            flags = int(k == 0) | int(k == count - 1) << 1
            stim.add(f"E {int(byte):02x} 00 {flags:x} {tag:02x}")
        stim.counts["sectors"] += 1
        stim.irq |= IRQ_SECTOR_DONE
        stim.loop_last = (tag, count)
    stim.add(f"I {lead:x}", lead)
    for k, sector in enumerate(sectors):
        if k:
            stim.add(f"I {gap:x}", gap)
        emit_sector(stim, sector, delay)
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
                  blw=False, data_bytes=128):
    """Quiet faults, the target's FDTS tables, the FIR table and the loop enables."""
    for addr, value in g["QUIET_FAULTS"]:
        stim.write(addr, value)
    for addr, value in fdts_image(target):
        stim.write(addr, value)
    table, delay = equalizer(target=target)
    for tap, value in enumerate(coef or table):
        stim.write(EQ_COEF0 + 4 * tap, value & 0x3FF)
    stim.write(TR_CTRL, (TR_LOOP_EN | TR_ZPS_EN) if timing else 0)
    stim.write(TR_ZPS_TARGET, zps_target())
    stim.write(FE_AGC, 0x8 | (LOOP_ENABLE if agc else 0))
    stim.write(FE_BLW, 0x8 | (LOOP_ENABLE if blw else 0))
    stim.write(EQ_LMS, 0x8 | (LMS_ENABLE if lms else 0))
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


def test_lock_target(g, stim, rng):
    """Lock within 256 preamble symbols from +-0.5 UI at +-200 ppm, five seeds each."""
    delay = program_loops(g, stim)
    for phase in (0.5, -0.5):
        for ppm in (200.0, -200.0):
            for seed in range(5):
                name = f"lock_{'p' if phase > 0 else 'm'}05_{'p' if ppm > 0 else 'm'}200_s{seed}"
                channel = Channel(phase=phase, ppm=ppm, seed=int(rng.integers(1, 1 << 30)))
                sector = loop_sector(rng, name, g["random_data"](rng, 128), channel,
                                     check_lock=True)
                play(stim, [sector], delay)
                wait_loop_sectors(stim)
                check_loop_status(stim)
                stim.check_irq()


TESTS = {
    "head_open_loop": test_head_open_loop,
    "lock_target": test_lock_target,
}


def register(g):
    """Add the loop tests to the generator's table."""
    for name, test in TESTS.items():
        g["TESTS"][name] = lambda stim, rng, test=test: test(g, stim, rng)
