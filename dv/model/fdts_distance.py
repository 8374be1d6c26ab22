"""Truncated minimum distance of FDTS at depth tau, by brute force.

d2(tau) is the minimum over input error sequences e(0..tau) with e(0) != 0
of sum over k = 0..tau of (sum_i f_i e(k-i))^2, where e = (x - x') / 2 and
both sequences share the same correct past (the signal-space partitioning
paper, Section V, equation (22)). With the minimum-run-length code both x
and x' must avoid +-+ and -+- over their shared past and the tree.
"""

import itertools

import fdts_brute as brute

PAST = 2  # code windows reach two symbols back


def _valid(sequence):
    return not any(brute.alternating(*sequence[k : k + 3]) for k in range(len(sequence) - 2))


def truncated_distance(target, depth, rll):
    """Return (d2, e) for the minimizing input error sequence e."""
    taps = [int(t) for t in target]
    best = None
    best_error = None
    length = depth + 1
    pasts = list(itertools.product((-1, 1), repeat=PAST))
    paths = list(itertools.product((-1, 1), repeat=length))
    for past in pasts:
        allowed = [p for p in paths if not rll or _valid(past + p)]
        for x in allowed:
            for x_alt in allowed:
                if x[0] == x_alt[0]:
                    continue
                error = [(a - b) // 2 for a, b in zip(x, x_alt)]
                total = 0
                for k in range(length):
                    out = sum(taps[i] * error[k - i] for i in range(len(taps)) if k - i >= 0)
                    total += out * out
                if best is None or total < best:
                    best = total
                    best_error = tuple(error)
    return best, best_error


def distance_table(target, depths, rll):
    return {depth: truncated_distance(target, depth, rll) for depth in depths}
