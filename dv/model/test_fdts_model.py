#!/usr/bin/env python3
"""Tests of the FDTS reference model. Run: python3 dv/model/test_fdts_model.py"""

import copy
import functools
import itertools
import os
import sys
import tempfile
import time
import unittest

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)

import fdts_brute as brute  # noqa: E402
import fdts_distance as distance  # noqa: E402
import fdts_tables as tables  # noqa: E402
import fdts_targets as targets  # noqa: E402
import fdts_vectors as vectors  # noqa: E402

OUT = os.environ.get("FDTS_MODEL_OUT") or tempfile.mkdtemp(prefix="fdts_model_")

# {1.0, 0.4, -0.1} in integers, and the block's reset target
CHANNEL1 = [10, 4, -1, 0]
DEFAULT = [32, 13, -3, 0]
# {1, 2, 1} scaled to 8-bit samples
CHANNEL2 = [30, 60, 30, 0]

# Table 1 of "Fixed Decision Delay Detector for Intersymbol Interference
# Channel", Section V: (column, row) with columns 1..4 of class +1.
TABLE1 = {(1, 5), (1, 6), (2, 6), (3, 5), (3, 6), (3, 7), (3, 8), (4, 6), (4, 8)}
# Its equation (14): the AND terms of points 1..4.
EQUATION14 = {1: {5, 6}, 2: {6}, 3: {5, 6, 7, 8}, 4: {6, 8}}


@functools.lru_cache(maxsize=None)
def cached_table(target, rll=False):
    """Checked table of a target, shared by the tests that only read it."""
    return tables.derive(list(target), rll=rll)


def numbering(major, major_first, minor_first):
    """A numbering of the tree paths, class +1 (x(n-2) = +1) as 1..4.

    The two later symbols are counted with one of them as the major digit;
    each digit lists +1 or -1 first. Returns {path index: number}.
    """
    order = []
    for a in (1, -1):
        for v1 in (major_first, -major_first):
            for v2 in (minor_first, -minor_first):
                b, c = (v1, v2) if major == "b" else (v2, v1)
                order.append(((a > 0) << 2) | ((b > 0) << 1) | (c > 0))
    return {path: n + 1 for n, path in enumerate(order)}


def kept_pairs(table):
    return {(plane.plus, plane.minus) for plane in table.planes}


class Table1(unittest.TestCase):
    """The LP construction against the documents' example channel."""

    def test_nine_pairs_in_document_numbering(self):
        # The documents' numbering is Fig. 2 read top to bottom with the
        # +1 branch upper at every level: 1 = +++, 2 = ++-, 3 = +-+,
        # 4 = +--, 5 = -++, 6 = -+-, 7 = --+, 8 = --- as
        # (x(n-2), x(n-1), x(n)). Of the eight natural numberings only it
        # and its mirror (x(n) as the major digit, -1 first at both levels)
        # turn the LP result into Table 1, because the point set is
        # symmetric under negation.
        table = cached_table(tuple(CHANNEL1))
        self.assertEqual(table.method, tables.METHOD_DELAUNAY)
        matches = []
        for major, first, second in itertools.product("bc", (1, -1), (1, -1)):
            number = numbering(major, first, second)
            got = {(number[i], number[j]) for i, j in kept_pairs(table)}
            if got == TABLE1:
                matches.append((major, first, second))
        self.assertEqual(matches, [("b", 1, 1), ("c", -1, -1)])
        fig2 = numbering("b", 1, 1)
        for path in range(8):
            self.assertEqual(fig2[path], tables.doc_number(path))

    def test_and_terms_are_equation_14(self):
        table = cached_table(tuple(CHANNEL1))
        number = {path: tables.doc_number(path) for path in range(8)}
        terms = {}
        for term in table.terms:
            self.assertEqual(term.ctx_enable, 0xFF)
            self.assertTrue(all(value == 1 for _, value in term.need))
            points = {number[path] for _, path in term.points}
            self.assertEqual(len(points), 1)
            minus = {number[table.planes[p].minus] for p, _ in term.need}
            terms[points.pop()] = minus
        self.assertEqual(terms, EQUATION14)

    def test_all_delaunay_pairs_before_the_in_class_drop(self):
        # Every class +1 point keeps all its opposite-class neighbors and
        # loses all in-class ones for this channel.
        points = brute.path_points(CHANNEL1)
        neighbors = tables.lp.delaunay_pairs(points, list(range(8)))
        number = {path: tables.doc_number(path) for path in range(8)}
        opposite = {
            (number[i], number[j])
            for i in range(4, 8)
            for j in neighbors[i]
            if brute.path_class(j) == 0
        }
        self.assertEqual(opposite, TABLE1)
        in_class = sum(1 for i in range(4, 8) for j in neighbors[i] if j >= 4)
        self.assertGreater(in_class, 0)

    def test_default_target_has_the_same_pairs(self):
        self.assertEqual(kept_pairs(cached_table(tuple(DEFAULT))), kept_pairs(cached_table(tuple(CHANNEL1))))


