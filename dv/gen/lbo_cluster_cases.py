#!/usr/bin/env python3
import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import lbo_tables  # noqa: E402

# Every case has alpha 0, so BP sends only zero messages and the posteriors are the priors.
# The sorted order, the region and the clusters then follow from the priors alone, and a
# nonzero syndrome with positive priors never converges.
ALPHA = 0
ITERS = 2
PAIRS = [(a, b) for a in range(16) for b in range(a + 1, 16)]
W2_GROUPS = 15
CLUSTER_MAX = 8


class CaseError(Exception):
    pass


# CODE BUILDER

class Code:
    def __init__(self, name, text, lam):
        self.name = name
        self.text = text
        self.lam = lam
        self.checks_of = []
        self.priors = []
        self.m = 0
        self.erase_llr = 0
        self.syndromes = []

    def column(self, checks, prior):
        self.checks_of.append(sorted(checks))
        self.priors.append(prior)
        self.m = max([self.m] + [i + 1 for i in checks])
        return len(self.checks_of) - 1

    def syndrome(self, name, checks, erased=()):
        self.syndromes.append((name, sorted(set(checks)), sorted(set(erased))))

    @property
    def n(self):
        return len(self.checks_of)

    def mask(self, column):
        value = 0
        for i in self.checks_of[column]:
            value |= 1 << i
        return value

    def schedule_length(self, build):
        # The L of release 1.4, whose banks held columns 2p and 2p + 1, unless the build's
        # pairing needs more.
        lane = max(sum(1 for c in self.checks_of if i in c) for i in range(self.m))
        weights = [len(c) for c in self.checks_of] + [0]
        pair = max(weights[2 * p] + weights[2 * p + 1] for p in range(self.n // 2 + 1)
                   if 2 * p + 1 < len(weights))
        edges = [(i, j) for j, checks in enumerate(self.checks_of) for i in checks]
        return max(1, lane, pair, *lbo_tables.edge_degrees(edges, build.m_max))


# REFERENCE DECODE
# Follows the specification's sections Reliability sort, Elimination and OSD-0, Candidate
# sweep and Cluster-local OSD for a job whose posteriors equal its priors.

def sort_bin(value):
    return max(-32, min(31, value // 4)) + 32


def decode(code, syndrome, erased=()):
    n = code.n
    prior = [code.erase_llr if j in erased else code.priors[j] for j in range(n)]
    perm = sorted(range(n), key=lambda j: (sort_bin(prior[j]), j))

    # Elimination in sorted order, with the expansion of every non-pivot
    basis = {}  # leading row -> (vector, pivot columns as a mask)
    pivots = []
    nonpivots = []
    expansion = {}
    kstar = 0 if syndrome == 0 else None
    for k, c in enumerate(perm):
        vector = code.mask(c)
        combo = 0
        while vector:
            lead = vector.bit_length() - 1
            if lead not in basis:
                break
            vector ^= basis[lead][0]
            combo ^= basis[lead][1]
        if vector:
            basis[vector.bit_length() - 1] = (vector, combo | 1 << c)
            pivots.append(c)
        else:
            nonpivots.append(c)
            expansion[c] = combo
        if kstar is None:
            rest = syndrome
            while rest and (rest.bit_length() - 1) in basis:
                rest ^= basis[rest.bit_length() - 1][0]
            if rest == 0:
                kstar = k + 1
    if kstar is None:
        return dict(consistent=False)

    # OSD-0
    rest = syndrome
    e0 = 0
    while rest:
        lead = rest.bit_length() - 1
        rest ^= basis[lead][0]
        e0 ^= basis[lead][1]

    def cost(e):
        return sum(prior[j] for j in range(n) if e >> j & 1)

    def flip(flips):
        e = e0
        for u in flips:
            e ^= 1 << u | expansion[u]
        return e

    # Clusters of the region in sorted order, with the cap on live ids
    cluster_of = {}
    checks_of_id = {}
    merged = False
    capped = False
    for k in range(kstar):
        c = perm[k]
        touched = sorted(t for t, checks in checks_of_id.items() if checks & code.mask(c))
        if not touched:
            free = [t for t in range(CLUSTER_MAX) if t not in checks_of_id]
            if free:
                target = free[0]
                checks_of_id[target] = 0
            else:
                target = max(checks_of_id)
                capped = True
        else:
            target = touched[0]
            for t in touched[1:]:
                merged = True
                checks_of_id[target] |= checks_of_id.pop(t)
                for column, label in cluster_of.items():
                    if label == t:
                        cluster_of[column] = target
        cluster_of[c] = target
        checks_of_id[target] |= code.mask(c)
    region = set(perm[:kstar])
    region_nonpivots = [u for u in nonpivots if u in region]

    # Sweep with the OSD-CS best and the cluster bests after every merge
    big_k = len(nonpivots)
    lam = min(code.lam, big_k)
    groups = []
    for x in range((big_k + 7) // 8):
        groups.append([(nonpivots[a],) if a < big_k else None for a in range(8 * x, 8 * x + 8)])
    for y in range(W2_GROUPS):
        groups.append([(nonpivots[a], nonpivots[b]) if b < lam else None
                       for a, b in PAIRS[8 * y:8 * y + 8]])
    cost0 = cost(e0)
    best = (cost0, ())
    cluster_best = {t: (0, ()) for t in set(cluster_of.values())}
    improved = []
    results = []
    scored = 1
    for x, group in enumerate(groups):
        entries = [flips for flips in group if flips is not None]
        scored += len(entries)
        scores = [(cost(flip(flips)), flips) for flips in entries]
        if scores:
            low = min(score for score, _ in scores)
            if low < best[0]:
                best = next(entry for entry in scores if entry[0] == low)
        for t in cluster_best:
            own = [(score - cost0, flips) for score, flips in scores
                   if all(u in region_nonpivots and cluster_of[u] == t for u in flips)]
            if own:
                low = min(change for change, _ in own)
                if low < cluster_best[t][0]:
                    cluster_best[t] = next(entry for entry in own if entry[0] == low)
                    improved.append((x, t))
        combined = cost0 + sum(change for change, _ in cluster_best.values())
        if combined < best[0]:
            flips = [u for _, chosen in sorted(cluster_best.items()) for u in chosen[1]]
            results.append((1, flip(flips), combined, scored))
        else:
            results.append((0, flip(best[1]), best[0], scored))
    improved_count = sum(1 for change, _ in cluster_best.values() if change < 0)
    comb_weight = sum(len(chosen) for _, chosen in cluster_best.values())
    return dict(consistent=True, kstar=kstar, region_nonpivots=len(region_nonpivots),
                improved_count=improved_count, comb_weight=comb_weight,
                big_k=big_k, clusters=len(set(cluster_of[c] for c in region)), merged=merged,
                capped=capped, e0=e0, cost0=cost0, results=results, improved=improved,
                groups=len(groups))


# CASES
# Columns are added in their sorted order. A prior of 11 and one of 8 share a sort bin, so
# a column of prior 8 after one of 11 on the same checks is a cheaper non-pivot.

def triangle(code, first, prior=10):
    # Pivots {x, y} and {y, z}, and the non-pivot {x, z} that replaces both
    x, y, z = first, first + 1, first + 2
    code.column([x, y], prior)
    code.column([y, z], prior)
    code.column([x, z], prior)
    return [x, z]


def chain(code, first, prior=10):
    # Pivots along checks first .. first + 4, with two shortcuts that only help together
    checks = list(range(first, first + 5))
    code.column(checks[0:2], prior)
    code.column(checks[1:3], prior)
    code.column([checks[0], checks[2]], prior)
    code.column(checks[2:4], prior)
    code.column(checks[3:5], prior)
    code.column([checks[2], checks[4]], prior)
    return [checks[0], checks[4]]


def copies(code, check, priors):
    for prior in priors:
        code.column([check], prior)
    return [check]


def build_cases():
    cases = []

    code = Code("cl_two", "two chains that each need both of their flips, then a tail", 16)
    s = chain(code, 0) + chain(code, 5) + copies(code, 10, [10])
    code.syndrome("two_chains", s)
    code.syndrome("one_chain", chain_checks(0) + [10])
    cases.append(code)

    code = Code("cl_two_single", "two triangles and a tail, no weight-2 candidates", 1)
    s = triangle(code, 0) + triangle(code, 3) + copies(code, 6, [10])
    code.syndrome("two_triangles", s)
    cases.append(code)

    code = Code("cl_sixteen", "eight clusters whose best flips two cheaper copies each", 16)
    s = []
    for t in range(8):
        code.column([3 * t, 3 * t + 2], 11)
        code.column([3 * t, 3 * t + 2], 8)
        code.column([3 * t + 1, 3 * t + 2], 11)
        code.column([3 * t + 1, 3 * t + 2], 8)
        s += [3 * t, 3 * t + 1]
    s += copies(code, 24, [11])
    code.syndrome("sixteen_flips", s)
    cases.append(code)

    code = Code("cl_many", "ten triangles and a tail, more components than ids", 16)
    s = []
    for t in range(10):
        s += triangle(code, 3 * t)
    s += copies(code, 30, [10])
    code.syndrome("eleven_components", s)
    code.syndrome("last_three", [24, 26, 27, 29, 30])
    cases.append(code)

    code = Code("cl_reuse", "eight singletons merged into one cluster before a new component", 2)
    for i in range(8):
        code.column([i], 10)
    code.column([0, 1, 2, 3, 4, 5], 10)
    code.column([5, 6, 7], 10)
    code.column([8, 9], 11)
    code.column([8, 9], 8)
    code.column([10], 10)
    code.syndrome("freed_ids", [0, 1, 2, 3, 4, 5, 8, 9, 10])
    cases.append(code)

    code = Code("cl_free_next", "an id freed by a merge is taken by the next column", 0)
    for i in range(7):
        code.column([i], 10)
    code.column([7], 11)
    code.column([0, 1], 10)
    code.column([8], 11)
    code.column([8], 8)
    code.column([7], 8)
    code.column([9], 10)
    code.syndrome("freed_then_taken", [7, 8, 9])
    cases.append(code)

    code = Code("cl_merge", "two triangles joined by a later region column, a third apart", 1)
    s = triangle(code, 0) + triangle(code, 3)
    code.column([2, 3], 10)
    s += triangle(code, 6) + copies(code, 9, [10])
    code.syndrome("joined", s)
    code.syndrome("joined_bridge", [0, 5] + s[4:])
    cases.append(code)

    code = Code("cl_past_kstar", "columns after k* join the first two clusters", 1)
    code.column([0, 1], 11)
    code.column([0, 1], 8)
    code.column([2, 3], 11)
    code.column([2, 3], 8)
    code.column([4, 5], 8)
    code.column([1, 2], 8)
    code.column([3, 4], 8)
    code.syndrome("six_checks", range(6))
    cases.append(code)

    code = Code("cl_split", "three triangles, a tail and a cheaper copy of the tail", 16)
    s = triangle(code, 0) + triangle(code, 3) + triangle(code, 6) + copies(code, 9, [11, 8])
    code.syndrome("three_and_copy", s)
    code.syndrome("two_and_copy", [0, 2, 3, 5, 9])
    cases.append(code)

    code = Code("cl_vs_cs", "a flip past the region beats the cluster's flip", 16)
    code.column([0, 1], 11)
    code.column([0, 1], 8)
    code.column([2, 3], 11)
    code.column([2, 3], 8)
    code.syndrome("past_region", range(4))
    cases.append(code)

    code = Code("cl_tie_cs", "the combination ties with a weight-1 flip past the region", 2)
    copies(code, 0, [11, 8])
    copies(code, 1, [11, 8])
    code.column([2], 11)
    code.column([3], 11)
    code.column([2, 3], 16)
    code.syndrome("tie_with_cs", range(4))
    cases.append(code)

    code = Code("cl_tie_groups", "equal flips of one cluster in two weight-1 groups", 0)
    copies(code, 0, [11, 8])
    copies(code, 1, [10] * 8)
    copies(code, 0, [8])
    copies(code, 2, [11, 8])
    copies(code, 3, [10])
    code.syndrome("tie_across_groups", range(4))
    cases.append(code)

    code = Code("cl_tie_cluster", "two equal flips in one cluster", 0)
    copies(code, 0, [11, 8, 8])
    copies(code, 1, [11, 8])
    copies(code, 2, [10])
    code.syndrome("tie_in_cluster", range(3))
    cases.append(code)

    code = Code("cl_cutoff", "clusters improved by different weight-1 groups", 16)
    s = triangle(code, 0)
    copies(code, 3, [10] * 8)
    s += triangle(code, 4) + copies(code, 7, [10])
    code.syndrome("staggered", s + [3])
    cases.append(code)

    code = Code("cl_erase", "a tail first in index order, moved last by the erasure map", 1)
    code.erase_llr = 100
    code.column([9], 20)
    s = triangle(code, 0, 20) + triangle(code, 3, 20) + [9]
    code.syndrome("tail_first", s)
    code.syndrome("tail_erased", s, [0])
    code.syndrome("pivot_erased", s, [0, 2])
    cases.append(code)

    code = Code("cl_edges", "a negative prior, a redundant check and one region non-pivot", 16)
    code.column([0, 1], -12)
    code.column([0, 1], 10)
    code.column([1, 2], 10)
    code.column([2, 3], 10)
    code.column([0, 3], 10)
    code.column([4], 10)
    code.column([4], 10)
    code.column([0, 2], 20)
    code.syndrome("zero", [])
    code.syndrome("one_np", [0, 2])
    code.syndrome("inconsistent", [0])
    code.syndrome("all_region", [1, 2, 4])
    cases.append(code)
    return cases


def chain_checks(first):
    return [first, first + 4]


# OUTPUT

def hex_of(value, bits):
    return f"{value:0{(bits + 3) // 4}x}"


def write_case(folder, code, build, command):
    header = f"# generated by dv/gen/lbo_cluster_cases.py, command: {command}\n"
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "params.txt"), "w") as handle:
        handle.write(header)
        handle.write(f"# {code.text}\n")
        handle.write("# N M L ALPHA ITERS LAMBDA\n")
        handle.write(f"{code.n} {code.m} {code.schedule_length(build)} {ALPHA} {ITERS} "
                     f"{code.lam}\n")
    with open(os.path.join(folder, "h.txt"), "w") as handle:
        handle.write(header)
        for i in range(code.m):
            handle.write("".join("1" if i in c else "0" for c in code.checks_of) + "\n")
    with open(os.path.join(folder, "priors.txt"), "w") as handle:
        handle.write(header)
        for prior in code.priors:
            handle.write(f"{prior}\n")
    lbo_tables.write_tables(folder, build, command)

    # The expected outcome of each syndrome after a complete sweep and after every merge
    with open(os.path.join(folder, "syndromes.txt"), "w") as handle:
        handle.write(header)
        handle.write("# NAME SYNDROME CONSISTENT KSTAR KSTAR_NONPIVOTS CLUSTERS MERGED CAPPED "
                     "GROUPS COST0 MAP ERASE_LLR\n")
        handle.write("# then per merge: MERGE COMBINATION COST SCORED CORRECTION\n")
        for name, checks, erased in code.syndromes:
            syndrome = sum(1 << i for i in checks)
            erase_map = hex_of(sum(1 << j for j in erased), 512)
            hard = 0
            for j in range(code.n):
                if (code.erase_llr if j in erased else code.priors[j]) < 0:
                    hard ^= code.mask(j)
            if hard == syndrome:
                raise CaseError(f"{code.name} {name}: BP converges on the priors")
            result = decode(code, syndrome, erased)
            if not result["consistent"]:
                handle.write(f"{name} {hex_of(syndrome, 256)} 0 0 0 0 0 0 0 0 {erase_map} "
                             f"{code.erase_llr} 0 0\n")
                continue
            handle.write(f"{name} {hex_of(syndrome, 256)} 1 {result['kstar']} "
                         f"{result['region_nonpivots']} {result['clusters']} "
                         f"{int(result['merged'])} {int(result['capped'])} {result['groups']} "
                         f"{result['cost0']} {erase_map} {code.erase_llr} "
                         f"{result['improved_count']} {result['comb_weight']}\n")
            for x, (combined, e, cost, scored) in enumerate(result["results"]):
                handle.write(f"merge {x} {combined} {cost} {scored} {hex_of(e, 512)}\n")
    return code


def main():
    parser = argparse.ArgumentParser(description="Write the hand-built cluster-local OSD cases.")
    parser.add_argument("--out", required=True, help="folder that receives one folder per case")
    parser.add_argument("--build", required=True, choices=sorted(lbo_tables.BUILDS))
    parser.add_argument("--show", action="store_true", help="print the expected outcomes")
    args = parser.parse_args()
    command = f"python3 dv/gen/lbo_cluster_cases.py --out {args.out} --build {args.build}"
    try:
        build = lbo_tables.build_from_name(args.build)
        for code in build_cases():
            write_case(os.path.join(args.out, code.name), code, build, command)
            if args.show:
                for name, checks, erased in code.syndromes:
                    result = decode(code, sum(1 << i for i in checks), erased)
                    print(code.name, name, {k: v for k, v in result.items() if k != "results"})
                    if result["consistent"]:
                        for x, entry in enumerate(result["results"]):
                            print("  merge", x, entry[0], entry[2], entry[3], hex(entry[1]))
    except (lbo_tables.TableError, CaseError, OSError) as error:
        sys.exit(f"lbo_cluster_cases: {error}")


if __name__ == "__main__":
    main()
