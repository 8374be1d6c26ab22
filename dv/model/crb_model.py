import math
from dataclasses import dataclass, field

import numpy as np

# WIDTHS AND LIMITS
LANES = 8
ADC_MIN = -32
ADC_MAX = 31
MIN_GAP = 8
LOL_REACH = 65  # beats ahead of a loss-of-lock declaration that it erases
TAG_MOD = 256
BM_MAX = 255
PM_MOD = 4096
PM_HALF = 2048
STATES = 8
BRANCHES = 16
WIN_WARM = 32
WIN_DECIDE = 64
WIN_TAIL = 32
WIN_SYMBOLS = WIN_WARM + WIN_DECIDE + WIN_TAIL
WIN_PAIRS = WIN_SYMBOLS // 2

# STREAM SIDEBAND
SB_VALID = 0
SB_SOS = 1
SB_EOS = 2
SB_REPLAY = 3
SB_FAULT = 4
SB_TAG_LSB = 5
SB_LATE = 13
SB_W = 14


# REGISTER RESET VALUES
# Name, offset and reset value of every mapped register, from the register
# map, in the order the register tests read them. The tentative detector
# tables are not listed, because their reset image is the table generator's.
RESET_TABLE = (
    ("ID", 0x000, 0x43524231),
    ("CTRL", 0x004, 0x1),
    ("COMMIT", 0x008, 0x0),
    ("STATUS", 0x00C, 0x2),
    ("IRQ_STATUS", 0x010, 0x0),
    ("IRQ_ENABLE", 0x014, 0x0),
    ("BUF_CMD", 0x018, 0x0),
    ("BUF_STATUS", 0x01C, 0x0),
    ("BUF_ERR", 0x020, 0x0),
    ("SECT_STATUS", 0x024, 0x0),
    ("SECT_SYNC_POS", 0x028, 0x0),
    ("SECT_BYTES", 0x02C, 0x0),
    ("CNT_SECTORS", 0x030, 0x0),
    ("CNT_SYNC_MISS", 0x034, 0x0),
    ("CNT_SHORT", 0x038, 0x0),
    ("CNT_LATE_START", 0x03C, 0x0),
    ("CNT_FAULT", 0x040, 0x0),
    ("CNT_REPLAY", 0x044, 0x0),
    ("CNT_CMD_ERR", 0x048, 0x0),
    ("RB_GAIN", 0x060, 0x100),
    ("RB_FREQ", 0x064, 0x0),
    ("RB_PHASE", 0x068, 0x0),
    ("RB_BASELINE", 0x06C, 0x0),
) + tuple((f"RB_COEF{k}", 0x080 + 4 * k, 102 if k == 3 else 0) for k in range(10)) + (
    ("FE_GAIN", 0x100, 0x100),
    ("FE_OFFSET", 0x104, 0x0),
    ("FE_AGC", 0x108, 0x8),
    ("FE_BLW", 0x10C, 0x8),
) + tuple((f"EQ_COEF{k}", 0x140 + 4 * k, 102 if k == 3 else 0) for k in range(10)) + (
    ("EQ_TARGET", 0x168, 0x00FD0D20),
    ("EQ_LMS", 0x16C, 0x8),
    ("EQ_ADAPT_MASK", 0x170, 0x3F7),
    ("ADAPT_START", 0x174, 0x180),
    ("TR_CTRL", 0x180, 0x0),
    ("TR_PHASE", 0x184, 0x0),
    ("TR_FREQ", 0x188, 0x0),
    ("TR_GAIN_ACQ", 0x18C, 0x0C04),
    ("TR_GAIN_TRK", 0x190, 0x0D07),
    ("TR_SWITCH", 0x194, 0x180),
    ("TR_ZPS_TARGET", 0x198, 0x0),
    ("VIT_MASK", 0x1C0, 0xFFFF),
    ("VIT_CTRL", 0x1C4, 0x4),
    ("SYNC_PATTERN", 0x1D0, 0xDDE14975),
    ("SYNC_CTRL", 0x1D4, 0x220),
    ("SYNC_WIN_START", 0x1D8, 0x0),
    ("SYNC_WIN_LEN", 0x1DC, 0x800),
    ("SECTOR_BYTES", 0x1E0, 0x1000),
    ("ERASE_GUARD", 0x1E4, 0x2),
    ("CAPT_TAIL", 0x1E8, 12),
    ("FLT_SAT", 0x200, 0x1008),
    ("FLT_TA", 0x204, 0x00C80190),
    ("FLT_DROP", 0x208, 0x00100008),
    ("FLT_LOL", 0x20C, 0x01000400),
    ("FLT_MASK", 0x210, 0x1E1F1F1F),
    ("FLT_HOLDOFF", 0x214, 0x8),
    ("FLT_AUTOLOCK", 0x218, 0x1E),
    ("FLT_TA_COMP", 0x21C, 0x1),
    ("FLT_SPAN_MERGE", 0x220, 0x28),
    ("ALT_FE_GAIN", 0x280, 0x100),
    ("ALT_FE_OFFSET", 0x284, 0x0),
    ("ALT_FE_AGC", 0x288, 0x8),
    ("ALT_FE_BLW", 0x28C, 0x8),
    ("ALT_FLT_TA", 0x290, 0x00C80190),
    ("ALT_FLT_TA_COMP", 0x294, 0x1),
    ("ALT_EQ_LMS", 0x298, 0x8),
    ("ALT_EQ_ADAPT_MASK", 0x29C, 0x3F7),
    ("ALT_SYNC_TOL", 0x2A0, 0x2),
    ("ALT_ERASE_GUARD", 0x2A4, 0x2),
    ("TR_LOCK", 0x19C, 0x00200400),
    ("ALT_TR_MODE", 0x2A8, 0x2),
    ("ALT_TR_GAIN_ACQ", 0x2AC, 0x0C04),
    ("ALT_TR_GAIN_TRK", 0x2B0, 0x0D07),
    ("ALT_SPAN", 0x2B4, 0xF21),
)
RESET_VALUES = tuple((addr, value) for _, addr, value in RESET_TABLE)
_RESET_BY_NAME = {name: value for name, _, value in RESET_TABLE}


