#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "mutants")

SEED_TEXT = b"lempa-bposd mutants, draw 1"
SOURCE_BYTES = 1 << 20

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "test", "old", "new"]
NOTICE = (
    "# Deliberate test bugs. tools/mutants.sh applies each row to a copy of rtl/, never to rtl/.\n"
)

UNIT_TESTS = {
    "lbo_bp_engine": "unit small bp 1",
    "lbo_bp_router": "unit small bp 1",
    "lbo_benes": "unit small bp 1",
    "lbo_cnp": "unit small bp 1",
    "lbo_vnp": "unit small bp 1",
    "lbo_gf2_elim": "unit small gf2_elim 1",
    "lbo_osd_cs": "unit small osd_cs 1",
    "lbo_cs_eval": "unit small osd_cs 1",
    "lbo_cs_gen": "unit small osd_cs 1",
    "lbo_cs_lookup": "unit small osd_cs 1",
    "lbo_cs_score": "unit small osd_cs 1",
    "lbo_cluster_best": "unit small osd_cs 1",
    "lbo_cluster_label": "unit small cluster_label 1",
    "lbo_carry": "unit small carry 1",
    "lbo_ecc_enc": "unit small ecc 1",
    "lbo_ecc_dec": "unit small ecc 1",
    "lbo_ram_ecc": "unit small ecc 1",
}
TOP_TEST = "top small smoke 1"

# Identifier words that mark a line as control logic
CONTROL_WORDS = {
    "state", "phase", "ph", "valid", "tvalid", "ready", "tready", "awvalid", "wvalid",
    "arvalid", "bvalid", "rvalid", "awready", "wready", "arready", "bready", "rready",
    "busy", "start", "abort", "done", "cnt", "count", "counter", "iter", "cyc",
    "grant", "owner", "flush", "cut", "release", "released", "admit", "last",
    "tlast", "first", "en", "wr", "rd", "req", "ack", "pending", "stall", "full", "empty",
    "ptr", "tail", "go", "run", "active", "wait", "waiting", "timer", "deadline", "time",
    "conv", "older", "free", "stale", "advance", "load", "err", "error", "irq", "overflow",
    "hit", "take", "ev", "event", "rst", "reset", "kill", "issue", "idle",
    "armed", "accept", "reject", "late", "stop", "complete", "fill", "drain",
    "tick", "retire", "push", "pop", "beat", "beats", "finish", "end", "ok",
}

DECL_WORDS = (
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint", "longint",
    "genvar", "localparam", "parameter", "typedef", "input", "output", "inout", "import",
    "function", "task", "automatic", "const", "var", "struct", "union", "enum", "string",
    "real", "time",
)


def read_operators():
    names = []
    with open(os.path.join(HERE, "operators.txt")) as handle:
        for text in handle:
            text = text.split("#", 1)[0].strip()
            if text:
                names.append(text.split()[0])
    missing = [name for name in names if name not in OPERATORS]
    extra = [name for name in OPERATORS if name not in names]
    if missing or extra:
        sys.exit(f"operators.txt and draw.py differ: {missing} {extra}")
    return names


# LINE SCANNING


def split_comment(text):
    """Return code and comment parts, with string literals left intact."""
    in_string = False
    for i, char in enumerate(text):
        if char == '"' and (i == 0 or text[i - 1] != "\\"):
            in_string = not in_string
        elif not in_string and text.startswith("//", i):
            return text[:i], text[i:]
    return text, ""


def balanced_end(code, start, open_char, close_char):
    depth = 0
    for i in range(start, len(code)):
        if code[i] == open_char:
            depth += 1
        elif code[i] == close_char:
            depth -= 1
            if depth == 0:
                return i
    return -1


def is_declaration(code):
    stripped = code.strip()
    word = re.match(r"[A-Za-z_]\w*", stripped)
    if not word:
        return False
    if word.group(0) in DECL_WORDS:
        return True
    # user types follow the _t and _e naming of the package
    return bool(
        re.match(r"[a-z]\w*_[te]\s+(\[[^\]]*\]\s*)*[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*[;,=)]", stripped)
    )


