import numpy as np

import gen_loops as loops

# SWEEP
# Start phases in steps of 0.01 UI over the whole range, both frequency
# offsets, and a fresh noise seed and data field for every sector.
PHASES = [round(-0.5 + k / 100, 2) for k in range(101)]
OFFSETS_PPM = (200.0, -200.0)
DATA_BYTES = 512
SECTORS = len(PHASES) * len(OFFSETS_PPM)


def test_lock_many(g, stim, rng):
    """The lock rule over the whole start-phase range at +-200 ppm.

    The data field is as long as in lock_target, so a loop that stops
    tracking after the zero-phase-start move drifts out of the tolerance.
    """
    delay = loops.program_loops(g, stim, data_bytes=DATA_BYTES)
    for ppm in OFFSETS_PPM:
        for phase in PHASES:
            name = f"many_{phase:+.2f}_{ppm:+.0f}"
            channel = loops.Channel(phase=phase, ppm=ppm, seed=int(rng.integers(1, 1 << 30)))
            sector = loops.loop_sector(rng, name, g["random_data"](rng, DATA_BYTES), channel,
                                       check_lock=True)
            loops.play(stim, [sector], delay)
            loops.wait_loop_sectors(stim)
            loops.check_loop_status(stim)
            stim.check_irq()


TESTS = {
    "lock_many": test_lock_many,
}


def register(g):
    """Add the lock sweep to the generator's table."""
    for name, test in TESTS.items():
        g["TESTS"][name] = lambda stim, rng, test=test: test(g, stim, rng)