def reset_value(name):
    return _RESET_BY_NAME[name]


# REGISTER OFFSETS
# Every register of the table is also a module constant of its own name
# (CTRL is 0x004), so the stimulus generators import offsets by name and
# the table stays their only source.
OFFSETS = {name: addr for name, addr, _ in RESET_TABLE}
globals().update(OFFSETS)

# Fault detector settings that no sector of the generated tests can reach.
# The main path here has no fault detectors, so every test that compares
# erasures and statuses with it keeps them out of the way.
QUIET_FAULTS = (
    (OFFSETS["FLT_SAT"], 0x01FF),  # 255 full-scale codes within one beat
    (OFFSETS["FLT_TA"], 0x01F001FF),  # baseline measure of a beat pair stays within 16 x 31
    (OFFSETS["FLT_DROP"], 0x00FF0000),  # envelope below 0
    (OFFSETS["FLT_LOL"], 0xFFFFFFFF),
    (OFFSETS["ALT_FLT_TA"], 0x01F001FF),  # the same for replay passes
)


# REGISTERS FOR REPLAY TIMING AND SPANS
# Offset, reset value and the bits that hold a value.
TIMING_REGISTERS = tuple(
    (OFFSETS[name], reset_value(name), bits)
    for name, bits in (
        ("TR_LOCK", 0xFFFFFF),
        ("ALT_TR_MODE", 0x3),
        ("ALT_TR_GAIN_ACQ", 0x1F1F),
        ("ALT_TR_GAIN_TRK", 0x1F1F),
        ("ALT_SPAN", 0xFF1),
    )
)
SPANS = 4
TR_MODE_HELD = 0
TR_MODE_RETIMED = 1
TR_MODE_AUTO = 2

# STATUS BITS
SECT_REPLAY = 1 << 12
SECT_FAULT = 1 << 13
SECT_ABORT = 1 << 15
SECT_SPAN_OVERFLOW = 1 << 20
SECT_RETIMED = 1 << 21
BUF_PENDING = 1 << 3
BUF_LOCK_LOST = 1 << 16
BUF_SPAN_OVERFLOW = 1 << 17
BUF_SPAN_COUNT_LSB = 18
BUF_SPAN_COUNT_MASK = 0x7 << BUF_SPAN_COUNT_LSB


