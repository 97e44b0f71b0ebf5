#!/usr/bin/env python3
import argparse
import os
import sys

# N_MAX, M_MAX, N_OSD, L_MAX
BUILDS = {"small": (128, 32, 64, 24), "layout": (128, 64, 128, 12), "full": (4096, 256, 512, 96)}

# TABLE MAPS
# Builds up to 512 columns keep the 64 KiB map, larger ones take 256 KiB banks.
SMALL_MAP = dict(param=0x0000, prior=0x1000, adj=0x2000, sched=0x3000, dense=0x4000,
                 alpha=0x8000, bank_bytes=0x10000)
LARGE_MAP = dict(param=0x00000, alpha=0x00800, prior=0x01000, adj=0x08000, sched=0x10000,
                 dense=0x20000, bank_bytes=0x40000)
PARAM3_OFFSET = 0x0010
PARAM4_OFFSET = 0x0018
WORD_BYTES = 8
WORD_MASK = (1 << 64) - 1
ADJ_UNIT = 8
SCHED_UNIT = 4

# CODE LIMITS
COL_WEIGHT_MAX = 6
ADJ_FIELD_BITS = 10
ADJ_VALID_BIT = 9

# PARAM FIELDS, LSB AND WIDTH
PARAM_FIELDS = (("N", 0, 13), ("M", 16, 10), ("L", 32, 7), ("alpha", 40, 5),
                ("I", 48, 6), ("lambda", 56, 5))
ITER_MAX = 32
ALPHA_MAX = 16
LAMBDA_MAX = 16
PRIOR_MIN = -128
PRIOR_MAX = 127
LAYERS_MAX = 7
LAYERS_SHIFT = 12
BOUNDS = 7
BOUND_BITS = 9


class TableError(Exception):
    pass