class Channel2Distance(unittest.TestCase):
    """Squared distances of the code-constrained second channel, Section V."""

    def test_quoted_distances(self):
        with_code = distance.distance_table([1, 2, 1], range(5), rll=True)
        without = distance.distance_table([1, 2, 1], range(5), rll=False)
        print("\n  {1,2,1} d2(tau) with code:", {k: v[0] for k, v in with_code.items()},
              "without:", {k: v[0] for k, v in without.items()})
        self.assertEqual(with_code[1][0], 5)
        self.assertEqual(with_code[2][0], 5)
        self.assertEqual(with_code[3][0], 6)
        self.assertEqual(with_code[4][0], 6)
        for depth in range(1, 5):
            self.assertEqual(without[depth][0], 2)
        self.assertEqual(without[0][0], 1)
        self.assertEqual(with_code[3][1], (-1, 0, 0, 0))

    def test_channel2_tables(self):
        for rll in (False, True):
            table = cached_table(tuple(CHANNEL2), rll)
            self.assertLessEqual(len(table.planes), tables.PLANES)
            self.assertLessEqual(len(table.terms), tables.TERMS)
            self.assertTrue(table.offsets_fit)


class CodeConstraint(unittest.TestCase):
    def test_valid_mask(self):
        self.assertEqual(brute.valid_mask64(False), (1 << 64) - 1)
        valid = brute.valid_table(True)
        for ctx in range(8):
            x1, x2, _ = brute.context_symbols(ctx)
            for path in range(8):
                seq = (x2, x1) + brute.path_symbols(path)
                bad = any(seq[k] == seq[k + 2] != seq[k + 1] for k in range(3))
                self.assertEqual(valid[ctx, path], not bad)

    def test_forced_and_disabled_terms(self):
        table = cached_table(tuple(DEFAULT), True)
        valid = brute.valid_table(True)
        always = [t for t in table.terms if not t.need]
        self.assertEqual(len(always), 1)
        # x(n-3) = +1 after x(n-4) = -1 forces +1: contexts 1 and 5
        self.assertEqual(always[0].ctx_enable, 0x22)
        for term in table.terms:
            for ctx in range(8):
                if (term.ctx_enable >> ctx) & 1:
                    paths = {p for c, p in term.points if c == ctx}
                    self.assertTrue(all(valid[ctx, p] for p in paths))
        # x(n-3) = -1 after x(n-4) = +1 forces -1: no term in 2 and 6
        for term in table.terms:
            self.assertEqual(term.ctx_enable & 0x44, 0)


class TableCheck(unittest.TestCase):
    def test_fields_are_whole_units(self):
        # B = (p_i - p_j).(p_i + p_j) and both vectors are even, so every
        # base and feedback coefficient is a multiple of 4 (whole units).
        for target in (DEFAULT, CHANNEL2, [40, 20, -10, 6]):
            for plane in tables.derive(target).planes:
                self.assertEqual(plane.base % 4, 0)
                self.assertTrue(all(c % 4 == 0 for c in plane.fb))

    def test_check_catches_a_wrong_base(self):
        # A change of 4 quarter units moves only exact ties, which are never
        # unique, so the planted fault is one step beyond that.
        clean = tables.derive(DEFAULT, check=False)
        for plane, delta in ((0, 8), (1, 8), (3, 8), (4, -8), (6, -8), (8, -8)):
            table = copy.deepcopy(clean)
            table.planes[plane].base += delta
            with self.assertRaises(tables.TableError, msg=f"plane {plane} {delta:+d}"):
                tables.check_table(table)

    def test_default_table_exhaustive(self):
        # Every 8-bit triple in every context, the reset table of the block.
        checked = tables.check_table(cached_table(tuple(DEFAULT)), exhaustive=True)
        self.assertGreater(checked, 8 * 256 ** 3 * 0.9)

    def test_check_catches_a_wrong_feedback(self):
        table = tables.derive(DEFAULT, check=False)
        table.planes[0].fb = (table.planes[0].fb[0] + 4,) + table.planes[0].fb[1:]
        with self.assertRaises(tables.TableError):
            tables.check_table(table)

    def test_check_catches_a_dropped_plane(self):
        table = tables.derive(DEFAULT, rll=True, check=False)
        term = next(t for t in table.terms if len(t.need) > 1)
        term.need = term.need[1:]
        with self.assertRaises(tables.TableError):
            tables.check_table(table)

    def test_flipped_planes(self):
        for target, rll in ((DEFAULT, False), (CHANNEL2, True)):
            table = tables.derive(target, rll=rll, flip=True)
            codes = {v for term in table.terms for _, v in term.need}
            self.assertEqual(codes, {0, 1})
            self.assertTrue(any(plane.trit[0] == -1 for plane in table.planes))

    def test_fallback_rule(self):
        for target, rll in ((DEFAULT, False), (DEFAULT, True), (CHANNEL2, True)):
            taps = brute.taps4(target)
            points = brute.path_points(taps)
            classes = [brute.path_class(p) for p in range(8)]
            reqs = tables.fallback_requirements(classes, rll)
            table = tables.assemble(taps, points, classes, reqs, rll, tables.METHOD_FALLBACK)
            self.assertLessEqual(len(table.planes), 16)
            self.assertLessEqual(len(table.terms), 8)
            tables.check_table(table)

    def test_box_exhaustive_channel1(self):
        # Every triple in [-40, 40]^3 in every context, points within +-20.
        table = cached_table(tuple(CHANNEL1))
        bus = tables.buses(table)
        axis = np.arange(-40, 41)
        grid = np.stack(np.meshgrid(axis, axis, axis, indexing="ij"), axis=-1).reshape(-1, 3)
        for start in range(0, len(grid), 1 << 15):
            chunk = grid[start : start + (1 << 15)]
            want, unique, _ = brute.conditional(CHANNEL1, chunk, False)
            got = tables.classify(bus, chunk)
            self.assertFalse(np.any(unique & (want != got)))

    def test_random_targets(self):
        kept, rejected = targets.random_targets(4, seed=11, rll=False)
        kept_rll, rejected_rll = targets.random_targets(4, seed=12, rll=True)
        print(f"\n  random targets rejected: {dict(rejected)} / with code {dict(rejected_rll)}")
        self.assertEqual(len(kept), 4)
        self.assertEqual(len(kept_rll), 4)
        self.assertTrue(any(t[3] != 0 for t, _ in kept))