class ModelError(ValueError):
    pass


def counts_as_fault(status):
    """A posted status counts in CNT_FAULT and sets IRQ_STATUS.FAULT when its FAULT bit is set.

    FAULT means a flagged beat. A fault kind whose erase bit is clear does
    not count, and a replay pass flagged only by its recorded spans does.
    """
    return bool(status & SECT_FAULT)


# FIELD HELPERS
def signed(value, width):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


def adc_word(codes):
    """Port word of one beat of ADC codes, lane 0 in the low six bits."""
    return sum((int(code) & 0x3F) << (6 * lane) for lane, code in enumerate(codes))


def target_word(target):
    taps = taps4(target)
    return sum((t & 0xFF) << (8 * k) for k, t in enumerate(taps))


def target_from_word(word):
    return tuple(signed(word >> (8 * k), 8) for k in range(4))


def taps4(target):
    taps = [int(t) for t in target]
    if not 1 <= len(taps) <= 4:
        raise ModelError("a target has one to four taps")
    return tuple(taps + [0] * (4 - len(taps)))


@dataclass
class Settings:
    """Active register values of the main path, at their reset values."""

    fe_gain: int = reset_value("FE_GAIN") & 0x3FF
    fe_offset: int = reset_value("FE_OFFSET") & 0x3FF
    alt_fe_gain: int = reset_value("ALT_FE_GAIN") & 0x3FF
    alt_fe_offset: int = reset_value("ALT_FE_OFFSET") & 0x3FF
    eq_coef: tuple = tuple(reset_value(f"EQ_COEF{k}") & 0x3FF for k in range(10))
    target: tuple = target_from_word(reset_value("EQ_TARGET"))
    vit_mask: int = reset_value("VIT_MASK") & 0xFFFF
    vit_bm_shift: int = reset_value("VIT_CTRL") & 0x7
    erase_guard: int = reset_value("ERASE_GUARD") & 0xF
    alt_erase_guard: int = reset_value("ALT_ERASE_GUARD") & 0xF
    sync_pattern: int = reset_value("SYNC_PATTERN")
    sync_len: int = reset_value("SYNC_CTRL") & 0x3F
    sync_tol: int = (reset_value("SYNC_CTRL") >> 8) & 0x7
    alt_sync_tol: int = reset_value("ALT_SYNC_TOL") & 0x7
    sync_win_start: int = reset_value("SYNC_WIN_START") & 0xFFFF
    sync_win_len: int = reset_value("SYNC_WIN_LEN") & 0xFFFF
    sector_bytes: int = reset_value("SECTOR_BYTES") & 0x1FFF
    alt_tr_mode: int = reset_value("ALT_TR_MODE") & 0x3


def sat8(value):
    return np.clip(value, -128, 127)


def sb_pack(valid=0, sos=0, eos=0, replay=0, fault=0, tag=0, late=0):
    return (
        (np.asarray(valid, dtype=np.int64) << SB_VALID)
        | (np.asarray(sos, dtype=np.int64) << SB_SOS)
        | (np.asarray(eos, dtype=np.int64) << SB_EOS)
        | (np.asarray(replay, dtype=np.int64) << SB_REPLAY)
        | (np.asarray(fault, dtype=np.int64) << SB_FAULT)
        | ((np.asarray(tag, dtype=np.int64) & 0xFF) << SB_TAG_LSB)
        | (np.asarray(late, dtype=np.int64) << SB_LATE)
    )


def sb_bit(sb, position):
    return (np.asarray(sb, dtype=np.int64) >> position) & 1


def sb_tag(sb):
    return (np.asarray(sb, dtype=np.int64) >> SB_TAG_LSB) & 0xFF


