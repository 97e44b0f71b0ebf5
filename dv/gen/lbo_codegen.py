#!/usr/bin/env python3
import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import lbo_cluster_cases  # noqa: E402
import lbo_tables  # noqa: E402

try:
    import galois
except ImportError:
    sys.exit("lbo_codegen: the galois package is required (pip install galois)")

GF2 = galois.GF(2)

DEFAULTS = {
    "small": dict(alpha=12, iters=8, lam=8),
    "layout": dict(alpha=12, iters=8, lam=8),
    "full": dict(alpha=12, iters=32, lam=16),
}
P_RANGE = (0.01, 0.1)
P_FLAT = 0.05
OSD_SYNDROMES = 4
ERASURE_P = 0.03
ERASURE_P_ERASE = 0.15
ERASURE_SAMPLES = 20000
SOFT_P = 0.03
SOFT_SIGMA = 0.46
SOFT_SAMPLES = 20000
SPARSE_ABOVE = 512
OSD_VECTORS = 12


class CodeError(Exception):
    pass


# CASE LIST

CASES = {
    "small/qc32": dict(kind="qc", circulant=32, weights=(4, 4), code_seed=11, prior_seed=111,
                       erasure_seed=211, sched_len=8),
    "small/qc32_flat": dict(kind="qc", circulant=32, weights=(4, 4), code_seed=11, p=P_FLAT,
                            erasure_seed=212, sched_len=8),
    "small/hgp": dict(kind="hgp", classical=(5, 6, 2), code_seed=12, prior_seed=112,
                      erasure_seed=213, sched_len=6),
    "small/tiny": dict(kind="surface", distance=4, prior_seed=113, erasure_seed=214, sched_len=4),
    "layout/qc64": dict(kind="qc", circulant=64, weights=(4, 6), code_seed=21, prior_seed=121,
                        erasure_seed=221, soft_seed=241, sched_len=12),
    "layout/hgp": dict(kind="hgp", classical=(6, 8, 3), code_seed=22, prior_seed=122,
                       erasure_seed=222, soft_seed=242, sched_len=8),
    "full/qc256": dict(kind="qc", circulant=256, weights=(6, 6), code_seed=31, prior_seed=131,
                       erasure_seed=231, soft_seed=251, soft_p=0.04, sched_len=12),
    "full/hgp": dict(kind="hgp", classical=(12, 16, 3), code_seed=32, prior_seed=132,
                     erasure_seed=232, soft_seed=252, sched_len=8),
    "small/hgp128": dict(kind="hgp", classical=(8, 26, 3), second=("repetition", 4), regular=True,
                         code_seed=13, prior_seed=114, erasure_seed=215),
    "full/hgp4096": dict(kind="hgp", classical=(16, 248, 6), second=(8, 16, 3), regular=True,
                         code_seed=33, prior_seed=133, erasure_seed=233),
}

# Layered copies keep the code, priors and erasure seed of their case and have no soft samples.
LAYER_COUNTS = (2, 4)
LAYERED_CASES = ("small/qc32", "small/hgp", "small/tiny", "layout/qc64", "layout/hgp",
                 "full/qc256", "full/hgp")


def layered_cases():
    cases = {}
    for name in LAYERED_CASES:
        for layers in LAYER_COUNTS:
            spec = {key: value for key, value in CASES[name].items()
                    if not key.startswith("soft_")}
            cases[f"{name}_g{layers}"] = dict(spec, layers=layers)
    return cases


CASES.update(layered_cases())


# GF(2) HELPERS

def row_ints(matrix):
    return [int("".join(str(int(b)) for b in row[::-1]) or "0", 2) for row in matrix]


def rank_gf2(matrix):
    basis = {}
    for row in row_ints(matrix):
        while row:
            lead = row.bit_length() - 1
            if lead not in basis:
                basis[lead] = row
                break
            row ^= basis[lead]
    return len(basis)