class Emitters(unittest.TestCase):
    def test_default_include_is_current(self):
        path = os.path.join(OUT, "crb_fdts_defaults.vh")
        status = tables.main(["--target", "32,13,-3,0", "--emit-vh", path, "--prefix", "CRB_FDTS_DEF"])
        self.assertEqual(status, 0)
        with open(path, encoding="ascii") as handle:
            fresh = handle.read().replace(path, "rtl/include/crb_fdts_defaults.vh")
        with open(os.path.join(ROOT, "rtl", "include", "crb_fdts_defaults.vh"), encoding="ascii") as handle:
            committed = handle.read()
        self.assertEqual(fresh, committed)
        self.assertIn("localparam [31:0] CRB_DEF_TARGET = 32'h00FD0D20;", committed)

    def test_register_image_matches_buses(self):
        table = cached_table(tuple(DEFAULT), True)
        image = dict(tables.register_image(table))
        bus = tables.buses(table)
        self.assertEqual(image[tables.REG_EQ_TARGET], bus["TARGET"][0])
        for p in range(tables.PLANES):
            addr = tables.REG_PLANE0 + tables.REG_PLANE_STRIDE * p
            self.assertEqual(image[addr], (bus["TRIT"][0] >> (6 * p)) & 0x3F)
            self.assertEqual(image[addr + 4], (bus["BASE"][0] >> (20 * p)) & 0xFFFFF)
            for k in range(3):
                self.assertEqual(image[addr + 8 + 4 * k], (bus["FB"][0] >> (20 * (3 * p + k))) & 0xFFFFF)
        for t in range(tables.TERMS):
            addr = tables.REG_MAP0 + tables.REG_MAP_STRIDE * t
            self.assertEqual(image[addr], (bus["CODE"][0] >> (32 * t)) & 0xFFFFFFFF)
            self.assertEqual(image[addr + 4], (bus["CTX"][0] >> (8 * t)) & 0xFF)
        self.assertEqual(len(image), 1 + 16 * 5 + 8 * 2)

    def test_four_tap_feedback(self):
        # c_k = 4 d.G[:, k] with G built from the taps; checked bit-true.
        table = tables.derive([40, 20, -10, 6], rll=False)
        self.assertTrue(any(plane.fb[2] != 0 for plane in table.planes))


def scalar_decisions(target, y, starts, dec, rll):
    """Independent scalar brute force, fed with the file's own decisions."""
    f0, f1, f2, f3 = brute.taps4(target)
    out = []
    for m in range(len(dec)):
        prior = []
        for k in (1, 2, 3):
            inside = m - k >= 0 and not any(starts[m - k + 1 : m + 1])
            prior.append((1 if dec[m - k] else -1) if inside else -1)
        x1, x2, x3 = prior
        best = []
        for a, b, c in itertools.product((1, -1), repeat=3):
            if rll and any(s0 != s1 != s2 and s0 == s2 for s0, s1, s2 in ((x2, x1, a), (x1, a, b), (a, b, c))):
                continue
            e0 = y[m] - (f0 * a + f1 * x1 + f2 * x2 + f3 * x3)
            e1 = y[m + 1] - (f0 * b + f1 * a + f2 * x1 + f3 * x2)
            e2 = y[m + 2] - (f0 * c + f1 * b + f2 * a + f3 * x1)
            best.append((e0 * e0 + e1 * e1 + e2 * e2, a))
        best.sort()
        unique = len(best) == 1 or best[0][0] < best[1][0]
        out.append((1 if best[0][1] > 0 else 0, unique))
    return out