def sectors_of(sb):
    """Return (first, last) beat indices of every sector in a sideband stream.

    The stream rule is checked on the way: valid in every beat from the start
    to the end of a sector, and no start or end outside that pairing.
    """
    valid = sb_bit(sb, SB_VALID).astype(bool)
    sos = np.flatnonzero(valid & sb_bit(sb, SB_SOS).astype(bool))
    eos = np.flatnonzero(valid & sb_bit(sb, SB_EOS).astype(bool))
    if len(sos) != len(eos):
        raise ModelError("unpaired sector start or end")
    pairs = list(zip(sos.tolist(), eos.tolist()))
    for k, (first, last) in enumerate(pairs):
        if last < first or (k + 1 < len(pairs) and pairs[k + 1][0] <= last):
            raise ModelError("sector start and end out of order")
        if not valid[first : last + 1].all():
            raise ModelError("valid drops inside a sector")
    inside = np.zeros(len(valid), dtype=bool)
    for first, last in pairs:
        inside[first : last + 1] = True
    if (valid & ~inside).any():
        raise ModelError("valid beat outside a sector")
    return pairs


# SECTOR SEQUENCER
@dataclass
class Sequence:
    valid: np.ndarray
    sos: np.ndarray
    eos: np.ndarray
    late: np.ndarray
    tag: np.ndarray
    late_events: list = field(default_factory=list)  # first gate rise inside each gap
    late_no_sector: int = 0

    def sideband(self):
        return sb_pack(self.valid, self.sos, self.eos, 0, 0, self.tag, self.late)


def sequence(read_gate, first_tag=0):
    """Live sectors from the read gate as sampled at the port, one entry per clock.

    Clock 0 is the first clock after the reset release. A gate that is high
    there starts nothing until it has been seen low. A rise inside the
    minimum gap defers the start to the end of the gap, where the gate must
    still be high.
    """
    gate = np.asarray(read_gate, dtype=bool)
    clocks = len(gate)
    valid = np.zeros(clocks, dtype=np.int64)
    sos = np.zeros(clocks, dtype=np.int64)
    eos = np.zeros(clocks, dtype=np.int64)
    late = np.zeros(clocks, dtype=np.int64)
    tag = np.zeros(clocks, dtype=np.int64)
    result = Sequence(valid, sos, eos, late, tag)

    previous = True
    in_sector = False
    last_end = None
    deferred = None
    next_tag = first_tag % TAG_MOD
    current_tag = 0
    current_late = 0
    for clock in range(clocks):
        rise = gate[clock] and not previous
        previous = gate[clock]
        start = False
        if in_sector:
            if not gate[clock]:
                in_sector = False
                eos[clock - 1] = 1
                last_end = clock - 1
        elif rise:
            if last_end is not None and clock < last_end + MIN_GAP:
                # one late event per gap, however often the gate rises in it
                if deferred is None:
                    result.late_events.append(clock)
                deferred = last_end + MIN_GAP
            else:
                start = True
                current_late = 0
        if deferred is not None and clock == deferred:
            deferred = None
            if gate[clock]:
                start = True
                current_late = 1
            else:
                result.late_no_sector += 1
        if start:
            in_sector = True
            sos[clock] = 1
            current_tag = next_tag
            next_tag = (next_tag + 1) % TAG_MOD
        if in_sector:
            valid[clock] = 1
            tag[clock] = current_tag
            late[clock] = current_late
    if in_sector:
        raise ModelError("read gate still high at the end of the run")
    return result


# FRONT END
def front_end(adc, sb, settings):
    """Return (x, fullscale, envelope, baseline) for beats of raw codes.

    adc is (beats, 8) with lane 0 first. The gain and baseline loops are
    modelled disabled: the gain is FE_GAIN and the baseline estimate is 0.
    """
    adc = np.asarray(adc, dtype=np.int64)
    if adc.min(initial=0) < ADC_MIN or adc.max(initial=0) > ADC_MAX:
        raise ModelError("ADC code out of range")
    replay = sb_bit(sb, SB_REPLAY).astype(bool)
    valid = sb_bit(sb, SB_VALID).astype(bool)
    gain = np.where(replay, settings.alt_fe_gain & 0x3FF, settings.fe_gain & 0x3FF)
    offset = np.where(
        replay, signed(settings.alt_fe_offset, 10), signed(settings.fe_offset, 10)
    )
    d = 4 * adc - offset[:, None]
    x = sat8((d * gain[:, None] + 128) >> 8)
    x[~valid] = 0
    fullscale = (adc == ADC_MIN) | (adc == ADC_MAX)
    envelope = np.abs(x).sum(axis=1) >> 3
    beat_sum = adc.sum(axis=1)
    baseline = beat_sum + np.concatenate(([0], beat_sum[:-1]))
    return x, fullscale, envelope, baseline


