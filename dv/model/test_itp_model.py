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

    def test_tail_end_rule(self):
        # A retimed pass of a sector with a tail has the sector's beats,
        # whatever the slip, while the tail covers it.
        forward = [(m * 16) % 128 for m in range(60)]  # a forward slip every eighth beat
        plan = im.plan_pass(52, True, forward, None, 40)
        self.assertEqual(plan["count"], 40)
        self.assertEqual(plan["base"][-1], 8 * 39 + sum(plan["slip"]))
        backward = [(-m * 16) % 128 for m in range(60)]
        self.assertEqual(im.plan_pass(52, True, backward, None, 40)["count"], 40)
        # At zero slip one tail beat covers the reach of beat N - 1, and
        # without a tail the pass is one beat short.
        self.assertEqual(im.plan_pass(41, True, [0] * 60, None, 40)["count"], 40)
        self.assertEqual(im.plan_pass(40, True, [0] * 60, None, 40)["count"], 39)
        # A forward slip of about ten samples needs two tail beats; with one
        # the pass ends at the first beat m with 8m + D[m] + 20 >= 8M.
        fast = [(m * 30) % 128 for m in range(60)]
        slip = np.cumsum(im.slips(fast))
        first = next(m for m in range(60) if 8 * m + slip[m] + 20 >= 8 * 41)
        self.assertLess(first, 39)
        self.assertEqual(im.plan_pass(41, True, fast, None, 40)["count"], first + 1)
        self.assertEqual(im.plan_pass(42, True, fast, None, 40)["count"], 40)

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

    def test_word_record(self):
        # Slot 2 of each word, or the last beat of a word of one or two beats
        record = im.word_record(list(range(100, 112)))
        self.assertEqual(record, [102] * 5 + [107] * 5 + [111, 111])
        self.assertEqual(im.word_record([7, 8, 9, 10, 11, 12, 13, 14]), [9] * 5 + [14] * 3)
        self.assertEqual(im.word_record(list(range(10)), 8), [2] * 5 + [8] * 5)
        self.assertEqual(im.word_record(list(range(10)), 7), [2] * 5 + [7] * 5)
        self.assertEqual(im.word_record(list(range(10)), 3), [3] * 5 + [7] * 5)

    def test_targets(self):
        live = [0xFFF0, 0xFFF0, 0x0010, 0x8000, 0x0000, 0xFFFF]
        self.assertEqual(im.derotation_targets(live, 2, 0xFFF0), [0, 0, 32, -32752, 16, 15])
        self.assertEqual(im.derotation_targets(live, 0, 0x0010)[:3], [-32, -32, 0])

    def test_slew_limit(self):
        # A jump of 40 steps at captured beat 10 steers output beat 11 on,
        # at 16 steps per beat, and the phase wraps back once the rotation
        # passes the loop phase of 10.
        raw = np.zeros((40, 8), dtype=np.int64)
        live = [0] * 10 + [40] * 30
        trace = {}
        im.run_pass(raw, [10] * 60, True, 0, (0,) * 4, (0,) * 4, 0, live=live, slew_beat=3,
                    slew_live=0, trace=trace)
        self.assertEqual(trace["source"][:4], [-1, -1, 1, 2])
        self.assertEqual(trace["rotation"][:15], [0] * 11 + [16, 32, 40, 40])
        self.assertEqual(trace["phi"][11:14], [122, 106, 98])
        self.assertEqual(trace["slip"][10:14], [0, -1, 0, 0])

    def test_rotation_wraps(self):
        # The rotation and its move are taken modulo 2^16, so a target across
        # the wrap is reached the short way.
        raw = np.zeros((30, 8), dtype=np.int64)
        trace = {}
        im.run_pass(raw, [0] * 40, True, 0, (0,) * 4, (0,) * 4, 0, live=[0x7FF8] * 30,
                    slew_beat=0, slew_live=0x8008, trace=trace)
        self.assertEqual(trace["rotation"][:4], [0, 0, -16, -16])

    def test_held_ignores_record(self):
        rng = np.random.default_rng(3)
        raw = rng.integers(-32, 32, size=(30, 8))
        phases = [int(v) for v in rng.integers(0, 128, size=40)]
        plain = im.run_pass(raw, phases, False, 0, (0,) * 4, (0,) * 4, 0)
        live = [int(v) for v in rng.integers(0, 1 << 16, size=30)]
        recorded = im.run_pass(raw, phases, False, 0, (0,) * 4, (0,) * 4, 0, live=live,
                               slew_beat=4, slew_live=0x1234)
        self.assertEqual(plain, recorded)

    def test_derotation_restores_the_grid(self):
        # An independent float check of sign and alignment. A slow wave is
        # sampled with a known live phase record: beat k is taken x[k] steps
        # late, and the zero-phase-start move is still under way before the
        # slew beat. At a constant loop phase the retimed output must sit on
        # the uniform grid of the slew beat wherever the record has settled,
        # to within the error the table makes on a capture without live moves.
        beats = 520
        slew = 13
        loop_phase = 37
        origin = 0xFFC0  # the counter wraps during the pass

        def wave(t):
            return (14 * np.sin(2 * math.pi * t / 23 + 0.3)
                    + 10 * np.sin(2 * math.pi * t / 41 + 1.1))

        x = np.zeros(beats)
        x[:slew] = 45
        segments = []  # first beat, last beat, settle beats, drifting

        def hold(first, last, value, settle):
            x[first:last + 1] = value
            segments.append((first, last, settle, False))

        hold(slew, 79, 0, 0)
        hold(80, 139, 70, 5)
        x[140:180] = 70 - 200 * np.arange(1, 41) / 40.0  # a ramp through more than a UI
        hold(180, 239, -130, 2)
        x[240:420] = -130 + 0.2048 * np.arange(180)  # 200 ppm late drift
        segments.append((240, 419, 2, True))
        hold(420, beats - 1, x[419] - 50, 4)
        steps = np.floor(x + 0.5).astype(np.int64)

        def capture(record):
            samples = np.zeros(8 * beats)
            for k in range(beats):
                t = 8 * k + np.arange(8) + record[k] / 128.0
                samples[8 * k:8 * k + 8] = wave(t)
            return np.clip(np.floor(samples + 0.5), -32, 31).astype(np.int64).reshape(beats, 8)

        def grid_error(out, m):
            want = 4 * wave(8 * m + np.arange(8) + loop_phase / 128.0)
            return np.max(np.abs(np.array(out[m]["data"]) - want))

        phases = [loop_phase] * (beats + 64)
        flat = im.run_pass(capture(np.zeros(beats)), phases, True, 0, (0,) * 4, (0,) * 4, 0,
                           live=[origin] * beats, slew_beat=slew, slew_live=origin)
        table_error = max(grid_error(flat, m) for m in range(4, len(flat) - 4))
        self.assertLess(table_error, 4.0)

        live = im.word_record([(origin + int(v)) % (1 << 16) for v in steps], slew)
        trace = {}
        out = im.run_pass(capture(steps), phases, True, 0, (0,) * 4, (0,) * 4, 0, live=live,
                          slew_beat=slew, slew_live=(origin + int(steps[slew])) % (1 << 16),
                          trace=trace)
        self.assertGreater(sum(trace["slip"][:len(out)]), 0)
        self.assertLess(min(trace["slip"][:len(out)]), 0)
        for first, last, settle, drifting in segments:
            checked = 0
            limit = table_error + (1.0 if drifting else 0.5)
            for m in range(len(out)):
                low = (trace["base"][m] - im.CENTER) >> 3
                high = (trace["base"][m] + 7 + im.TAPS - im.CENTER) >> 3
                if low >= first + settle and high <= last:
                    self.assertLess(grid_error(out, m), limit, (first, m))
                    checked += 1
            self.assertGreater(checked, (last - first) // 2, first)

    def test_span_rule(self):
        self.assertTrue(im.span_flag(16, 0x21, (4, 0, 0, 0), (6, 0, 0, 0), 1))
        self.assertFalse(im.span_flag(16, 0x01, (4, 0, 0, 0), (6, 0, 0, 0), 1))
        self.assertTrue(im.span_flag(15, 0x01, (2, 0, 0, 0), (3, 0, 0, 0), 1))
        self.assertFalse(im.span_flag(16, 0x20, (4, 0, 0, 0), (6, 0, 0, 0), 1))


if __name__ == "__main__":
    unittest.main()