def read_vectors(path):
    rows = np.loadtxt(path, dtype=np.int64, ndmin=2)
    return {
        "sos": rows[:, 0],
        "valid": rows[:, 1],
        "y": rows[:, 2:10].reshape(-1),
        "dec": rows[:, 10:18].reshape(-1),
        "uniq": rows[:, 18:26].reshape(-1),
        "ideal": rows[:, 26:34].reshape(-1),
        "err": rows[:, 34:42].reshape(-1),
        "width": rows.shape[1],
    }


class Vectors(unittest.TestCase):
    def check_file(self, target, rll, extra):
        path = os.path.join(OUT, f"vectors_{'_'.join(map(str, target))}_{int(rll)}_{len(extra)}.txt")
        argv = ["--target", ",".join(map(str, target)), "--vectors", path,
                "--samples", "3000", "--seed", "7", "--snr-db", "16"] + extra
        if rll:
            argv.append("--rll")
        self.assertEqual(tables.main(argv), 0)
        data = read_vectors(path)
        self.assertEqual(data["width"], 42)
        self.assertEqual(data["sos"][0], 1)
        self.assertEqual(data["valid"][-1], 0)
        self.assertTrue(np.all((data["y"] >= -128) & (data["y"] <= 127)))
        self.assertTrue(np.all((data["ideal"] >= -128) & (data["ideal"] <= 127)))
        self.assertTrue(np.array_equal(data["err"], data["y"] - data["ideal"]))
        sample_starts = np.zeros(len(data["y"]), dtype=bool)
        sample_starts[np.flatnonzero(data["sos"]) * 8] = True
        y = np.concatenate([data["y"], [0, 0]])
        scalar = scalar_decisions(target, y.tolist(), sample_starts.tolist(), data["dec"].tolist(), rll)
        lane_valid = np.repeat(data["valid"], 8).astype(bool)
        unique_seen = 0
        for m, (bit, unique) in enumerate(scalar):
            self.assertEqual(unique, bool(data["uniq"][m]), f"uniq at symbol {m}")
            if unique:
                self.assertEqual(bit, data["dec"][m], f"dec at symbol {m}")
                unique_seen += int(lane_valid[m])
        self.assertGreater(unique_seen, 2000)
        want_ideal = brute.ideal(target, data["dec"], sample_starts)
        self.assertTrue(np.array_equal(want_ideal, data["ideal"]))
        return data

    def test_default(self):
        self.check_file(DEFAULT, False, [])

    def test_on_plane_and_code(self):
        data = self.check_file(CHANNEL2, True, ["--on-plane", "--code-violating"])
        self.assertGreater(int((data["uniq"] == 0).sum()), 50)

    def test_ties_are_exercised(self):
        table = cached_table(tuple(DEFAULT))
        stats = vectors.generate(table, 4000, seed=3, snr_db=18, on_plane=True)["stats"]
        self.assertGreater(stats["plane_ties_unique"], 100)
        self.assertGreater(stats["nonunique"], 100)
        self.assertGreater(stats["saturated"], 0)

    def test_noiseless_decisions_are_the_data(self):
        rng = np.random.default_rng(5)
        bits = rng.integers(0, 2, 4002)
        starts = np.zeros(4002, dtype=bool)
        starts[0] = True
        y = brute.ideal(DEFAULT, bits, starts)
        result = brute.detect(DEFAULT, y, starts)
        self.assertTrue(np.array_equal(result["dec"], bits[:4000]))
        self.assertTrue(np.all(result["unique"]))


class BruteSpeed(unittest.TestCase):
    def test_twenty_targets(self):
        rng = np.random.default_rng(9)
        chosen = [targets.draw_target(rng, 4) for _ in range(20)]
        start = time.time()
        for target in chosen:
            y = rng.integers(-128, 128, 20002)
            starts = np.zeros(20002, dtype=bool)
            starts[0] = True
            brute.detect(target, y, starts, rll=True)
        elapsed = time.time() - start
        print(f"\n  brute force, 20 targets x 20,000 samples: {elapsed:.1f} s")
        self.assertLess(elapsed, 60.0)


if __name__ == "__main__":
    unittest.main(verbosity=2)