# EQUALIZER
def equalizer(x, coef):
    """FIR over the continuous stream of (beats, 8) samples, zero before the first."""
    x = np.asarray(x, dtype=np.int64)
    coef = np.array([signed(c, 10) for c in coef], dtype=np.int64)
    if len(coef) != 10:
        raise ModelError("the FIR has ten taps")
    stream = x.reshape(-1)
    acc = np.convolve(stream, coef)[: len(stream)]
    return sat8((acc + 128) >> 8).reshape(x.shape)


# VITERBI TABLES
def branch_bits(index):
    """Bits (b(n-3), b(n-2), b(n-1), b(n)) of branch index i."""
    return tuple((index >> k) & 1 for k in (3, 2, 1, 0))


def branch_ideals(target):
    f0, f1, f2, f3 = taps4(target)
    ideal = np.zeros(BRANCHES, dtype=np.int64)
    for index in range(BRANCHES):
        b3, b2, b1, b0 = (2 * b - 1 for b in branch_bits(index))
        ideal[index] = f0 * b0 + f1 * b1 + f2 * b2 + f3 * b3
    return ideal


def runlength_mask():
    """VIT_MASK without the branches holding +-+ or -+- in either three-bit run."""
    mask = 0
    for index in range(BRANCHES):
        bits = branch_bits(index)
        if not any(bits[k] != bits[k + 1] and bits[k + 1] != bits[k + 2] for k in (0, 1)):
            mask |= 1 << index
    return mask


def mask_bits(mask):
    return np.array([(mask >> i) & 1 for i in range(BRANCHES)], dtype=bool)


def branch_metrics(y, target, shift):
    """(y - ideal)^2 >> shift clipped to 255, last axis the branch index."""
    y = np.asarray(y, dtype=np.int32)
    diff = y[..., None] - branch_ideals(target).astype(np.int32)
    return np.minimum(BM_MAX, (diff * diff) >> shift)


# Radix-4 step into state s (after symbol n) from s'' (after n-2). Candidate
# c = 2*b(n-4) + b(n-3), so candidates are in increasing order of s''.
_S = np.arange(STATES)[:, None]
_C = np.arange(4)[None, :]
PREV2 = (_C << 1) | (_S >> 2)
MID = ((PREV2 << 1) | ((_S >> 1) & 1)) & 7
BR1 = (PREV2 << 1) | ((_S >> 1) & 1)
BR2 = (MID << 1) | (_S & 1)


def acs_select(cand_metric, cand_valid):
    """Add-compare-select over the first axis (four candidates, s'' ascending).

    Candidate j beats k when it alone avoids removed branches, or, with equal
    standing, when it is less in the modulo comparison or equal with the
    lower index. Returns the metric, validity and index of the candidate that
    beats the three others, and whether it really does, which fails only for
    a metric spread of 2048 or more.
    """
    base = cand_metric[0]
    keys = [
        ((~cand_valid[j]).astype(np.int32) << 14)
        | ((((cand_metric[j] - base) & (PM_MOD - 1)) ^ PM_HALF) << 2)
        | j
        for j in range(4)
    ]
    key = np.minimum(np.minimum(keys[0], keys[1]), np.minimum(keys[2], keys[3]))
    pick = key & 3
    metric = (base + (((key >> 2) & (PM_MOD - 1)) ^ PM_HALF)) & (PM_MOD - 1)
    valid = key < (1 << 14)
    single = np.ones(key.shape, dtype=bool)
    for j in range(4):
        ahead = ((cand_metric[j] - metric) & (PM_MOD - 1)) >= PM_HALF
        single &= ~(ahead & (cand_valid[j] == valid))
    return metric, valid, pick, single


def relative_metric(metric):
    rel = (metric - metric[..., :1]) % PM_MOD
    return np.where(rel >= PM_HALF, rel - PM_MOD, rel)


