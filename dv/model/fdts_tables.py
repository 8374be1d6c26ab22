#!/usr/bin/env python3
"""Hyperplane and mapper tables of the tentative detector (crb_fdts).

The tables are derived as in the signal-space partitioning paper (Section
III) and "Fixed Decision Delay Detector for Intersymbol Interference
Channel" (Sections IV and V): Delaunay neighbor pairs of the path points by
linear programming, in-class faces dropped where the documents' condition
holds, opposite-class faces kept, and one AND term per class +1 point.
Run from the repository root, for example
  python3 dv/model/fdts_tables.py --target 32,13,-3,0 --show
"""

import argparse
import os
import re
import sys
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fdts_brute as brute  # noqa: E402
import fdts_lp as lp  # noqa: E402

# SIZES
INCLUDE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "include")


def read_defs(path=os.path.join(INCLUDE, "crb_defs.vh")):
    """Plain integer localparams of the widths include."""
    values = {}
    pattern = re.compile(r"localparam\s+(CRB_\w+)\s*=\s*(\d+)\s*;")
    with open(path, encoding="ascii") as handle:
        for line in handle:
            match = pattern.search(line)
            if match:
                values[match.group(1)] = int(match.group(2))
    return values


_DEFS = read_defs()
PLANES = _DEFS["CRB_FDTS_PLANES"]
TERMS = _DEFS["CRB_FDTS_TERMS"]
CONTEXTS = _DEFS["CRB_FDTS_CTX"]
TRIT_W = _DEFS["CRB_FDTS_TRIT_W"]
BASE_W = _DEFS["CRB_FDTS_BASE_W"]
FB_W = _DEFS["CRB_FDTS_FB_W"]
FB_TAPS = _DEFS["CRB_FDTS_FB_TAPS"]
CODE_W = 2 * PLANES
CTX_W = CONTEXTS
CMP_W = _DEFS["CRB_FDTS_CMP_W"]
TARGET_W = _DEFS["CRB_TARGET_W"]

# REGISTER MAP
REGMAP = os.path.join(INCLUDE, "crb_regmap.vh")


def read_regmap(path=REGMAP):
    """Register offsets from the include file, so the image never drifts."""
    offsets = {}
    pattern = re.compile(r"localparam\s+\[11:0\]\s+(CRB_REG_\w+)\s*=\s*12'h([0-9A-Fa-f]+)")
    with open(path, encoding="ascii") as handle:
        for line in handle:
            match = pattern.search(line)
            if match:
                offsets[match.group(1)] = int(match.group(2), 16)
    return offsets


_REGS = read_regmap()
REG_EQ_TARGET = _REGS["CRB_REG_EQ_TARGET"]
REG_PLANE0 = _REGS["CRB_REG_FDTS_PLANE0"]
REG_PLANE_STRIDE = _REGS["CRB_REG_FDTS_PLANE_STRIDE"]
REG_MAP0 = _REGS["CRB_REG_FDTS_MAP0"]
REG_MAP_STRIDE = _REGS["CRB_REG_FDTS_MAP_STRIDE"]
REG_MAP_CODE = 0x00  # word offsets inside a term
REG_MAP_CTX = 0x04

CODE_IGNORE = 0
CODE_ONE = 1
CODE_ZERO = 2

METHOD_DELAUNAY = "delaunay"
METHOD_FALLBACK = "min-distance"


class TableError(ValueError):
    """The target has no table that the detector can hold exactly."""


@dataclass
class Plane:
    plus: int  # path on the side where the plane output is 1
    minus: int
    trit: tuple
    base: int
    fb: tuple


@dataclass
class Term:
    need: tuple  # (plane, required output) pairs, sorted
    ctx_enable: int
    points: list = field(default_factory=list)  # (ctx, path) that produced it


@dataclass
class Table:
    target: tuple
    rll: bool
    method: str
    planes: list
    terms: list
    pairs: dict  # context -> {class +1 path: kept neighbor paths}
    offsets_fit: bool
    max_offset: int


# GEOMETRY HELPERS
def feedback_gram(target):
    """Coefficients of x(n-3), x(n-4), x(n-5) in (u0, u1, u2).

    Row r, column k is how much prior decision k moves u_r, so the priors
    move d.u by d . G[:, k] * s_k.
    """
    f0, f1, f2, f3 = brute.taps4(target)
    return np.array(
        [
            [f0 * f1 + f1 * f2 + f2 * f3, f0 * f2 + f1 * f3, f0 * f3],
            [f0 * f2 + f1 * f3, f0 * f3, 0],
            [f0 * f3, 0, 0],
        ],
        dtype=np.int64,
    )


