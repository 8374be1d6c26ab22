"""Beat vectors for the tentative detector testbench.

One line per beat of eight samples:
  sos valid y0..y7 dec0..dec7 uniq0..uniq7 ideal0..ideal7 err0..err7
in decimal, lane 0 first. dec is the decision bit (1 = +1) of the symbol of
that lane, uniq says its nearest path point was unique, ideal is
f0 x(n) + f1 x(n-1) + f2 x(n-2) + f3 x(n-3) from the decisions (priors -1
before a sector start), and err = y - ideal.

Decisions come from the brute-force detector. Where the nearest point is
not unique the brute force has no single answer, so the decision is the
one the bit-true table classifier gives (the specification's tie rule); the
feedback then follows the detector exactly, and every later decision stays
comparable. Where the brute force is unique the two must agree, and the
writer raises if they do not.

Noise: sigma^2 = (f0^2 + f1^2 + f2^2 + f3^2) / 10^(snr_db / 10), added to
the noiseless channel output, rounded and saturated to 8 bits signed.

The last beat of a file is never valid, because its lanes 6 and 7 look at
the beat after the file, which is taken as zeros.
"""

import numpy as np

import fdts_brute as brute
import fdts_tables as tables

LANES = 8
SAMPLE_MIN = -128
SAMPLE_MAX = 127


def _code_bits(count, rng, rll, violate_rate):
    """Random bits (0/1); with rll no +-+ or -+- unless a violation is drawn.

    The bits before the start count as 0 (-1), as the detector's priors do.
    """
    bits = np.zeros(count, dtype=np.int64)
    last2, last1 = 0, 0
    raw = rng.integers(0, 2, size=count)
    violations = rng.random(count) < violate_rate
    for n in range(count):
        bit = int(raw[n])
        if rll and last2 != last1 and not violations[n]:
            bit = last1
        bits[n] = bit
        last2, last1 = last1, bit
    return bits


def _layout(beats, rng):
    """Per-beat sos and valid flags: sectors, gaps, a few invalid beats."""
    sos = np.zeros(beats, dtype=np.int64)
    valid = np.zeros(beats, dtype=np.int64)
    beat = 0
    first = True
    while beat < beats - 1:
        if not first:
            beat += int(rng.integers(0, 4))  # invalid gap beats
            if beat >= beats - 1:
                break
        first = False
        if rng.random() < 0.1:
            length = int(rng.integers(1, 4))  # short sector
        else:
            length = int(rng.integers(40, 400))
        end = min(beat + length, beats - 1)
        sos[beat] = 1
        valid[beat:end] = 1
        holes = rng.random(end - beat) < 0.03
        holes[0] = False
        valid[beat:end][holes] = 0
        beat = end
    return sos, valid


class _Decider:
    """Conditional decisions with the tie rule, recomputed on demand."""

    def __init__(self, table):
        self.target = list(table.target)
        self.bus = tables.buses(table)
        self.decoded = tables.decode_buses(self.bus)
        self.rll = table.rll

    def __call__(self, triples):
        dec, unique, class_unique = brute.conditional(self.target, triples, self.rll)
        tie = tables.classify(self.bus, triples, self.decoded)
        bad = class_unique & (dec != tie)
        if bad.any():
            n, ctx = np.argwhere(bad)[0]
            raise tables.TableError(
                f"table disagrees with brute force at y={np.asarray(triples)[n].tolist()} "
                f"ctx={ctx}"
            )
        return np.where(unique, dec, tie)


