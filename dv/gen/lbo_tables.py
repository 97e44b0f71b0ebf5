#!/usr/bin/env python3
import argparse
import os
import sys

BUILDS = {"small": (64, 32), "layout": (128, 64), "full": (512, 256)}

# TABLE MAP
PARAM_BASE = 0x0000
PARAM3_OFFSET = 0x0010
PARAM4_OFFSET = 0x0018
PRIOR_BASE = 0x1000
ADJ_BASE = 0x2000
SCHED_BASE = 0x3000
DENSE_BASE = 0x4000
WORD_BYTES = 8
WORD_MASK = (1 << 64) - 1
ADJ_UNIT = 8
SCHED_UNIT = 4

# CODE LIMITS
SCHED_SLOTS = 12
ROW_WEIGHT_MAX = 12
COL_WEIGHT_MAX = 6
ADJ_FIELD_BITS = 10
ADJ_VALID_BIT = 9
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
    def __init__(self, n_max, m_max):
        if m_max < 2 or m_max & (m_max - 1):
            raise TableError(f"M_MAX {m_max} is not a power of two")
        if n_max != 2 * m_max or n_max % 64:
            raise TableError(f"build {n_max}x{m_max} is not N_MAX = 2 M_MAX with N_MAX a multiple of 64")
        self.n_max = n_max
        self.m_max = m_max
        self.ports = m_max
        self.log = m_max.bit_length() - 1
        self.stages = 2 * self.log - 1
        self.switches = self.stages * m_max // 2
        self.switch_words = ceil_div(self.switches, 64)
        self.slot_words = round_up(self.switch_words + n_max // 64, SCHED_UNIT)
        self.dense_unit = ceil_div(m_max, 64)
        self.bank_bit_base = 64 * self.switch_words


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
    need(1 <= case.sched_len <= SCHED_SLOTS, f"L = {case.sched_len} outside 1..{SCHED_SLOTS}")
    need(0 <= case.alpha <= ALPHA_MAX, f"alpha = {case.alpha} outside 0..{ALPHA_MAX}")
    need(1 <= case.iters <= ITER_MAX, f"iterations = {case.iters} outside 1..{ITER_MAX}")
    need(0 <= case.lam <= LAMBDA_MAX, f"lambda = {case.lam} outside 0..{LAMBDA_MAX}")
    for i, row in enumerate(case.h):
        need(sum(row) <= ROW_WEIGHT_MAX, f"check {i} has weight {sum(row)} above {ROW_WEIGHT_MAX}")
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
    banks = build.n_max // 2
    edges = [(lane, column // 2) for lane, column in case.edges]
    colour = colour_edges(edges, build.m_max, banks, max(degree, 1))

    slots = []
    for slot in range(case.sched_len):
        lane_of_bank = [None] * banks
        select = [0] * banks
        for e, (lane, column) in enumerate(case.edges):
            if colour[e] == slot:
                lane_of_bank[column // 2] = lane
                select[column // 2] = column & 1
        valid = [lane is not None for lane in lane_of_bank]
        perm = complete_permutation(lane_of_bank, build.ports)

        switch_bits = [bit for stage in route(perm) for bit in stage]
        vector = 0
        for k, bit in enumerate(switch_bits):
            vector |= bit << k
        for p in range(banks):
            vector |= valid[p] << (build.bank_bit_base + 2 * p)
            vector |= select[p] << (build.bank_bit_base + 2 * p + 1)
        slots.append([(vector >> (64 * w)) & WORD_MASK for w in range(build.slot_words)])
    return slots


def degrees(case, build):
    lane = [0] * build.m_max
    bank = [0] * (build.n_max // 2)
    for i, j in case.edges:
        lane[i] += 1
        bank[j // 2] += 1
    return max(lane), max(bank)


# WORD IMAGE

def param4(bounds):
    word = 0
    for g, bound in enumerate(bounds):
        word |= bound << (BOUND_BITS * g)
    return word


def table_words(case, build):
    check_limits(case, build)
    lane_degree, bank_degree = degrees(case, build)
    degree = max(lane_degree, bank_degree)
    if degree > case.sched_len:
        raise TableError(f"L = {case.sched_len} is below the maximum degree {degree}")

    words = []
    param = (case.n | case.m << 16 | case.sched_len << 32 | case.alpha << 40
             | case.iters << 48 | case.lam << 56)
    words.append((PARAM_BASE, param))
    if case.layered:
        words.append((PARAM_BASE + PARAM3_OFFSET, case.layers << LAYERS_SHIFT))
        words.append((PARAM_BASE + PARAM4_OFFSET, param4(case.bounds)))

    for w in range(build.n_max // 8):
        word = 0
        for k in range(8):
            column = 8 * w + k
            if column < case.n:
                word |= (case.priors[column] & 0xFF) << (8 * k)
        words.append((PRIOR_BASE + WORD_BYTES * w, word))

    for column in range(build.n_max):
        word = 0
        checks = case.checks_of[column] if column < case.n else []
        for f, row in enumerate(checks):
            word |= (1 << ADJ_VALID_BIT | row) << (ADJ_FIELD_BITS * f)
        words.append((ADJ_BASE + WORD_BYTES * column, word))

    for slot, slot_words in enumerate(schedule(case, build, degree)):
        for w, word in enumerate(slot_words):
            words.append((SCHED_BASE + WORD_BYTES * (slot * build.slot_words + w), word))

    for column in range(build.n_max):
        for d in range(build.dense_unit):
            word = 0
            if column < case.n:
                for i in range(64):
                    row = 64 * d + i
                    if row < case.m and case.h[row][column]:
                        word |= 1 << i
            words.append((DENSE_BASE + WORD_BYTES * (column * build.dense_unit + d), word))

    verify(case, build, words)
    return words


# READ-BACK CHECKS

def verify(case, build, words):
    image = {}
    for offset, word in words:
        if offset in image:
            raise TableError(f"offset {offset:x} written twice")
        image[offset] = word
    offsets = [offset for offset, _ in words]
    if offsets != sorted(offsets):
        raise TableError("offsets are not ascending")

    def table(base, count, unit):
        if count % unit:
            raise TableError(f"table at {base:x} has {count} words, not whole units of {unit}")
        out = []
        for w in range(count):
            if base + WORD_BYTES * w not in image:
                raise TableError(f"word {w} of table at {base:x} missing")
            out.append(image[base + WORD_BYTES * w])
        return out

    param = table(PARAM_BASE, 1, 1)[0]
    fields = [(param >> 0) & 0x3FF, (param >> 16) & 0x3FF, (param >> 32) & 0xF,
              (param >> 40) & 0x1F, (param >> 48) & 0x3F, (param >> 56) & 0x1F]
    if fields != [case.n, case.m, case.sched_len, case.alpha, case.iters, case.lam]:
        raise TableError(f"PARAM reads back as {fields}")
    if case.layered:
        if PARAM_BASE + PARAM3_OFFSET not in image or PARAM_BASE + PARAM4_OFFSET not in image:
            raise TableError("PARAM3 or PARAM4 of a layered case missing")
        layers = (image[PARAM_BASE + PARAM3_OFFSET] >> LAYERS_SHIFT) & LAYERS_MAX
        word = image[PARAM_BASE + PARAM4_OFFSET]
        bounds = [(word >> (BOUND_BITS * g)) & ((1 << BOUND_BITS) - 1) for g in range(BOUNDS)]
        if layers != case.layers or bounds != case.bounds:
            raise TableError(f"PARAM3 and PARAM4 read back as LAYERS {layers}, boundaries {bounds}")

    prior = table(PRIOR_BASE, build.n_max // 8, 1)
    for j in range(case.n):
        byte = (prior[j // 8] >> (8 * (j % 8))) & 0xFF
        if byte - 256 * (byte >> 7) != case.priors[j]:
            raise TableError(f"PRIOR of column {j} reads back wrong")

    adjacency = table(ADJ_BASE, build.n_max, ADJ_UNIT)
    for j in range(build.n_max):
        found = []
        for f in range(COL_WEIGHT_MAX):
            field = (adjacency[j] >> (ADJ_FIELD_BITS * f)) & 0x3FF
            if field >> ADJ_VALID_BIT:
                found.append(field & 0x1FF)
        if sorted(found) != (case.checks_of[j] if j < case.n else []):
            raise TableError(f"ADJ of column {j} reads back wrong")

    dense = table(DENSE_BASE, build.n_max * build.dense_unit, build.dense_unit)
    for j in range(build.n_max):
        for i in range(64 * build.dense_unit):
            bit = (dense[j * build.dense_unit + i // 64] >> (i % 64)) & 1
            want = case.h[i][j] if i < case.m and j < case.n else 0
            if bit != want:
                raise TableError(f"DENSE bit of row {i} column {j} reads back wrong")

    sched = table(SCHED_BASE, case.sched_len * build.slot_words, SCHED_UNIT)
    banks = build.n_max // 2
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
            if not (vector >> (build.bank_bit_base + 2 * bank)) & 1:
                continue
            column = 2 * bank + ((vector >> (build.bank_bit_base + 2 * bank + 1)) & 1)
            if lane >= case.m or column >= case.n or not case.h[lane][column]:
                raise TableError(f"slot {slot} routes bank {bank} column {column} to lane {lane}, no edge")
            if (lane, column) in seen:
                raise TableError(f"edge ({lane}, {column}) scheduled twice, again in slot {slot}")
            seen.add((lane, column))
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
        for offset, word in words:
            handle.write(f"{offset:04x} {word:016x}\n")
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