def viterbi_run(y, pairs, target, mask, shift):
    """Bit-true engine over a batch of windows.

    y is (windows, symbols) with symbols even, pairs the number of two-symbol
    steps each window takes. Returns the decided bits (windows, symbols),
    valid up to 2 * pairs, and the best final state of each window.
    """
    y = np.asarray(y, dtype=np.int32)
    pairs = np.asarray(pairs, dtype=np.int64)
    windows, symbols = y.shape
    steps = symbols // 2
    enable = mask_bits(mask)
    metric = np.zeros((windows, STATES), dtype=np.int32)
    valid = np.ones((windows, STATES), dtype=bool)
    choice = np.zeros((steps, windows, STATES), dtype=np.int8)
    rows = np.arange(windows)[:, None]
    for step in range(steps):
        active = step < pairs
        if not active.any():
            break
        bm1 = branch_metrics(y[:, 2 * step], target, shift)
        bm2 = branch_metrics(y[:, 2 * step + 1], target, shift)
        cand_metric = np.stack(
            [(metric[:, PREV2[:, c]] + bm1[:, BR1[:, c]] + bm2[:, BR2[:, c]]) for c in range(4)]
        ) & (PM_MOD - 1)
        cand_valid = np.stack(
            [valid[:, PREV2[:, c]] & enable[BR1[:, c]] & enable[BR2[:, c]] for c in range(4)]
        )
        new_metric, new_valid, pick, single = acs_select(cand_metric, cand_valid)
        if not single[active].all():
            raise ModelError("no single survivor: metric spread beyond the modulo range")
        metric = np.where(active[:, None], new_metric, metric)
        valid = np.where(active[:, None], new_valid, valid)
        choice[step] = pick

    best = relative_metric(metric).argmin(axis=1)
    bits = np.zeros((windows, symbols), dtype=np.uint8)
    state = best.copy()
    for step in range(steps - 1, -1, -1):
        live = step < pairs
        bits[live, 2 * step + 1] = state[live] & 1
        bits[live, 2 * step] = (state[live] >> 1) & 1
        back = PREV2[state, choice[step, rows[:, 0], state]]
        state = np.where(live, back, state)
    return bits, best


