import argparse
import dataclasses
import os

import numpy as np

import itp_model as im

SEED = 20261221


@dataclasses.dataclass
class Pass:
    raw: np.ndarray
    phases: list
    retimed: bool
    alt_span: int = 0
    span_first: tuple = (0, 0, 0, 0)
    span_last: tuple = (0, 0, 0, 0)
    span_valid: int = 0
    delay: int = 1
    abort: int = -1


# STIMULUS
def random_codes(rng, beats, fullscale=0.05):
    codes = rng.integers(im.ADC_MIN, im.ADC_MAX + 1, size=(beats, im.LANES))
    hit = rng.random(size=codes.shape) < fullscale
    codes[hit] = rng.choice([im.ADC_MIN, im.ADC_MAX], size=int(hit.sum()))
    return codes


def band_codes(rng, beats):
    """Codes of a 2T-like band-limited signal, which interpolates smoothly."""
    symbols = 2 * rng.integers(0, 2, size=beats * im.LANES + 3) - 1
    signal = np.convolve(symbols, [12.0, 8.0, -2.0])[: beats * im.LANES]
    codes = np.clip(np.floor(signal + 0.5), im.ADC_MIN, im.ADC_MAX).astype(np.int64)
    return codes.reshape(beats, im.LANES)


def ramp(start, rate, count, jitter=0, rng=None):
    """Phases start + rate * m (steps per beat) modulo 128, with optional jitter."""
    out = []
    for m in range(count):
        value = start + rate * m
        if jitter:
            value += int(rng.integers(-jitter, jitter + 1))
        out.append(int(np.floor(value)) % im.PHASE_MOD)
    return out


def ppm_rate(ppm):
    """Phase steps per beat for an offset in ppm (eight symbols per beat)."""
    return ppm * 1e-6 * im.LANES * im.PHASE_MOD


def extra(n_beats):
    return n_beats + 64


# CASES
def cases(rng):
    out = {}

    out["held_short"] = [
        Pass(random_codes(rng, 1), [], False),
        Pass(random_codes(rng, 2), [], False, delay=3),
        Pass(random_codes(rng, 3), [], False),
        Pass(random_codes(rng, 17, fullscale=0.3), [], False, delay=2),
    ]
    out["held_long"] = [
        Pass(random_codes(rng, 600, fullscale=0.1), [], False, delay=5),
    ]
    # A held pass ignores the phase input, so random phases are driven.
    for p in out["held_short"] + out["held_long"]:
        p.phases = [int(v) for v in rng.integers(0, im.PHASE_MOD, size=len(p.raw) + 8)]

    # Every row at a constant phase, both fullscale rules
    out["phases_all"] = [
        Pass(random_codes(rng, 24, fullscale=0.2), [4 * row + int(rng.integers(0, 4))] * extra(24),
             True)
        for row in range(im.ROWS)
    ]
    # Every phase value, swept up and down through the wrap
    out["phases_sweep"] = [
        Pass(band_codes(rng, 300), ramp(0, 1, extra(300)), True),
        Pass(band_codes(rng, 300), ramp(127, -1, extra(300)), True),
    ]
    # Full-scale squares, which overshoot and clip
    square = np.tile(np.array([im.ADC_MAX] * 4 + [im.ADC_MIN] * 4), (40, 1))
    alternate = np.tile(np.array([im.ADC_MAX, im.ADC_MIN] * 4), (40, 1))
    out["clip"] = [Pass(square, ramp(0, 3, extra(40)), True),
                   Pass(alternate, ramp(64, -3, extra(40)), True)]

    # Slips in both directions
    out["slip_1000ppm"] = [
        Pass(band_codes(rng, 2000), ramp(64, ppm_rate(1000), extra(2000)), True),
        Pass(band_codes(rng, 2000), ramp(64, ppm_rate(-1000), extra(2000)), True),
    ]
    out["slip_large"] = [
        Pass(band_codes(rng, 5120), ramp(10, ppm_rate(2100), extra(5120)), True, delay=2),
        Pass(band_codes(rng, 3000), ramp(100, ppm_rate(-8000), extra(3200)), True),
        Pass(band_codes(rng, 800), ramp(0, ppm_rate(12000), extra(800)), True),
    ]
    # Phase hovering around the wrap in large steps, slipping back and forth
    out["slip_jitter"] = [
        Pass(band_codes(rng, 400), ramp(0, 0, extra(400), jitter=15, rng=rng), True),
        Pass(random_codes(rng, 400), ramp(120, 0.3, extra(400), jitter=12, rng=rng), True),
    ]

    # End of pass with fewer beats than the retimed fill, and around the limit
    out["end_rule"] = [
        Pass(random_codes(rng, n), ramp(int(rng.integers(0, 128)), rate, extra(n)), True,
             delay=int(rng.integers(1, 4)))
        for n, rate in ((1, 0), (2, 0), (3, 5), (5, -5), (15, 0), (16, 0), (17, 20), (40, -20))
    ]

    # Spans with lead, in held and retimed passes
    spans = []
    for retimed in (False, True):
        for lead, enable in ((0, 1), (2, 1), (15, 1), (4, 0)):
            first = tuple(sorted(int(v) for v in rng.integers(0, 180, size=4)))
            last = tuple(f + int(rng.integers(0, 6)) for f in first)
            valid = int(rng.integers(1, 16))
            spans.append(
                Pass(band_codes(rng, 200), ramp(int(rng.integers(0, 128)),
                                                ppm_rate(-3000 if lead % 2 else 3000), extra(200)),
                     retimed, alt_span=(0xF00 | (lead << 4) | enable), span_first=first,
                     span_last=last, span_valid=valid)
            )
            if not retimed:
                spans[-1].phases = [0] * extra(200)
    spans.append(Pass(band_codes(rng, 60), ramp(0, 0, extra(60)), True, alt_span=0xF1,
                      span_first=(0, 58, 30, 0), span_last=(1, 59, 30, 0), span_valid=0x7))
    out["spans"] = spans

    # Aborts before output, at the first beat, and in the middle
    out["abort"] = [
        Pass(random_codes(rng, 100), ramp(0, 0, extra(100)), False, delay=2, abort=2),
        Pass(random_codes(rng, 100), [0] * extra(100), False, delay=1, abort=6),
        Pass(random_codes(rng, 100), ramp(30, ppm_rate(5000), extra(100)), True, abort=20),
        Pass(random_codes(rng, 100), ramp(30, ppm_rate(-5000), extra(100)), True, abort=60),
        Pass(random_codes(rng, 50), ramp(90, 2, extra(50)), True),
    ]
    return out


