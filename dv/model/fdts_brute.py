"""Brute-force minimum-distance FDTS/DF at depth 2.

The detector decides x(m) from y(m), y(m+1), y(m+2) and its own prior
decisions x(m-1), x(m-2), x(m-3). Every arithmetic step is on integers, so
a tie between two path points is seen exactly.

Path numbering: path bit 2 is x(m), bit 1 is x(m+1), bit 0 is x(m+2), and a
set bit means +1. Context numbering: ctx bit 0 is x(m-1), bit 1 is x(m-2),
bit 2 is x(m-3), with the same bit meaning.
"""

from functools import lru_cache

import numpy as np

DEPTH = 2
PATHS = 8
CONTEXTS = 8
FAR = np.int64(1) << 40


def bit_to_symbol(bit):
    return 1 if bit else -1


def path_symbols(path):
    """Return (a, b, c) = (x(m), x(m+1), x(m+2)) of a path index."""
    return tuple(bit_to_symbol((path >> k) & 1) for k in (2, 1, 0))


def context_symbols(ctx):
    """Return (x(m-1), x(m-2), x(m-3)) of a context index."""
    return tuple(bit_to_symbol((ctx >> k) & 1) for k in (0, 1, 2))


def taps4(target):
    taps = [int(t) for t in target]
    if not 1 <= len(taps) <= 4:
        raise ValueError("a target has one to four taps")
    return taps + [0] * (4 - len(taps))


def path_points(target):
    """Path points p = (f0 a, f0 b + f1 a, f0 c + f1 b + f2 a), shape (8, 3)."""
    f0, f1, f2, _ = taps4(target)
    points = np.zeros((PATHS, 3), dtype=np.int64)
    for path in range(PATHS):
        a, b, c = path_symbols(path)
        points[path] = (f0 * a, f0 * b + f1 * a, f0 * c + f1 * b + f2 * a)
    return points


def path_class(path):
    """Class of a path point, the decided symbol x(m) as a bit."""
    return (path >> 2) & 1


def feedback(target, ctx):
    """Contribution of the prior decisions to (y(m), y(m+1), y(m+2))."""
    f0, f1, f2, f3 = taps4(target)
    x1, x2, x3 = context_symbols(ctx)
    return np.array(
        (f1 * x1 + f2 * x2 + f3 * x3, f2 * x1 + f3 * x2, f3 * x1), dtype=np.int64
    )


def feedback_table(target):
    return np.stack([feedback(target, ctx) for ctx in range(CONTEXTS)])


def alternating(s0, s1, s2):
    return s0 != s1 and s1 != s2


def code_valid(ctx, path):
    """Minimum-run-length code across x(m-2), x(m-1) and the path.

    The code forbids +-+ and -+-. The windows checked are
    (x(m-2), x(m-1), x(m)), (x(m-1), x(m), x(m+1)) and (x(m), x(m+1), x(m+2)).
    Older priors are not checked, so a code-violating history still leaves
    at least one valid path.
    """
    x1, x2, _ = context_symbols(ctx)
    a, b, c = path_symbols(path)
    seq = (x2, x1, a, b, c)
    return not any(alternating(*seq[k : k + 3]) for k in range(3))


def valid_table(rll):
    """Valid paths per context, bool array (8 contexts, 8 paths)."""
    valid = np.ones((CONTEXTS, PATHS), dtype=bool)
    if rll:
        for ctx in range(CONTEXTS):
            for path in range(PATHS):
                valid[ctx, path] = code_valid(ctx, path)
    return valid


def valid_mask64(rll):
    """Valid paths as a 64-bit mask, bit ctx*8 + path."""
    valid = valid_table(rll)
    mask = 0
    for ctx in range(CONTEXTS):
        for path in range(PATHS):
            if valid[ctx, path]:
                mask |= 1 << (ctx * PATHS + path)
    return mask


def windows(y):
    """Stack (y(m), y(m+1), y(m+2)) for every m that has its lookahead."""
    y = np.asarray(y, dtype=np.int64)
    count = len(y) - DEPTH
    return np.stack([y[k : k + count] for k in range(DEPTH + 1)], axis=1)


@lru_cache(maxsize=64)
def _geometry(target, rll):
    classes = np.array([path_class(p) for p in range(PATHS)], dtype=np.int64)
    return path_points(target), valid_table(rll), feedback_table(target), classes


