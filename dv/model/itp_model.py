import os
import re

import numpy as np

LANES = 8
TAPS = 8
CENTER = 3
ROWS = 32
PHASE_MOD = 128
COEF_W = 10
HELD_FILL = 2  # raw beats taken before a held pass starts its output
RETIMED_FILL = 16
OUTPUT_DELAY = 4  # clocks from the fill beat to beat 0
PHASE_LEAD = 3  # clocks from the phase to its beat on itp_data
END_MARGIN = 20
ADC_MIN = -32
ADC_MAX = 31
LIVE_W = 16
LIVE_MOD = 1 << LIVE_W
LIVE_SLOT = 2  # word slot whose live phase the buffer keeps
WORD_BEATS = 5
DEROT_SLEW = 16  # de-rotation steps per output beat
ITP_STEP_LIMIT = 32  # tr_itp_phase moves by less than this per clock

COEF_PATH = os.path.join(
    os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "include", "crb_itp_coef.vh"
)


class ItpError(ValueError):
    pass


def load_coef(path=COEF_PATH):
    """Coefficient rows c[p][j] from the CRB_ITP_COEF field of the include."""
    with open(path) as handle:
        text = handle.read()
    match = re.search(r"localparam\s*\[(\d+):0\]\s*CRB_ITP_COEF\s*=\s*(\d+)'h([0-9A-Fa-f_]+)\s*;", text)
    if not match:
        raise ItpError(f"no CRB_ITP_COEF constant in {path}")
    width = int(match.group(2))
    if int(match.group(1)) + 1 != width or width != ROWS * TAPS * COEF_W:
        raise ItpError("CRB_ITP_COEF has the wrong width")
    word = int(match.group(3).replace("_", ""), 16)
    coef = np.zeros((ROWS, TAPS), dtype=np.int64)
    for p in range(ROWS):
        for j in range(TAPS):
            field = (word >> ((TAPS * p + j) * COEF_W)) & ((1 << COEF_W) - 1)
            coef[p, j] = field - (1 << COEF_W) if field >> (COEF_W - 1) else field
    if list(coef[0]) != [256 if j == CENTER else 0 for j in range(TAPS)]:
        raise ItpError("row 0 is not the unit impulse")
    return coef


_COEF = None


def use_coef(path):
    global _COEF
    _COEF = load_coef(path)


def coefficients():
    global _COEF
    if _COEF is None:
        _COEF = load_coef()
    return _COEF


def slips(phases):
    """s[m] of each beat from the beat phases."""
    out = [0]
    for m in range(1, len(phases)):
        before = int(phases[m - 1])
        delta = ((int(phases[m]) - before + 64) % PHASE_MOD) - 64
        if before + delta >= PHASE_MOD:
            out.append(1)
        elif before + delta < 0:
            out.append(-1)
        else:
            out.append(0)
    return out


def check_phase_steps(phases):
    for m in range(1, len(phases)):
        delta = ((int(phases[m]) - int(phases[m - 1]) + 64) % PHASE_MOD) - 64
        if abs(delta) >= ITP_STEP_LIMIT:
            raise ItpError(f"phase moves by {delta} steps at beat {m}")


# DE-ROTATION
def signed_live(value):
    value = int(value) % LIVE_MOD
    return value - LIVE_MOD if value >= LIVE_MOD // 2 else value


def word_record(per_beat, slew_beat=None):
    """Live phase each buffer word keeps, repeated for its beats.

    The word keeps the value of its slot-2 beat, or of its last beat when it
    holds fewer than three beats. The word of a slew beat in slot 3 or 4
    keeps the slew beat's own value, because its slot-2 beat was sampled
    during the live slew.
    """
    count = len(per_beat)
    out = []
    for k in range(count):
        first = k - k % WORD_BEATS
        slot = min(first + LIVE_SLOT, count - 1)
        if slew_beat is not None and first + LIVE_SLOT < slew_beat < first + WORD_BEATS:
            slot = slew_beat
        out.append(int(per_beat[slot]) % LIVE_MOD)
    return out


def derotation_targets(live, slew_beat, slew_live):
    """e[k] of every captured beat from its word's record and the slew record."""
    return [signed_live(int(v) - int(slew_live)) if k >= slew_beat else 0
            for k, v in enumerate(live)]


def target_beat(m, base):
    """Captured beat whose target steers output beat m, or None for beats 0 and 1.

    It is the beat that holds sample b[m-2] + 8, read two beats earlier.
    """
    if m < 2:
        return None
    return (base[m - 2] >> 3) + 1


def clamp(value, limit):
    return max(-limit, min(limit, value))