def make_plane(target, points, plus, minus):
    """Bisector of two path points, firing (b = 1) on the side of plus.

    The test |r - p_minus|^2 >= |r - p_plus|^2 is 4 d.u(r) >= B with
    d = (x_plus - x_minus) / 2 and B = |p_plus|^2 - |p_minus|^2. Moving the
    priors out of u(r) gives D = 4 d.u(y) - B >= 4 d.g = sum c_k s_k.
    """
    sym_plus = brute.path_symbols(plus)
    sym_minus = brute.path_symbols(minus)
    trit = tuple((a - b) // 2 for a, b in zip(sym_plus, sym_minus))
    base = int(points[plus] @ points[plus] - points[minus] @ points[minus])
    gram = feedback_gram(target)
    fb = tuple(int(4 * np.dot(trit, gram[:, k])) for k in range(FB_TAPS))
    return Plane(plus, minus, trit, base, fb)


def orient(classes, i, j):
    """Plane orientation: b = 1 on the class +1 side, else on the lower path."""
    if classes[i] != classes[j]:
        return (i, j) if classes[i] == 1 else (j, i)
    return (min(i, j), max(i, j))


def context_groups(rll):
    """Contexts that share one valid path set, as (paths, contexts)."""
    valid = brute.valid_table(rll)
    groups = {}
    for ctx in range(CONTEXTS):
        key = tuple(int(p) for p in np.flatnonzero(valid[ctx]))
        groups.setdefault(key, []).append(ctx)
    return [(list(paths), ctxs) for paths, ctxs in sorted(groups.items())]


def _check_points(points, rll):
    for paths, _ in context_groups(rll):
        seen = {}
        for p in paths:
            key = tuple(points[p])
            if key in seen:
                raise TableError(
                    f"paths {seen[key]} and {p} map to the same point {key}"
                )
            seen[key] = p


# DERIVATION
def delaunay_requirements(points, classes, rll):
    """Kept neighbors of every class +1 point, per context group."""
    result = []
    for paths, ctxs in context_groups(rll):
        neighbors = lp.delaunay_pairs(points, paths)
        kept = {}
        for i in paths:
            if classes[i] == 1:
                kept[i] = lp.required_neighbors(points, paths, classes, neighbors, i)
        result.append((paths, ctxs, kept))
    return result


def fallback_requirements(classes, rll):
    """The plain minimum-distance rule over opposite-class pairs.

    In every context the decision is +1 when some valid class +1 path point
    is at least as near to the observation as every valid class -1 path
    point, that is the OR over valid class +1 points i of the AND over valid
    class -1 points j of H_ij (the closed half space on the side of p_i of
    the bisector of p_i and p_j). No in-class plane is used, so the table
    has at most 4 x 4 = 16 planes, one per opposite-class pair, and it gives
    the minimum-distance decision wherever the nearest point is unique.
    """
    result = []
    for paths, ctxs in context_groups(rll):
        minus = [j for j in paths if classes[j] == 0]
        kept = {i: list(minus) for i in paths if classes[i] == 1}
        result.append((paths, ctxs, kept))
    return result


def assemble(target, points, classes, requirements, rll, method):
    """Shared planes and context-enabled terms from per-context requirements."""
    plane_keys = set()
    for _, _, kept in requirements:
        for i, neighbors in kept.items():
            for j in neighbors:
                plane_keys.add(orient(classes, i, j))
    # Planes ordered as the documents number the paths (+++ first).
    order = sorted(plane_keys, key=lambda key: (-key[0], -key[1]))
    index = {key: n for n, key in enumerate(order)}
    planes = [make_plane(target, points, plus, minus) for plus, minus in order]

    terms = {}
    pairs = {}
    for paths, ctxs, kept in requirements:
        for ctx in ctxs:
            pairs[ctx] = {i: list(v) for i, v in kept.items()}
        for i in sorted(kept, reverse=True):
            need = []
            for j in kept[i]:
                key = orient(classes, i, j)
                need.append((index[key], 1 if key[0] == i else 0))
            need = tuple(sorted(need))
            term = terms.setdefault(need, Term(need, 0))
            for ctx in ctxs:
                term.ctx_enable |= 1 << ctx
                term.points.append((ctx, i))
    ordered_terms = sorted(terms.values(), key=lambda t: (-max(p for _, p in t.points), t.need))

    max_offset = 0
    for plane in planes:
        for ctx in range(CONTEXTS):
            max_offset = max(max_offset, abs(offset(plane, ctx)))
    fits = max_offset <= (1 << (CMP_W - 1)) - 1
    return Table(
        tuple(brute.taps4(target)), rll, method, planes, ordered_terms, pairs, fits, max_offset
    )


def offset(plane, ctx):
    """Context offset O = sum c_k s_k, s_k = +1 when ctx bit k is set."""
    return sum(c * (1 if (ctx >> k) & 1 else -1) for k, c in enumerate(plane.fb))


def flip_planes(table, which):
    """Turn the listed planes around and ask their terms for output 0.

    A turned plane fires on D <= O instead of D >= O, so it differs from
    the inverted original only at D == O. That tie only occurs where the
    nearest point is not unique, so the table stays exact on every unique
    input while using the must-be-0 code and a -1 first trit.
    """
    for p in which:
        plane = table.planes[p]
        table.planes[p] = Plane(
            plane.minus,
            plane.plus,
            tuple(-d for d in plane.trit),
            -plane.base,
            tuple(-c for c in plane.fb),
        )
    for term in table.terms:
        term.need = tuple((p, 1 - v if p in which else v) for p, v in term.need)
    return table


def derive(target, rll=False, check=True, rng_seed=1, flip=False):
    """Derive, fit and check the table of a target.

    The Delaunay construction is used when it fits 16 planes and 8 terms,
    and the minimum-distance fallback otherwise. With flip, every odd plane
    is turned around (see flip_planes). Raises TableError when the target
    cannot be held (coincident points, fields out of range) or the check
    fails.
    """
    taps = brute.taps4(target)
    points = brute.path_points(taps)
    classes = [brute.path_class(p) for p in range(brute.PATHS)]
    _check_points(points, rll)

    table = assemble(
        taps, points, classes, delaunay_requirements(points, classes, rll), rll, METHOD_DELAUNAY
    )
    if len(table.planes) > PLANES or len(table.terms) > TERMS:
        table = assemble(
            taps, points, classes, fallback_requirements(classes, rll), rll, METHOD_FALLBACK
        )
    if len(table.planes) > PLANES or len(table.terms) > TERMS:
        raise TableError(
            f"{len(table.planes)} planes and {len(table.terms)} terms do not fit"
        )
    for plane in table.planes:
        for value in (plane.base,) + plane.fb:
            if not -(1 << (BASE_W - 1)) <= value < (1 << (BASE_W - 1)):
                raise TableError(f"plane field {value} does not fit {BASE_W} bits")
    if flip:
        flip_planes(table, set(range(1, len(table.planes), 2)))
    if check:
        check_table(table, rng_seed=rng_seed)
    return table


# FLAT BUSES
def _field(value, width):
    if not -(1 << (width - 1)) <= value < (1 << (width - 1)):
        raise TableError(f"{value} does not fit {width} bits signed")
    return value & ((1 << width) - 1)


def _signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def buses(table):
    """Flat bus values (ints) laid out as the register outputs into crb_fdts."""
    trit_bus = base_bus = fb_bus = code_bus = ctx_bus = 0
    for p, plane in enumerate(table.planes):
        trit = 0
        for k, d in enumerate(plane.trit):
            trit |= _field(d, 2) << (2 * k)
        trit_bus |= trit << (TRIT_W * p)
        base_bus |= _field(plane.base, BASE_W) << (BASE_W * p)
        for k, c in enumerate(plane.fb):
            fb_bus |= _field(c, FB_W) << (FB_W * (FB_TAPS * p + k))
    for t, term in enumerate(table.terms):
        code = 0
        for p, value in term.need:
            code |= (CODE_ONE if value else CODE_ZERO) << (2 * p)
        code_bus |= code << (CODE_W * t)
        ctx_bus |= term.ctx_enable << (CTX_W * t)
    target = 0
    for k, tap in enumerate(table.target):
        target |= _field(tap, TARGET_W) << (TARGET_W * k)
    return {
        "TARGET": (target, 4 * TARGET_W),
        "TRIT": (trit_bus, PLANES * TRIT_W),
        "BASE": (base_bus, PLANES * BASE_W),
        "FB": (fb_bus, PLANES * FB_TAPS * FB_W),
        "CODE": (code_bus, TERMS * CODE_W),
        "CTX": (ctx_bus, TERMS * CTX_W),
        "VALID_MASK": (brute.valid_mask64(table.rll), 64),
    }


def decode_buses(bus):
    """Register fields from flat bus values, decoded as the hardware reads them."""
    target = [_signed(bus["TARGET"][0] >> (TARGET_W * k), TARGET_W) for k in range(4)]
    trit = np.zeros((PLANES, 3), dtype=np.int64)
    base = np.zeros(PLANES, dtype=np.int64)
    fb = np.zeros((PLANES, FB_TAPS), dtype=np.int64)
    for p in range(PLANES):
        field_bits = (bus["TRIT"][0] >> (TRIT_W * p)) & ((1 << TRIT_W) - 1)
        for k in range(3):
            code = (field_bits >> (2 * k)) & 3
            trit[p, k] = {0: 0, 1: 1, 2: 0, 3: -1}[code]  # 10 is reserved, reads 0
        base[p] = _signed(bus["BASE"][0] >> (BASE_W * p), BASE_W)
        for k in range(FB_TAPS):
            fb[p, k] = _signed(bus["FB"][0] >> (FB_W * (FB_TAPS * p + k)), FB_W)
    code = np.zeros((TERMS, PLANES), dtype=np.int64)
    ctx_enable = np.zeros(TERMS, dtype=np.int64)
    for t in range(TERMS):
        word = (bus["CODE"][0] >> (CODE_W * t)) & ((1 << CODE_W) - 1)
        for p in range(PLANES):
            code[t, p] = (word >> (2 * p)) & 3  # 11 is reserved, reads ignore
        ctx_enable[t] = (bus["CTX"][0] >> (CTX_W * t)) & ((1 << CTX_W) - 1)
    return target, trit, base, fb, code, ctx_enable


# BIT-TRUE CLASSIFIER
def _saturate(values, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return np.clip(values, low, high)


def classify(bus, triples, decoded=None):
    """Bit-true detector decisions for every context, (N, 8) bits.

    triples holds (y(n-2), y(n-1), y(n)) as integers. The arithmetic is the
    specification's: u terms, D = 4 d.u - B saturated to 19 bits, context
    offsets saturated to 18 bits, D >= O fires a plane, terms are ANDs under
    their context enables, and the decision is the OR of the terms.
    """
    if decoded is None:
        decoded = decode_buses(bus)
    target, trit, base, fb, code, ctx_enable = decoded
    f0, f1, f2, _ = target
    y = np.asarray(triples, dtype=np.int64)
    # 4 d.u as a dot product with y: u is linear in the three samples
    weights = 4 * np.stack(
        (trit[:, 0] * f0, trit[:, 0] * f1 + trit[:, 1] * f0,
         trit[:, 0] * f2 + trit[:, 1] * f1 + trit[:, 2] * f0),
        axis=1,
    )
    diff = _saturate(weights @ y.T - base[:, None], CMP_W + 1)  # (planes, N)
    signs = np.array([[1 if (c >> k) & 1 else -1 for k in range(FB_TAPS)] for c in range(CONTEXTS)])
    offsets = _saturate(signs @ fb.T, CMP_W)  # (contexts, planes)
    fired = np.zeros((CONTEXTS, y.shape[0]), dtype=np.int64)
    for p in range(PLANES):
        fired |= (diff[p][None, :] >= offsets[:, p][:, None]).astype(np.int64) << p
    powers = np.int64(1) << np.arange(PLANES, dtype=np.int64)
    ones = (code == CODE_ONE).astype(np.int64) @ powers
    zeros = (code == CODE_ZERO).astype(np.int64) @ powers
    out = np.zeros((CONTEXTS, y.shape[0]), dtype=bool)
    for t in range(TERMS):
        enabled = np.array([(ctx_enable[t] >> c) & 1 for c in range(CONTEXTS)], dtype=bool)
        if not enabled.any():
            continue
        term = ((fired & ones[t]) == ones[t]) & ((fired & zeros[t]) == 0)
        out |= term & enabled[:, None]
    out = out.T.astype(np.int64)
    return out


# CHECK
def on_plane_triples(target, planes_of, rng, spread=4, unit_steps=False):
    """Integer samples exactly on bisectors of path pairs, for every context.

    For each pair the midpoint of the two points is an integer vector, and
    steps along two integer vectors orthogonal to their difference stay on
    the bisector. The prior feedback is added back for each context. With
    unit_steps every such triple also comes with its six unit neighbors,
    which sit one step off the plane.
    """
    points = brute.path_points(target)
    fbs = brute.feedback_table(target)
    out = []
    steps = np.arange(-spread, spread + 1)
    for i, j in planes_of:
        mid = (points[i] + points[j]) // 2
        w = points[i] - points[j]
        basis = []
        for axis in np.eye(3, dtype=np.int64):
            v = np.cross(w, axis)
            if np.any(v):
                g = np.gcd.reduce(np.abs(v[v != 0]))
                basis.append(v // g)
        v1, v2 = basis[0], basis[1]
        grid = mid[None, None, :] + steps[:, None, None] * v1 + steps[None, :, None] * v2
        grid = grid.reshape(-1, 3)
        for ctx in range(CONTEXTS):
            out.append(grid + fbs[ctx])
    triples = np.concatenate(out)
    if unit_steps:
        units = np.concatenate([np.zeros((1, 3), dtype=np.int64), np.eye(3, dtype=np.int64),
                                -np.eye(3, dtype=np.int64)])
        triples = (triples[:, None, :] + units[None, :, :]).reshape(-1, 3)
    return triples[np.all((triples >= -128) & (triples <= 127), axis=1)]


def lattice_plane_triples(target, rng, per_plane=200):
    """8-bit triples exactly on a path-pair bisector anywhere in the box.

    For every pair of paths and every context the bisector is the integer
    equation a.y = T in the raw samples. All its solutions with y(n-2) and
    y(n-1) over the full 8-bit range are found, per_plane of them are kept
    at random, and each comes with its six unit neighbors one step off the
    plane. This reaches the unbounded faces far from the points.
    """
    taps = brute.taps4(target)
    f0, f1, f2, _ = taps
    points = brute.path_points(taps)
    axis = np.arange(-128, 128, dtype=np.int64)
    y0, y1 = (v.reshape(-1) for v in np.meshgrid(axis, axis, indexing="ij"))
    units = np.concatenate([np.zeros((1, 3), dtype=np.int64), np.eye(3, dtype=np.int64),
                            -np.eye(3, dtype=np.int64)])
    out = []
    for i in range(8):
        for j in range(i + 1, 8):
            plane = make_plane(taps, points, i, j)
            d0, d1, d2 = plane.trit
            a = np.array((d0 * f0, d0 * f1 + d1 * f0, d0 * f2 + d1 * f1 + d2 * f0))
            for ctx in range(CONTEXTS):
                total = plane.base + offset(plane, ctx)
                if total % 4:
                    continue
                rest = total // 4 - a[0] * y0 - a[1] * y1
                if a[2] == 0:
                    keep = rest == 0
                    y2 = rng.integers(-128, 128, size=len(rest))
                else:
                    keep = rest % a[2] == 0
                    y2 = rest // a[2]
                    keep &= (y2 >= -128) & (y2 <= 127)
                found = np.flatnonzero(keep)
                if found.size > per_plane:
                    found = rng.choice(found, per_plane, replace=False)
                out.append(np.stack((y0[found], y1[found], y2[found]), axis=1))
    triples = np.concatenate(out)
    triples = (triples[:, None, :] + units[None, :, :]).reshape(-1, 3)
    return triples[np.all((triples >= -128) & (triples <= 127), axis=1)]


def check_table(table, rng_seed=1, random_count=60000, exhaustive=False):
    """Compare the bit-true classifier with brute force; raise on a mismatch.

    Inputs are random 8-bit triples, triples near every point under every
    context, and triples on and one step off the bisector of every pair of
    paths, near the points and across the whole 8-bit box. With exhaustive
    every 8-bit triple is added (about a minute).
    Every input whose nearest points all have one class (which includes
    every input with a unique nearest point) must agree in every context.
    Returns the number of checked (input, context) cases.
    """
    if not table.offsets_fit:
        raise TableError(
            f"context offset {table.max_offset} does not fit {CMP_W} bits signed"
        )
    rng = np.random.default_rng(rng_seed)
    target = table.target
    bus = buses(table)
    points = brute.path_points(target)
    fbs = brute.feedback_table(target)
    pieces = [rng.integers(-128, 128, size=(random_count, 3))]
    near = (points[:, None, None, :] + fbs[None, :, None, :]
            + rng.integers(-6, 7, size=(8, CONTEXTS, 200, 3)))
    pieces.append(np.clip(near.reshape(-1, 3), -128, 127))
    all_pairs = [(i, j) for i in range(8) for j in range(i + 1, 8)]
    pieces.append(on_plane_triples(target, all_pairs, rng, unit_steps=True))
    pieces.append(lattice_plane_triples(target, rng))
    if exhaustive:
        axis = np.arange(-128, 128)
        grid = np.stack(np.meshgrid(axis, axis, axis, indexing="ij"), axis=-1).reshape(-1, 3)
        pieces.append(grid)
    triples = np.concatenate(pieces).astype(np.int64)
    checked = 0
    for start in range(0, triples.shape[0], 1 << 15):
        chunk = triples[start : start + (1 << 15)]
        want, _, class_unique = brute.conditional(target, chunk, table.rll)
        got = classify(bus, chunk)
        bad = class_unique & (want != got)
        if bad.any():
            n, ctx = np.argwhere(bad)[0]
            raise TableError(
                f"table for {target} rll={table.rll} disagrees with brute force at "
                f"y={chunk[n].tolist()} ctx={ctx}: brute {want[n, ctx]}, table {got[n, ctx]}"
            )
        checked += int(class_unique.sum())
    return checked


# EMITTERS
def render_vh(table, prefix, command):
    lines = [f"// Generated by `{command}`. Do not edit.", ""]
    values = buses(table)
    # The register file names its reset target CRB_DEF_TARGET, so a
    # CRB_FDTS_<name> prefix also gets the target as CRB_<name>_TARGET.
    alias = "CRB_" + prefix[len("CRB_FDTS_"):] if prefix.startswith("CRB_FDTS_") else None
    for key in ("TARGET", "TRIT", "BASE", "FB", "CODE", "CTX", "VALID_MASK"):
        value, width = values[key]
        digits = (width + 3) // 4
        lines.append(f"localparam [{width - 1}:0] {prefix}_{key} = {width}'h{value:0{digits}X};")
        if key == "TARGET" and alias:
            lines.append(f"localparam [{width - 1}:0] {alias}_{key} = {width}'h{value:0{digits}X};")
    return "\n".join(lines) + "\n"


def register_image(table, with_target=True):
    """APB writes that load the table, as (byte address, value) pairs.

    Unused planes and terms are written as zero, so the image also clears
    whatever an earlier table left behind.
    """
    image = []
    if with_target:
        image.append((REG_EQ_TARGET, buses(table)["TARGET"][0]))
    for p in range(PLANES):
        base_addr = REG_PLANE0 + REG_PLANE_STRIDE * p
        if p < len(table.planes):
            plane = table.planes[p]
            trit = sum(_field(d, 2) << (2 * k) for k, d in enumerate(plane.trit))
            fields = [trit, _field(plane.base, BASE_W)] + [_field(c, FB_W) for c in plane.fb]
        else:
            fields = [0] * (2 + FB_TAPS)
        for k, value in enumerate(fields):
            image.append((base_addr + 4 * k, value))
    for t in range(TERMS):
        base_addr = REG_MAP0 + REG_MAP_STRIDE * t
        code = ctx = 0
        if t < len(table.terms):
            term = table.terms[t]
            for p, value in term.need:
                code |= (CODE_ONE if value else CODE_ZERO) << (2 * p)
            ctx = term.ctx_enable
        image.append((base_addr + REG_MAP_CODE, code))
        image.append((base_addr + REG_MAP_CTX, ctx))
    return image


def describe(table):
    """Readable summary with the documents' path numbering (1 = +++)."""
    def name(path):
        return str(doc_number(path))

    lines = [
        f"target {list(table.target)} rll={table.rll} method={table.method} "
        f"planes={len(table.planes)} terms={len(table.terms)} max|O|={table.max_offset}"
    ]
    for p, plane in enumerate(table.planes):
        lines.append(
            f"  plane {p:2d}: H({name(plane.plus)},{name(plane.minus)}) trit={plane.trit} "
            f"base={plane.base} fb={plane.fb}"
        )
    for t, term in enumerate(table.terms):
        need = " ".join(f"b{p}={v}" for p, v in term.need) or "true"
        lines.append(f"  term {t}: ctx=0x{term.ctx_enable:02X} {need}")
    return "\n".join(lines)


def doc_number(path):
    """The documents' number of a path: Fig. 2 top to bottom, +1 upper.

    With (x(n-2), x(n-1), x(n)) the numbers are 1 = +++, 2 = ++-, 3 = +-+,
    4 = +--, 5 = -++, 6 = -+-, 7 = --+ and 8 = ---, so 1..4 are the class +1
    points. Under this numbering the linear-programming result for
    {1.0, 0.4, -0.1} is exactly Table 1 and equation (14) of "Fixed Decision
    Delay Detector for Intersymbol Interference Channel", Section V. Of the
    other natural numberings only its mirror (x(n) as the major digit and
    -1 first at both levels) also gives Table 1, because the point set is
    symmetric under negation.
    """
    return 8 - path


# CLI
def parse_target(text):
    taps = [int(v) for v in text.split(",")]
    if not 3 <= len(taps) <= 4:
        raise argparse.ArgumentTypeError("a target has three or four taps")
    for tap in taps:
        if not -128 <= tap <= 127:
            raise argparse.ArgumentTypeError(f"tap {tap} does not fit 8 bits")
    return taps


def main(argv=None):
    parser = argparse.ArgumentParser(description="FDTS table generator and vector writer")
    parser.add_argument("--target", type=parse_target, required=True)
    parser.add_argument("--rll", action="store_true", help="forbid +-+ and -+-")
    parser.add_argument("--emit-vh")
    parser.add_argument("--prefix", default="CRB_FDTS")
    parser.add_argument("--emit-apb", help="write 'address value' lines in hex")
    parser.add_argument("--show", action="store_true")
    parser.add_argument("--flip-planes", action="store_true",
                        help="turn every odd plane around (exercises the must-be-0 code)")
    parser.add_argument("--exhaustive", action="store_true",
                        help="also check every 8-bit triple (about a minute)")
    parser.add_argument("--vectors")
    parser.add_argument("--samples", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--snr-db", type=float, default=20.0)
    parser.add_argument("--on-plane", action="store_true")
    parser.add_argument("--code-violating", action="store_true")
    args = parser.parse_args(argv)

    if args.code_violating and not args.rll:
        parser.error("--code-violating needs --rll")
    if args.vectors and sum(abs(t) for t in args.target) > 127:
        parser.error("--vectors needs |f0|+|f1|+|f2|+|f3| <= 127, or ideal samples overflow")
    if sum(abs(t) for t in args.target) > 127:
        print(
            f"fdts_tables: warning: |f0|+|f1|+|f2|+|f3| = {sum(abs(t) for t in args.target)} "
            "is above the specification's 127",
            file=sys.stderr,
        )
    try:
        table = derive(args.target, rll=args.rll, flip=args.flip_planes)
    except TableError as error:
        print(f"fdts_tables: {error}", file=sys.stderr)
        return 1
    if args.exhaustive:
        try:
            checked = check_table(table, exhaustive=True)
        except TableError as error:
            print(f"fdts_tables: {error}", file=sys.stderr)
            return 1
        print(f"fdts_tables: exhaustive check passed, {checked} cases", file=sys.stderr)
    if table.method != METHOD_DELAUNAY:
        print(f"fdts_tables: note: Delaunay table did not fit, {table.method} rule used",
              file=sys.stderr)

    if args.show:
        print(describe(table))
    if args.emit_vh:
        command = "python3 dv/model/fdts_tables.py --target " + ",".join(
            str(v) for v in args.target)
        if args.rll:
            command += " --rll"
        if args.flip_planes:
            command += " --flip-planes"
        command += f" --emit-vh {args.emit_vh} --prefix {args.prefix}"
        with open(args.emit_vh, "w", encoding="ascii") as handle:
            handle.write(render_vh(table, args.prefix, command))
    if args.emit_apb:
        with open(args.emit_apb, "w", encoding="ascii") as handle:
            for address, value in register_image(table):
                handle.write(f"{address:03X} {value:08X}\n")
    if args.vectors:
        import fdts_vectors

        stats = fdts_vectors.write_vectors(
            args.vectors,
            table,
            samples=args.samples,
            seed=args.seed,
            snr_db=args.snr_db,
            on_plane=args.on_plane,
            code_violating=args.code_violating,
        )
        print("fdts_tables: " + " ".join(f"{k}={v}" for k, v in stats.items()), file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