def ceil_div(a, b):
    return -(-a // b)


def round_up(a, b):
    return ceil_div(a, b) * b


# BUILD GEOMETRY

class Build:
    def __init__(self, n_max, m_max, n_osd, l_max):
        if m_max < 2 or m_max & (m_max - 1):
            raise TableError(f"M_MAX {m_max} is not a power of two")
        if n_max % m_max or n_max % 64:
            raise TableError(f"N_MAX {n_max} is not a multiple of M_MAX and of 64")
        self.n_max = n_max
        self.m_max = m_max
        self.n_osd = n_osd
        self.l_max = l_max
        self.row_weight_max = l_max
        self.ports = m_max
        self.banks = m_max
        self.bank_cols = n_max // m_max
        self.bank_idx_w = max(1, (self.bank_cols - 1).bit_length())
        self.bank_slot_w = 1 + self.bank_idx_w
        self.log = m_max.bit_length() - 1
        self.stages = 2 * self.log - 1
        self.switches = self.stages * m_max // 2
        self.switch_words = ceil_div(self.switches, 64)
        self.slot_words = round_up(self.switch_words + ceil_div(self.banks * self.bank_slot_w, 64),
                                   SCHED_UNIT)
        self.dense_unit = ceil_div(m_max, 64)
        self.bank_bit_base = 64 * self.switch_words
        self.map = LARGE_MAP if n_max > 512 else SMALL_MAP

    def bank_of(self, column):
        return column % self.m_max

    def index_of(self, column):
        return column // self.m_max


def build_from_name(name):
    if name not in BUILDS:
        raise TableError(f"unknown build {name}")
    return Build(*BUILDS[name])


# CASE FILES

def data_lines(path):
    with open(path) as handle:
        lines = [line.strip() for line in handle]
    return [line for line in lines if line and not line.startswith("#")]


class Case:
    def __init__(self, folder):
        params = data_lines(os.path.join(folder, "params.txt"))
        if len(params) not in (1, 2) or len(params[0].split()) != 6:
            raise TableError(f"{folder}/params.txt: expected one line N M L ALPHA ITERS LAMBDA")
        self.n, self.m, self.sched_len, self.alpha, self.iters, self.lam = (
            int(field) for field in params[0].split())

        # Layered folders add a second line
        self.layers, self.bounds = 0, [0] * BOUNDS
        if len(params) == 2:
            fields = params[1].split()
            if len(fields) != 1 + BOUNDS:
                raise TableError(f"{folder}/params.txt: expected a second line LAYERS B1 .. B7")
            self.layers = int(fields[0])
            self.bounds = [int(field) for field in fields[1:]]
        self.layered = len(params) == 2

        rows = data_lines(os.path.join(folder, "h.txt"))
        if len(rows) != self.m:
            raise TableError(f"{folder}/h.txt: {len(rows)} rows, params say M = {self.m}")
        for i, row in enumerate(rows):
            if len(row) != self.n or set(row) - {"0", "1"}:
                raise TableError(f"{folder}/h.txt: row {i} is not {self.n} characters of 0 and 1")
        self.h = [[int(ch) for ch in row] for row in rows]

        priors = data_lines(os.path.join(folder, "priors.txt"))
        if len(priors) != self.n:
            raise TableError(f"{folder}/priors.txt: {len(priors)} lines, params say N = {self.n}")
        self.priors = [int(value) for value in priors]

        self.checks_of = [[i for i in range(self.m) if self.h[i][j]] for j in range(self.n)]
        self.edges = [(i, j) for i in range(self.m) for j in range(self.n) if self.h[i][j]]


def check_limits(case, build):
    def need(ok, text):
        if not ok:
            raise TableError(text)

    need(1 <= case.n <= build.n_max, f"N = {case.n} outside 1..{build.n_max}")
    need(1 <= case.m <= build.m_max, f"M = {case.m} outside 1..{build.m_max}")
    need(1 <= case.sched_len <= build.l_max, f"L = {case.sched_len} outside 1..{build.l_max}")
    need(0 <= case.alpha <= ALPHA_MAX, f"alpha = {case.alpha} outside 0..{ALPHA_MAX}")
    need(1 <= case.iters <= ITER_MAX, f"iterations = {case.iters} outside 1..{ITER_MAX}")
    need(0 <= case.lam <= LAMBDA_MAX, f"lambda = {case.lam} outside 0..{LAMBDA_MAX}")
    for i, row in enumerate(case.h):
        need(sum(row) <= build.row_weight_max,
             f"check {i} has weight {sum(row)} above {build.row_weight_max}")
    for j, checks in enumerate(case.checks_of):
        need(len(checks) <= COL_WEIGHT_MAX, f"column {j} has weight {len(checks)} above {COL_WEIGHT_MAX}")
    for j, prior in enumerate(case.priors):
        need(PRIOR_MIN <= prior <= PRIOR_MAX, f"prior {prior} of column {j} is not 8-bit signed")
    need(0 <= case.layers <= LAYERS_MAX, f"LAYERS = {case.layers} outside 0..{LAYERS_MAX}")
    need(all(0 <= bound < 1 << BOUND_BITS for bound in case.bounds), "boundary outside 9 bits")
    need(case.bounds == sorted(case.bounds), f"boundaries {case.bounds} decrease")


# EDGE COLOURING

def colour_edges(edges, lanes, banks, colours):
    # Alternating-path recolouring, so a bipartite multigraph of maximum degree
    # D always gets D colours (Koenig), where a greedy pass can need 2D - 1.
    at_lane = [[-1] * colours for _ in range(lanes)]
    at_bank = [[-1] * colours for _ in range(banks)]
    colour = [-1] * len(edges)

    for e, (lane, bank) in enumerate(edges):
        if -1 not in at_lane[lane] or -1 not in at_bank[bank]:
            raise TableError(f"degree above {colours} at lane {lane} or bank {bank}")
        a = at_lane[lane].index(-1)
        b = at_bank[bank].index(-1)

        if at_bank[bank][a] != -1:
            path = []
            node, on_bank, want = bank, True, a
            while True:
                f = (at_bank if on_bank else at_lane)[node][want]
                if f == -1:
                    break
                path.append(f)
                node = edges[f][0] if on_bank else edges[f][1]
                on_bank = not on_bank
                want = b if want == a else a
            for f in path:
                at_lane[edges[f][0]][colour[f]] = -1
                at_bank[edges[f][1]][colour[f]] = -1
            for f in path:
                colour[f] = b if colour[f] == a else a
                at_lane[edges[f][0]][colour[f]] = f
                at_bank[edges[f][1]][colour[f]] = f
            if at_lane[lane][a] != -1 or at_bank[bank][a] != -1:
                raise TableError(f"recolouring failed at edge {e}")

        colour[e] = a
        at_lane[lane][a] = e
        at_bank[bank][a] = e

    return colour


# BENES ROUTING

def route(perm):
    """Looping algorithm. perm[x] is the lane port reached from bank port x.
    Returns one list of switch settings per stage, stage 0 first."""
    ports = len(perm)
    if ports == 2:
        return [[0 if perm[0] == 0 else 1]]

    inverse = [0] * ports
    for x, y in enumerate(perm):
        inverse[y] = x

    side = [-1] * ports  # 0 upper, 1 lower
    for start in range(0, ports, 2):
        if side[start] != -1:
            continue
        x = start
        while side[x] == -1:
            side[x] = 0
            side[x ^ 1] = 1
            x = inverse[perm[x ^ 1] ^ 1]
        if side[x] != 0:
            raise TableError("looping algorithm closed a loop on the wrong side")

    half = ports // 2
    first = [side[2 * i] for i in range(half)]
    upper = [0] * half
    lower = [0] * half
    for x in range(ports):
        (upper if side[x] == 0 else lower)[x // 2] = perm[x] // 2
    last = [side[inverse[2 * j]] for j in range(half)]

    inner = [u + l for u, l in zip(route(upper), route(lower))]
    return [first] + inner + [last]


def complete_permutation(lane_of_bank, ports):
    used = set(lane for lane in lane_of_bank if lane is not None)
    free = iter(lane for lane in range(ports) if lane not in used)
    return [lane if lane is not None else next(free) for lane in lane_of_bank]


# NETWORK MODEL

def simulate(switch_bits, ports, values):
    """Carries values from bank ports to lane ports as the interface numbers
    the stages and switches."""
    per_stage = ports // 2

    def setting(stage, switch):
        return switch_bits[stage * per_stage + switch]

    def network(inputs, first_stage, first_switch, size):
        if size == 2:
            if setting(first_stage, first_switch):
                return [inputs[1], inputs[0]]
            return list(inputs)
        half = size // 2
        upper_in, lower_in = [], []
        for i in range(half):
            in0, in1 = inputs[2 * i], inputs[2 * i + 1]
            if setting(first_stage, first_switch + i):
                in0, in1 = in1, in0
            upper_in.append(in0)
            lower_in.append(in1)
        upper_out = network(upper_in, first_stage + 1, first_switch, half)
        lower_out = network(lower_in, first_stage + 1, first_switch + size // 4, half)
        last_stage = first_stage + 2 * (size.bit_length() - 1) - 2
        outputs = []
        for i in range(half):
            out0, out1 = upper_out[i], lower_out[i]
            if setting(last_stage, first_switch + i):
                out0, out1 = out1, out0
            outputs += [out0, out1]
        return outputs

    return network(list(values), 0, 0, ports)


# SCHEDULE

def schedule(case, build, degree):
    edges = [(lane, build.bank_of(column)) for lane, column in case.edges]
    colour = colour_edges(edges, build.m_max, build.banks, max(degree, 1))

    slots = []
    for slot in range(case.sched_len):
        lane_of_bank = [None] * build.banks
        index = [0] * build.banks
        for e, (lane, column) in enumerate(case.edges):
            if colour[e] == slot:
                lane_of_bank[build.bank_of(column)] = lane
                index[build.bank_of(column)] = build.index_of(column)
        perm = complete_permutation(lane_of_bank, build.ports)

        switch_bits = [bit for stage in route(perm) for bit in stage]
        vector = 0
        for k, bit in enumerate(switch_bits):
            vector |= bit << k
        for p in range(build.banks):
            if lane_of_bank[p] is not None:
                field = 1 | index[p] << 1
                vector |= field << (build.bank_bit_base + build.bank_slot_w * p)
        slots.append([(vector >> (64 * w)) & WORD_MASK for w in range(build.slot_words)])
    return slots


def edge_degrees(edges, m_max):
    """Largest lane and bank degree of (check, column) edges, column j in bank j mod M_MAX."""
    lane, bank = {}, {}
    for i, j in edges:
        lane[i] = lane.get(i, 0) + 1
        bank[j % m_max] = bank.get(j % m_max, 0) + 1
    return max(lane.values(), default=0), max(bank.values(), default=0)


def degrees(case, build):
    return edge_degrees(case.edges, build.m_max)


# WORD IMAGE

def param4(bounds):
    word = 0
    for g, bound in enumerate(bounds):
        word |= bound << (BOUND_BITS * g)
    return word


def param_word(case):
    values = (case.n, case.m, case.sched_len, case.alpha, case.iters, case.lam)
    word = 0
    for (_, lsb, _), value in zip(PARAM_FIELDS, values):
        word |= value << lsb
    return word


def table_words(case, build):
    check_limits(case, build)
    lane_degree, bank_degree = degrees(case, build)
    degree = max(lane_degree, bank_degree)
    if degree > case.sched_len:
        raise TableError(f"L = {case.sched_len} is below the maximum degree {degree}")
    base = build.map

    # Only what a load must write for the case: columns below N in whole units, slots below L
    words = [(base["param"], param_word(case))]
    if case.layered:
        words.append((base["param"] + PARAM3_OFFSET, case.layers << LAYERS_SHIFT))
        words.append((base["param"] + PARAM4_OFFSET, param4(case.bounds)))

    for w in range(ceil_div(case.n, 8)):
        word = 0
        for k in range(8):
            column = 8 * w + k
            if column < case.n:
                word |= (case.priors[column] & 0xFF) << (8 * k)
        words.append((base["prior"] + WORD_BYTES * w, word))

    for column in range(round_up(case.n, ADJ_UNIT)):
        word = 0
        checks = case.checks_of[column] if column < case.n else []
        for f, row in enumerate(checks):
            word |= (1 << ADJ_VALID_BIT | row) << (ADJ_FIELD_BITS * f)
        words.append((base["adj"] + WORD_BYTES * column, word))

    for slot, slot_words in enumerate(schedule(case, build, degree)):
        for w, word in enumerate(slot_words):
            words.append((base["sched"] + WORD_BYTES * (slot * build.slot_words + w), word))

    for column in range(case.n):
        for d in range(build.dense_unit):
            word = 0
            for i in range(64):
                row = 64 * d + i
                if row < case.m and case.h[row][column]:
                    word |= 1 << i
            words.append((base["dense"] + WORD_BYTES * (column * build.dense_unit + d), word))

    words.sort()
    verify(case, build, words)
    return words


# READ-BACK CHECKS

def verify(case, build, words):
    base = build.map
    image = {}
    for offset, word in words:
        if offset in image:
            raise TableError(f"offset {offset:x} written twice")
        if offset >= base["bank_bytes"]:
            raise TableError(f"offset {offset:x} outside the {base['bank_bytes']}-byte bank")
        image[offset] = word

    def table(name, count, unit):
        if count % unit:
            raise TableError(f"{name} table: {count} words, not whole units of {unit}")
        out = []
        for w in range(count):
            if base[name] + WORD_BYTES * w not in image:
                raise TableError(f"word {w} of the {name} table missing")
            out.append(image[base[name] + WORD_BYTES * w])
        return out

    # Each table inside its own range
    names = ("param", "alpha", "prior", "adj", "sched", "dense")
    ends = sorted((base[name], name) for name in names)
    sizes = dict(param=4, alpha=4, prior=build.n_max // 8, adj=build.n_max,
                 sched=build.l_max * build.slot_words, dense=build.n_max * build.dense_unit)
    limits = {name: (ends[k + 1][0] if k + 1 < len(ends) else base["bank_bytes"])
              for k, (_, name) in enumerate(ends)}
    for name, size in sizes.items():
        if base[name] + WORD_BYTES * size > limits[name]:
            raise TableError(f"{name} table of {size} words overlaps the next table")
    for offset in image:
        owner = max((start, name) for start, name in ends if start <= offset)[1]
        if offset >= base[owner] + WORD_BYTES * sizes[owner]:
            raise TableError(f"offset {offset:x} is past the end of the {owner} table")

    param = table("param", 1, 1)[0]
    fields = [(param >> lsb) & ((1 << width) - 1) for _, lsb, width in PARAM_FIELDS]
    if fields != [case.n, case.m, case.sched_len, case.alpha, case.iters, case.lam]:
        raise TableError(f"PARAM reads back as {fields}")
    if case.layered:
        if base["param"] + PARAM3_OFFSET not in image or base["param"] + PARAM4_OFFSET not in image:
            raise TableError("PARAM3 or PARAM4 of a layered case missing")
        layers = (image[base["param"] + PARAM3_OFFSET] >> LAYERS_SHIFT) & LAYERS_MAX
        word = image[base["param"] + PARAM4_OFFSET]
        bounds = [(word >> (BOUND_BITS * g)) & ((1 << BOUND_BITS) - 1) for g in range(BOUNDS)]
        if layers != case.layers or bounds != case.bounds:
            raise TableError(f"PARAM3 and PARAM4 read back as LAYERS {layers}, boundaries {bounds}")

    prior = table("prior", ceil_div(case.n, 8), 1)
    for j in range(case.n):
        byte = (prior[j // 8] >> (8 * (j % 8))) & 0xFF
        if byte - 256 * (byte >> 7) != case.priors[j]:
            raise TableError(f"PRIOR of column {j} reads back wrong")

    adjacency = table("adj", round_up(case.n, ADJ_UNIT), ADJ_UNIT)
    for j in range(case.n):
        found = []
        for f in range(COL_WEIGHT_MAX):
            field = (adjacency[j] >> (ADJ_FIELD_BITS * f)) & 0x3FF
            if field >> ADJ_VALID_BIT:
                found.append(field & 0x1FF)
        if sorted(found) != case.checks_of[j]:
            raise TableError(f"ADJ of column {j} reads back wrong")

    dense = table("dense", case.n * build.dense_unit, build.dense_unit)
    for j in range(case.n):
        for i in range(64 * build.dense_unit):
            bit = (dense[j * build.dense_unit + i // 64] >> (i % 64)) & 1
            want = case.h[i][j] if i < case.m else 0
            if bit != want:
                raise TableError(f"DENSE bit of row {i} column {j} reads back wrong")

    sched = table("sched", case.sched_len * build.slot_words, SCHED_UNIT)
    field_mask = (1 << build.bank_slot_w) - 1
    seen = set()
    for slot in range(case.sched_len):
        vector = 0
        for w in range(build.slot_words):
            vector |= sched[slot * build.slot_words + w] << (64 * w)
        switch_bits = [(vector >> k) & 1 for k in range(build.switches)]
        lanes = simulate(switch_bits, build.ports, range(build.ports))
        if sorted(lanes) != list(range(build.ports)):
            raise TableError(f"slot {slot} does not route a permutation")
        for lane, bank in enumerate(lanes):
            field = (vector >> (build.bank_bit_base + build.bank_slot_w * bank)) & field_mask
            if not field & 1:
                continue
            column = bank + build.m_max * (field >> 1)
            if lane >= case.m or column >= case.n or not case.h[lane][column]:
                raise TableError(f"slot {slot} routes bank {bank} column {column} to lane {lane}, no edge")
            if (lane, column) in seen:
                raise TableError(f"edge ({lane}, {column}) scheduled twice, again in slot {slot}")
            seen.add((lane, column))
        if vector >> (64 * build.slot_words):
            raise TableError(f"slot {slot} has bits past its words")
    if seen != set(case.edges):
        raise TableError(f"schedule holds {len(seen)} of {len(case.edges)} edges")


# OUTPUT

def write_tables(folder, build, command):
    case = Case(folder)
    words = table_words(case, build)
    path = os.path.join(folder, "tables.txt")
    with open(path, "w") as handle:
        handle.write(f"# generated by dv/gen/lbo_tables.py, command: {command}\n")
        handle.write(f"# build {build.n_max}x{build.m_max}, {case.sched_len} schedule slots, "
                     f"{len(words)} words\n")
        digits = 5 if build.map is LARGE_MAP else 4
        for offset, word in words:
            handle.write(f"{offset:0{digits}x} {word:016x}\n")
    return case, len(words)


def repo_relative(path):
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    full = os.path.abspath(path)
    if full == root or full.startswith(root + os.sep):
        return os.path.relpath(full, root)
    return path


def main():
    parser = argparse.ArgumentParser(description="Compile the bank tables of a case folder.")
    parser.add_argument("folder", help="case folder holding params.txt, h.txt and priors.txt")
    parser.add_argument("--build", choices=sorted(BUILDS),
                        help="build size, by default the name of the folder's parent")
    args = parser.parse_args()

    name = args.build or os.path.basename(os.path.dirname(os.path.abspath(args.folder)))
    command = f"python3 dv/gen/lbo_tables.py {repo_relative(args.folder)}"
    if args.build:
        command += f" --build {args.build}"
    try:
        build = build_from_name(name)
        case, count = write_tables(args.folder, build, command)
    except (TableError, OSError, ValueError) as error:
        sys.exit(f"lbo_tables: {args.folder}: {error}")
    print(f"{args.folder}: {count} words, L = {case.sched_len}")


if __name__ == "__main__":
    main()
