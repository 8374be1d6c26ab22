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
    live: list = None  # frc_raw_live of every captured beat
    slew_beat: int = 0
    slew_live: int = 0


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


# LIVE RECORD
def live_moves(beats, moves):
    """Live phase of each captured beat, in steps, from a list of moves.

    A move (first, last, size) ramps the phase by size steps from beat first
    to beat last and holds it after, so first == last is a step.
    """
    phase = np.zeros(beats)
    index = np.arange(beats)
    for first, last, size in moves:
        if last <= first:
            phase += np.where(index >= first, size, 0.0)
        else:
            phase += size * np.clip((index - first) / (last - first), 0.0, 1.0)
    return np.floor(phase + 0.5).astype(np.int64)


def drift_moves(first, beats, ppm):
    return [(first, beats, ppm_rate(ppm) * (beats - first))]


def live_record(rng, beats, slew_beat, moves=(), origin=None, before="slew", zps=None):
    """Word records and the slew record of a capture.

    Beats from the slew beat on follow the moves. Before it the word was
    still slewing by the zero-phase-start move (before="slew"), holds still
    (before="flat"), or the values are random (before="random").
    """
    origin = int(rng.integers(0, im.LIVE_MOD)) if origin is None else origin
    phase = origin + live_moves(beats, moves)
    phase = phase - phase[slew_beat] + origin if slew_beat < beats else phase
    if zps is None:
        zps = 0 if before == "flat" else int(rng.integers(-64, 64))
    clocks = max(1, -(-abs(zps) // im.DEROT_SLEW))
    for k in range(min(slew_beat, beats)):
        if before == "random":
            phase[k] = int(rng.integers(0, im.LIVE_MOD))
        else:
            left = slew_beat - k
            phase[k] = origin - (zps if left >= clocks else int(zps * left / clocks))
    per_beat = [int(v) % im.LIVE_MOD for v in phase]
    return im.word_record(per_beat, slew_beat), per_beat[min(slew_beat, beats - 1)]


def with_live(p, rng, slew_beat=None, moves=(), **options):
    """Attach a live record to a pass."""
    beats = len(p.raw)
    p.slew_beat = int(rng.integers(0, min(beats, 30))) if slew_beat is None else slew_beat
    p.live, p.slew_live = live_record(rng, beats, p.slew_beat, moves, **options)
    return p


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

    # The cases above keep a constant live record, which de-rotates nothing.
    for passes in out.values():
        for p in passes:
            with_live(p, rng, moves=(), before="flat")

    out.update(derotation_cases(rng))
    return out


def derotation_cases(rng):
    out = {}

    # Steps of both signs after the slew beat, below, at and above the slew
    steps = []
    for size in (3, -7, 16, -16, 40, -45):
        p = Pass(band_codes(rng, 160), ramp(int(rng.integers(0, 128)), 0, extra(160)), True)
        slew = int(rng.integers(10, 25))
        steps.append(with_live(p, rng, slew, [(slew + 30, slew + 30, size),
                                             (slew + 90, slew + 90, -size // 2)]))
    out["derot_steps"] = steps

    # Ramps of both signs, slower and faster than the slew
    ramps = []
    for size, length in ((30, 40), (-30, 40), (90, 4), (-90, 5), (12, 100), (-200, 30)):
        p = Pass(band_codes(rng, 220), ramp(int(rng.integers(0, 128)), 0.2, extra(220)), True)
        slew = int(rng.integers(10, 25))
        ramps.append(with_live(p, rng, slew, [(slew + 20, slew + 20 + length, size)]))
    out["derot_ramps"] = ramps

    # A track that drifts like a 200 ppm offset, with a loop that holds still
    drift = []
    for ppm, beats in ((200, 2500), (-200, 2500), (1000, 600)):
        p = Pass(band_codes(rng, beats), ramp(int(rng.integers(0, 128)), 0, extra(beats),
                                               jitter=1, rng=rng), True)
        slew = int(rng.integers(10, 25))
        drift.append(with_live(p, rng, slew, drift_moves(slew, beats, ppm)))
    out["derot_drift"] = drift

    # A whole UI of live slip spread over tens of beats
    slip_ui = []
    for size, length in ((128, 40), (-128, 40), (128, 12), (-256, 70)):
        p = Pass(band_codes(rng, 300), ramp(int(rng.integers(0, 128)), 0, extra(300)), True)
        slew = int(rng.integers(10, 25))
        slip_ui.append(with_live(p, rng, slew, [(slew + 60, slew + 60 + length, size)]))
    out["derot_slip_ui"] = slip_ui

    # Jumps beyond the slew limit, so the de-rotation runs at its limit
    jumps = []
    for size in (17, -17, 63, -64, 100, -150, 300):
        p = Pass(random_codes(rng, 120), ramp(int(rng.integers(0, 128)), 0.5, extra(120)), True)
        slew = int(rng.integers(5, 20))
        jumps.append(with_live(p, rng, slew, [(slew + 15, slew + 15, size),
                                             (slew + 60, slew + 60, -size)]))
    out["derot_jump"] = jumps

    # Slew beat at 0 and at every word slot, a move right after it
    slots = []
    for slew in (0, 1, 2, 3, 4, 5, 8, 9, 12, 13, 19, 24):
        p = Pass(band_codes(rng, 90), ramp(int(rng.integers(0, 128)), 0, extra(90)), True)
        slots.append(with_live(p, rng, slew, [(slew + 1, slew + 3, int(rng.choice([-50, 50])))],
                               before="random"))
    out["derot_slew_slot"] = slots

    # The 16-bit live counter wraps between the slew beat and later words
    wrap = []
    for origin, size in ((im.LIVE_MOD - 20, 60), (15, -60), (im.LIVE_MOD - 1, 1),
                         (0, -1), (im.LIVE_MOD // 2 - 10, 40)):
        p = Pass(band_codes(rng, 150), ramp(int(rng.integers(0, 128)), -0.3, extra(150)), True)
        slew = int(rng.integers(5, 20))
        wrap.append(with_live(p, rng, slew, [(slew + 10, slew + 30, size)], origin=origin))
    out["derot_wrap"] = wrap

    # Wild values before the slew beat, which must not be used
    before = []
    for slew in (37, 123, 61):
        p = Pass(band_codes(rng, 240), ramp(int(rng.integers(0, 128)), 0.1, extra(240)), True)
        before.append(with_live(p, rng, slew, [(slew + 40, slew + 40, 20)], before="random"))
    out["derot_before_slew"] = before

    # Held passes ignore the record, which here is random on every word
    held = []
    for beats, delay in ((1, 1), (7, 2), (300, 3)):
        p = Pass(random_codes(rng, beats, fullscale=0.2),
                 [int(v) for v in rng.integers(0, im.PHASE_MOD, size=beats + 8)], False,
                 delay=delay)
        with_live(p, rng, int(rng.integers(0, beats)), before="random")
        p.live = im.word_record([int(v) for v in rng.integers(0, im.LIVE_MOD, size=beats)])
        held.append(p)
    out["derot_held"] = held

    # Slips of tr_itp_phase on top of the de-rotation, both ways, adding and cancelling
    itp_slip = []
    for ppm, live_ppm in ((1000, 1000), (-1000, -1000), (1000, -600), (-1000, 600),
                          (3000, 0), (-3000, 0)):
        p = Pass(band_codes(rng, 700), ramp(int(rng.integers(0, 128)), ppm_rate(ppm), extra(700)),
                 True)
        slew = int(rng.integers(10, 25))
        moves = drift_moves(slew, 700, live_ppm) + [(slew + 200, slew + 230, 128 if ppm > 0 else -128)]
        itp_slip.append(with_live(p, rng, slew, moves))
    out["derot_itp_slip"] = itp_slip

    # Spans read at the de-rotated positions, with lead
    spans = []
    for lead, size in ((0, 256), (3, -256), (15, 128)):
        first = tuple(sorted(int(v) for v in rng.integers(60, 190, size=4)))
        last = tuple(f + int(rng.integers(0, 4)) for f in first)
        p = Pass(band_codes(rng, 200), ramp(int(rng.integers(0, 128)), 0, extra(200)), True,
                 alt_span=0xF00 | (lead << 4) | 1, span_first=first, span_last=last,
                 span_valid=0xF)
        slew = int(rng.integers(5, 20))
        spans.append(with_live(p, rng, slew, [(slew + 10, slew + 50, size)]))
    out["derot_spans"] = spans

    # Aborts with the de-rotation moving
    aborts = []
    for abort in (40, 90, 2):
        p = Pass(band_codes(rng, 120), ramp(int(rng.integers(0, 128)), 0, extra(120)), True,
                 abort=abort)
        aborts.append(with_live(p, rng, 1, [(2, 12, int(rng.choice([-160, 160])))]))
    out["derot_abort"] = aborts

    # Short passes whose last word holds one to five beats and moves at the end
    ends = []
    for beats, size in ((17, 40), (22, -40), (23, 30), (26, -30), (28, 50), (25, -50)):
        p = Pass(band_codes(rng, beats), ramp(int(rng.integers(0, 128)), 0, extra(beats)), True,
                 delay=int(rng.integers(1, 4)))
        ends.append(with_live(p, rng, 1, [(2, 8, -size), (beats - 5, beats - 1, size)]))
    out["derot_end"] = ends
    return out


# OUTPUT
def pass_lines(p):
    first = list(p.span_first)
    last = list(p.span_last)
    spans = " ".join(f"{first[i]} {last[i]}" for i in range(4))
    live = p.live if p.live is not None else [0] * len(p.raw)
    lines = [f"P {int(p.retimed)} {p.alt_span:x} {p.span_valid:x} {spans} {p.delay} {p.abort} "
             f"{p.slew_beat} {p.slew_live:04x}"]
    for k, beat in enumerate(np.asarray(p.raw, dtype=np.int64)):
        word = 0
        for lane, code in enumerate(beat):
            word |= (int(code) & 0x3F) << (6 * lane)
        lines.append(f"R {k} {int(k == len(p.raw) - 1)} {word:012x} {live[k]:04x}")
    for phase in p.phases:
        lines.append(f"H {phase}")
    plan = {}
    beats = im.run_pass(p.raw, p.phases, p.retimed, p.alt_span, p.span_first, p.span_last,
                        p.span_valid, p.delay, None if p.abort < 0 else p.abort, live=live,
                        slew_beat=p.slew_beat, slew_live=p.slew_live, trace=plan)
    for beat in beats:
        word = 0
        for lane, value in enumerate(beat["data"]):
            word |= (value & 0xFF) << (8 * lane)
        full = sum(int(f) << lane for lane, f in enumerate(beat["fullscale"]))
        lines.append(f"O {int(beat['sos'])} {int(beat['eos'])} {word:016x} {full:02x} "
                     f"{int(beat['span'])}")
    return lines, beats, plan


# CASE CLASSES
# Each is a condition on the model's own plan of a pass, so a class counts
# only where the stimulus really reached it.
DEROTATION_CLASSES = (
    "clamp up", "clamp down", "follow up", "follow down", "derotation slip forward",
    "derotation slip back", "loop slip forward with derotation", "loop slip back with derotation",
    "whole UI rotation", "counter wrap", "ignored before slew", "slew at 0",
    "slew at slot 0", "slew at slot 1", "slew at slot 2", "slew at slot 3", "slew at slot 4",
    "last word target", "held with record", "span with derotation", "abort with derotation",
)


def classes_of(p, beats, plan):
    found = set()
    count = len(beats)
    live = p.live if p.live is not None else [0] * len(p.raw)
    varied = len(set(live)) > 1
    if not p.retimed:
        if varied:
            found.add("held with record")
        return found
    rotation = plan["rotation"][:count]
    target = plan["target"][:count]
    before = [0] + rotation[:-1]
    for m in range(count):
        move = im.signed_live(target[m] - before[m])
        if move > im.DEROT_SLEW:
            found.add("clamp up")
        if move < -im.DEROT_SLEW:
            found.add("clamp down")
        if 0 < im.signed_live(rotation[m] - before[m]):
            found.add("follow up")
        if im.signed_live(rotation[m] - before[m]) < 0:
            found.add("follow down")
    loop = im.slips([int(v) % im.PHASE_MOD for v in p.phases[:count]])
    for m in range(count):
        step = plan["slip"][m]
        if step != loop[m] and step:
            found.add("derotation slip forward" if step > 0 else "derotation slip back")
        if step == loop[m] and step and rotation[m]:
            found.add("loop slip forward with derotation" if step > 0
                      else "loop slip back with derotation")
    if any(abs(v) >= im.PHASE_MOD for v in rotation):
        found.add("whole UI rotation")
    slew = p.slew_beat
    if not any(rotation):
        return found
    if any((v - p.slew_live) != im.signed_live(v - p.slew_live) for v in live[slew:]):
        found.add("counter wrap")
    if any(abs(im.signed_live(v - p.slew_live)) > im.DEROT_SLEW for v in live[:slew]):
        found.add("ignored before slew")
    if slew == 0:
        found.add("slew at 0")
    found.add(f"slew at slot {slew % im.WORD_BEATS}")
    # A word of one or two beats at the end is never a target of a complete
    # pass, since the target beat stays three beats short of the end.
    last_word = (len(p.raw) - 1) - (len(p.raw) - 1) % im.WORD_BEATS
    if max(plan["source"][:count]) >= last_word and live[last_word] != live[last_word - 1]:
        found.add("last word target")
    if any(b["span"] for b in beats) and any(rotation):
        found.add("span with derotation")
    if p.abort >= 0 and any(rotation):
        found.add("abort with derotation")
    return found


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
    found = set()
    for name, passes in cases(rng).items():
        lines = []
        summary = []
        for p in passes:
            more, beats, plan = pass_lines(p)
            lines += more
            found |= classes_of(p, beats, plan)
            if p.retimed:
                rows.update(v >> 2 for v in plan["phi"][: len(beats)])
                slipped.update(plan["slip"][: len(beats)])
            summary.append(f"{len(p.raw)}->{len(beats)}")
            if p.retimed and len(beats) > 1:
                summary[-1] += f" slip {sum(plan['slip'][: len(beats)]):+d}"
        with open(os.path.join(args.out, f"{name}.vec"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        print(f"{name}: {len(passes)} passes ({', '.join(summary)})")

    # The set must reach every table row, slip both ways and reach every case class
    missing = set(DEROTATION_CLASSES) - found
    if rows != set(range(im.ROWS)) or slipped != {-1, 0, 1} or missing:
        raise im.ItpError(f"vectors miss rows {set(range(im.ROWS)) - rows}, slips {slipped} or "
                          f"classes {sorted(missing)}")


if __name__ == "__main__":
    main()
