#!/usr/bin/env python3
"""Stimulus for the crb_itp unit testbench, with expected beats from the model.

Writes one vector file per case and a case list into --out. Run from the
repository root:
  python3 dv/unit/itp/itp_cases.py --out build/unit/itp/cases
"""

import argparse
import os
import random
import sys

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..")
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import itp_model  # noqa: E402

# The model reads the table of the tree under test.
itp_model.use_coef(os.path.join(ROOT, "rtl", "include", "crb_itp_coef.vh"))

LANES = 8
SPANS = 4
PHASE_STEPS = 128
NO_ABORT = -1
WORD_BEATS = 5
LIVE_SLOT = 2
LIVE_MOD = 1 << 16
NO_SLEW = (1 << 13) - 1  # a slew beat past every capture, so nothing is de-rotated


def random_codes(rng, beats, full_scale=0.05):
    """Raw beats of random codes with a share of full-scale codes."""
    raw = []
    for _ in range(beats):
        beat = []
        for _ in range(LANES):
            if rng.random() < full_scale:
                beat.append(rng.choice((-32, 31)))
            else:
                beat.append(rng.randint(-32, 31))
        raw.append(beat)
    return raw


def channel_codes(rng, beats, amplitude=20.0, noise=1.0):
    """A band-limited PR-like read-back, so interpolated values stay in range."""
    symbols = [rng.choice((-1, 1)) for _ in range(beats * LANES + 8)]
    taps = (0.3, 1.0, 0.4, -0.1)
    raw = []
    for index in range(beats):
        beat = []
        for lane in range(LANES):
            n = index * LANES + lane + 4
            value = sum(tap * symbols[n - k] for k, tap in enumerate(taps)) * amplitude * 0.8
            value += rng.gauss(0.0, noise)
            beat.append(max(-32, min(31, int(round(value)))))
        raw.append(beat)
    return raw


def offset_phases(rng, count, ppm, start=None, jitter=0):
    """Phase per output beat for a constant frequency offset in ppm."""
    start = rng.randrange(PHASE_STEPS) if start is None else start
    step = LANES * PHASE_STEPS * ppm * 1e-6
    phases = []
    for beat in range(count):
        value = start + step * beat + (rng.randint(-jitter, jitter) if jitter else 0)
        phases.append(int(value) % PHASE_STEPS)
    return phases


def walk_phases(rng, count, largest=31):
    """Random steps of less than a quarter UI per beat."""
    value = rng.randrange(PHASE_STEPS)
    phases = []
    for _ in range(count):
        phases.append(value)
        value = (value + rng.randint(-largest, largest)) % PHASE_STEPS
    return phases


def live_walk(rng, beats, start=None, drift=0.0, largest=16, jumps=0):
    """Unwrapped live phase per captured beat, as the buffer words record it.

    The live word moves by at most 16 steps a clock, so a beat moves by at
    most that. drift adds a frequency offset in steps per beat and jumps
    adds slews of up to 64 steps spread over four beats.
    """
    value = rng.randrange(LIVE_MOD) if start is None else start
    jump_at = {rng.randrange(beats): rng.randint(-64, 64) for _ in range(jumps)}
    pending = 0
    carry = 0.0
    per_beat = []
    for beat in range(beats):
        per_beat.append(value % LIVE_MOD)
        pending += jump_at.get(beat, 0)
        carry += drift
        step = int(carry)
        carry -= step
        if pending:
            move = max(-16, min(16, pending))
            pending -= move
            step = move
        elif largest:
            step += rng.randint(-largest, largest)
        value += max(-16, min(16, step))
    words = []
    for beat in range(beats):
        first = beat - beat % WORD_BEATS
        words.append(per_beat[min(first + LIVE_SLOT, beats - 1)])
    return words


CUTS = {"reset": 1, "restart": 2}