def four_cycles(matrix):
    overlap = matrix.astype(np.int64) @ matrix.T.astype(np.int64)
    np.fill_diagonal(overlap, 0)
    return int((overlap * (overlap - 1) // 2).sum() // 2)


# CLASSICAL CODES

def random_ldpc(rng, rows, columns, col_weight, tries=200):
    # Of the first valid draws, keep the one with the fewest 4-cycles.
    best = None
    for _ in range(tries * 50):
        sockets = np.resize(np.arange(rows), columns * col_weight)
        rng.shuffle(sockets)
        h = np.zeros((rows, columns), dtype=np.uint8)
        ok = True
        for j in range(columns):
            chosen = sockets[j * col_weight:(j + 1) * col_weight]
            if len(set(chosen.tolist())) != col_weight:
                ok = False
                break
            h[chosen, j] = 1
        if not ok or h.sum(axis=1).min() == 0:
            continue
        if len({tuple(col) for col in h.T.tolist()}) != columns:
            continue
        cycles = four_cycles(h)
        if best is None or cycles < best[0]:
            best = (cycles, h)
        tries -= 1
        if tries == 0 or cycles == 0:
            break
    if best is None:
        raise CodeError(f"no {rows}x{columns} code of column weight {col_weight} found")
    return best[1]


def regular_ldpc(rng, rows, columns, col_weight):
    # Each column takes the rows with the most room left, ties at random, so row weights
    # differ by at most one. Used where random_ldpc's socket shuffle almost never gives
    # distinct rows in a heavy column.
    total = columns * col_weight
    for _ in range(200):
        room = np.array([total // rows + (i < total % rows) for i in range(rows)])
        h = np.zeros((rows, columns), dtype=np.uint8)
        for j in range(columns):
            order = np.lexsort((rng.random(rows), -room))
            chosen = order[:col_weight]
            if room[chosen].min() <= 0:
                break
            h[chosen, j] = 1
            room[chosen] -= 1
        else:
            if len({tuple(col) for col in h.T.tolist()}) == columns:
                return h
    raise CodeError(f"no regular {rows}x{columns} code of column weight {col_weight} found")


def repetition(length):
    h = np.zeros((length - 1, length), dtype=np.uint8)
    for i in range(length - 1):
        h[i, i] = h[i, i + 1] = 1
    return h


# QUANTUM CODES

def hypergraph_product(h1, h2):
    m1, n1 = h1.shape
    m2, n2 = h2.shape
    hx = np.hstack([np.kron(h1, np.eye(n2, dtype=np.uint8)),
                    np.kron(np.eye(m1, dtype=np.uint8), h2.T)])
    hz = np.hstack([np.kron(np.eye(n1, dtype=np.uint8), h2),
                    np.kron(h1.T, np.eye(m2, dtype=np.uint8))])
    return hx % 2, hz % 2


def circulant(size, exponents):
    c = np.zeros((size, size), dtype=np.uint8)
    for i in range(size):
        for e in exponents:
            c[i, (i + e) % size] ^= 1
    return c


def repeated_differences(size, first, second):
    counts = {}
    for poly in (first, second):
        for x in poly:
            for y in poly:
                if x != y:
                    d = (x - y) % size
                    counts[d] = counts.get(d, 0) + 1
    return sum(c - 1 for c in counts.values())


def qc_polynomials(rng, size, weights, restarts=2000):
    # A repeated difference between the exponents of A and B is a 4-cycle, so
    # grow both sets greedily and restart on a dead end.
    for _ in range(restarts):
        polys = [[], []]
        for which, weight in ((0, weights[0]), (1, weights[1])):
            for _ in range(weight):
                options = [e for e in range(size) if e not in polys[which]
                           and repeated_differences(size, *(polys[:which] + [polys[which] + [e]]
                                                            + polys[which + 1:])) == 0]
                if not options:
                    break
                polys[which].append(int(rng.choice(options)))
        if len(polys[0]) == weights[0] and len(polys[1]) == weights[1]:
            return sorted(polys[0]), sorted(polys[1])

    # Fall back to a plain draw with 4-cycles.
    a = sorted(rng.choice(size, weights[0], replace=False).tolist())
    b = sorted(rng.choice(size, weights[1], replace=False).tolist())
    return a, b


def quasi_cyclic(size, a, b):
    big_a = circulant(size, a)
    big_b = circulant(size, b)
    hx = np.hstack([big_a, big_b])
    hz = np.hstack([big_b.T, big_a.T])
    return hx, hz


def make_code(spec):
    rng = np.random.default_rng(spec.get("code_seed", 0))
    kind = spec["kind"]
    if kind == "qc":
        size = spec["circulant"]
        a, b = qc_polynomials(rng, size, spec["weights"])
        hx, hz = quasi_cyclic(size, a, b)
        text = f"quasi-cyclic two-block, l = {size}, a(x) exponents {a}, b(x) exponents {b}"
    elif kind == "hgp":
        build = regular_ldpc if spec.get("regular") else random_ldpc
        rows, columns, col_weight = spec["classical"]
        h1 = build(rng, rows, columns, col_weight)
        second = spec.get("second", spec["classical"])
        if second[0] == "repetition":
            h2 = repetition(second[1])
            second_text = f"the length-{second[1]} repetition code"
        else:
            h2 = build(rng, *second)
            second_text = (f"a random {second[0]}x{second[1]} code of column weight "
                           f"{second[2]}")
        hx, hz = hypergraph_product(h1, h2)
        if "second" in spec:
            text = (f"hypergraph product of a random {rows}x{columns} code of column weight "
                    f"{col_weight} and {second_text}, ranks {rank_gf2(h1)} and {rank_gf2(h2)}")
        else:
            text = (f"hypergraph product of two random {rows}x{columns} codes of column weight "
                    f"{col_weight}, ranks {rank_gf2(h1)} and {rank_gf2(h2)}")
    elif kind == "surface":
        h = repetition(spec["distance"])
        hx, hz = hypergraph_product(h, h)
        text = f"hypergraph product of two length-{spec['distance']} repetition codes"
    else:
        raise CodeError(f"unknown code kind {kind}")
    return hx.astype(np.uint8), hz.astype(np.uint8), text


# LAYERS

def layer_order(h, layers):
    # DSatur: the next check is the one whose placed neighbours fill the most layers. It goes
    # to the layer where it meets the fewest of them, then to the smallest layer.
    m = h.shape[0]
    overlap = (h.astype(np.int64) @ h.T.astype(np.int64)) > 0
    np.fill_diagonal(overlap, False)
    neighbours = [np.flatnonzero(overlap[i]).tolist() for i in range(m)]
    layer_of = [-1] * m
    seen = [set() for _ in range(m)]
    sizes = [0] * layers

    for _ in range(m):
        check = max((i for i in range(m) if layer_of[i] < 0),
                    key=lambda i: (len(seen[i]), len(neighbours[i]), -i))
        meets = [0] * layers
        for other in neighbours[check]:
            if layer_of[other] >= 0:
                meets[layer_of[other]] += 1
        layer = min(range(layers), key=lambda g: (meets[g], sizes[g], g))
        layer_of[check] = layer
        sizes[layer] += 1
        for other in neighbours[check]:
            seen[other].add(layer)

    order = [i for g in range(layers) for i in range(m) if layer_of[i] == g]
    bounds = [sum(sizes[:g]) for g in range(1, layers)]
    bounds += [m] * (lbo_tables.BOUNDS - len(bounds))
    shared = sum(1 for i in range(m) for k in neighbours[i] if k > i and layer_of[k] == layer_of[i])
    return order, sizes, bounds, shared


# PRIORS

def llr(p):
    value = math.floor(4.0 * math.log((1.0 - p) / p) + 0.5)
    return max(lbo_tables.PRIOR_MIN, min(lbo_tables.PRIOR_MAX, value))


def make_priors(spec, n):
    if "p" in spec:
        return [llr(spec["p"])] * n
    rng = np.random.default_rng(spec["prior_seed"])
    low, high = spec.get("p_range", P_RANGE)
    return [llr(float(p)) for p in rng.uniform(low, high, n)]


# SOFT READOUT SAMPLES

def soft_samples(hx, p, sigma, seed, samples):
    # The analog value of a check is +1 for bit 0 and -1 for bit 1 plus noise, so its LLR is
    # 2x / sigma^2. It is quantized like a prior, four units per nat.
    rng = np.random.default_rng(seed)
    m, n = hx.shape
    errors = rng.random((samples, n)) < p
    truth = (errors.astype(np.int64) @ hx.T.astype(np.int64)) % 2
    analog = 1.0 - 2.0 * truth + sigma * rng.standard_normal((samples, m))
    values = np.floor(4.0 * 2.0 * analog / sigma ** 2 + 0.5)
    values = np.clip(values, lbo_tables.PRIOR_MIN, lbo_tables.PRIOR_MAX).astype(np.int64)
    return errors, truth, values


def write_soft(path, header, hx, p, sigma, seed, samples):
    errors, truth, values = soft_samples(hx, p, sigma, seed, samples)
    wrong = (values < 0) != (truth == 1)
    mu = np.minimum(np.abs(values), 63)
    stats = dict(measurement=float(wrong.mean()), weight=float(errors.sum(axis=1).mean()),
                 saturated=float((mu == 63).mean()), mu_wrong=float(mu[wrong].mean()),
                 clean=float((~wrong.any(axis=1)).mean()))
    with open(path, "w") as handle:
        handle.write(header)
        handle.write("# soft readout samples: every column is in error with probability P, and the "
                     "analog value of each\n# check is +1 for syndrome bit 0 and -1 for bit 1 plus "
                     "Gaussian noise of deviation SIGMA\n# v = round(8 x / SIGMA^2) saturated to "
                     "-128..127, a measurement error is a check whose sign of v is wrong\n")
        handle.write(f"# measurement errors {stats['measurement']:.5f} of checks, mean data "
                     f"weight {stats['weight']:.3f}, mu = 63 on {stats['saturated']:.4f}\n")
        handle.write("# P SIGMA SEED SAMPLES\n")
        handle.write(f"{p} {sigma} {seed} {samples}\n")
        handle.write("# one sample a line: v of checks 0 to M-1 as two hex digits each in two's "
                     "complement, then the columns in error\n")
        for sample in range(samples):
            line = (values[sample] & 0xff).astype(np.uint8).tobytes().hex()
            columns = np.flatnonzero(errors[sample])
            if len(columns):
                line += " " + " ".join(str(int(j)) for j in columns)
            handle.write(line + "\n")
    return stats


# OSD-0 CHECK

def osd0_own(h, order, syndrome):
    m, n = h.shape
    rows = [sum(int(h[i, order[k]]) << k for k in range(n)) | int(syndrome[i]) << n
            for i in range(m)]
    pivot_row = {}
    free = set(range(m))
    for k in range(n):
        candidates = [i for i in sorted(free) if (rows[i] >> k) & 1]
        if not candidates:
            continue
        r = candidates[0]
        free.discard(r)
        pivot_row[k] = r
        for i in range(m):
            if i != r and (rows[i] >> k) & 1:
                rows[i] ^= rows[r]
    consistent = all(not (rows[i] >> n) & 1 for i in free)
    e0 = np.zeros(n, dtype=np.uint8)
    for k, r in pivot_row.items():
        e0[order[k]] = (rows[r] >> n) & 1
    return sorted(order[k] for k in pivot_row), consistent, e0


def osd0_galois(h, order, syndrome):
    m, n = h.shape
    augmented = GF2(np.hstack([h[:, order], syndrome.reshape(-1, 1)]).astype(np.uint8))
    reduced = np.asarray(augmented.row_reduce(), dtype=np.uint8)
    pivots, consistent = [], True
    e0 = np.zeros(n, dtype=np.uint8)
    for row in reduced:
        nonzero = np.flatnonzero(row)
        if len(nonzero) == 0:
            continue
        lead = int(nonzero[0])
        if lead == n:
            consistent = False
            continue
        pivots.append(order[lead])
        e0[order[lead]] = row[n]
    return sorted(pivots), consistent, e0


def check_osd0(h, rank, rng, name):
    m, n = h.shape
    trials = []
    for _ in range(OSD_SYNDROMES):
        error = (rng.random(n) < 0.05).astype(np.uint8)
        trials.append(((h.astype(np.int64) @ error) % 2, True))
    trials.append((rng.integers(0, 2, m).astype(np.uint8), None))

    for syndrome, in_span in trials:
        syndrome = syndrome.astype(np.uint8)
        order = rng.permutation(n).tolist()
        own = osd0_own(h, order, syndrome)
        ref = osd0_galois(h, order, syndrome)
        if own[0] != ref[0] or own[1] != ref[1]:
            raise CodeError(f"{name}: pivot set or consistency differs from galois")
        if len(own[0]) != rank:
            raise CodeError(f"{name}: {len(own[0])} pivots for rank {rank}")
        if in_span and not own[1]:
            raise CodeError(f"{name}: syndrome of an error reported inconsistent")
        if not own[1]:
            continue
        if not np.array_equal(own[2], ref[2]):
            raise CodeError(f"{name}: OSD-0 solution differs from galois")
        if np.any(own[2][[j for j in range(n) if j not in set(own[0])]]):
            raise CodeError(f"{name}: OSD-0 solution is set on a non-pivot column")
        pivots = own[0]
        lhs = GF2(h[:, pivots]) @ GF2(own[2][pivots])
        if not np.array_equal(np.asarray(lhs), syndrome):
            raise CodeError(f"{name}: OSD-0 solution fails the pivot equations")


# RESTRICTED OSD VECTORS
# OSD alone on given posteriors, written from the rules with galois's reduced row echelon
# form, for the model's self-test on codes whose N exceeds N_OSD.

def osd_reference(h, priors, posts, syndrome, n_osd, lam):
    m, n = h.shape
    bins = np.clip(np.floor_divide(posts, 4), -32, 31) + 32
    perm = np.argsort(bins, kind="stable")
    count = min(n, n_osd)
    columns = perm[:count]
    reduced = np.asarray(GF2(np.hstack([h[:, columns], syndrome.reshape(-1, 1)]).astype(np.uint8))
                         .row_reduce(), dtype=np.uint8)
    pivot_row = {}
    for r, row in enumerate(reduced):
        nonzero = np.flatnonzero(row)
        if len(nonzero):
            pivot_row[int(nonzero[0])] = r
    if count in pivot_row:
        correction = (posts < 0).astype(np.uint8)
        return dict(status=5, rank=len(pivot_row) - 1, k=count - len(pivot_row) + 1,
                    cost=int(priors[correction == 1].sum()), correction=correction, perm=perm)

    pivots = sorted(pivot_row)
    nonpivots = [q for q in range(count) if q not in pivot_row]
    base = np.zeros(n, dtype=np.uint8)
    for q in pivots:
        base[columns[q]] = reduced[pivot_row[q], count]

    def candidate(flipped):
        e = base.copy()
        for q in flipped:
            e[columns[q]] ^= 1
            for p in pivots:
                e[columns[p]] ^= reduced[pivot_row[p], q]
        return e

    sets = [()] + [(q,) for q in nonpivots]
    first = nonpivots[:min(lam, len(nonpivots))]
    sets += [(a, b) for i, a in enumerate(first) for b in first[i + 1:]]
    best, best_cost = None, None
    for flipped in sets:
        e = candidate(flipped)
        cost = int(priors[e == 1].sum())
        if best_cost is None or cost < best_cost:
            best, best_cost = e, cost
    if np.any((h.astype(np.int64) @ best) % 2 != syndrome):
        raise CodeError("reference OSD result fails H e = s")
    return dict(status=1, rank=len(pivots), k=len(nonpivots), cost=best_cost, correction=best,
                perm=perm, candidates=len(sets))


def osd_vectors(h, priors, n_osd, lam, rng, count):
    # Posteriors fall in a few bins, so ties cross sorted position N_OSD. Every third vector
    # gives low posteriors to the columns off one check, so s is in the span of H but not of
    # the OSD columns.
    m, n = h.shape
    priors = np.array(priors, dtype=np.int64)
    vectors, ties, outside = [], 0, 0
    for v in range(count):
        posts = 4 * rng.integers(-2, 6, n) + rng.integers(0, 4, n)
        error = np.zeros(n, dtype=np.uint8)
        error[rng.choice(n, int(rng.integers(1, 7)), replace=False)] = 1
        if v % 3 == 2:
            check = int(rng.integers(m))
            off = h[check] == 0
            posts = np.where(off, rng.integers(-40, 0, n), rng.integers(40, 100, n))
            error[:] = 0
            error[rng.choice(np.flatnonzero(~off))] = 1
            error[rng.choice(np.flatnonzero(off), 3, replace=False)] = 1
        syndrome = ((h.astype(np.int64) @ error) % 2).astype(np.uint8)
        result = osd_reference(h, priors, posts, syndrome, n_osd, lam)
        bins = np.clip(np.floor_divide(posts, 4), -32, 31) + 32
        perm = result["perm"]
        ties += n > n_osd and bins[perm[n_osd - 1]] == bins[perm[n_osd]]
        outside += result["status"] == 5
        vectors.append((posts, syndrome, result))
    if not ties or not outside:
        raise CodeError("the OSD vectors miss a tie at N_OSD or a syndrome outside the OSD span")
    return vectors


def write_osd_vectors(path, header, h, priors, n_osd, lam, seed, count):
    vectors = osd_vectors(h, priors, n_osd, lam, np.random.default_rng(seed), count)
    with open(path, "w") as handle:
        handle.write(header)
        handle.write(f"# OSD alone on the first N_OSD = {n_osd} sorted columns, lambda {lam}, "
                     "expected values from galois\n")
        handle.write("# per vector: posteriors as two hex digits each (two's complement), the "
                     "syndrome as a 0/1 string,\n# then STATUS RANK K COST and the columns of "
                     "the correction, which status 5 leaves out\n# (it sends the hard decision "
                     "of the posteriors)\n")
        for posts, syndrome, result in vectors:
            handle.write((posts & 0xff).astype(np.uint8).tobytes().hex() + "\n")
            handle.write("".join(str(int(b)) for b in syndrome) + "\n")
            fields = [result["status"], result["rank"], result["k"], result["cost"]]
            if result["status"] != 5:
                fields += np.flatnonzero(result["correction"]).tolist()
            handle.write(" ".join(str(int(f)) for f in fields) + "\n")
    return sum(result["status"] == 5 for _, _, result in vectors), len(vectors)


# CODE CHECKS

def check_code(name, hx, hz, build):
    limits = lbo_tables.build_from_name(build)
    n_max, m_max = limits.n_max, limits.m_max
    m, n = hx.shape
    if hz.shape[1] != n:
        raise CodeError(f"{name}: H_X and H_Z differ in length")
    if np.any(GF2(hx) @ GF2(hz).T):
        raise CodeError(f"{name}: H_X H_Z^T is not zero")

    rank_x = int(np.linalg.matrix_rank(GF2(hx)))
    rank_z = int(np.linalg.matrix_rank(GF2(hz)))
    if rank_gf2(hx) != rank_x or rank_gf2(hz) != rank_z:
        raise CodeError(f"{name}: own rank differs from galois")

    row_weight = int(hx.sum(axis=1).max())
    col_weight = int(hx.sum(axis=0).max())
    if n > n_max or m > m_max:
        raise CodeError(f"{name}: {n}x{m} exceeds the {build} build {n_max}x{m_max}")
    if row_weight > limits.row_weight_max or col_weight > lbo_tables.COL_WEIGHT_MAX:
        raise CodeError(f"{name}: weights {row_weight}/{col_weight} exceed the limits")
    return rank_x, rank_z, row_weight, col_weight


def schedule_length(hx, build, kept=None):
    # A code of release 1.4 keeps its L unless its bank degree in the new pairing is larger.
    m_max = lbo_tables.build_from_name(build).m_max
    lane = int(hx.sum(axis=1).max())
    columns = np.zeros(-(-hx.shape[1] // m_max) * m_max, dtype=np.int64)
    columns[:hx.shape[1]] = hx.sum(axis=0)
    bank = int(columns.reshape(-1, m_max).sum(axis=0).max())
    degree = max(1, lane, bank)
    return max(degree, kept or 0), degree


# CASE OUTPUT

def write_matrix(path, header, matrix):
    with open(path, "w") as handle:
        handle.write(header)
        for row in matrix:
            handle.write("".join("1" if b else "0" for b in row) + "\n")


def write_sparse(path, header, matrix):
    # Above 512 columns the other sector is large, so it is kept as the columns of each row.
    with open(path, "w") as handle:
        handle.write(header)
        handle.write("# one row a line as its column indices\n")
        handle.write("sparse\n")
        for row in matrix:
            handle.write(" ".join(str(int(j)) for j in np.flatnonzero(row)) + "\n")


def write_case(folder, name, spec, build, command, with_soft=True):
    hx, hz, text = make_code(spec)
    layers = spec.get("layers", 1)
    if not 1 <= layers <= lbo_tables.LAYERS_MAX + 1:
        raise CodeError(f"{name}: {layers} layers, the block takes 1 to 8")
    layering = None
    if layers > 1:
        order, sizes, bounds, shared = layer_order(hx, layers)
        hx = hx[order]
        layering = dict(sizes=sizes, bounds=bounds, shared=shared)
    rank_x, rank_z, row_weight, col_weight = check_code(name, hx, hz, build)
    check_osd0(hx, rank_x, np.random.default_rng(spec.get("code_seed", 0) + 7), name)

    m, n = hx.shape
    params = dict(DEFAULTS[build])
    params.update({k: spec[k] for k in ("alpha", "iters", "lam") if k in spec})
    sched_len, degree = schedule_length(hx, build, spec.get("sched_len"))
    priors = make_priors(spec, n)
    if "p" in spec:
        prior_text = f"all columns p = {spec['p']}"
    else:
        low, high = spec.get("p_range", P_RANGE)
        prior_text = f"p uniform in {low}..{high}, seed {spec['prior_seed']}"

    os.makedirs(folder, exist_ok=True)
    header = f"# generated by dv/gen/lbo_codegen.py, command: {command}\n"
    with open(os.path.join(folder, "params.txt"), "w") as handle:
        handle.write(header)
        handle.write(f"# {text}\n")
        handle.write(f"# rank {rank_x}, k = {n - rank_x - rank_z}, "
                     f"row weight {row_weight}, column weight {col_weight}\n")
        if layering:
            handle.write(f"# checks reordered into {layers} layers of "
                         f"{', '.join(str(size) for size in layering['sizes'])} by greedy "
                         f"colouring, {layering['shared']} pairs in one layer share a column\n")
        handle.write("# N M L ALPHA ITERS LAMBDA\n")
        handle.write(f"{n} {m} {sched_len} {params['alpha']} {params['iters']} {params['lam']}\n")
        if layering:
            handle.write("# LAYERS B1 B2 B3 B4 B5 B6 B7\n")
            handle.write(f"{layers - 1} {' '.join(str(bound) for bound in layering['bounds'])}\n")
    write_matrix(os.path.join(folder, "h.txt"), header, hx)
    if n > SPARSE_ABOVE:
        write_sparse(os.path.join(folder, "hother.txt"), header, hz)
    else:
        write_matrix(os.path.join(folder, "hother.txt"), header, hz)
    with open(os.path.join(folder, "priors.txt"), "w") as handle:
        handle.write(header)
        handle.write(f"# prior = round(4 ln((1 - p) / p)), {prior_text}\n")
        for prior in priors:
            handle.write(f"{prior}\n")

    with open(os.path.join(folder, "erasure.txt"), "w") as handle:
        handle.write(header)
        handle.write("# erasure samples, drawn by dv/model/lbo_lfr.c: a column is erased with "
                     "probability P_E,\n# an erased column is in error with probability one half "
                     "and any other with probability P\n")
        handle.write("# P P_E SEED SAMPLES\n")
        handle.write(f"{ERASURE_P} {ERASURE_P_ERASE} {spec.get('erasure_seed', 1)} "
                     f"{ERASURE_SAMPLES}\n")

    soft = None
    if with_soft and "soft_seed" in spec:
        soft = write_soft(os.path.join(folder, "soft.txt"), header, hx,
                          spec.get("soft_p", SOFT_P), spec.get("soft_sigma", SOFT_SIGMA),
                          spec["soft_seed"], SOFT_SAMPLES)

    limits = lbo_tables.build_from_name(build)
    vectors = None
    if n > limits.n_osd:
        vectors = write_osd_vectors(os.path.join(folder, "osd_vectors.txt"), header, hx, priors,
                                    limits.n_osd, params["lam"], spec.get("code_seed", 0) + 9,
                                    OSD_VECTORS)
    lbo_tables.write_tables(folder, limits, command)
    return dict(vectors=vectors, name=name, n=n, m=m, rank=rank_x, rank_z=rank_z,
                k=n - rank_x - rank_z,
                sched_len=sched_len, degree=degree, kept=spec.get("sched_len"),
                row_weight=row_weight, col_weight=col_weight,
                cycles=four_cycles(hx), priors=(min(priors), max(priors)), soft=soft,
                layering=layering)


def write_soft_sets(root, command):
    # The soft samples of the listed cases are large, so they are made where they are used.
    header = f"# generated by dv/gen/lbo_codegen.py, command: {command}\n"
    summary = []
    for name, spec in CASES.items():
        if "soft_seed" not in spec:
            continue
        hx, _, _ = make_code(spec)
        folder = os.path.join(root, name)
        os.makedirs(folder, exist_ok=True)
        soft = write_soft(os.path.join(folder, "soft.txt"), header, hx, spec.get("soft_p", SOFT_P),
                          spec.get("soft_sigma", SOFT_SIGMA), spec["soft_seed"], SOFT_SAMPLES)
        summary.append(dict(name=name, soft=soft))
    return summary


def report(summary):
    codes = [s for s in summary if "n" in s]
    if codes:
        print(f"{'case':18} {'N':>4} {'M':>4} {'rank':>4} {'k':>3} {'L':>3} {'row':>3} "
              f"{'col':>3} {'4cyc':>5} priors")
    for s in codes:
        print(f"{s['name']:18} {s['n']:4} {s['m']:4} {s['rank']:4} {s['k']:3} {s['sched_len']:3} "
              f"{s['row_weight']:3} {s['col_weight']:3} {s['cycles']:5} "
              f"{s['priors'][0]}..{s['priors'][1]}")
    for s in codes:
        if s["vectors"]:
            print(f"{s['name']:18} {s['vectors'][1]} restricted OSD vectors, "
                  f"{s['vectors'][0]} outside the span of the OSD columns")
    for s in codes:
        if s["kept"] and s["sched_len"] != s["kept"]:
            print(f"{s['name']:18} L grows from {s['kept']} to {s['sched_len']} in the new pairing")
        elif s["kept"] and s["degree"] < s["kept"]:
            print(f"{s['name']:18} keeps L = {s['kept']}, the new pairing needs {s['degree']}")
    for s in codes:
        if s["layering"]:
            layering = s["layering"]
            print(f"{s['name']:18} layers of {', '.join(str(size) for size in layering['sizes'])} "
                  f"checks, boundaries {layering['bounds']}, {layering['shared']} pairs in one "
                  f"layer share a column")
    for s in summary:
        if s["soft"]:
            soft = s["soft"]
            print(f"{s['name']:18} soft samples: measurement errors {soft['measurement']:.5f} of "
                  f"checks (mean mu {soft['mu_wrong']:.1f} on them), mu = 63 on "
                  f"{soft['saturated']:.4f}, mean data weight {soft['weight']:.3f}, no "
                  f"measurement error in {soft['clean']:.4f} of samples")


# CODES OF THE LARGE-MATRIX TESTS
# Every build whose N_MAX is above N_OSD gets these folders in BUILD/large. The circulant
# codes fill N_MAX with N_MAX / M_MAX blocks. The boundary codes are fixed constructions
# around sorted position N_OSD, with alpha 0 so that the priors alone give the sorted order.
# circ_w2 takes 4 iterations above 512 columns and 8 below, to keep the runs short.
LARGE_CIRCULANT = {
    "circ_w2": dict(weight=2, seed=41, iters=(8, 4)),
    "circ_w6": dict(weight=6, seed=42, iters=(32, 32)),
}
LARGE_BOUNDARY = {
    "ties1": dict(members=1, reversed=False, short=0),
    "ties8": dict(members=8, reversed=False, short=0),
    "ties15": dict(members=15, reversed=False, short=0),
    "span": dict(members=8, reversed=True, short=0),
    "rounded": dict(members=8, reversed=False, short=7),
}
TIE_COLUMNS = 16


def circulant_code(rng, m, blocks, weight):
    # Column p of block b is column b M + p, on checks (p + x) mod M for the block's exponents
    # x. Row weight and every bank degree are blocks x weight, and an even weight gives a rank
    # below M, so a syndrome of odd weight is outside the span of H.
    h = np.zeros((m, blocks * m), dtype=np.uint8)
    exponents = []
    for b in range(blocks):
        chosen = sorted(int(x) for x in rng.choice(m, size=weight, replace=False))
        exponents.append(chosen)
        for p in range(m):
            for x in chosen:
                h[(p + x) % m, b * m + p] = 1
    return h, exponents


def boundary_code(n, m, n_osd, members, reversed_ties):
    # Rows below M/2 are inner rows and the others outer rows. Low columns (prior 4) sort
    # first and cover only inner rows, the first M/2 of them as unit columns. Tie t, at column
    # (t + 1) (N div 16) - 1, covers inner row t and outer row M/2 + t, which no earlier column
    # covers. High columns (prior 100) sort last and cover every outer row. There are
    # N_OSD - members low columns, so the first members sorted tie columns are OSD columns.
    # Reversed gives tie t the prior 20 + 4 (15 - t), so the highest t sort first.
    half = m // 2
    h = np.zeros((m, n), dtype=np.uint8)
    priors = []
    low = high = tie = 0
    for j in range(n):
        if tie < TIE_COLUMNS and j == (tie + 1) * (n // TIE_COLUMNS) - 1:
            h[tie, j] = h[half + tie, j] = 1
            priors.append(20 + 4 * (TIE_COLUMNS - 1 - tie) if reversed_ties else 20)
            tie += 1
        elif low < n_osd - members:
            h[low % half, j] = 1
            if low >= half:
                h[(low + 1 + low // half) % half, j] = 1
            priors.append(4)
            low += 1
        else:
            h[half + high % half, j] = h[(high + 5) % half, j] = 1
            priors.append(100)
            high += 1
    return h, priors


def write_test_code(folder, build, h, priors, params, text, command):
    rank = rank_gf2(h)
    if int(np.linalg.matrix_rank(GF2(h))) != rank:
        raise CodeError(f"{folder}: galois and our elimination disagree on the rank")
    m, n = h.shape
    sched_len = max(1, *lbo_tables.edge_degrees(
        [(int(i), int(j)) for i, j in zip(*np.nonzero(h))], build.m_max))
    header = f"# generated by dv/gen/lbo_codegen.py, command: {command}\n"
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "params.txt"), "w") as handle:
        handle.write(header)
        handle.write(f"# {text}\n")
        handle.write(f"# rank {rank}, row weight {int(h.sum(axis=1).max())}, "
                     f"column weight {int(h.sum(axis=0).max())}\n")
        handle.write("# N M L ALPHA ITERS LAMBDA\n")
        handle.write(f"{n} {m} {sched_len} {params['alpha']} {params['iters']} "
                     f"{params['lam']}\n")
    write_matrix(os.path.join(folder, "h.txt"), header, h)
    with open(os.path.join(folder, "priors.txt"), "w") as handle:
        handle.write(header)
        for prior in priors:
            handle.write(f"{prior}\n")
    lbo_tables.write_tables(folder, build, command)
    return dict(name=lbo_tables.repo_relative(folder), n=n, m=m, rank=rank, sched_len=sched_len)


def write_large_codes(root, build_name, command):
    build = lbo_tables.build_from_name(build_name)
    summary = []
    blocks = build.n_max // build.m_max
    for name, spec in LARGE_CIRCULANT.items():
        rng = np.random.default_rng(spec["seed"])
        h, exponents = circulant_code(rng, build.m_max, blocks, spec["weight"])
        priors = [int(p) for p in rng.integers(9, 19, size=h.shape[1])]
        text = (f"{blocks} circulant blocks of size {build.m_max}, exponents {exponents}, "
                f"priors uniform in 9..18, seed {spec['seed']}")
        params = dict(alpha=12, iters=spec["iters"][build.n_max > 512], lam=16)
        summary.append(write_test_code(os.path.join(root, build_name, "large", name), build, h,
                                       priors, params, text, command))
    n = min(build.n_max, 2 * build.n_osd)
    for name, spec in LARGE_BOUNDARY.items():
        h, priors = boundary_code(n - spec["short"], build.m_max, build.n_osd, spec["members"],
                                  spec["reversed"])
        text = (f"boundary code, {spec['members']} tie columns among the first N_OSD, "
                f"{'ties in reversed order' if spec['reversed'] else 'equal tie priors'}")
        params = dict(alpha=0, iters=1, lam=16)
        summary.append(write_test_code(os.path.join(root, build_name, "large", name), build, h,
                                       priors, params, text, command))
    return summary


def write_test_folders(root, command):
    # The large codes of the builds above N_OSD, then the cluster cases of every build
    summary = []
    for build_name in lbo_tables.BUILDS:
        build = lbo_tables.build_from_name(build_name)
        if build.n_max > build.n_osd:
            summary += write_large_codes(root, build_name, command)
        for code in lbo_cluster_cases.build_cases():
            folder = os.path.join(root, build_name, "cluster", code.name)
            lbo_cluster_cases.write_case(folder, code, build, command)
            summary.append(dict(name=lbo_tables.repo_relative(folder), n=code.n, m=code.m,
                                rank=None, sched_len=code.schedule_length(build)))
    for s in summary:
        rank = "" if s["rank"] is None else f" rank {s['rank']}"
        print(f"{s['name']}: N {s['n']} M {s['m']}{rank} L {s['sched_len']}")


# COMMAND LINE

def parse():
    parser = argparse.ArgumentParser(
        description="Generate and check the test codes and compile their bank tables.")
    target = parser.add_mutually_exclusive_group(required=True)
    target.add_argument("--out", help="root of the case folders, or the folder of one extra case")
    target.add_argument("--soft-out", help="root of the soft samples of the listed cases")
    target.add_argument("--test-out", help="root of the large-matrix and cluster test folders")
    parser.add_argument("--case", help="start the extra case from a listed case, such as small/qc32")
    parser.add_argument("--kind", choices=["qc", "hgp", "surface"], help="code family of an extra case")
    parser.add_argument("--circulant", type=int, help="qc: circulant size l")
    parser.add_argument("--weights", type=int, nargs=2, metavar=("A", "B"), help="qc: weights of a(x), b(x)")
    parser.add_argument("--classical", type=int, nargs=3, metavar=("ROWS", "COLUMNS", "COLW"),
                        help="hgp: shape and column weight of the two classical codes")
    parser.add_argument("--distance", type=int, help="surface: repetition code length")
    parser.add_argument("--build", choices=sorted(lbo_tables.BUILDS), help="build of an extra case")
    parser.add_argument("--code-seed", type=int)
    parser.add_argument("--prior-seed", type=int)
    parser.add_argument("--p", type=float, help="one error probability for every column")
    parser.add_argument("--p-range", type=float, nargs=2, metavar=("LOW", "HIGH"))
    parser.add_argument("--erasure-seed", type=int, help="seed of the erasure samples")
    parser.add_argument("--soft-seed", type=int, help="write soft readout samples with this seed")
    parser.add_argument("--soft-p", type=float, help="error probability of the soft samples")
    parser.add_argument("--soft-sigma", type=float, help="readout noise of the soft samples")
    parser.add_argument("--layers", type=int, help="reorder the checks into this many layers")
    parser.add_argument("--alpha", type=int)
    parser.add_argument("--iters", type=int)
    parser.add_argument("--lambda", dest="lam", type=int)
    return parser.parse_args()


def extra_spec(args):
    spec, build = {}, args.build
    if args.case:
        if args.case not in CASES:
            raise CodeError(f"unknown case {args.case}, listed are {', '.join(CASES)}")
        spec = dict(CASES[args.case])
        build = build or args.case.split("/")[0]
    elif not args.kind:
        raise CodeError("an extra case needs --case or --kind")
    if args.kind and args.kind != spec.get("kind"):
        spec = {"kind": args.kind}
    for key in ("circulant", "distance", "alpha", "iters", "lam", "layers"):
        if getattr(args, key) is not None:
            spec[key] = getattr(args, key)
    if args.weights:
        spec["weights"] = tuple(args.weights)
    if args.classical:
        spec["classical"] = tuple(args.classical)
    if args.code_seed is not None:
        spec["code_seed"] = args.code_seed
    if args.erasure_seed is not None:
        spec["erasure_seed"] = args.erasure_seed
    for key in ("soft_seed", "soft_p", "soft_sigma"):
        if getattr(args, key) is not None:
            spec[key] = getattr(args, key)
    if ("soft_p" in spec or "soft_sigma" in spec) and "soft_seed" not in spec:
        raise CodeError("soft samples need --soft-seed")
    if not 0.0 < spec.get("soft_p", SOFT_P) < 1.0 or not spec.get("soft_sigma", SOFT_SIGMA) > 0:
        raise CodeError("the soft samples need p strictly between 0 and 1 and a positive sigma")
    spec.setdefault("code_seed", 1)
    if args.p is not None:
        spec["p"] = args.p
    elif args.p_range or args.prior_seed is not None:
        spec.pop("p", None)
        if args.p_range:
            spec["p_range"] = tuple(args.p_range)
    if args.prior_seed is not None:
        spec["prior_seed"] = args.prior_seed
    spec.setdefault("prior_seed", 1)
    if "p" in spec and not 0.0 < spec["p"] < 1.0:
        raise CodeError("p must lie strictly between 0 and 1")
    if not build:
        raise CodeError("an extra case needs --build")
    needed = {"qc": ("circulant", "weights"), "hgp": ("classical",), "surface": ("distance",)}
    for key in needed[spec["kind"]]:
        if key not in spec:
            raise CodeError(f"a {spec['kind']} case needs --{key}")
    return spec, build


def main():
    args = parse()
    words = sys.argv[1:]
    for i in range(1, len(words)):
        if words[i - 1] in ("--out", "--soft-out", "--test-out"):
            words[i] = lbo_tables.repo_relative(words[i])
    command = " ".join(["python3 dv/gen/lbo_codegen.py"] + words)
    single = any(getattr(args, key) is not None for key in (
        "case", "kind", "circulant", "weights", "classical", "distance", "build", "code_seed",
        "prior_seed", "erasure_seed", "soft_seed", "soft_p", "soft_sigma", "p", "p_range",
        "alpha", "iters", "lam", "layers"))
    try:
        if args.soft_out:
            if single:
                raise CodeError("--soft-out takes no case options")
            summary = write_soft_sets(args.soft_out, command)
        elif args.test_out:
            if single:
                raise CodeError("--test-out takes no case options")
            write_test_folders(args.test_out, command)
            return
        elif single:
            spec, build = extra_spec(args)
            summary = [write_case(args.out, args.out, spec, build, command)]
        else:
            summary = []
            for name, spec in CASES.items():
                build = name.split("/")[0]
                summary.append(write_case(os.path.join(args.out, name), name, spec, build, command,
                                          with_soft=False))
    except (CodeError, lbo_tables.TableError, lbo_cluster_cases.CaseError) as error:
        sys.exit(f"lbo_codegen: {error}")
    report(summary)


if __name__ == "__main__":
    main()