def window_plan(length):
    """(start, end, first decided, last decided) of every window of a sector."""
    plan = []
    for w in range(-(-length // WIN_DECIDE)):
        first = WIN_DECIDE * w
        start = max(0, first - WIN_WARM)
        end = min(first + WIN_DECIDE + WIN_TAIL - 1, length - 1)
        last = min(first + WIN_DECIDE - 1, length - 1)
        plan.append((start, end, first, last))
    return plan


def viterbi_sectors(sector_samples, target, mask, shift):
    """Decided bits of each sector (list of 1-D sample arrays), all windows in one batch."""
    rows = []
    spans = []
    for index, samples in enumerate(sector_samples):
        length = len(samples)
        if length == 0 or length % 2:
            raise ModelError("a sector has an even, non-zero number of symbols")
        for start, end, first, last in window_plan(length):
            rows.append(samples[start : end + 1])
            spans.append((index, start, first, last))
    y = np.zeros((len(rows), WIN_SYMBOLS), dtype=np.int64)
    pairs = np.zeros(len(rows), dtype=np.int64)
    for r, samples in enumerate(rows):
        y[r, : len(samples)] = samples
        pairs[r] = len(samples) // 2
    bits, _ = viterbi_run(y, pairs, target, mask, shift)
    out = [np.zeros(len(s), dtype=np.uint8) for s in sector_samples]
    for r, (index, start, first, last) in enumerate(spans):
        out[index][first : last + 1] = bits[r, first - start : last - start + 1]
    return out


def erasure_beats(fault, guard):
    """Per-beat erasure: any fault within guard beats either side, same sector."""
    fault = np.asarray(fault, dtype=np.int64)
    window = np.ones(2 * guard + 1, dtype=np.int64)
    return np.convolve(fault, window)[guard : guard + len(fault)] > 0


def lol_erasure(sectors, lol, length):
    """Per-beat erasure from loss-of-lock declarations at the detector input.

    A declaration that arrives with input beat i belongs to the newest sector
    that started before i, and erases its beats from i - LOL_REACH to i - 1.
    """
    erase = np.zeros(length, dtype=bool)
    firsts = [first for first, _ in sectors]
    for i in np.flatnonzero(np.asarray(lol, dtype=bool)).tolist():
        k = int(np.searchsorted(firsts, i)) - 1
        if k < 0:
            continue
        first, last = sectors[k]
        erase[max(first, i - LOL_REACH) : min(last, i - 1) + 1] = True
    return erase


def vit_stream(eq_data, eq_sb, settings, lol=None):
    """Expected crb_vit output for each input beat: (bits, erase, sb).

    eq_data is (beats, 8). An output is defined on valid beats only, and the
    sideband is the input sideband. Outputs appear CRB_VIT_LATENCY clocks
    after their input beat. lol marks the input clocks that carry a
    loss-of-lock declaration.
    """
    eq_data = np.asarray(eq_data, dtype=np.int64)
    eq_sb = np.asarray(eq_sb, dtype=np.int64)
    bits = np.zeros(eq_data.shape, dtype=np.uint8)
    erase = np.zeros(eq_data.shape, dtype=np.uint8)
    sectors = sectors_of(eq_sb)
    samples = [eq_data[first : last + 1].reshape(-1) for first, last in sectors]
    decided = []
    if samples:
        decided = viterbi_sectors(
            samples, settings.target, settings.vit_mask, settings.vit_bm_shift
        )
    for (first, last), sector_bits in zip(sectors, decided):
        bits[first : last + 1] = sector_bits.reshape(-1, LANES)
        replay = sb_bit(eq_sb[first], SB_REPLAY)
        guard = settings.alt_erase_guard if replay else settings.erase_guard
        fault = sb_bit(eq_sb[first : last + 1], SB_FAULT)
        erase[first : last + 1] = erasure_beats(fault, guard & 0xF)[:, None]
    if lol is not None:
        erase[lol_erasure(sectors, lol, len(eq_sb))] = 1
    return bits, erase, eq_sb.copy()


# SYNC AND FRAMING
@dataclass
class Frame:
    found: bool
    miss: bool
    short: bool
    position: int  # sync position m, -1 on a miss
    nrz: np.ndarray  # (beats, 8) delivered
    erasure: np.ndarray  # (beats, 8)
    first: np.ndarray  # (beats,)
    last: np.ndarray  # (beats,)
    delivered_bits: int


def sync_search(bits, pattern, length, tol, win_start, win_len):
    """First symbol m that ends a match inside the window, or -1."""
    bits = np.asarray(bits, dtype=np.uint8)
    if not 1 <= length <= 32:
        raise ModelError("SYNC_LEN is 1 to 32")
    want = np.array([(pattern >> j) & 1 for j in range(length)], dtype=np.uint8)
    if len(bits) < length:
        return -1
    views = np.lib.stride_tricks.sliding_window_view(bits, length)
    errors = (views != want).sum(axis=1)
    ends = np.arange(length - 1, len(bits))
    hit = (errors <= tol) & (ends >= win_start) & (ends < win_start + win_len)
    found = np.flatnonzero(hit)
    return int(ends[found[0]]) if len(found) else -1


def frame(bits, erase, settings, replay=False):
    """Sync search and decoder beats of one sector from its decided bits."""
    bits = np.asarray(bits, dtype=np.uint8)
    erase = np.asarray(erase, dtype=np.uint8)
    tol = settings.alt_sync_tol if replay else settings.sync_tol
    position = sync_search(
        bits,
        settings.sync_pattern,
        settings.sync_len,
        tol & 7,
        settings.sync_win_start,
        settings.sync_win_len,
    )
    empty = np.zeros((0, LANES), dtype=np.uint8)
    none = np.zeros(0, dtype=np.uint8)
    if position < 0:
        return Frame(False, True, False, -1, empty, empty, none, none, 0)
    wanted = LANES * settings.sector_bytes
    data = bits[position + 1 : position + 1 + wanted]
    flags = erase[position + 1 : position + 1 + wanted]
    count = len(data)
    short = count < wanted
    beats = -(-count // LANES)
    nrz = np.zeros(beats * LANES, dtype=np.uint8)
    erasure = np.ones(beats * LANES, dtype=np.uint8)
    nrz[:count] = data
    erasure[:count] = flags
    first = np.zeros(beats, dtype=np.uint8)
    last = np.zeros(beats, dtype=np.uint8)
    if beats:
        first[0] = 1
        last[-1] = 1
    return Frame(
        True,
        False,
        short,
        position,
        nrz.reshape(-1, LANES),
        erasure.reshape(-1, LANES),
        first,
        last,
        count,
    )


# MAIN PATH
@dataclass
class SectorResult:
    first_beat: int
    last_beat: int
    tag: int
    replay: bool
    late: bool
    fault: bool
    y: np.ndarray
    bits: np.ndarray
    erase: np.ndarray
    frame: Frame


def main_path(adc, sb, settings):
    """Front end, equalizer, Viterbi and framing of a beat stream with its sideband.

    The sideband is that of the beats entering the front end (the sequencer
    output with the fault bit of each beat). Returns the per-sector results
    and the equalized stream.
    """
    x, _, _, _ = front_end(adc, sb, settings)
    y = equalizer(x, settings.eq_coef)
    bits, erase, _ = vit_stream(y, sb, settings)
    results = []
    for first, last in sectors_of(sb):
        replay = bool(sb_bit(sb[first], SB_REPLAY))
        sector_bits = bits[first : last + 1].reshape(-1)
        sector_erase = erase[first : last + 1].reshape(-1)
        results.append(
            SectorResult(
                first,
                last,
                int(sb_tag(sb[first])),
                replay,
                bool(sb_bit(sb[first], SB_LATE)),
                bool(sb_bit(sb[first : last + 1], SB_FAULT).any()),
                y[first : last + 1].reshape(-1),
                sector_bits,
                sector_erase,
                frame(sector_bits, sector_erase, settings, replay),
            )
        )
    return results, y


def port_path(adc, read_gate, settings, first_tag=0):
    """Sectors decoded from the ports: ADC beats and read gate, one per clock.

    Fault detection is not modelled, so no beat carries a fault. Returns the
    sequencer result and the per-sector results of main_path.
    """
    seq = sequence(read_gate, first_tag)
    results, _ = main_path(adc, seq.sideband(), settings)
    return seq, results


# BRANCH METRIC SHIFT RULE
def min_distance2(target, span=8):
    """Smallest squared distance of an error event of up to span symbols."""
    taps = np.array(taps4(target), dtype=np.int64)
    best = None
    for length in range(1, span + 1):
        grid = np.array(np.meshgrid(*[[-2, 0, 2]] * length, indexing="ij"))
        events = grid.reshape(length, -1).T
        events = events[(events[:, 0] != 0) & (events[:, -1] != 0)]
        if not len(events):
            continue
        out = np.array([np.convolve(e, taps) for e in events])
        d2 = (out * out).sum(axis=1).min()
        best = d2 if best is None else min(best, d2)
    return int(best)


def q_inverse(p):
    """Inverse of the Gaussian tail Q by bisection."""
    low, high = 0.0, 10.0
    for _ in range(80):
        mid = (low + high) / 2
        if 0.5 * math.erfc(mid / math.sqrt(2)) > p:
            low = mid
        else:
            high = mid
    return (low + high) / 2


def expected_sigma(target, ber=1e-4):
    """Noise deviation at which Q(dmin / 2 sigma) equals ber."""
    return math.sqrt(min_distance2(target)) / (2 * q_inverse(ber))


def bm_shift_rule(target, ber=1e-4):
    """VIT_BM_SHIFT for a target, fixed before any BER is measured.

    The clip level sqrt(255 * 2^s) must cover the largest branch error of a
    one-symbol error event (2 max|f|) plus three noise deviations at the
    noise level where the union bound gives the wanted BER. The smallest
    such shift keeps the most metric resolution.
    """
    sigma = expected_sigma(target, ber)
    reach = 2 * max(abs(t) for t in taps4(target)) + 3 * sigma
    for shift in range(8):
        if BM_MAX * (1 << shift) >= reach * reach:
            return shift
    return 7