def _place_on_planes(y, table, starts, rng, decider):
    """Move sample triples exactly onto table planes, keeping contexts exact.

    A triple (y(m), y(m+1), y(m+2)) is placed on a bisector for the context
    that decision m will really see: the guesses for x(m-1) and x(m-2) are
    checked by deciding m-2 and m-1 with the placed samples. Returns the
    number of placements.
    """
    target = list(table.target)
    points = brute.path_points(target)
    fbs = brute.feedback_table(target)
    plane_pairs = [(p.plus, p.minus) for p in table.planes]
    all_pairs = [(i, j) for i in range(8) for j in range(i + 1, 8)]
    count = len(y) - 2
    cond = decider(brute.windows(y))
    start_list = np.flatnonzero(starts[:count])

    dec = np.zeros(count, dtype=np.int64)
    ctxs = np.zeros(count, dtype=np.int64)
    resolved = 0
    history = 0

    def advance(limit):
        nonlocal resolved, history
        while resolved < limit:
            if starts[resolved]:
                history = 0
            ctxs[resolved] = history
            dec[resolved] = cond[resolved, history]
            history = ((history << 1) | int(dec[resolved])) & 7
            resolved += 1

    geometry = {}
    for i, j in all_pairs:
        mid = (points[i] + points[j]) // 2
        w = points[i] - points[j]
        basis = [np.cross(w, axis) for axis in np.eye(3, dtype=np.int64)]
        basis = [v // np.gcd.reduce(np.abs(v[v != 0])) for v in basis if np.any(v)]
        geometry[(i, j)] = geometry[(j, i)] = (mid, basis[0], basis[1])

    placed = 0
    m = 6
    while m < count - 2:
        near_start = start_list[(start_list >= m - 5) & (start_list <= m + 2)]
        if near_start.size:
            m += 3
            continue
        advance(m - 2)
        enter = history  # context of decision m-2
        candidates = []
        guesses = []
        for guess_low in range(4):
            guess = ((enter & 1) << 2) | guess_low
            pairs = plane_pairs if (plane_pairs and rng.random() < 0.8) else all_pairs
            picks = rng.integers(len(pairs), size=6)
            steps = rng.integers(-3, 4, size=(6, 2))
            steps[rng.random(6) < 0.4] = 0
            for pick, step in zip(picks, steps):
                mid, v1, v2 = geometry[pairs[int(pick)]]
                triple = mid + step[0] * v1 + step[1] * v2 + fbs[guess]
                if triple.min() >= SAMPLE_MIN and triple.max() <= SAMPLE_MAX:
                    candidates.append(triple)
                    guesses.append(guess)
        if not candidates:
            m += 3
            continue
        cands = np.array(candidates, dtype=np.int64)
        rows_m2 = np.column_stack([np.full(len(cands), y[m - 2]), np.full(len(cands), y[m - 1]), cands[:, 0]])
        rows_m1 = np.column_stack([np.full(len(cands), y[m - 1]), cands[:, 0], cands[:, 1]])
        both = decider(np.concatenate([rows_m2, rows_m1]))
        d2 = both[: len(cands), enter]
        ctx1 = ((enter << 1) | d2) & 7
        d1 = both[len(cands) :][np.arange(len(cands)), ctx1]
        ctx0 = ((ctx1 << 1) | d1) & 7
        good = np.flatnonzero(ctx0 == np.array(guesses))
        if good.size:
            pick = cands[int(rng.choice(good))]
            y[m : m + 3] = pick
            low = m - 2
            high = min(m + 3, count)
            cond[low:high] = decider(brute.windows(y[low : high + 2]))
            placed += 1
        m += int(rng.integers(3, 9))
    return placed


def generate(table, samples, seed, snr_db, on_plane=False, code_violating=False):
    """Build the beat stream and its expected outputs as arrays."""
    rng = np.random.default_rng(seed)
    target = list(table.target)
    beats = -(-samples // LANES) + 1
    total = beats * LANES
    sos, valid = _layout(beats, rng)
    valid[-1] = 0
    starts = np.zeros(total, dtype=bool)
    starts[np.flatnonzero(sos) * LANES] = True

    bits = np.zeros(total, dtype=np.int64)
    bounds = list(np.flatnonzero(starts)) + [total]
    for low, high in zip(bounds[:-1], bounds[1:]):
        bits[low:high] = _code_bits(high - low, rng, table.rll, 0.03 if code_violating else 0.0)
    # The channel history is -1 before each sector, as the detector assumes.
    clean = brute.ideal(target, bits, starts)
    sigma = np.sqrt(sum(t * t for t in target) / 10 ** (snr_db / 10))
    noisy = np.rint(clean + rng.normal(0.0, sigma, total)).astype(np.int64)
    extremes = rng.random(total) < 0.003
    noisy[extremes] = rng.choice([SAMPLE_MIN, SAMPLE_MAX], size=int(extremes.sum()))
    y = np.clip(noisy, SAMPLE_MIN, SAMPLE_MAX)
    y = np.concatenate([y, np.zeros(2, dtype=np.int64)])

    decider = _Decider(table)
    placed = _place_on_planes(y, table, starts, rng, decider) if on_plane else 0

    triples = brute.windows(y)
    cond_dec, cond_unique, _ = brute.conditional(target, triples, table.rll)
    tie = decider(triples)
    dec, ctxs = brute.resolve(cond_dec, starts, tie, cond_unique)
    rows = np.arange(total)
    unique = cond_unique[rows, ctxs]
    ideal = brute.ideal(target, dec, starts)
    y = y[:total]
    err = y - ideal

    ties = plane_ties(table, triples, ctxs)
    lane_valid = np.repeat(valid, LANES).astype(bool)
    stats = {
        "beats": beats,
        "valid_beats": int(valid.sum()),
        "sectors": int(sos.sum()),
        "placed": placed,
        "nonunique": int((~unique & lane_valid).sum()),
        "plane_ties": int((ties & lane_valid).sum()),
        "plane_ties_unique": int((ties & unique & lane_valid).sum()),
        "saturated": int((((y == SAMPLE_MIN) | (y == SAMPLE_MAX)) & lane_valid).sum()),
        "decision_errors": int(((dec != bits) & lane_valid).sum()),
    }
    return {
        "sos": sos,
        "valid": valid,
        "y": y.reshape(beats, LANES),
        "dec": dec.reshape(beats, LANES),
        "uniq": unique.astype(np.int64).reshape(beats, LANES),
        "ideal": ideal.reshape(beats, LANES),
        "err": err.reshape(beats, LANES),
        "stats": stats,
    }


def plane_ties(table, triples, ctxs):
    """Symbols where some used plane has D == O exactly in the context used."""
    bus = tables.buses(table)
    target, trit, base, fb, _, _ = tables.decode_buses(bus)
    f0, f1, f2, _ = target
    y = np.asarray(triples, dtype=np.int64)
    u = np.stack(
        (f0 * y[:, 0] + f1 * y[:, 1] + f2 * y[:, 2], f0 * y[:, 1] + f1 * y[:, 2], f0 * y[:, 2]),
        axis=1,
    )
    diff = 4 * (u @ trit.T) - base[None, :]
    signs = np.array([[1 if (c >> k) & 1 else -1 for k in range(3)] for c in range(8)])
    offsets = signs @ fb.T  # (8 contexts, planes)
    used = len(table.planes)
    return (diff[:, :used] == offsets[ctxs][:, :used]).any(axis=1)


def write_vectors(path, table, samples, seed, snr_db, on_plane=False, code_violating=False):
    data = generate(table, samples, seed, snr_db, on_plane, code_violating)
    with open(path, "w", encoding="ascii") as handle:
        for beat in range(len(data["sos"])):
            fields = [data["sos"][beat], data["valid"][beat]]
            for key in ("y", "dec", "uniq", "ideal", "err"):
                fields.extend(data[key][beat].tolist())
            handle.write(" ".join(str(int(v)) for v in fields) + "\n")
    return data["stats"]
