import math
import os
import sys
import unittest

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import itp_model as im  # noqa: E402


class ItpModelTest(unittest.TestCase):
    def test_table(self):
        coef = im.coefficients()
        self.assertEqual(coef.shape, (im.ROWS, im.TAPS))
        self.assertTrue((coef.sum(axis=1) == 256).all())
        self.assertTrue((coef >= -512).all() and (coef <= 511).all())

    def test_held_is_exact(self):
        rng = np.random.default_rng(1)
        raw = rng.integers(-32, 32, size=(50, 8))
        raw[3, 2] = -32
        phases = [int(v) for v in rng.integers(0, 128, size=60)]
        beats = im.run_pass(raw, phases, False, 0, (0,) * 4, (0,) * 4, 0)
        self.assertEqual(len(beats), 50)
        for k, beat in enumerate(beats):
            self.assertEqual(beat["data"], [4 * int(v) for v in raw[k]])
            self.assertEqual(beat["fullscale"], [int(v) in (-32, 31) for v in raw[k]])
        self.assertTrue(beats[0]["sos"] and beats[-1]["eos"])

    def test_slip_rule(self):
        self.assertEqual(im.slips([120, 4, 10, 125, 3]), [0, 1, 0, -1, 1])
        count, base = im.beat_count(10, True, [0] * 20)
        self.assertEqual(count, 9)
        self.assertEqual(base[:3], [0, 8, 16])

    def test_interpolates_a_slow_wave(self):
        # An independent float check: a wave well inside the band is
        # interpolated to within a few quarter codes at every row.
        samples = np.arange(8 * 80)
        for row in range(im.ROWS):
            phase = 4 * row
            wave = 24 * np.sin(2 * math.pi * samples / 37.0)
            raw = np.floor(wave + 0.5).astype(np.int64).reshape(-1, 8)
            beats = im.run_pass(raw, [phase] * 100, True, 0, (0,) * 4, (0,) * 4, 0)
            for m in range(10, len(beats) - 10):
                for lane in range(8):
                    t = 8 * m + lane + phase / 128.0
                    want = 4 * 24 * math.sin(2 * math.pi * t / 37.0)
                    self.assertLess(abs(beats[m]["data"][lane] - want), 6, (row, m, lane))

    def test_span_rule(self):
        self.assertTrue(im.span_flag(16, 0x21, (4, 0, 0, 0), (6, 0, 0, 0), 1))
        self.assertFalse(im.span_flag(16, 0x01, (4, 0, 0, 0), (6, 0, 0, 0), 1))
        self.assertTrue(im.span_flag(15, 0x01, (2, 0, 0, 0), (3, 0, 0, 0), 1))
        self.assertFalse(im.span_flag(16, 0x20, (4, 0, 0, 0), (6, 0, 0, 0), 1))


if __name__ == "__main__":
    unittest.main()
