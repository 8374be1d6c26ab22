"""Signal-space partitioning of the FDTS path points by linear programming.

The construction follows the signal-space partitioning paper (Section III)
and "Fixed Decision Delay Detector for Intersymbol Interference Channel"
(Sections IV and V). Points are integer vectors. The linear programs run in
floating point, and every table built from them is checked bit-true against
the brute-force detector afterwards, so a tolerance slip cannot go unseen.
"""

import numpy as np
from scipy.optimize import linprog

# Margins are in the units of the points (distance to a bisector). Integer
# points put every real face far above this, and degenerate contacts at 0.
TOLERANCE = 1e-6
BOX = 1e6


def _bisector(points, i, k):
    """Return (w, rhs) with q in H_ik exactly when w . q >= rhs."""
    pi = points[i].astype(float)
    pk = points[k].astype(float)
    return pi - pk, (pi @ pi - pk @ pk) / 2.0


def _solve(cost, a_ub, b_ub, bounds):
    result = linprog(cost, A_ub=a_ub, b_ub=b_ub, bounds=bounds, method="highs")
    return result


def is_delaunay_neighbor(points, subset, i, j):
    """LP test of the signal-space paper, Section III-A, (8)-(9).

    Minimize the discriminant h_ij(q) over the region cut out by every other
    half space H_ik of point i. The half space H_ij is redundant (j is not a
    Delaunay neighbor of i) exactly when that minimum is not below zero. A
    minimum of exactly zero is a contact of lower dimension than a face, so
    it is not counted as a neighbor either. The search is limited to a box
    of +-1e6 per coordinate, far beyond any 8-bit sample vector.
    """
    w_ij, rhs_ij = _bisector(points, i, j)
    rows = []
    limits = []
    for k in subset:
        if k in (i, j):
            continue
        w, rhs = _bisector(points, i, k)
        rows.append(-w)
        limits.append(-rhs)
    scale = np.linalg.norm(w_ij)
    if not rows:
        return True
    # A box far outside every sample keeps the program bounded, so an
    # unbounded cut shows up as a large negative minimum.
    result = _solve(
        w_ij / scale,
        np.array(rows),
        np.array(limits),
        [(-BOX, BOX)] * points.shape[1],
    )
    if result.status != 0:
        raise RuntimeError(f"Delaunay LP for ({i}, {j}) failed: {result.message}")
    return result.fun - rhs_ij / scale < -TOLERANCE


def delaunay_pairs(points, subset):
    """All Delaunay neighbor pairs (i, j), i < j, among the points in subset."""
    subset = sorted(subset)
    neighbors = {i: set() for i in subset}
    for i in subset:
        for j in subset:
            if i != j and is_delaunay_neighbor(points, subset, i, j):
                neighbors[i].add(j)
    for i in subset:
        for j in neighbors[i]:
            if i not in neighbors[j]:
                raise RuntimeError(f"Delaunay test is not symmetric for ({i}, {j})")
    return neighbors


def region_meets_interior(points, subset, i, kept, m):
    """Does the polyhedron of point i over its kept half spaces meet int V_m?

    Maximize a common margin t inside both the half spaces H_ik (k in kept)
    and every half space H_ml that forms the Voronoi region V_m. The two
    closed regions share interior points exactly when t > 0.
    """
    rows = []
    limits = []
    for owner, others in ((i, kept), (m, [l for l in subset if l != m])):
        for k in others:
            w, rhs = _bisector(points, owner, k)
            norm = np.linalg.norm(w)
            rows.append(np.append(-w / norm, 1.0))
            limits.append(-rhs / norm)
    dim = points.shape[1]
    cost = np.zeros(dim + 1)
    cost[-1] = -1.0
    result = _solve(
        cost, np.array(rows), np.array(limits), [(None, None)] * dim + [(-1e6, 1.0)]
    )
    if result.status != 0:
        raise RuntimeError(f"region LP for point {i} against {m} failed: {result.message}")
    return -result.fun > TOLERANCE


def required_neighbors(points, subset, classes, neighbors, i):
    """Half spaces that the AND term of the class +1 point i keeps.

    Opposite-class neighbors are always kept. An in-class neighbor j is
    dropped when the region of i without H_ij still meets no class -1
    Voronoi region in its interior, the condition of "Fixed Decision Delay
    Detector for Intersymbol Interference Channel" equation (13) (the
    signal-space paper's Section III-B condition for one side of the pair).
    In-class neighbors are tried in index order, each against the half
    spaces left after the earlier drops, so the drops hold jointly.
    """
    kept = sorted(neighbors[i])
    minus = [m for m in subset if classes[m] == 0]
    for j in sorted(neighbors[i]):
        if classes[j] != classes[i]:
            continue
        trial = [k for k in kept if k != j]
        if not any(region_meets_interior(points, subset, i, trial, m) for m in minus):
            kept = trial
    return kept
