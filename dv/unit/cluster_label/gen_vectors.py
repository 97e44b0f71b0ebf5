#!/usr/bin/env python3
"""Write cluster-labelling test vectors for tb_lbo_cluster_label.

The expected region, pivots and cluster ids come from a plain set-based
reading of the specification's region and cluster rules.
"""

import argparse
import random

CLUSTER_MAX = 8


def reduce(basis, value):
    while value:
        top = value.bit_length() - 1
        if top not in basis:
            return value
        value ^= basis[top]
    return 0


def region(cols, syn):
    """Return the pivot flags and k*, or None for k* when s is out of the span."""
    basis = {}
    pivots = []
    kstar = 0 if syn == 0 else None
    for k, col in enumerate(cols):
        rest = reduce(basis, col)
        pivots.append(rest != 0)
        if rest:
            basis[rest.bit_length() - 1] = rest
        if kstar is None and reduce(basis, syn) == 0:
            kstar = k + 1
    return pivots, kstar


def checks_of(col):
    return {row for row in range(col.bit_length()) if (col >> row) & 1}


def clusters(cols, kstar):
    """Cluster id of each region column after column k* - 1."""
    live = {}
    for k in range(kstar):
        touched = checks_of(cols[k])
        ids = sorted(cid for cid, group in live.items() if group["checks"] & touched)
        if ids:
            target = ids[0]
            for other in ids[1:]:
                live[target]["checks"] |= live[other]["checks"]
                live[target]["cols"] += live[other]["cols"]
                del live[other]
        else:
            free = [cid for cid in range(CLUSTER_MAX) if cid not in live]
            target = free[0] if free else CLUSTER_MAX - 1
            live.setdefault(target, {"checks": set(), "cols": []})
        live[target]["checks"] |= touched
        live[target]["cols"].append(k)
    owner = {}
    for cid, group in live.items():
        for k in group["cols"]:
            owner[k] = cid
    return owner


def column(rows):
    value = 0
    for row in rows:
        value |= 1 << row
    return value


def sparse_case(rng, n, m, weight_max, density=None):
    cols = []
    for _ in range(n):
        if density is not None:
            cols.append(column(r for r in range(m) if rng.random() < density))
        else:
            weight = rng.randint(0, min(weight_max, m))
            cols.append(column(rng.sample(range(m), weight)))
    return cols


def syndrome_from(rng, cols, m, kind):
    if kind == "zero":
        return 0
    if kind == "random":
        return rng.getrandbits(m)
    if kind == "last":
        return cols[-1] if cols else 0
    picks = [c for c in cols if rng.random() < kind]
    value = 0
    for c in picks:
        value ^= c
    return value


def blocks_case(rng, n, m, width):
    """Disjoint blocks of checks, each with a few columns, shuffled in order."""
    cols = []
    base = 0
    while base + width <= m and len(cols) < n:
        rows = list(range(base, base + width))
        for _ in range(rng.randint(1, 3)):
            cols.append(column(rng.sample(rows, rng.randint(1, width))))
        base += width
    rng.shuffle(cols)
    while len(cols) < n:
        cols.append(column(rng.sample(range(m), rng.randint(1, min(2, m)))))
    return cols[:n]


def review_u2(m):
    cols = [column(r) for r in ([0, 1], [0, 1], [2, 3], [2, 3], [4, 5], [1, 2])]
    return cols, column(range(6))


def review_u3(m):
    # c0..c7 on checks 2i and 2i+1, c8 joins 0..5, c9 joins 0, 6 and 7,
    # c10 and its copy c11 on two fresh checks, c12 a fresh pivot.
    cols = [column([2 * i, 2 * i + 1]) for i in range(8)]
    cols.append(column([0, 2, 4, 6, 8, 10]))
    cols.append(column([1, 12, 14]))
    cols.append(column([16, 17]))
    cols.append(column([16, 17]))
    cols.append(column([18]))
    syn = column([0, 1, 16, 17, 18])
    return cols, syn


def many_components(m, count):
    """count single-check components with copies, a merge of clusters 0 and 7, freed ids reused."""
    cols = [column([i]) for i in range(count)]
    cols += [column([1]), column([5]), column([count - 1])]
    cols.append(column([count]))
    cols.append(column([0, count - 1]))
    cols += [column([count + 1]), column([count + 1]), column([count + 2])]
    return cols, column(range(count + 3))


