"""Random integer targets for the tentative detector tests.

A drawn target has f0 between 16 and 100 and no later tap larger than f0
in magnitude (|f1| <= f0, |f2| <= f0 / 2, |f3| <= f0 / 4), which keeps it a
sensible equalization target with its main tap first. It is kept only when
|f0|+|f1|+|f2|+|f3| <= 127 and its table derives, fits 16 planes and 8
terms, passes the bit-true check and has every context offset within 18
bits signed. Every rejected draw is counted under its reason.
"""

from collections import Counter

import numpy as np

import fdts_tables as tables


def draw_target(rng, taps):
    f0 = int(rng.integers(16, 101))
    f1 = int(rng.integers(-f0, f0 + 1))
    f2 = int(rng.integers(-(f0 // 2), f0 // 2 + 1))
    f3 = int(rng.integers(-(f0 // 4), f0 // 4 + 1)) if taps == 4 else 0
    return [f0, f1, f2, f3]


def random_targets(count, seed, rll=False, taps=(3, 4), max_draws=None):
    """Return (kept, rejected): kept is a list of (target, table)."""
    rng = np.random.default_rng(seed)
    kept = []
    rejected = Counter()
    draws = 0
    limit = max_draws or 50 * count
    while len(kept) < count:
        draws += 1
        if draws > limit:
            raise RuntimeError(f"only {len(kept)} of {count} targets after {limit} draws: {dict(rejected)}")
        target = draw_target(rng, taps[len(kept) % len(taps)])
        if sum(abs(t) for t in target) > 127:
            rejected["tap sum above 127"] += 1
            continue
        try:
            table = tables.derive(target, rll=rll, check=False)
        except tables.TableError as error:
            rejected["no table: " + str(error).split(" ")[0]] += 1
            continue
        if not table.offsets_fit:
            rejected["context offset over 18 bits"] += 1
            continue
        tables.check_table(table, rng_seed=draws)
        kept.append((target, table))
    return kept, rejected
