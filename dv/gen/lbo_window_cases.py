#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import lbo_codegen  # noqa: E402
import lbo_tables  # noqa: E402

try:
    import stim
except ImportError:
    sys.exit("lbo_window_cases: the stim package is required (make python-env)")

SHOTS = 20000
CHECKED = 500
KINDS = ("first", "steady", "last")

# WINDOW CODES
# code names a case of lbo_codegen.py or the distance-3 surface code. W rounds are decoded,
# the first C are committed, and a shot holds WINDOWS windows, so R = (WINDOWS - 1) C + W - 1
# rounds and the final readout.
WINDOWS = {
    "full/win_qc32": dict(code="small/qc32", rounds=4, commit=2, windows=5, p=0.007, seed=261),
    "full/win_qc64": dict(code="layout/qc64", rounds=4, commit=2, windows=5, p=0.006, seed=262),
    "full/win_hgp": dict(code="layout/hgp", rounds=4, commit=2, windows=5, p=0.004, seed=263),
    "layout/win_surface3": dict(code="surface3", rounds=4, commit=2, windows=5, p=0.005,
                                seed=264),
    "small/win_tiny": dict(code="small/tiny", rounds=2, commit=1, windows=6, p=0.006, seed=265),
}


class WindowError(Exception):
    pass


def code_matrices(name):
    if name == "surface3":
        spec = dict(kind="surface", distance=3)
    else:
        spec = lbo_codegen.CASES[name]
    hx, hz, text = lbo_codegen.make_code(spec)
    return hx, hz, text


def logicals(h, other):
    # A basis of ker(other) beyond the row space of h. Each is a product of data readouts that
    # the checks of the other sector leave deterministic and the checks of h do not fix.
    kernel = np.asarray(lbo_codegen.GF2(other).null_space(), dtype=np.uint8)
    basis = [row for row in h]
    rank = lbo_codegen.rank_gf2(np.array(basis))
    chosen = []
    for vector in kernel:
        trial = lbo_codegen.rank_gf2(np.array(basis + [vector]))
        if trial > rank:
            basis.append(vector)
            chosen.append(vector)
            rank = trial
    return np.array(chosen, dtype=np.uint8)


# MEMORY CIRCUIT

def memory_circuit(h, logical, rounds, p):
    m, n = h.shape
    edges = [(c, d) for c in range(m) for d in range(n) if h[c, d]]
    depth = int(max(h.sum(axis=0).max(), h.sum(axis=1).max()))
    colour = lbo_tables.colour_edges(edges, m, n, depth)
    layers = [[edge for edge, k in zip(edges, colour) if k == layer] for layer in range(depth)]
    data = list(range(n))
    ancillas = [n + c for c in range(m)]

    circuit = stim.Circuit()
    circuit.append("R", data + ancillas)
    for t in range(rounds):
        # Data qubits idle while the ancillas of the round before are measured and reset
        if t:
            circuit.append("DEPOLARIZE1", data, p)

        for layer in layers:
            pairs = [q for c, d in layer for q in (d, n + c)]
            circuit.append("CX", pairs)
            circuit.append("DEPOLARIZE2", pairs, p)

        circuit.append("X_ERROR", ancillas, p)
        circuit.append("MR", ancillas)
        for c in range(m):
            targets = [stim.target_rec(c - m)]
            if t:
                targets.append(stim.target_rec(c - 2 * m))
            circuit.append("DETECTOR", targets, [c, t])

    # Final readout
    circuit.append("DEPOLARIZE1", data, p)
    circuit.append("X_ERROR", data, p)
    circuit.append("M", data)
    for c in range(m):
        targets = [stim.target_rec(d - n) for d in range(n) if h[c, d]]
        targets.append(stim.target_rec(c - n - m))
        circuit.append("DETECTOR", targets, [c, rounds])
    for k, row in enumerate(logical):
        circuit.append("OBSERVABLE_INCLUDE", [stim.target_rec(d - n) for d in np.flatnonzero(row)],
                       k)
    return circuit


def combine(p, q):
    return p + q - 2 * p * q