def zero_columns(m):
    cols = [0, column([0]), 0, column([1, 2]), 0, column([0, 1]), column([3])]
    return cols, column([0, 3])


def build_cases(rng, n_osd, m_max, count):
    cases = []
    cases.append(("review U2", *review_u2(m_max)))
    if m_max >= 20:
        cases.append(("review U3", *review_u3(m_max)))
    for components in sorted({8, 9, min(m_max - 3, 14), min(m_max - 3, 40)}):
        if components + 3 <= m_max:
            cases.append(("{} single-check components".format(components),
                          *many_components(m_max, components)))
    cases.append(("zero columns", *zero_columns(m_max)))
    cols = sparse_case(rng, n_osd, m_max, 3)
    cases.append(("zero syndrome", cols, 0))
    cases.append(("k* at N", *last_needed(rng, n_osd, m_max)))
    index = 0
    while len(cases) < count:
        full = index % 3 == 0
        m = m_max if full else rng.randint(1, m_max)
        n = n_osd if full else rng.randint(1, n_osd)
        style = index % 5
        if style == 0:
            cols = sparse_case(rng, n, m, 2)
            name = "weight 0 to 2"
        elif style == 1:
            cols = sparse_case(rng, n, m, 3)
            name = "weight 0 to 3"
        elif style == 2:
            cols = blocks_case(rng, n, m, rng.randint(1, 4))
            name = "blocks"
        elif style == 3:
            cols = sparse_case(rng, n, m, 6, density=rng.uniform(0.01, 0.3))
            name = "dense"
        else:
            cols = sparse_case(rng, n, m, 1)
            name = "weight 0 to 1"
        kind = [0.1, 0.3, 0.5, "random", "last"][(index // 5) % 5]
        syn = syndrome_from(rng, cols, m, kind)
        cases.append(("{} {}x{} {}".format(name, m, n, kind), cols, syn))
        index += 1
    return cases


def last_needed(rng, n, m):
    """Only the last column reaches the top check, so k* = N."""
    cols = sparse_case(rng, n - 1, m - 1, 3)
    cols.append(column([m - 1]) | cols[rng.randrange(n - 1)])
    syn = cols[-1]
    for col in cols[:-1]:
        if rng.random() < 0.2:
            syn ^= col
    return cols, syn


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--n-osd", type=int, default=64)
    parser.add_argument("--m-max", type=int, default=32)
    parser.add_argument("--cases", type=int, default=80)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="cases/small.txt")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    lines = ["// Generated by gen_vectors.py --n-osd {} --m-max {} --cases {} --seed {}."
             " Do not edit.".format(args.n_osd, args.m_max, args.cases, args.seed)]
    for number, (name, cols, syn) in enumerate(build_cases(rng, args.n_osd, args.m_max,
                                                           args.cases)):
        n = len(cols)
        m = max([c.bit_length() for c in cols] + [syn.bit_length(), 1])
        pivots, kstar = region(cols, syn)
        reach = n if kstar is None else kstar
        flags = {}
        if number % 3 == 1 and n:
            for _ in range(rng.randint(1, 3)):
                flags[rng.randrange(n)] = rng.choice(["ce", "ue", "both"])
        owner = clusters(cols, kstar) if kstar is not None else {}
        nonpivots = [owner[k] for k in range(reach) if kstar is not None and not pivots[k]]
        first_ce = min([k for k, f in flags.items() if k < reach and f != "ue"], default=-1)
        first_ue = min([k for k, f in flags.items() if k < reach and f != "ce"], default=-1)
        lines.append("// {}: {}".format(number, name))
        lines.append("case {} {} {}".format(number, n, m))
        lines.append("syn {:x}".format(syn))
        for k, col in enumerate(cols):
            lines.append("col {} {:x} {}".format(k, col, int(pivots[k])))
        for k in sorted(flags):
            lines.append("flag {} {}".format(k, flags[k]))
        lines.append("expect {} {} {} {}".format(-1 if kstar is None else kstar, len(nonpivots),
                                                 first_ce, first_ue))
        for a, cid in enumerate(nonpivots):
            lines.append("np {} {}".format(a, cid))
        lines.append("end")
    lines.append("done")
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