def eligible_lines(path):
    """Yield (line number, text) of statement lines in module bodies."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    state = "outside"
    in_block_comment = False
    skip_to_semicolon = False
    for number, text in enumerate(lines, start=1):
        code = text
        if in_block_comment:
            if "*/" not in code:
                continue
            in_block_comment = False
            code = code.split("*/", 1)[1]
        if "/*" in code:
            head, tail = code.split("/*", 1)
            if "*/" not in tail:
                in_block_comment = True
            code = head
            if tail.split("*/", 1)[-1].strip() and "*/" in tail:
                continue
        code, _ = split_comment(code)
        stripped = code.strip()

        if state == "outside":
            if re.match(r"\s*module\b", code):
                state = "header"
            continue
        if state == "header":
            if re.match(r"\s*\);", code):
                state = "body"
            continue
        if state == "assertions":
            if stripped.startswith("`endif"):
                state = "body"
            continue
        if state == "instance":
            if re.match(r"\s*\);", code):
                state = "body"
            continue

        if stripped.startswith("endmodule"):
            state = "outside"
            continue
        if stripped.startswith("`ifndef SYNTHESIS"):
            state = "assertions"
            continue
        if skip_to_semicolon:
            if ";" in code:
                skip_to_semicolon = False
            continue
        if not stripped or stripped.startswith("`"):
            continue
        if re.match(r"[a-z]\w*\s+(#\s*\(|[a-z]\w*\s*\()", stripped) and not re.match(
            r"(if|for|case|casez|unique|priority|assign|return|else|begin|always\w*)\b", stripped
        ):
            state = "instance"
            continue
        if is_declaration(code):
            if ";" not in code and not code.rstrip().endswith(("(", ")")):
                skip_to_semicolon = True
            continue
        if re.search(r"\b(assert|assume|cover|property|sequence)\b|\$(display|error|fatal|warning|info)", code):
            continue
        # generate branches and loops choose structure, not logic
        if re.search(r"\bbegin\s*:\s*g_\w+", code) and re.match(r"\s*(end\s+else\s+|else\s+)?(if|for)\b", code):
            continue
        if stripped.startswith("."):
            continue
        yield number, text


# CANDIDATE FAULTS


def assignment_ops(code):
    """Indices of assignment operators in a line."""
    found = []
    pos = len(code) - len(code.lstrip())
    while True:
        rest = code[pos:]
        match = re.match(r"(assign|else|begin|end)\s+", rest)
        if match:
            pos += match.end()
            continue
        match = re.match(r"(default|[A-Z_][\w]*|\d+'[bdh][0-9a-fA-F_]+)(\s*,\s*[A-Z_]\w*)*\s*:(?!:)\s*", rest)
        if match:
            pos += match.end()
            continue
        match = re.match(r"(if|else\s+if)\s*\(", rest)
        if match:
            close = balanced_end(code, pos + match.end() - 1, "(", ")")
            if close < 0:
                return found
            pos = close + 1
            while pos < len(code) and code[pos] == " ":
                pos += 1
            continue
        break
    rest = code[pos:]
    lvalue_end = -1
    if rest.startswith("{"):
        close = balanced_end(code, pos, "{", "}")
        lvalue_end = close + 1 if close >= 0 else -1
    else:
        match = re.match(r"[A-Za-z_]\w*", rest)
        if match:
            index = pos + match.end()
            while index < len(code):
                if code[index] == "[":
                    close = balanced_end(code, index, "[", "]")
                    if close < 0:
                        break
                    index = close + 1
                elif code[index] == "." and re.match(r"\.[A-Za-z_]", code[index:]):
                    index += len(re.match(r"\.[A-Za-z_]\w*", code[index:]).group(0))
                else:
                    break
            lvalue_end = index
    if lvalue_end < 0:
        return found
    match = re.match(r"\s*(<=|=)(?!=)", code[lvalue_end:])
    if match:
        found.append(lvalue_end + match.start(1))
    return found


def masks(code):
    """Per character: inside brackets, inside a string."""
    bracket = [0] * len(code)
    string = [False] * len(code)
    depth = 0
    in_string = False
    for i, char in enumerate(code):
        if char == '"':
            in_string = not in_string
        string[i] = in_string or char == '"'
        if not in_string:
            if char == "[":
                depth += 1
            bracket[i] = depth
            if char == "]":
                depth -= 1
    return bracket, string


def operand_before(code, index):
    i = index - 1
    while i >= 0 and code[i] == " ":
        i -= 1
    return i >= 0 and (code[i].isalnum() or code[i] in "_)]}'")


def term_after(code, index):
    """End index of the simple term that starts at or after index."""
    i = index
    while i < len(code) and code[i] == " ":
        i += 1
    if i >= len(code):
        return -1
    if code[i] in "({":
        close = balanced_end(code, i, code[i], ")" if code[i] == "(" else "}")
        return close + 1 if close >= 0 else -1
    match = re.match(r"[A-Za-z_]\w*", code[i:])
    if not match:
        return -1
    end = i + match.end()
    while end < len(code):
        if code[end] == "[":
            close = balanced_end(code, end, "[", "]")
            if close < 0:
                return -1
            end = close + 1
        elif re.match(r"\.[A-Za-z_]", code[end:]):
            end += len(re.match(r"\.[A-Za-z_]\w*", code[end:]).group(0))
        else:
            break
    return end


def replace(code, start, end, text):
    return code[:start] + text + code[end:]


def op_eq_ne(code, protected, bracket, string):
    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", code):
        if not string[match.start()]:
            new = "!=" if match.group(1) == "==" else "=="
            yield replace(code, match.start(), match.end(), new)


def op_relation(code, protected, bracket, string):
    for match in re.finditer(r"(?<![<>=!|\-])(<=|>=|<|>)(?![<>=])", code):
        if string[match.start()] or match.start() in protected:
            continue
        token = match.group(1)
        if token == ">" and code[match.start() - 1 : match.start()] in ("-", "="):
            continue
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[token]
        yield replace(code, match.start(), match.end(), swap)


def op_and_or(code, protected, bracket, string):
    for match in re.finditer(r"&&|\|\|", code):
        if not string[match.start()]:
            yield replace(code, match.start(), match.end(), "||" if match.group(0) == "&&" else "&&")


def op_add_sub(code, protected, bracket, string):
    for match in re.finditer(r"(?<![+\-])([+\-])(?![+\-:=>])", code):
        i = match.start()
        if string[i] or bracket[i] or not operand_before(code, i):
            continue
        if re.search(r"\d'?[eE]$", code[:i]):
            continue
        yield replace(code, i, i + 1, "-" if match.group(1) == "+" else "+")


def op_bit_and_or(code, protected, bracket, string):
    for match in re.finditer(r"(?<![&|~])([&|])(?![&|=\-])", code):
        i = match.start()
        if string[i] or not operand_before(code, i):
            continue
        yield replace(code, i, i + 1, "|" if match.group(1) == "&" else "&")


def op_xor_drop(code, protected, bracket, string):
    for match in re.finditer(r"(?<![~])\^(?![~=])", code):
        i = match.start()
        if string[i] or not operand_before(code, i):
            continue
        end = term_after(code, i + 1)
        if end < 0:
            continue
        start = i
        while start > 0 and code[start - 1] == " ":
            start -= 1
        yield replace(code, start, end, "")


def op_not_drop(code, protected, bracket, string):
    for match in re.finditer(r"!(?!=)|~(?![\^&|])", code):
        if not string[match.start()]:
            yield replace(code, match.start(), match.end(), "")


def op_cond_invert(code, protected, bracket, string):
    match = re.search(r"\bif\s*\(", code)
    if not match or string[match.start()]:
        return
    open_index = match.end() - 1
    close = balanced_end(code, open_index, "(", ")")
    if close < 0:
        return
    condition = code[open_index + 1 : close]
    yield replace(code, open_index + 1, close, "!(" + condition + ")")


def op_select_swap(code, protected, bracket, string):
    for match in re.finditer(r"\?", code):
        question = match.start()
        if string[question]:
            continue
        depth = 0
        colon = end = -1
        for i in range(question + 1, len(code)):
            char = code[i]
            if char in "([{":
                depth += 1
            elif char in ")]}":
                if depth == 0:
                    end = i
                    break
                depth -= 1
            elif char == "?" and depth == 0:
                break
            elif char == ":" and depth == 0 and colon < 0:
                colon = i
            elif char in ",;" and depth == 0:
                end = i
                break
        if colon < 0 or end < 0:
            continue
        first = code[question + 1 : colon].strip()
        second = code[colon + 1 : end].strip()
        if first and second and first != second:
            yield code[: question + 1] + " " + second + " : " + first + code[end:]


def op_const_flip(code, protected, bracket, string):
    for match in re.finditer(r"(?<![\w'])(1'b[01]|'[01])(?![\w])", code):
        if string[match.start()]:
            continue
        token = match.group(1)
        new = token[:-1] + ("1" if token[-1] == "0" else "0")
        yield replace(code, match.start(), match.end(), new)


def op_bound_off_by_one(code, protected, bracket, string):
    match = re.search(r"\bfor\s*\([^;]*;\s*\w+\s*(<=|<)\s*([^;]+?)\s*;", code)
    if match:
        yield replace(code, match.end(2), match.end(2), " - 1")


ENUM_NAMES = {}
CURRENT_FILE = [None]


def enum_names(paths):
    """Map each name declared with an enum type to that type and its packed dimensions."""
    paths = list(paths)
    texts = []
    for path in paths:
        with open(path) as handle:
            texts.append(handle.read())
    types = set()
    for text in texts:
        types.update(re.findall(r"typedef\s+enum\b[^{]*\{[^}]*\}\s*(\w+)\s*;", text))
    if not types:
        return {}
    pattern = re.compile(
        r"\b(" + "|".join(sorted(types)) + r")\s+((?:\[[^\]]*\]\s*)*)([A-Za-z_]\w*)"
    )
    names = {}
    for path, text in zip(paths, texts):
        # package fields are seen from every unit, other names from their own file
        scope = None if path.endswith("_pkg.sv") else os.path.basename(path)
        for match in pattern.finditer(text):
            names[(scope, match.group(3))] = (match.group(1), bool(match.group(2).strip()))
    return names


def enum_of(name):
    return ENUM_NAMES.get((CURRENT_FILE[0], name)) or ENUM_NAMES.get((None, name))


def op_rhs_zero(code, protected, bracket, string):
    for index in sorted(protected):
        width = 2 if code.startswith("<=", index) else 1
        end = code.find(";", index)
        if end < 0:
            continue
        rhs = code[index + width : end].strip()
        lvalue = code[:index].rstrip()
        if lvalue.endswith("}"):
            if any(enum_of(name) for name in re.findall(r"[A-Za-z_]\w*", lvalue)):
                continue
            zero = "'0"
        else:
            target = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", lvalue))[-1]
            zero = "'0"
            if enum_of(target):
                # an enum takes no '0, so zero goes through a cast of its type
                type_name, packed = enum_of(target)
                if packed and not re.search(r"\]\s*$", lvalue):
                    continue
                zero = f"{type_name}'(0)"
        if rhs and rhs != zero:
            yield code[: index + width] + " " + zero + code[end:]


OPERATORS = {
    "eq_ne": op_eq_ne,
    "relation": op_relation,
    "and_or": op_and_or,
    "add_sub": op_add_sub,
    "bit_and_or": op_bit_and_or,
    "xor_drop": op_xor_drop,
    "not_drop": op_not_drop,
    "cond_invert": op_cond_invert,
    "select_swap": op_select_swap,
    "const_flip": op_const_flip,
    "bound_off_by_one": op_bound_off_by_one,
    "rhs_zero": op_rhs_zero,
}


def candidates(text, order):
    code, comment = split_comment(text)
    protected = set(assignment_ops(code))
    bracket, string = masks(code)
    is_for = bool(re.match(r"\s*for\s*\(", code))
    found = []
    for name in order:
        if name == "rhs_zero" or (is_for and name != "bound_off_by_one"):
            continue
        for new in OPERATORS[name](code, protected, bracket, string):
            found.append((name, new + comment))
    if not found and not is_for:
        for new in op_rhs_zero(code, protected, bracket, string):
            found.append(("rhs_zero", new + comment))
    return [(name, new) for name, new in found if new != text]


# CLASSES


KEYWORDS = {"if", "else", "begin", "end", "assign", "case", "for", "int", "return", "default"}


def words(code):
    names = [n for n in re.findall(r"[A-Za-z_]\w*", code) if n not in KEYWORDS]
    parts = set()
    for name in names:
        parts.update(part.lower() for part in name.split("_") if part)
    return parts


def line_class(text):
    code, _ = split_comment(text)
    if re.match(r"\s*for\s*\(", code):
        return None
    protected = assignment_ops(code)
    if protected:
        lvalue = code[: protected[0]]
        lvalue = re.sub(r"\[[^\]]*\]", "", lvalue)
        lvalue = re.sub(r"\b(assign|else|begin|end|default)\b", "", lvalue)
        lvalue = re.sub(r"\bif\s*\(.*\)", "", lvalue)
        target = re.findall(r"[A-Za-z_]\w*", lvalue)
        target_words = set()
        for name in target[-1:]:
            target_words.update(part.lower() for part in name.split("_"))
        if target_words & CONTROL_WORDS:
            return "control"
        condition = re.match(r"\s*(else\s+)?if\s*(\(.*\))", code[: protected[0]])
        if condition and words(condition.group(2)) & CONTROL_WORDS:
            return "control"
        # a flag computed from control signals is control whatever its name
        rhs = code[protected[0] :].lstrip("<=").split(";")[0]
        names = [n for n in re.findall(r"(?<!')\b[a-z]\w*", rhs)]
        controls = [n for n in names if set(n.split("_")) & CONTROL_WORDS]
        if names and len(controls) == len(names):
            return "control"
        if controls and re.search(r"&&|\|\||==|!=|<|>", rhs):
            return "control"
        return "data"
    return "control" if words(code) & CONTROL_WORDS else "data"


# DRAW


def unit_files(file_list):
    base = os.path.dirname(file_list)
    files = []
    with open(file_list) as handle:
        for text in handle:
            text = text.split("//", 1)[0].strip()
            if text.startswith(("-F ", "-f ")):
                files += unit_files(os.path.join(base, text[3:].strip()))
                continue
            if not text or text.startswith(("+", "-")):
                continue
            if text.endswith("_pkg.sv") or "/" in text:
                continue
            files.append(os.path.relpath(os.path.join(base, text), ROOT))
    return files


def changed_lines(path, since):
    """Line numbers whose last change, followed across moves and copies, is not in since."""
    older = subprocess.run(
        ["git", "-C", ROOT, "rev-list", since], capture_output=True, text=True, check=True
    ).stdout.split()
    blame = subprocess.run(
        ["git", "-C", ROOT, "blame", "-C", "-C", "-M", "--line-porcelain", "--", path],
        capture_output=True,
        text=True,
        check=True,
    ).stdout
    older = set(older)
    found = set()
    for match in re.finditer(r"^([0-9a-f]{40}) \d+ (\d+)", blame, re.M):
        if match.group(1) not in older:
            found.add(int(match.group(2)))
    return found


def pool(files, order, since=None):
    rows = []
    for path in files:
        fresh = changed_lines(path, since) if since else None
        unit = os.path.splitext(os.path.basename(path))[0]
        CURRENT_FILE[0] = os.path.basename(path)
        entries = []
        for number, text in eligible_lines(os.path.join(ROOT, path)):
            if fresh is not None and number not in fresh:
                continue
            if "\t" in text:
                sys.exit(f"{path}:{number}: tab in line")
            entries.append([unit, path, number, line_class(text), text, candidates(text, order)])
        # a loop header takes the class of the statement that follows it
        for index, entry in enumerate(entries):
            if entry[3] is None:
                following = [e[3] for e in entries[index + 1 :] if e[3] is not None]
                entry[3] = following[0] if following else "data"
        rows.extend(entry for entry in entries if entry[5])
    return rows


def random_source(directory):
    path = os.path.join(directory, "random_source.bin")
    with open(path, "wb") as handle:
        block = SEED_TEXT
        written = 0
        while written < SOURCE_BYTES:
            block = hashlib.sha256(block).digest()
            handle.write(block)
            written += len(block)
    return path


def shuf(items, source):
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [item for item in result.stdout.split("\n") if item]


def shares(weights, total):
    """Largest-remainder split of total in proportion to weights."""
    whole = sum(weights.values())
    if whole == 0:
        return {key: 0 for key in weights}
    exact = {key: total * weight / whole for key, weight in weights.items()}
    result = {key: int(value) for key, value in exact.items()}
    left = total - sum(result.values())
    for key in sorted(exact, key=lambda k: (-(exact[k] - result[k]), k))[:left]:
        result[key] += 1
    return result


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for text in handle.read().split("\n"):
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                sys.exit(f"{path}: row with {len(fields)} fields: {text}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults into the mutant table.")
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--count", type=int, default=30, help="rows the table holds after the draw")
    parser.add_argument("--files", default=os.path.join(ROOT, "rtl", "lbo_small.f"))
    parser.add_argument("--list", action="store_true", help="print the eligible lines and stop")
    parser.add_argument(
        "--units", nargs="+", metavar="UNIT", help="draw only from these units, for example new ones"
    )
    parser.add_argument(
        "--since", metavar="COMMIT", help="draw only from lines changed after COMMIT, moves not counted"
    )
    args = parser.parse_args()

    order = read_operators()
    rtl = os.path.dirname(args.files)
    ENUM_NAMES.update(
        enum_names(
            os.path.join(rtl, name) for name in sorted(os.listdir(rtl)) if name.endswith(".sv")
        )
    )
    files = unit_files(args.files)
    if args.units:
        known = {os.path.splitext(os.path.basename(path))[0] for path in files}
        unknown = sorted(set(args.units) - known)
        if unknown:
            sys.exit(f"not in {args.files}: {' '.join(unknown)}")
        files = [path for path in files if os.path.splitext(os.path.basename(path))[0] in args.units]
    rows = pool(files, order, args.since)
    if args.list:
        for unit, path, number, kind, text, found in rows:
            print(f"{kind}\t{path}:{number}\t{len(found)}\t{text.strip()}")
        return

    existing = read_table(args.table)
    wanted = args.count - len(existing)
    if wanted <= 0:
        print(f"{args.table} already holds {len(existing)} rows, nothing drawn")
        return
    taken = {(row["file"], int(row["line"])) for row in existing}
    rows = [row for row in rows if (row[1], row[2]) not in taken]

    control_total = (args.count + 1) // 2 - sum(r["class"] == "control" for r in existing)
    data_total = wanted - control_total
    quota = {}
    for kind, total in (("control", control_total), ("data", data_total)):
        weights = {}
        for row in rows:
            if row[3] == kind:
                weights[row[0]] = weights.get(row[0], 0) + 1
        for unit, count in shares(weights, max(total, 0)).items():
            quota[(unit, kind)] = count

    with tempfile.TemporaryDirectory() as directory:
        source = random_source(directory)
        keyed = {f"{row[1]}:{row[2]}": row for row in rows}
        drawn = []
        for key in shuf(sorted(keyed), source):
            row = keyed[key]
            if quota.get((row[0], row[3]), 0) > 0:
                quota[(row[0], row[3])] -= 1
                drawn.append(row)
        pairs = []
        for position, row in enumerate(drawn):
            for choice in range(len(row[5])):
                pairs.append(f"{position}:{choice}")
        picked = {}
        for pair in shuf(pairs, source):
            position, choice = (int(part) for part in pair.split(":"))
            picked.setdefault(position, choice)

    next_id = 1 + max((int(row["id"].lstrip("M")) for row in existing), default=0)
    new_rows = []
    in_file_order = sorted(range(len(drawn)), key=lambda p: (drawn[p][1], drawn[p][2]))
    for count, position in enumerate(in_file_order):
        unit, path, number, kind, text, found = drawn[position]
        operator, new_text = found[picked[position]]
        new_rows.append(
            {
                "id": f"M{next_id + count:02d}",
                "unit": unit,
                "file": path,
                "line": str(number),
                "class": kind,
                "operator": operator,
                "test": UNIT_TESTS.get(unit, TOP_TEST),
                "old": text,
                "new": new_text,
            }
        )

    write_header = not existing
    with open(args.table, "a") as handle:
        if write_header:
            handle.write(NOTICE + "\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"{len(new_rows)} rows added to {args.table}, {len(existing) + len(new_rows)} in all")


if __name__ == "__main__":
    main()