def plan_pass(n_beats, retimed, phases, targets=None, sector_beats=None):
    """Beat count, base sample, phase and de-rotation of every output beat.

    phases are the tr_itp_phase values of the output beats and targets the
    e[k] of the captured beats (all 0 without a live record). n_beats are
    the raw beats read and sector_beats those of the sector ahead of its
    tail (all of them by default). A retimed pass ends with beat
    sector_beats - 1 or where the raw beats run out, whichever comes first.
    """
    if sector_beats is None:
        sector_beats = n_beats
    if not retimed:
        zero = [0] * n_beats
        return {"count": n_beats, "base": [8 * m for m in range(n_beats)], "phi": zero,
                "slip": zero, "rotation": zero, "target": zero, "source": zero}
    check_phase_steps(phases)
    if targets is None:
        targets = [0] * n_beats
    base = []
    phi = []
    slip = []
    rotation = []
    target = []
    source = []
    total = 0
    applied = 0
    for m in range(len(phases)):
        q = target_beat(m, base)
        if q is not None and not 0 <= q < n_beats:
            raise ItpError(f"beat {m} takes its target from captured beat {q} of {n_beats}")
        goal = 0 if q is None else targets[q]
        applied = (applied + clamp(signed_live(goal - applied), DEROT_SLEW)) % LIVE_MOD
        phase = (int(phases[m]) - applied) % PHASE_MOD
        step = 0
        if m:
            delta = ((phase - phi[-1] + 64) % PHASE_MOD) - 64
            step = 1 if phi[-1] + delta >= PHASE_MOD else -1 if phi[-1] + delta < 0 else 0
        total += step
        base.append(8 * m + total)
        phi.append(phase)
        slip.append(step)
        rotation.append(signed_live(applied))
        target.append(goal)
        source.append(-1 if q is None else q)
        if 8 * m + total + END_MARGIN >= 8 * n_beats or m == sector_beats - 1:
            return {"count": m + 1, "base": base, "phi": phi, "slip": slip, "rotation": rotation,
                    "target": target, "source": source}
    raise ItpError("too few phases for the retimed pass")


def beat_count(n_beats, retimed, phases):
    """Number of output beats and the base sample of each, without a live record."""
    plan = plan_pass(n_beats, retimed, phases)
    return plan["count"], plan["base"]


def span_flag(base, alt_span, span_first, span_last, span_valid):
    if not alt_span & 1:
        return False
    lead = (alt_span >> 4) & 0xF
    q0 = base >> 3
    q1 = (base + 7) >> 3
    for i in range(4):
        if (span_valid >> i) & 1 and q0 <= span_last[i] and q1 + lead >= span_first[i]:
            return True
    return False


def output_clock(n_beats, retimed, delay, m):
    """Clock of beat m on itp_data, counted from the start clock."""
    fill = RETIMED_FILL if retimed else HELD_FILL
    taken = delay - 1 + min(fill, n_beats)
    return taken + OUTPUT_DELAY + m


def run_pass(raw, phases, retimed, alt_span, span_first, span_last, span_valid, delay=1,
             abort=None, live=None, slew_beat=0, slew_live=0, trace=None, sector_beats=None):
    """Expected output beats of one pass.

    raw holds the captured beats read (eight codes each), phases the
    tr_itp_phase of each output beat in order and live the frc_raw_live of
    each captured beat. sector_beats (frc_sect_beats) is the number of
    sector beats among them, the rest being the capture's tail. A held pass ignores phases and the live record.
    Beats presented after an abort clock are left out. A dict passed as
    trace receives the pass plan.
    """
    raw = np.asarray(raw, dtype=np.int64).reshape(-1, LANES)
    n_beats = len(raw)
    if n_beats == 0:
        raise ItpError("a pass has at least one beat")
    if raw.min() < ADC_MIN or raw.max() > ADC_MAX:
        raise ItpError("raw code out of range")
    if delay < 1:
        raise ItpError("the first raw beat comes at least one clock after the start")
    if live is not None and len(live) != n_beats:
        raise ItpError("the live record needs one value per captured beat")
    coef = coefficients()
    targets = None
    if retimed and live is not None:
        targets = derotation_targets(live, slew_beat, slew_live)
    if sector_beats is not None and not 1 <= sector_beats <= n_beats:
        raise ItpError("the sector has at least one beat and no more than are read")
    plan = plan_pass(n_beats, retimed, phases, targets, sector_beats)
    if trace is not None:
        trace.update(plan)
    count = plan["count"]
    base = plan["base"]
    beat_phase = plan["phi"]

    samples = raw.reshape(-1)

    def r(n):
        return int(samples[n]) if 0 <= n < len(samples) else 0

    out = []
    for m in range(count):
        if abort is not None and output_clock(n_beats, retimed, delay, m) > abort:
            break
        row = beat_phase[m] >> 2
        data = []
        fullscale = []
        for lane in range(LANES):
            n = base[m] + lane
            total = sum(int(coef[row, j]) * r(n - CENTER + j) for j in range(TAPS))
            data.append(int(np.clip((total + 32) >> 6, -128, 127)))
            nearest = r(n + 1) if row >= 16 else r(n)
            fullscale.append(nearest in (ADC_MIN, ADC_MAX))
        out.append(
            {
                "data": data,
                "fullscale": fullscale,
                "span": span_flag(base[m], alt_span, span_first, span_last, span_valid),
                "sos": m == 0,
                "eos": m == count - 1,
            }
        )
    return out
