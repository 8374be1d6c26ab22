import os
import sys
import unittest

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import channel  # noqa: E402
import crb_model as model  # noqa: E402
import float_viterbi  # noqa: E402

TARGETS = [(32, 13, -3, 0), (24, 24, -24, -24), (24, 20, -4, -8), (16, 32, 16, 0)]
RLL_121 = (16, 32, 16, 0)


# SCALAR REFERENCE
# Written from the window and trellis rules one state and one candidate at a
# time, with a register-exchange survivor, to check the vectorized engine.
def reference_window(samples, target, mask, shift, modulo=True):
    f0, f1, f2, f3 = model.taps4(target)

    def ideal(index):
        x = [2 * ((index >> k) & 1) - 1 for k in range(4)]
        return f0 * x[0] + f1 * x[1] + f2 * x[2] + f3 * x[3]

    def bm(n, index):
        return min(255, (int(samples[n]) - ideal(index)) ** 2 >> shift)

    def beats(a, b):
        if a[2] != b[2]:
            return a[2]
        if modulo:
            diff = (a[1] - b[1]) % 4096
            return a[0] < b[0] if diff == 0 else diff >= 2048
        return a[1] < b[1] or (a[1] == b[1] and a[0] < b[0])

    metric = [0] * 8
    valid = [True] * 8
    survivor = [[] for _ in range(8)]
    for step in range(len(samples) // 2):
        n1, n2 = 2 * step, 2 * step + 1
        new = []
        for state in range(8):
            cands = []
            for back in range(8):
                if (back & 1) != state >> 2:
                    continue
                i1 = (back << 1) | ((state >> 1) & 1)
                i2 = ((i1 & 7) << 1) | (state & 1)
                total = metric[back] + bm(n1, i1) + bm(n2, i2)
                if modulo:
                    total %= 4096
                ok = valid[back] and (mask >> i1) & 1 == 1 and (mask >> i2) & 1 == 1
                cands.append((back, total, ok))
            winners = [a for a in cands if all(beats(a, b) for b in cands if b is not a)]
            if len(winners) != 1:
                raise model.ModelError("no single survivor")
            back, total, ok = winners[0]
            new.append((total, ok, survivor[back] + [(state >> 1) & 1, state & 1]))
        metric = [n[0] for n in new]
        valid = [n[1] for n in new]
        survivor = [n[2] for n in new]

    def relative(state):
        diff = metric[state] - metric[0]
        if modulo:
            diff %= 4096
            diff = diff - 4096 if diff >= 2048 else diff
        return diff

    best = min(range(8), key=lambda s: (relative(s), s))
    return survivor[best]


def reference_sector(samples, target, mask, shift, modulo=True):
    length = len(samples)
    out = np.zeros(length, dtype=np.uint8)
    w = 0
    while 64 * w < length:
        start = 0 if w == 0 else 64 * w - 32
        end = min(64 * w + 95, length - 1)
        bits = reference_window(samples[start : end + 1], target, mask, shift, modulo)
        for n in range(64 * w, min(64 * w + 64, length)):
            out[n] = bits[n - start]
        w += 1
    return out


# MAIN PATH STIMULUS
def written_sector(rng, settings, data_bytes, preamble, pad=16):
    data = rng.integers(0, 256, size=data_bytes, dtype=np.uint8)
    bits, sync_end = channel.sector_layout(
        data, preamble, settings.sync_pattern, settings.sync_len, pad
    )
    if len(bits) % 8:
        bits = np.concatenate((bits, np.resize(np.array([1, 1, 0, 0], np.uint8), 8 - len(bits) % 8)))
    return data, bits, sync_end


def adc_stream(sectors, response=(1.0, 0.4, -0.1), gap=8, lead=4):
    """Beats and sideband for noiseless sectors separated by gap idle beats."""
    beats = []
    sbs = []
    for _ in range(lead):
        beats.append(np.zeros(8, dtype=np.int64))
        sbs.append(0)
    for tag, bits in enumerate(sectors):
        codes = channel.adc_codes(channel.response_output(bits, response)).reshape(-1, 8)
        count = len(codes)
        for k in range(count):
            beats.append(codes[k])
            sbs.append(int(model.sb_pack(1, k == 0, k == count - 1, 0, 0, tag, 0)))
        for _ in range(gap - 1):
            beats.append(np.full(8, 7, dtype=np.int64))
            sbs.append(0)
    return np.array(beats), np.array(sbs, dtype=np.int64)


class FrontEndTest(unittest.TestCase):
    def test_unity_gain(self):
        settings = model.Settings()
        adc = np.arange(-32, 32).reshape(-1, 8)
        sb = np.full(len(adc), model.sb_pack(1), dtype=np.int64)
        x, fullscale, envelope, baseline = model.front_end(adc, sb, settings)
        np.testing.assert_array_equal(x, 4 * adc)
        self.assertEqual(fullscale.sum(), 2)
        self.assertTrue(fullscale[0, 0] and fullscale[-1, -1])
        np.testing.assert_array_equal(envelope, np.abs(4 * adc).sum(axis=1) >> 3)
        self.assertEqual(baseline[1], adc[0].sum() + adc[1].sum())

    def test_rounding_and_saturation(self):
        settings = model.Settings(fe_gain=300, fe_offset=0)
        adc = np.array([[1, -1, 31, -32, 0, 2, -2, 3]])
        sb = np.array([model.sb_pack(1)])
        x, _, _, _ = model.front_end(adc, sb, settings)
        self.assertEqual(list(x[0]), [5, -5, 127, -128, 0, 9, -9, 14])
        half = model.Settings(fe_gain=0x80, fe_offset=2)
        x, _, _, _ = model.front_end(np.array([[0, 1, -1, 0, 0, 0, 0, 0]]), sb, half)
        # d = -2, 2, -6: -256 + 128 >> 8 = -1, 256 + 128 >> 8 = 1, -768 + 128 >> 8 = -3
        self.assertEqual(list(x[0, :3]), [-1, 1, -3])

    def test_zero_outside_sectors_and_alternate(self):
        settings = model.Settings(alt_fe_gain=0x200)
        adc = np.full((3, 8), 5)
        sb = np.array([0, model.sb_pack(1), model.sb_pack(1, replay=1)])
        x, _, _, _ = model.front_end(adc, sb, settings)
        self.assertTrue((x[0] == 0).all())
        self.assertTrue((x[1] == 20).all())
        self.assertTrue((x[2] == 40).all())


class EqualizerTest(unittest.TestCase):
    def test_identity_and_delay(self):
        rng = np.random.default_rng(11)
        x = rng.integers(-128, 128, size=(20, 8))
        for tap in range(10):
            coef = [0] * 10
            coef[tap] = 256
            y = model.equalizer(x, coef).reshape(-1)
            flat = x.reshape(-1)
            np.testing.assert_array_equal(y[tap:], flat[: len(flat) - tap])
            self.assertTrue((y[:tap] == 0).all())

    def test_rounding_saturation_and_negative(self):
        x = np.zeros((2, 8), dtype=np.int64)
        x[0, 0] = 1
        coef = [128, -129, 511, -512, 0, 0, 0, 0, 0, 0]
        y = model.equalizer(x, coef).reshape(-1)
        # (c + 128) >> 8 for c = 128, -129, 511, -512
        self.assertEqual(list(y[:4]), [1, -1, 2, -2])
        big = np.full((2, 8), 127, dtype=np.int64)
        y = model.equalizer(big, [511, 511, 0, 0, 0, 0, 0, 0, 0, 0]).reshape(-1)
        self.assertEqual(y[-1], 127)
        # register fields are 10-bit two's complement
        y = model.equalizer(x, [0x3FF] + [0] * 9).reshape(-1)
        self.assertEqual(y[0], 0)


class ViterbiTest(unittest.TestCase):
    def test_matches_scalar_reference(self):
        rng = np.random.default_rng(21)
        undefined = 0
        for trial in range(30):
            target = tuple(int(v) for v in rng.integers(-40, 41, size=4))
            if sum(abs(t) for t in target) > 127:
                target = (32, 13, -3, 0)
            length = 8 * int(rng.choice([1, 2, 7, 8, 9, 12, 17, 25]))
            mask = 0xFFFF if trial % 3 else int(rng.integers(0, 1 << 16))
            shift = int(rng.integers(0, 8))
            kind = trial % 4
            if kind == 0:
                samples = rng.integers(-128, 128, size=length)
            elif kind == 1:
                samples = rng.choice([-128, 127], size=length)
            else:
                bits = channel.random_bits(rng, length)
                _, samples = channel.equalized_samples(bits, target, 14.0 if kind == 2 else None, rng)
            try:
                slow = reference_sector(samples, target, mask, shift)
            except model.ModelError:
                undefined += 1
                with self.assertRaises(model.ModelError):
                    model.viterbi_sectors([samples], target, mask, shift)
                continue
            fast = model.viterbi_sectors([samples], target, mask, shift)[0]
            np.testing.assert_array_equal(fast, slow, err_msg=f"trial {trial}")
        # a random mask may split the trellis so far that 12-bit metrics
        # cannot order it, and then both must refuse
        self.assertLessEqual(undefined, 10)

    def test_modulo_metrics_wrap_exactly(self):
        rng = np.random.default_rng(22)
        for trial in range(6):
            samples = rng.choice([-128, 127, 0, 90, -90], size=8 * 20)
            target = (8, 3, -2, 1)
            modular = reference_sector(samples, target, 0xFFFF, 0, modulo=True)
            exact = reference_sector(samples, target, 0xFFFF, 0, modulo=False)
            fast = model.viterbi_sectors([samples], target, 0xFFFF, 0)[0]
            np.testing.assert_array_equal(modular, exact)
            np.testing.assert_array_equal(fast, exact)

    def test_ties_go_to_lowest_state(self):
        # All-zero samples against a zero target tie every path, so every
        # select takes s'' = 0 and the best state is 0: all bits 0.
        bits = model.viterbi_sectors([np.zeros(200, dtype=np.int64)], (0, 0, 0, 0), 0xFFFF, 4)[0]
        self.assertTrue((bits == 0).all())
        # With branch 0000 removed, state 0 takes s'' = 2 over the tied but
        # removed s'' = 0, and state 2 takes s'' = 0. The best state is 0.
        bits = model.viterbi_sectors([np.zeros(16, dtype=np.int64)], (0, 0, 0, 0), 0xFFFE, 4)[0]
        self.assertEqual(bits.tolist(), [1, 0, 0, 0] * 4)

    def test_noiseless_matches_float_and_written_bits(self):
        rng = np.random.default_rng(23)
        for target in TARGETS[:3]:
            sectors = [channel.random_bits(rng, 8 * n) for n in (1, 3, 8, 17, 64, 100)]
            samples = [channel.equalized_samples(b, target, None, rng) for b in sectors]
            fast = model.viterbi_sectors([q for _, q in samples], target, 0xFFFF, model.bm_shift_rule(target))
            for bits, (real, _), decided in zip(sectors, samples, fast):
                reference = float_viterbi.decode(real[None, :], target)[0]
                np.testing.assert_array_equal(decided, reference)
                np.testing.assert_array_equal(decided, bits)

    def test_code_constrained_channel(self):
        rng = np.random.default_rng(24)
        mask = model.runlength_mask()
        self.assertEqual(bin(mask).count("1"), 10)
        for length in (8, 64, 200, 1000):
            bits = channel.runlength_bits(rng, length)
            real, quantized = channel.equalized_samples(bits, RLL_121, None, rng)
            decided = model.viterbi_sectors([quantized], RLL_121, mask, 4)[0]
            np.testing.assert_array_equal(decided, bits)
            np.testing.assert_array_equal(float_viterbi.decode(real[None, :], RLL_121, mask)[0], bits)
            slow = reference_sector(quantized, RLL_121, mask, 4)
            np.testing.assert_array_equal(decided, slow)

    def test_noisy_close_to_float(self):
        rng = np.random.default_rng(25)
        target = (32, 13, -3, 0)
        bits = [channel.random_bits(rng, 4096) for _ in range(16)]
        samples = [channel.equalized_samples(b, target, 10.0, rng) for b in bits]
        fast = model.viterbi_sectors([q for _, q in samples], target, 0xFFFF, 6)
        real = np.array([r for r, _ in samples])
        errors_fixed = (np.array(fast) != np.array(bits)).sum()
        errors_float = (float_viterbi.decode(real, target) != np.array(bits)).sum()
        self.assertGreater(errors_float, 20)
        self.assertLess(abs(errors_fixed - errors_float), 0.3 * errors_float)

    def test_window_plan(self):
        self.assertEqual(model.window_plan(8), [(0, 7, 0, 7)])
        plan = model.window_plan(200)
        self.assertEqual(plan[0], (0, 95, 0, 63))
        self.assertEqual(plan[1], (32, 159, 64, 127))
        self.assertEqual(plan[3], (160, 199, 192, 199))

    def test_rejects_odd_sector(self):
        with self.assertRaises(model.ModelError):
            model.viterbi_sectors([np.zeros(7, dtype=np.int64)], (32, 13, -3, 0), 0xFFFF, 4)


class ErasureTest(unittest.TestCase):
    def test_guard_values(self):
        fault = np.zeros(12, dtype=bool)
        fault[5] = True
        for guard in (0, 1, 15):
            erase = model.erasure_beats(fault, guard)
            expected = np.zeros(12, dtype=bool)
            expected[max(0, 5 - guard) : 5 + guard + 1] = True
            np.testing.assert_array_equal(erase, expected)

    def test_lol_reach(self):
        sectors = [(3, 152), (161, 190)]
        lol = np.zeros(200, dtype=bool)
        lol[103] = True  # beat 100 of the first sector
        lol[161] = True  # first beat of the second sector, counts for the first
        erase = model.lol_erasure(sectors, lol, 200)
        expected = np.zeros(200, dtype=bool)
        expected[103 - model.LOL_REACH : 103] = True
        expected[161 - model.LOL_REACH : 153] = True
        np.testing.assert_array_equal(erase, expected)
        lol[:] = False
        lol[163] = True  # beat 2 of the second sector reaches only its own beats
        expected[:] = False
        expected[161:163] = True
        np.testing.assert_array_equal(model.lol_erasure(sectors, lol, 200), expected)

    def test_guard_stays_inside_sector(self):
        settings = model.Settings(erase_guard=3, alt_erase_guard=0)
        sb = [0]
        sb += [model.sb_pack(1, k == 0, k == 3, 0, k == 3, 1) for k in range(4)]
        sb += [0] * 7
        sb += [model.sb_pack(1, k == 0, k == 3, 0, 0, 2) for k in range(4)]
        sb += [model.sb_pack(1, k == 0, k == 1, 1, k == 0, 3) for k in range(2)]
        sb = np.array(sb, dtype=np.int64)
        data = np.zeros((len(sb), 8), dtype=np.int64)
        _, erase, out_sb = model.vit_stream(data, sb, settings)
        np.testing.assert_array_equal(out_sb, sb)
        self.assertTrue(erase[1:5].all())
        self.assertFalse(erase[12:16].any())
        self.assertTrue(erase[16].all())
        self.assertFalse(erase[17].any())


class SyncTest(unittest.TestCase):
    def test_every_lane_offset_through_main_path(self):
        rng = np.random.default_rng(31)
        settings = model.Settings(sector_bytes=24)
        lanes = set()
        for lane in range(8):
            preamble = 64 + lane
            data, bits, sync_end = written_sector(rng, settings, 24, preamble)
            adc, sb = adc_stream([bits])
            results, _ = model.main_path(adc, sb, settings)
            self.assertEqual(len(results), 1)
            result = results[0]
            # the reset equalizer delays by three samples
            self.assertEqual(result.frame.position, sync_end + 3)
            lanes.add(result.frame.position % 8)
            self.assertFalse(result.frame.short)
            delivered = channel.bits_to_bytes(result.frame.nrz.reshape(-1))
            np.testing.assert_array_equal(delivered, data)
            self.assertEqual(result.frame.first.tolist(), [1] + [0] * 23)
            self.assertEqual(result.frame.last.tolist(), [0] * 23 + [1])
            self.assertFalse(result.frame.erasure.any())
        self.assertEqual(lanes, set(range(8)))

    def test_back_to_back_sectors_at_minimum_gap(self):
        rng = np.random.default_rng(32)
        settings = model.Settings(sector_bytes=10)
        written = [written_sector(rng, settings, 10, 40 + 5 * k) for k in range(3)]
        adc, sb = adc_stream([bits for _, bits, _ in written], gap=8)
        results, _ = model.main_path(adc, sb, settings)
        self.assertEqual([r.tag for r in results], [0, 1, 2])
        for (data, _, _), result in zip(written, results):
            np.testing.assert_array_equal(channel.bits_to_bytes(result.frame.nrz.reshape(-1)), data)

    def test_sectors_from_the_read_gate(self):
        rng = np.random.default_rng(33)
        settings = model.Settings(sector_bytes=12)
        written = [written_sector(rng, settings, 12, 48 + 8 * k) for k in range(3)]
        adc, _ = adc_stream([bits for _, bits, _ in written], gap=8)
        gate = np.zeros(len(adc), dtype=bool)
        clock = 4
        for _, bits, _ in written:
            beats = len(bits) // 8
            gate[clock : clock + beats] = True
            clock += beats + 7
        seq, results = model.port_path(adc, gate, settings)
        self.assertEqual([r.tag for r in results], [0, 1, 2])
        self.assertFalse(any(r.late for r in results))
        for (data, _, _), result in zip(written, results):
            np.testing.assert_array_equal(channel.bits_to_bytes(result.frame.nrz.reshape(-1)), data)
        # the same gate one clock early on the third sector starts it late
        early = gate.copy()
        first = np.flatnonzero(seq.sos)[2]
        early[first - 1] = True
        seq, results = model.port_path(adc, early, settings)
        self.assertTrue(results[2].late)
        self.assertEqual(np.flatnonzero(seq.sos)[2], first)

    def test_tolerance_at_and_beyond_limit(self):
        settings = model.Settings(sync_tol=3, sector_bytes=4)
        mark = channel.pattern_bits(settings.sync_pattern, 32)
        for flips in range(0, 6):
            bits = np.concatenate((np.resize(np.array([1, 1, 0, 0], np.uint8), 40), mark, np.zeros(64, np.uint8)))
            for k in range(flips):
                bits[40 + 3 + 6 * k] ^= 1
            result = model.frame(bits, np.zeros(len(bits), np.uint8), settings)
            if flips <= 3:
                self.assertTrue(result.found)
                self.assertEqual(result.position, 71)
            else:
                self.assertTrue(result.miss)
                self.assertEqual(result.nrz.shape[0], 0)

    def test_window_bounds(self):
        mark = channel.pattern_bits(0xDDE14975, 32)
        bits = np.concatenate((np.zeros(40, np.uint8) + 0, mark, np.zeros(64, np.uint8)))
        for start, length, found in ((71, 1, True), (72, 100, False), (0, 71, False), (0, 72, True)):
            settings = model.Settings(sync_tol=0, sync_win_start=start, sync_win_len=length, sector_bytes=2)
            result = model.frame(bits, np.zeros(len(bits), np.uint8), settings)
            self.assertEqual(result.found, found, (start, length))

    def test_short_sector_and_alternate_tolerance(self):
        settings = model.Settings(sync_len=8, sync_pattern=0xA5, sync_tol=0, alt_sync_tol=1, sector_bytes=4)
        mark = channel.pattern_bits(0xA5, 8)
        body = np.ones(13, np.uint8)
        bits = np.concatenate((np.zeros(3, np.uint8), mark, body))
        erase = np.zeros(len(bits), np.uint8)
        erase[12] = 1
        result = model.frame(bits, erase, settings)
        self.assertTrue(result.short)
        self.assertEqual(result.position, 10)
        self.assertEqual(result.nrz.shape, (2, 8))
        self.assertEqual(result.nrz.reshape(-1).tolist(), [1] * 13 + [0] * 3)
        self.assertEqual(result.erasure.reshape(-1).tolist(), [0, 1] + [0] * 11 + [1] * 3)
        self.assertEqual(result.last.tolist(), [0, 1])
        # mark ending on the last symbol: short with no beat
        result = model.frame(np.concatenate((np.zeros(8, np.uint8), mark)), np.zeros(16, np.uint8), settings)
        self.assertTrue(result.short and result.found)
        self.assertEqual(result.nrz.shape[0], 0)
        bad = mark.copy()
        bad[2] ^= 1
        self.assertTrue(model.frame(bad, np.zeros(8, np.uint8), settings).miss)
        self.assertTrue(model.frame(bad, np.zeros(8, np.uint8), settings, replay=True).found)


class SequencerTest(unittest.TestCase):
    def gate(self, *runs):
        out = []
        for level, count in runs:
            out += [level] * count
        return np.array(out, dtype=bool)

    def test_sectors_tags_and_gap(self):
        gate = self.gate((0, 3), (1, 5), (0, 8), (1, 4), (0, 2))
        seq = model.sequence(gate)
        self.assertEqual(np.flatnonzero(seq.sos).tolist(), [3, 16])
        self.assertEqual(np.flatnonzero(seq.eos).tolist(), [7, 19])
        self.assertEqual(seq.tag[3], 0)
        self.assertEqual(seq.tag[16], 1)
        self.assertEqual(seq.late_events, [])
        self.assertEqual(seq.valid.sum(), 9)
        model.sectors_of(seq.sideband())

    def test_rise_at_gap_end_is_not_late(self):
        gate = self.gate((0, 3), (1, 5), (0, 7), (1, 4), (0, 1))
        seq = model.sequence(gate)
        self.assertEqual(np.flatnonzero(seq.sos).tolist(), [3, 15])
        self.assertEqual(seq.late_events, [])
        self.assertEqual(seq.late[15], 0)

    def test_late_start(self):
        # last beat 7, the gate rises at 14 (inside the gap): start at 15
        gate = self.gate((0, 3), (1, 5), (0, 6), (1, 6), (0, 2))
        seq = model.sequence(gate)
        self.assertEqual(seq.late_events, [14])
        self.assertEqual(np.flatnonzero(seq.sos).tolist(), [3, 15])
        self.assertEqual(seq.late[15], 1)
        self.assertEqual(seq.late[3], 0)
        self.assertEqual(np.flatnonzero(seq.eos).tolist(), [7, 19])

    def test_gate_gone_before_gap_end(self):
        gate = self.gate((0, 3), (1, 5), (0, 3), (1, 2), (0, 10))
        seq = model.sequence(gate)
        self.assertEqual(seq.late_events, [11])
        self.assertEqual(seq.late_no_sector, 1)
        self.assertEqual(np.flatnonzero(seq.sos).tolist(), [3])

    def test_gate_high_at_release(self):
        gate = self.gate((1, 4), (0, 2), (1, 3), (0, 1))
        seq = model.sequence(gate)
        self.assertEqual(np.flatnonzero(seq.sos).tolist(), [6])
        self.assertEqual(seq.tag[6], 0)


class ChannelTest(unittest.TestCase):
    def test_snr_definition(self):
        rng = np.random.default_rng(41)
        target = (32, 13, -3, 0)
        bits = channel.random_bits(rng, 200000)
        real, quantized = channel.equalized_samples(bits, target, 12.0, rng)
        clean = channel.response_output(bits, target)
        noise = real[3:] - clean[3:]
        snr = 10 * np.log10(sum(t * t for t in target) / noise.var())
        self.assertAlmostEqual(snr, 12.0, delta=0.05)
        self.assertLessEqual(quantized.max(), 127)

    def test_adc_scale(self):
        codes = channel.adc_codes(np.array([1.0, -1.0, 1.5, -1.6, 0.025, -0.025]))
        self.assertEqual(codes.tolist(), [20, -20, 30, -32, 1, 0])


if __name__ == "__main__":
    unittest.main()