def pass_lines(rng, raw, phases, retimed, alt_span=0, spans=(), delay=1, abort=NO_ABORT, cut=None, live=None,
               slew_beat=None, slew_live=None, sector=None):
    """One pass: P line, raw beats, phases and the model's expected beats.

    An abort, a reset (cut=("reset", clock)) or the next pass's start
    (cut=("restart", clock)) in clock c of the pass keeps the beats presented
    up to and including clock c. sector gives frc_sect_beats when the raw
    beats end in a capture tail. Without a live record the pass gets a random
    one and a slew beat past its end, so it is not de-rotated.
    """
    if live is None:
        live = [rng.randrange(LIVE_MOD) for _ in raw]
        slew_beat = NO_SLEW if slew_beat is None else slew_beat
    if slew_beat is None:
        slew_beat = rng.randrange(len(raw))
    if slew_live is None:
        slew_live = live[min(slew_beat, len(raw) - 1)]
    first = [0] * SPANS
    last = [0] * SPANS
    valid = 0
    for index, (span_first, span_last) in enumerate(spans):
        if span_first is None:
            continue
        first[index] = span_first
        last[index] = span_last
        valid |= 1 << index
    stop = cut[1] if cut else abort
    expected = itp_model.run_pass(raw, phases, retimed, alt_span, first, last, valid,
                                  delay=delay, abort=None if stop == NO_ABORT else stop, live=live,
                                  slew_beat=slew_beat, slew_live=slew_live, sector_beats=sector)
    lines = ["P %d %03X %X %s %d %d %d %04X" % (int(retimed), alt_span, valid,
                                               " ".join(f"{a} {b}" for a, b in zip(first, last)), delay, abort,
                                               slew_beat, slew_live)]
    if cut:
        lines.append(f"C {CUTS[cut[0]]} {cut[1]}")
    if sector is not None:
        lines.append(f"S {sector}")
    for index, beat in enumerate(raw):
        word = 0
        for lane, code in enumerate(beat):
            word |= (code & 0x3F) << (6 * lane)
        lines.append(f"R {index} {int(index == len(raw) - 1)} {word:012X} {live[index]:04X}")
    lines.extend(f"H {value}" for value in phases)
    for beat in expected:
        word = 0
        full = 0
        for lane in range(LANES):
            word |= (beat["data"][lane] & 0xFF) << (8 * lane)
            full |= int(bool(beat["fullscale"][lane])) << lane
        lines.append(f"O {int(beat['sos'])} {int(beat['eos'])} {word:016X} {full:02X} {int(bool(beat['span']))}")
    return lines


