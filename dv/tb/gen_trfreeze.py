import math

import numpy as np

import channel as ch
import crb_model as cm
import gen_loops as gl
import gen_retry as gr
import gen_slip as gs
import gen_trv as tv

# COMMON CHANNEL
SECTOR_BYTES = 512
PAD = 64  # symbols after the data
NOISE_CODES = 0.6  # RMS at the ADC
SAT_WINDOW = 0x0101  # one full-scale code in one-beat windows
SAT_TIMING_ONLY = 0x1E1F1F01  # saturation freezes timing and erases nothing
SAT_KIND = 1 << 16
FULL_SCALE_LANE = 3
SWITCH = 0x180

# Full-scale samples from the first beat of the first pair, every 8 beats
FROZEN_FIRST_BEAT = tv.SLEW_BEAT_OFF + 1
FROZEN_LAST_BEAT = 1 << 12  # past the end of every sector
FROZEN_PERIOD_BEATS = 8
FROZEN_PPM = (-300.0, 300.0)
FROZEN_DRAWS = 4  # per offset
FROZEN_PHASE = 0.4  # UI either way

# Retimed passes whose estimate is over 8 beats or from the spare
SHORT_ESTIMATE_PREAMBLE = 256
EIGHT_BEAT_CASES = (  # disk ppm, TR_SWITCH
    (-300.0, 303),
    (-300.0, 253),
    (300.0, 251),
)
SPARE_BEATS = tuple(tv.SLEW_BEAT_OFF + k for k in tv.PAIR_OFFSETS[1])  # the second pair
SPARE_PPM = 300.0
SPARE_DRAWS = 16
ESTIMATE_DRAWS = 8  # per case
ESTIMATE_PHASE = 0.45  # UI either way

# One full-scale beat on the first candidate, so the pairs move on by one
HALF_FROZEN_BEATS = (tv.SLEW_BEAT_OFF + 1, tv.SLEW_BEAT_OFF + 2)
HALF_FROZEN_SWITCH = 8 * (tv.SLEW_BEAT_OFF + 31 + 8)  # a 16-beat estimate from the second candidate
HALF_FROZEN_PPM = (-300.0, 300.0)
HALF_FROZEN_DRAWS = 2


def common_snr_db():
    """SNR of the loop channel that gives NOISE_CODES of noise at the ADC."""
    nominal = ch.lorentzian_sigma(gl.PW50, gl.AMPLITUDE, gl.NOMINAL_SNR_DB)
    return gl.NOMINAL_SNR_DB + 20.0 * math.log10(nominal / NOISE_CODES)


def common_setup(stim):
    """Loop channel with the fault detectors at reset apart from saturation."""
    delay = tv.noseed_setup(stim, SECTOR_BYTES)
    for name in ("FLT_TA", "ALT_FLT_TA", "FLT_DROP", "FLT_LOL"):
        stim.write(cm.OFFSETS[name], cm.reset_value(name))
    stim.write(cm.FLT_SAT, SAT_WINDOW)
    stim.write(cm.FLT_MASK, SAT_TIMING_ONLY)
    stim.write(cm.FLT_HOLDOFF, 0)
    stim.commit()
    return delay


def full_scale(first_beat, last_beat, period_beats):
    """Lane FULL_SCALE_LANE clipped at the rail of its own sign on every
    period_beats-th beat of a range."""
    first = cm.LANES * first_beat + FULL_SCALE_LANE
    last = cm.LANES * last_beat + FULL_SCALE_LANE
    return (gl.EVENT_CODE, first, last, 0.0, float(cm.LANES * period_beats))


def common_sector(rng, name, ppm, phase, preamble, switch, events=()):
    data = gr.top.random_data(rng, SECTOR_BYTES)
    channel = gl.Channel(phase=phase, ppm=ppm, snr_db=common_snr_db(),
                         seed=int(rng.integers(1, 1 << 30)), events=list(events))
    sector = gl.loop_sector(rng, name, data, channel, preamble=preamble, pattern=gs.MARK, pad=PAD)
    sector.lock_from = switch
    return data, sector


def draw_phase(rng, limit):
    return float(np.round(rng.uniform(-limit, limit), 2))