def dem_faults(circuit):
    # Mechanisms with the same detectors and observables are merged as independent flips.
    merged = {}
    for instruction in circuit.detector_error_model().flattened():
        if instruction.type != "error":
            continue
        targets = instruction.targets_copy()
        detectors = tuple(sorted(t.val for t in targets if t.is_relative_detector_id()))
        observables = 0
        for t in targets:
            if t.is_logical_observable_id():
                observables ^= 1 << t.val
        if not detectors:
            raise WindowError(f"a fault flips observables {observables:b} and no detector")
        key = (detectors, observables)
        merged[key] = combine(merged.get(key, 0.0), instruction.args_copy()[0])
    return [(detectors, observables, p) for (detectors, observables), p in merged.items()]


# WINDOWS

def cut_window(faults, m, start, rounds, commit, last):
    # Columns are the faults whose first round lies in the window. A committed fault must lie
    # inside it whole, because the carry holds only what the window sees. Faults past the
    # commit rounds are cut at the window's end and merged where their cut columns agree, and
    # their observables are left out, because no window commits them.
    low, high = start * m, (start + rounds) * m
    committed, later, key_of = {}, {}, {}
    for index, (detectors, observables, p) in enumerate(faults):
        first = detectors[0] // m
        if not start <= first < start + rounds:
            continue
        inside = tuple(d - low for d in detectors if d < high)
        if last or first < start + commit:
            if len(inside) != len(detectors):
                raise WindowError(f"a committed fault of round {first} reaches past the window")
            key = (True, inside, observables)
            committed[key] = combine(committed.get(key, 0.0), p)
        else:
            key = (False, inside, 0)
            later[key] = combine(later.get(key, 0.0), p)
        key_of[index] = key

    columns = sorted(committed.items(), key=lambda item: (item[0][1][0] // m, item[0]))
    columns += sorted(later.items(), key=lambda item: (item[0][1][0] // m, item[0]))
    h = np.zeros((rounds * m, len(columns)), dtype=np.uint8)
    for j, ((_, inside, _), _) in enumerate(columns):
        h[list(inside), j] = 1
    position = {key: j for j, (key, _) in enumerate(columns)}
    return dict(h=h, observables=[key[2] for key, _ in columns], p=[p for _, p in columns],
                nc=len(committed), column_of={index: position[key] for index, key in key_of.items()})


def same_window(a, b):
    return (a["nc"] == b["nc"] and np.array_equal(a["h"], b["h"])
            and a["observables"] == b["observables"]
            and np.allclose(a["p"], b["p"], rtol=1e-9, atol=0))


def make_windows(name, spec):
    hx, hz, text = code_matrices(spec["code"])
    m = hx.shape[0]
    logical = logicals(hx, hz)
    rounds, commit, count = spec["rounds"], spec["commit"], spec["windows"]
    if count < 3 or not 1 <= commit < rounds:
        raise WindowError(f"{name}: needs 3 or more windows and 1 <= C < W")
    total = (count - 1) * commit + rounds - 1
    circuit = memory_circuit(hx, logical, total, spec["p"])
    faults = dem_faults(circuit)

    cuts = []
    for t in range(count):
        cuts.append(cut_window(faults, m, t * commit, rounds, commit, t == count - 1))
    for t in range(2, count - 1):
        if not same_window(cuts[1], cuts[t]):
            raise WindowError(f"{name}: window {t} differs from window 1")
    return dict(code=text, m=m, k=len(logical), total=total, circuit=circuit, faults=faults,
                cuts=cuts, windows={"first": cuts[0], "steady": cuts[1], "last": cuts[-1]})


def check_limits(name, kind, window, build):
    limits = lbo_tables.build_from_name(build)
    h = window["h"]
    rows, columns = h.shape
    if columns > limits.n_max or rows > limits.m_max:
        raise WindowError(f"{name} {kind}: {columns} columns and {rows} rows exceed the {build} "
                          f"build's {limits.n_max} and {limits.m_max}")
    column_weight = int(h.sum(axis=0).max())
    row_weight = int(h.sum(axis=1).max())
    if column_weight > lbo_tables.COL_WEIGHT_MAX:
        raise WindowError(f"{name} {kind}: a column of weight {column_weight}")
    if row_weight > limits.row_weight_max:
        raise WindowError(f"{name} {kind}: a row of weight {row_weight} above L_MAX "
                          f"{limits.row_weight_max}")
    return row_weight, column_weight


# CASE OUTPUT

def folder_names(name):
    build, code = name.split("/")
    return build, [f"{code}_{kind}" for kind in KINDS]


def write_descriptor(path, header, name, spec, kind, window, m, k, total):
    _, siblings = folder_names(name)
    nc = window["nc"]
    with open(path, "w") as handle:
        handle.write(header)
        handle.write(f"# {kind} window of {spec['rounds']} rounds of {m} checks, the first "
                     f"{spec['commit']} committed, circuit noise p = {spec['p']}\n")
        handle.write("# KIND W C NC SH\n")
        handle.write(f"{kind} {spec['rounds']} {spec['commit']} {nc} {spec['commit'] * m}\n")
        handle.write("# FIRST STEADY LAST, folders of the three kinds beside this one\n")
        handle.write(" ".join(siblings) + "\n")
        handle.write("# ROUNDS WINDOWS CHECKS OBSERVABLES P, rounds and windows of a shot\n")
        handle.write(f"{total} {spec['windows']} {m} {k} {spec['p']}\n")
        handle.write(f"# observable matrix, {k} rows of N: bit j of row o is 1 when column j "
                     f"flips observable o\n# (0 from column NC up, which no window commits)\n")
        for o in range(k):
            handle.write("".join("1" if obs >> o & 1 else "0" for obs in window["observables"])
                         + "\n")
        handle.write("# fault probability of each column, eight a line\n")
        values = [f"{p:.6e}" for p in window["p"]]
        for start in range(0, len(values), 8):
            handle.write(" ".join(values[start:start + 8]) + "\n")
        handle.write("end\n")


def write_window_folder(folder, header, command, name, spec, kind, window, made, build):
    h = window["h"]
    rows, n = h.shape
    params = dict(lbo_codegen.DEFAULTS[build])
    sched_len, _ = lbo_codegen.schedule_length(h, build)
    priors = [lbo_codegen.llr(p) for p in window["p"]]
    rank = lbo_codegen.rank_gf2(h)

    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "params.txt"), "w") as handle:
        handle.write(header)
        handle.write(f"# {kind} window of the {spec['code']} memory circuit, {made['code']}\n")
        handle.write(f"# rank {rank}, row weight {int(h.sum(axis=1).max())}, column weight "
                     f"{int(h.sum(axis=0).max())}\n")
        handle.write("# N M L ALPHA ITERS LAMBDA\n")
        handle.write(f"{n} {rows} {sched_len} {params['alpha']} {params['iters']} "
                     f"{params['lam']}\n")
    lbo_codegen.write_matrix(os.path.join(folder, "h.txt"), header, h)
    with open(os.path.join(folder, "priors.txt"), "w") as handle:
        handle.write(header)
        handle.write("# prior = round(4 ln((1 - p) / p)), p of the column's faults in the "
                     "detector error model\n")
        for prior in priors:
            handle.write(f"{prior}\n")
    write_descriptor(os.path.join(folder, "window.txt"), header, name, spec, kind, window,
                     made["m"], made["k"], made["total"])
    lbo_tables.write_tables(folder, lbo_tables.build_from_name(build), command)
    return dict(n=n, m=rows, rank=rank, sched_len=sched_len)


def write_cases(root, command):
    header = f"# generated by dv/gen/lbo_window_cases.py, command: {command}\n"
    summary = []
    for name, spec in WINDOWS.items():
        build, folders = folder_names(name)
        made = make_windows(name, spec)
        for kind, folder in zip(KINDS, folders):
            window = made["windows"][kind]
            row_weight, column_weight = check_limits(name, kind, window, build)
            written = write_window_folder(os.path.join(root, build, folder), header, command, name,
                                          spec, kind, window, made, build)
            n = written["n"]
            summary.append(dict(folder=f"{build}/{folder}", n=n, m=written["m"],
                                nc=window["nc"],
                                sh=spec["commit"] * made["m"], rank=written["rank"],
                                sched_len=written["sched_len"], row=row_weight,
                                column=column_weight, k=made["k"], rounds=made["total"],
                                faults=len(made["faults"])))
    return summary


# SHOTS

def sample(faults, detectors, observables, shots, seed):
    # Each fault fires on its own with its probability, drawn with NumPy so that the shots are
    # the same on every machine. The faults of the first chunk are kept for the chain check.
    rng = np.random.default_rng(seed)
    probabilities = np.array([p for _, _, p in faults])
    syndrome = np.zeros((detectors, shots), dtype=bool)
    flips = np.zeros((observables, shots), dtype=bool)
    chunk, kept = 2000, None
    for first in range(0, shots, chunk):
        size = min(chunk, shots - first)
        fired = rng.random((size, len(faults))) < probabilities
        if kept is None:
            kept = fired
        for j in np.flatnonzero(fired.any(axis=0)):
            column = fired[:, j]
            dets, obs, _ = faults[j]
            syndrome[list(dets), first:first + size] ^= column
            for o in range(observables):
                if obs >> o & 1:
                    flips[o, first:first + size] ^= column
    return syndrome, flips, kept


def check_chain(name, spec, made, syndrome, flips, fired):
    # Decoding each window with the faults that fired must reproduce the shot: every window's
    # raw detectors xor the carry equal H e, and the committed faults give its observables.
    m = made["m"]
    rows, shift = spec["rounds"] * m, spec["commit"] * m
    for shot in range(fired.shape[0]):
        carry = np.zeros(rows, dtype=np.uint8)
        observed = 0
        for t, window in enumerate(made["cuts"]):
            h = window["h"].astype(np.int64)
            error = np.zeros(h.shape[1], dtype=np.int64)
            for index in np.flatnonzero(fired[shot]):
                if index in window["column_of"]:
                    error[window["column_of"][index]] ^= 1
            low = t * shift
            if np.any((syndrome[low:low + rows, shot] ^ carry) != (h @ error) % 2):
                raise WindowError(f"{name}: shot {shot} window {t} is not H e of its faults")
            committed = len(error) if t == len(made["cuts"]) - 1 else window["nc"]
            for j in np.flatnonzero(error[:committed]):
                observed ^= window["observables"][j]
            carry = carry ^ ((h[:, :committed] @ error[:committed]) % 2).astype(np.uint8)
            carry = np.concatenate([carry[shift:], np.zeros(shift, dtype=np.uint8)])
        want = sum(1 << o for o in range(made["k"]) if flips[o, shot])
        if observed != want:
            raise WindowError(f"{name}: shot {shot} commits observables {observed:b}, not "
                              f"{want:b}")


def hex_fields(bits):
    # Digit d carries rows 4d to 4d + 3, row 4d in its least significant bit.
    rows, shots = bits.shape
    padded = np.zeros((-(-rows // 4) * 4, shots), dtype=np.uint8)
    padded[:rows] = bits
    values = np.tensordot(np.array([1, 2, 4, 8]), padded.reshape(-1, 4, shots), axes=([0], [1]))
    return np.frombuffer(b"0123456789abcdef", dtype=np.uint8)[values].T


def check_committed(root, name, made):
    # The shots must follow the matrices in the case folders.
    build, folders = folder_names(name)
    for kind, folder in zip(KINDS, folders):
        path = os.path.join(root, build, folder, "h.txt")
        try:
            rows = lbo_tables.data_lines(path)
        except OSError as error:
            raise WindowError(f"{name}: {error}")
        expect = ["".join("1" if b else "0" for b in row) for row in made["windows"][kind]["h"]]
        if rows != expect:
            raise WindowError(f"{path} differs from the matrix of the circuit, regenerate it")


def write_shots(root, cases, command, shots, checked, names):
    header = f"# generated by dv/gen/lbo_window_cases.py, command: {command}\n"
    summary = []
    for name in names:
        spec = WINDOWS[name]
        made = make_windows(name, spec)
        check_committed(cases, name, made)
        m, k = made["m"], made["k"]
        detectors = (made["total"] + 1) * m
        syndrome, flips, fired = sample(made["faults"], detectors, k, shots, spec["seed"])
        check_chain(name, spec, made, syndrome, flips, fired[:checked])
        rows = spec["rounds"] * m

        # One shot a line
        space = np.full((shots, 1), ord(" "), dtype=np.uint8)
        parts = []
        for t in range(spec["windows"]):
            low = t * spec["commit"] * m
            parts += [hex_fields(syndrome[low:low + rows]), space]
        parts.append(np.where(flips.T, ord("1"), ord("0")).astype(np.uint8))
        parts.append(np.full((shots, 1), ord("\n"), dtype=np.uint8))

        folder = os.path.join(root, name)
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "shots.txt"), "w") as handle:
            handle.write(header)
            handle.write(f"# {shots} shots of {made['total']} rounds and the readout of the "
                         f"{spec['code']} memory circuit at p = {spec['p']}, seed {spec['seed']}\n")
            handle.write("# SHOTS WINDOWS M SH OBSERVABLES SEED\n")
            handle.write(f"{shots} {spec['windows']} {rows} {spec['commit'] * m} {k} "
                         f"{spec['seed']}\n")
            handle.write("# one shot a line: the raw detectors of each window as M bits in hex, "
                         "digit d holding rows 4d\n# to 4d + 3 with row 4d in its least "
                         "significant bit, then the observable flips as 0 and 1\n")
            handle.write(np.hstack(parts).tobytes().decode("ascii"))
        summary.append(dict(name=name, shots=shots, events=float(syndrome.mean()),
                            flipped=float(flips.any(axis=0).mean()), checked=min(checked, shots)))
    return summary


# COMMAND LINE

def main():
    parser = argparse.ArgumentParser(
        description="Cut circuit-level window matrices from memory circuits and sample shots.")
    target = parser.add_mutually_exclusive_group(required=True)
    target.add_argument("--out", help="root of the case folders")
    target.add_argument("--shots-out", help="root of the shot files")
    parser.add_argument("--cases", default="dv/tests/cases",
                        help="case folders that the shots must match")
    parser.add_argument("--shots", type=int, default=SHOTS, help="shots of each window code")
    parser.add_argument("--window", action="append", choices=sorted(WINDOWS),
                        help="write the shots of this window code only, may repeat")
    args = parser.parse_args()

    words = sys.argv[1:]
    for i in range(1, len(words)):
        if words[i - 1] in ("--out", "--shots-out", "--cases"):
            words[i] = lbo_tables.repo_relative(words[i])
    command = " ".join(["python3 dv/gen/lbo_window_cases.py"] + words)
    try:
        if args.out:
            summary = write_cases(args.out, command)
            print(f"{'folder':26} {'N':>5} {'NC':>5} {'M':>4} {'SH':>4} {'rank':>4} {'L':>3} "
                  f"{'row':>3} {'col':>3} {'k':>2} {'R':>3} {'faults':>6}")
            for s in summary:
                print(f"{s['folder']:26} {s['n']:5} {s['nc']:5} {s['m']:4} {s['sh']:4} "
                      f"{s['rank']:4} {s['sched_len']:3} {s['row']:3} {s['column']:3} {s['k']:2} "
                      f"{s['rounds']:3} {s['faults']:6}")
        else:
            if args.shots < 1:
                raise WindowError("--shots must be positive")
            names = args.window or list(WINDOWS)
            for s in write_shots(args.shots_out, args.cases, command, args.shots, CHECKED, names):
                print(f"{s['name']:22} {s['shots']} shots, detection events {s['events']:.5f} "
                      f"of detectors, observables flipped on {s['flipped']:.4f} of shots, "
                      f"{s['checked']} shots checked against their faults")
    except (WindowError, lbo_codegen.CodeError, lbo_tables.TableError) as error:
        sys.exit(f"lbo_window_cases: {error}")


if __name__ == "__main__":
    main()
