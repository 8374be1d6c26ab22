import numpy as np

STATES = 8

# Radix-2 step into state s = 4*b(n-2) + 2*b(n-1) + b(n) from
# p = 4*b(n-3) + 2*b(n-2) + b(n-1). Candidate c is b(n-3), and the branch
# index 8*b(n-3) + 4*b(n-2) + 2*b(n-1) + b(n) is then 8*c + s.
_S = np.arange(STATES)[:, None]
_C = np.arange(2)[None, :]
PREV = (_C << 2) | (_S >> 1)
BRANCH = (_C << 3) | _S


def branch_ideals(taps):
    taps = list(taps) + [0.0] * (4 - len(taps))
    ideal = np.zeros(16)
    for index in range(16):
        symbols = [2 * ((index >> k) & 1) - 1 for k in range(4)]
        ideal[index] = sum(t * x for t, x in zip(taps, symbols))
    return ideal


def decode(y, taps, mask=0xFFFF):
    """Maximum-likelihood bits of each row of y, with a traceback over the whole row.

    y is (rows, symbols) of real samples in the units of taps. Every row
    starts with equal metrics in all states and ends at its best state.
    Branches whose bit in mask is 0 are removed.
    """
    y = np.atleast_2d(np.asarray(y, dtype=float))
    rows, symbols = y.shape
    ideal = branch_ideals(taps)[BRANCH]
    enable = np.array([(mask >> i) & 1 for i in range(16)], dtype=bool)[BRANCH]
    penalty = np.where(enable, 0.0, np.inf)
    metric = np.zeros((rows, STATES))
    choice = np.zeros((symbols, rows, STATES), dtype=np.uint8)
    for n in range(symbols):
        diff = y[:, n, None, None] - ideal
        cand = metric[:, PREV] + diff * diff + penalty
        pick = cand.argmin(axis=-1)
        metric = np.take_along_axis(cand, pick[..., None], -1)[..., 0]
        metric -= metric.min(axis=1, keepdims=True)
        choice[n] = pick

    bits = np.zeros((rows, symbols), dtype=np.uint8)
    state = metric.argmin(axis=1)
    index = np.arange(rows)
    for n in range(symbols - 1, -1, -1):
        bits[:, n] = state & 1
        state = PREV[state, choice[n, index, state]]
    return bits