def cases(rng):
    """Named cases, each a list of passes."""
    table = {}

    # Held passes are bit-exact, whatever the phase input does
    table["held_short"] = [pass_lines(rng, random_codes(rng, beats), walk_phases(rng, beats + 8), False,
                                      delay=rng.randint(1, 3)) for beats in (1, 2, 3, 5, 17)]
    table["held_long"] = [pass_lines(rng, random_codes(rng, 600, 0.2), walk_phases(rng, 620), False)]

    # Every table row, held still for a whole pass
    rows = []
    for row in range(32):
        phase = 4 * row + rng.randrange(4)
        rows.append(pass_lines(rng, channel_codes(rng, 40), [phase] * 60, True, delay=rng.randint(1, 3)))
    table["retimed_rows"] = rows
    table["retimed_full_scale"] = [pass_lines(rng, random_codes(rng, 80, 0.3), walk_phases(rng, 100), True)
                                   for _ in range(4)]

    # Frequency offsets, slips in both directions
    for ppm in (1000, -1000, 2000, -2000):
        name = f"retimed_{'plus' if ppm > 0 else 'minus'}{abs(ppm)}ppm"
        table[name] = [pass_lines(rng, channel_codes(rng, 5120), offset_phases(rng, 5140, ppm), True)]
    for ppm in (20000, -20000, 26000, -26000):
        name = f"retimed_{'plus' if ppm > 0 else 'minus'}{abs(ppm)}ppm"
        beats = 200 if abs(ppm) > 20000 else 400
        table[name] = [pass_lines(rng, channel_codes(rng, beats), offset_phases(rng, beats + 40, ppm, jitter=2),
                                  True) for _ in range(2)]
    # Forward slip close to the 90 samples the raw buffer covers
    table["retimed_headroom"] = [pass_lines(rng, channel_codes(rng, 1000), offset_phases(rng, 1040, 11000, start=0),
                                            True)]
    table["retimed_walk"] = [pass_lines(rng, channel_codes(rng, 200), walk_phases(rng, 240), True)
                             for _ in range(6)]
    table["retimed_short"] = [pass_lines(rng, channel_codes(rng, beats), walk_phases(rng, beats + 8), True)
                              for beats in (1, 2, 3, 8, 15, 16, 17)]

    # Spans with lead, disabled spans and spans near both ends
    span_passes = []
    for retimed in (False, True):
        for lead in (0, 2, 15):
            alt_span = 0x001 | (lead << 4) | 0xF00
            spans = [(0, 1), (40, 44), (None, None), (117, 119)]
            span_passes.append(pass_lines(rng, channel_codes(rng, 120), offset_phases(rng, 140, 20000), retimed,
                                          alt_span=alt_span, spans=spans))
        span_passes.append(pass_lines(rng, channel_codes(rng, 120), offset_phases(rng, 140, -20000), retimed,
                                      alt_span=0xF20, spans=[(10, 20), (30, 30), (50, 60), (70, 80)]))
        span_passes.append(pass_lines(rng, channel_codes(rng, 120), offset_phases(rng, 140, -20000), retimed,
                                      alt_span=0x031, spans=[(3, 3), (60, 61), (64, 64), (100, 118)]))
    table["spans"] = span_passes

    # Aborts before the output, at its first beat, in mid-pass and at its last
    abort_passes = []
    for retimed in (False, True):
        fill = 16 if retimed else 2
        for abort in (0, 1, fill, fill + 4, fill + 30, fill + 4 + 99, fill + 4 + 100):
            abort_passes.append(pass_lines(rng, channel_codes(rng, 100), offset_phases(rng, 120, 5000), retimed,
                                           delay=1, abort=abort))
            abort_passes.append(pass_lines(rng, channel_codes(rng, 30), walk_phases(rng, 40), retimed))
    table["abort"] = abort_passes

    # Reset in mid-pass with a pass in the first clock after it, and a start
    # that abandons the pass before it
    cut_passes = []
    for retimed in (False, True):
        fill = 16 if retimed else 2
        for kind in ("reset", "restart"):
            for clock in (1, fill + 2, fill + 5, fill + 40):
                cut_passes.append(pass_lines(rng, channel_codes(rng, 60), offset_phases(rng, 80, -5000), retimed,
                                             cut=(kind, clock)))
                cut_passes.append(pass_lines(rng, channel_codes(rng, 20), walk_phases(rng, 30), not retimed))
    table["reset_restart"] = cut_passes

    # De-rotation: held passes ignore the record whatever it holds
    table["derot_held"] = [pass_lines(rng, random_codes(rng, beats, 0.2), walk_phases(rng, beats + 8), False,
                                      live=live_walk(rng, beats, jumps=3), slew_beat=slew)
                           for beats, slew in ((1, 0), (7, 0), (40, 3), (300, 17))]

    # Live wandering after the slew beat, at every slew beat near the start
    derot = []
    for slew in (0, 1, 2, 3, 5, 17, 39, 199):
        derot.append(pass_lines(rng, channel_codes(rng, 200), offset_phases(rng, 240, 3000), True,
                                live=live_walk(rng, 200, jumps=2), slew_beat=slew))
    table["derot_walk"] = derot

    # Targets far from the record of the slew beat, so the clamp is held for
    # many beats, and records wrapping past 2^15 and past 0
    derot = []
    for start, drift in ((0x7F80, 9.0), (0x0040, -9.0), (0xFFF0, 14.0), (0x8008, -14.0)):
        live = live_walk(rng, 300, start=start, drift=drift, largest=2)
        derot.append(pass_lines(rng, channel_codes(rng, 300), walk_phases(rng, 340, 31), True, live=live,
                                slew_beat=20, slew_live=(live[0] + rng.randint(-3000, 3000)) % LIVE_MOD))
    table["derot_clamp_wrap"] = derot

    # A live frequency offset taken out over a long pass, with the loop phase
    # still, so the de-rotation alone slips the window both ways
    derot = []
    for drift in (0.4, -0.4, 2.0, -2.0):
        derot.append(pass_lines(rng, channel_codes(rng, 2000), [rng.randrange(PHASE_STEPS)] * 2100, True,
                                live=live_walk(rng, 2000, drift=drift, largest=0), slew_beat=25))
    table["derot_offset"] = derot

    # Spans, aborts and restarts with a moving de-rotation
    derot = []
    for abort in (1, 18, 19, 20, 60):
        derot.append(pass_lines(rng, channel_codes(rng, 100), offset_phases(rng, 140, -4000), True,
                                live=live_walk(rng, 100, jumps=4), slew_beat=4, abort=abort))
        derot.append(pass_lines(rng, channel_codes(rng, 80), walk_phases(rng, 120), True,
                                live=live_walk(rng, 80, jumps=4), slew_beat=6, alt_span=0x0F31,
                                spans=[(10, 12), (40, 41), (None, None), (70, 79)]))
    for clock in (17, 30):
        derot.append(pass_lines(rng, channel_codes(rng, 60), walk_phases(rng, 90), True,
                                live=live_walk(rng, 60, jumps=2), slew_beat=2, cut=("restart", clock)))
        derot.append(pass_lines(rng, channel_codes(rng, 60), walk_phases(rng, 90), True,
                                live=live_walk(rng, 60, jumps=2), slew_beat=2))
    table["derot_abort_spans"] = derot

    # Captures with a tail: a retimed pass ends at the sector's last beat
    # whatever the slip, or earlier when the tail is too short for its reach,
    # and a held pass reads no tail
    tails = []
    for beats, tail, ppm in ((300, 12, 30000), (300, 12, -30000), (300, 2, -3000), (300, 1, 3000),
                             (300, 4, 30000), (40, 12, 0), (1, 12, 0), (20, 31, 8000), (20, 31, -8000)):
        tails.append(pass_lines(rng, channel_codes(rng, beats + tail), offset_phases(rng, beats + 60, ppm), True,
                                live=live_walk(rng, beats + tail, jumps=2), slew_beat=min(5, beats - 1),
                                sector=beats))
    tails.append(pass_lines(rng, channel_codes(rng, 112), offset_phases(rng, 160, -4000), True,
                            live=live_walk(rng, 112, jumps=2), slew_beat=4, sector=100, abort=60))
    tails.append(pass_lines(rng, channel_codes(rng, 112), offset_phases(rng, 160, 4000), True,
                            live=live_walk(rng, 112, jumps=2), slew_beat=4, sector=100,
                            cut=("restart", 110)))
    table["tail"] = tails
    return table


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=2011)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)
    listing = []
    for name, passes in cases(rng).items():
        path = os.path.abspath(os.path.join(args.out, f"{name}.txt"))
        with open(path, "w", encoding="ascii") as handle:
            for lines in passes:
                handle.write("\n".join(lines) + "\n")
        listing.append(f"{name} {path}")
    with open(os.path.join(args.out, "cases.list"), "w", encoding="ascii") as handle:
        handle.write("\n".join(listing) + "\n")
    print(f"itp cases: wrote {len(listing)} cases to {args.out}")


if __name__ == "__main__":
    main()