# OUTPUT
def pass_lines(p):
    first = list(p.span_first)
    last = list(p.span_last)
    spans = " ".join(f"{first[i]} {last[i]}" for i in range(4))
    lines = [f"P {int(p.retimed)} {p.alt_span:x} {p.span_valid:x} {spans} {p.delay} {p.abort}"]
    for k, beat in enumerate(np.asarray(p.raw, dtype=np.int64)):
        word = 0
        for lane, code in enumerate(beat):
            word |= (int(code) & 0x3F) << (6 * lane)
        lines.append(f"R {k} {int(k == len(p.raw) - 1)} {word:012x}")
    for phase in p.phases:
        lines.append(f"H {phase}")
    beats = im.run_pass(p.raw, p.phases, p.retimed, p.alt_span, p.span_first, p.span_last,
                        p.span_valid, p.delay, None if p.abort < 0 else p.abort)
    for beat in beats:
        word = 0
        for lane, value in enumerate(beat["data"]):
            word |= (value & 0xFF) << (8 * lane)
        full = sum(int(f) << lane for lane, f in enumerate(beat["fullscale"]))
        lines.append(f"O {int(beat['sos'])} {int(beat['eos'])} {word:016x} {full:02x} "
                     f"{int(beat['span'])}")
    return lines, beats


def main():
    parser = argparse.ArgumentParser(description="crb_itp vectors from the reference model")
    parser.add_argument("--out", required=True)
    parser.add_argument("--coef", default=im.COEF_PATH, help="coefficient include")
    args = parser.parse_args()
    im.use_coef(args.coef)
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(SEED)
    rows = set()
    slipped = set()
    for name, passes in cases(rng).items():
        lines = []
        summary = []
        for p in passes:
            more, beats = pass_lines(p)
            lines += more
            if p.retimed:
                rows.update(int(v) % im.PHASE_MOD >> 2 for v in p.phases[: len(beats)])
                slipped.update(im.slips([int(v) % im.PHASE_MOD for v in p.phases[: len(beats)]]))
            slip = im.slips([int(v) % im.PHASE_MOD for v in p.phases]) if p.retimed else [0]
            summary.append(f"{len(p.raw)}->{len(beats)}")
            if p.retimed and len(beats) > 1:
                net = sum(slip[: len(beats)])
                summary[-1] += f" slip {net:+d}"
        with open(os.path.join(args.out, f"{name}.vec"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        print(f"{name}: {len(passes)} passes ({', '.join(summary)})")

    # The set must reach every table row and slip both ways
    if rows != set(range(im.ROWS)) or slipped != {-1, 0, 1}:
        raise im.ItpError(f"vectors miss rows {set(range(im.ROWS)) - rows} or slips {slipped}")


if __name__ == "__main__":
    main()