def judged_pass(stim, rng, delay, name, ppm, phase, preamble, switch, events=(), status=0):
    """Capture with TR_CTRL 0, then a retimed pass with TR_CTRL 1 judged by every check."""
    data, sector = common_sector(rng, name, ppm, phase, preamble, switch, events)
    tag = tv.capture(stim, delay, sector, 0, switch)
    tv.judged_replay(stim, data, sector, tag, tv.LOCKED_PASS | status, ctrl=gl.TR_LOOP_EN)


# TESTS
def test_retimed_frozen_pairs(stim, rng):
    """Retimed passes without a seed whose measured pairs and spare are all frozen.

    A full-scale sample on every eighth beat from beat 17 raises saturation
    on the first beat of each pair and of the spare, and saturation freezes
    timing alone.
    """
    delay = common_setup(stim)
    passes = 0
    for ppm in FROZEN_PPM:
        for draw in range(FROZEN_DRAWS):
            phase = draw_phase(rng, FROZEN_PHASE)
            name = f"frozen{passes}_{int(ppm):+d}"
            events = [full_scale(FROZEN_FIRST_BEAT, FROZEN_LAST_BEAT, FROZEN_PERIOD_BEATS)]
            judged_pass(stim, rng, delay, name, ppm, phase, gl.LOCK_PREAMBLE, SWITCH, events,
                        SAT_KIND)
            passes += 1
    stim.add(f"XLIVE {passes:x}")


def test_retimed_short_estimate(stim, rng):
    """Retimed passes without a seed that estimate over 8 beats.

    A 256-symbol preamble with TR_SWITCH 256, and a 512-symbol preamble with
    TR_SWITCH below the second pair's move.
    """
    delay = common_setup(stim)
    cases = [(-300.0, SHORT_ESTIMATE_PREAMBLE, SHORT_ESTIMATE_PREAMBLE)]
    cases += [(ppm, gl.LOCK_PREAMBLE, switch) for ppm, switch in EIGHT_BEAT_CASES]
    passes = 0
    for ppm, preamble, switch in cases:
        for draw in range(ESTIMATE_DRAWS):
            phase = draw_phase(rng, ESTIMATE_PHASE)
            name = f"short{passes}_p{preamble}_s{switch}_{int(ppm):+d}"
            judged_pass(stim, rng, delay, name, ppm, phase, preamble, switch)
            passes += 1
    stim.add(f"XLIVE {passes:x}")


def test_retimed_spare_estimate(stim, rng):
    """Retimed passes without a seed with the second pair frozen, so they estimate from the spare."""
    delay = common_setup(stim)
    first, last = SPARE_BEATS
    for draw in range(SPARE_DRAWS):
        phase = draw_phase(rng, ESTIMATE_PHASE)
        name = f"spare{draw}_{int(SPARE_PPM):+d}"
        events = [full_scale(first, last, 1)]
        judged_pass(stim, rng, delay, name, SPARE_PPM, phase, gl.LOCK_PREAMBLE, SWITCH, events,
                    SAT_KIND)
    stim.add(f"XLIVE {SPARE_DRAWS:x}")


def test_retimed_half_frozen_pair(stim, rng):
    """Retimed passes without a seed with one beat of the first candidate frozen.

    The candidate is dropped although its other beat is free, so the
    estimate is made over 16 beats from the next candidate.
    """
    delay = common_setup(stim)
    passes = 0
    for beat in HALF_FROZEN_BEATS:
        for ppm in HALF_FROZEN_PPM:
            for draw in range(HALF_FROZEN_DRAWS):
                phase = draw_phase(rng, ESTIMATE_PHASE)
                name = f"half{passes}_beat{beat}_{int(ppm):+d}"
                events = [full_scale(beat, beat, 1)]
                judged_pass(stim, rng, delay, name, ppm, phase, gl.LOCK_PREAMBLE,
                            HALF_FROZEN_SWITCH, events, SAT_KIND)
                passes += 1
    stim.add(f"XLIVE {passes:x}")


TESTS = {
    "retimed_frozen_pairs": test_retimed_frozen_pairs,
    "retimed_short_estimate": test_retimed_short_estimate,
    "retimed_spare_estimate": test_retimed_spare_estimate,
    "retimed_half_frozen_pair": test_retimed_half_frozen_pair,
}


def register(space):
    """Add the frozen-pair and short-estimate retimed tests to gen_top's table."""
    space["TESTS"].update(TESTS)