def conditional(target, triples, rll):
    """Conditional decisions for every context.

    triples is an (N, 3) integer array of (y(m), y(m+1), y(m+2)). Returns
    (dec, unique, class_unique), each an (N, 8) array indexed by context:
    dec is the class of the nearest valid path (the lowest path index among
    equal nearest points), unique says the nearest point is unique, and
    class_unique says every nearest point has the same class.
    """
    triples = np.asarray(triples, dtype=np.int64)
    points, valid, fbs, classes = _geometry(tuple(taps4(target)), bool(rll))
    dec, unique, class_unique = conditional_by_context(points, valid, fbs, classes, triples)
    return dec.T, unique.T, class_unique.T


def conditional_by_context(points, valid, fbs, classes, triples):
    """conditional() laid out as (context, N), which reduces faster."""
    # |y - q|^2 - |y|^2 with q = feedback + point, exact in integers
    shifted = (fbs[:, None, :] + points[None, :, :]).reshape(-1, 3)
    bias = (shifted * shifted).sum(axis=1) + np.where(valid.reshape(-1), 0, FAR)
    y = np.ascontiguousarray(triples.T)
    score = bias[:, None] - 2 * (
        shifted[:, 0:1] * y[0][None, :] + shifted[:, 1:2] * y[1][None, :] + shifted[:, 2:3] * y[2][None, :]
    )
    score = score.reshape(CONTEXTS, PATHS, -1)
    best = score.min(axis=1)
    nearest = score == best[:, None, :]
    unique = nearest.sum(axis=1) == 1
    plus = (nearest & (classes == 1)[None, :, None]).any(axis=1)
    minus = (nearest & (classes == 0)[None, :, None]).any(axis=1)
    class_unique = plus != minus
    # Paths 0..3 are class 0, so the lowest nearest path is class 0 exactly
    # when some nearest path is class 0.
    dec = (~minus).astype(np.int64)
    return dec, unique, class_unique


def resolve(cond_dec, starts, tie_dec=None, cond_unique=None):
    """Walk the stream and pick each symbol's decision by its own priors.

    cond_dec is (N, 8). starts is a bool array, True at the first symbol of
    a sector, where the priors become -1 (bit 0). Where tie_dec and
    cond_unique are given, a symbol whose nearest point is not unique takes
    tie_dec instead (the tie rule of the detector under test). Returns the
    decision bits and the context used for each symbol.
    """
    count = cond_dec.shape[0]
    if tie_dec is not None:
        cond_dec = np.where(cond_unique, cond_dec, tie_dec)
    table = cond_dec.tolist()
    starts = np.asarray(starts, dtype=bool).tolist()
    dec = [0] * count
    ctxs = [0] * count
    history = 0
    for m in range(count):
        if starts[m]:
            history = 0
        bit = table[m][history]
        dec[m] = bit
        ctxs[m] = history
        history = ((history << 1) | bit) & (CONTEXTS - 1)
    return np.array(dec, dtype=np.int64), np.array(ctxs, dtype=np.int64)


def detect(target, y, starts, rll=False, tie_dec=None):
    """Brute-force FDTS over a sample stream.

    y holds the samples, and the decisions cover every symbol that has its
    two lookahead samples, len(y) - 2 of them. Returns a dict with the
    decision bits, the unique and class-unique flags of the context used,
    the context, and the conditional arrays.
    """
    triples = windows(y)
    cond_dec, cond_unique, cond_class = conditional(target, triples, rll)
    starts = np.asarray(starts, dtype=bool)[: triples.shape[0]]
    dec, ctxs = resolve(cond_dec, starts, tie_dec, cond_unique)
    rows = np.arange(len(dec))
    return {
        "dec": dec,
        "ctx": ctxs,
        "unique": cond_unique[rows, ctxs],
        "class_unique": cond_class[rows, ctxs],
        "cond_dec": cond_dec,
        "cond_unique": cond_unique,
        "cond_class_unique": cond_class,
    }


def ideal(target, dec, starts):
    """Ideal samples f0 x(n) + f1 x(n-1) + f2 x(n-2) + f3 x(n-3).

    Decisions before a sector start count as -1.
    """
    taps = taps4(target)
    symbols = np.where(np.asarray(dec) == 1, 1, -1).astype(np.int64)
    starts = np.asarray(starts, dtype=bool)
    sector_index = np.cumsum(starts)
    out = np.zeros(len(symbols), dtype=np.int64)
    for k, tap in enumerate(taps):
        if tap == 0:
            continue
        shifted = np.full(len(symbols), -1, dtype=np.int64)
        shifted[k:] = symbols[: len(symbols) - k]
        same = np.zeros(len(symbols), dtype=bool)
        same[k:] = sector_index[k:] == sector_index[: len(symbols) - k]
        shifted = np.where(same, shifted, -1)
        out += tap * shifted
    return out
