#!/usr/bin/env python3
# ============================================================================
# draw.py : draws one-line RTL mutants with shuf
# ============================================================================
import argparse
import hashlib
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))

UNITS = ["launch", "fetch", "issue", "collect", "exec", "lsu", "l1"]

UNIT_TEST = {
    "launch": "test-launch",
    "fetch": "test-icache",
    "issue": "test-issue",
    "collect": "test-collect",
    "lsu": "test-lsu",
    "l1": "test-l1",
}

# The execution units have one test per block
EXEC_TEST = {
    "oc_alu": "test-alu",
    "oc_alu_lane": "test-alu",
    "oc_fma": "test-alu",
    "oc_fp_misc": "test-alu",
    "oc_int_unit": "test-alu",
    "oc_sfu": "test-sfu",
    "oc_sfu_lane": "test-sfu",
    "oc_sfu_table": "test-sfu",
    "oc_variant": "test-variant",
    "oc_dp4a_lane": "test-variant",
}

CONTROL_PARTS = {
    "valid", "vld", "ready", "rdy", "en", "enable", "state", "cnt", "count", "sel", "select",
    "ptr", "grant", "gnt", "go", "accept", "push", "pop", "fire", "stall", "busy"
}
CONTROL_ENDINGS = ("valid", "ready", "enable")

HEADER = """\
# ============================================================================
# mutants.tsv : deliberate RTL faults for the mutant run
# ============================================================================
# Every row is a deliberate test bug. The runner applies it to a copy of the
# tree under build/mutants/ and never to the product sources.
"""

COLUMNS = ["id", "file", "line", "unit", "class", "operator", "test", "old", "new"]


# ---- source reading ----
def git(*args):
    return subprocess.run(["git"] + list(args), check=True, capture_output=True,
                          text=True).stdout


def strip_comment(text, in_block):
    """Code part of a line, and whether a block comment is still open."""
    out = ""
    i = 0
    while i < len(text):
        if in_block:
            end = text.find("*/", i)
            if end < 0:
                return out, True
            i = end + 2
            in_block = False
        elif text.startswith("//", i):
            break
        elif text.startswith("/*", i):
            in_block = True
            i += 2
        elif text[i] == '"':
            end = text.find('"', i + 1)
            end = len(text) if end < 0 else end + 1
            out += text[i:end]
            i = end
        else:
            out += text[i]
            i += 1
    return out, in_block


def logic_lines(lines):
    """Yields (number, code) for lines inside always blocks, assigns and functions."""
    in_comment = False
    mode = None
    depth = 0
    for number, text in enumerate(lines, 1):
        code, in_comment = strip_comment(text, in_comment)
        if not code.strip():
            continue
        begins = len(re.findall(r"\bbegin\b", code))
        ends = len(re.findall(r"\bend\b", code))
        if mode is None:
            if re.match(r"\s*always(_ff|_comb|_latch)?\b", code):
                if begins:
                    mode, depth = "block", begins - ends
                else:
                    mode = "statement"
                    rest = re.sub(r"^\s*always\w*\s*(@\s*\([^)]*\))?", "", code)
                    if rest.strip():
                        yield number, code
                    if code.rstrip().endswith(";"):
                        mode = None
                continue
            if re.match(r"\s*assign\b", code):
                yield number, code
                if not code.rstrip().endswith(";"):
                    mode = "statement"
                continue
            if re.match(r"\s*function\b", code):
                mode = "function"
            continue
        if mode == "function":
            if re.match(r"\s*endfunction\b", code):
                mode = None
            else:
                yield number, code
            continue
        yield number, code
        if mode == "statement":
            if code.rstrip().endswith(";"):
                mode = None
        else:
            depth += begins - ends
            if depth <= 0:
                mode = None


# ---- classification ----
def target_names(code):
    """Names on the left of an assignment, or None for a line without one."""
    body = re.sub(r"^\s*(end\s+)?(else\s+)?", "", code)
    body = re.sub(r"^\s*(assign\s+)", "", body)
    body = re.sub(r"^(default|[\w']+(::\w+)?(\s*,\s*[\w']+(::\w+)?)*)\s*:\s+(?=\S)", "", body)
    match = re.match(r"\s*(\{[^}]*\}|[A-Za-z_][\w.\[\]:+\-' ()]*?)\s*(<=|\|=|&=|\^=|\+=|-=|=)(?!=)",
                     body)
    if not match:
        return None
    names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", match.group(1)))
    return names


def is_condition(code):
    return re.match(r"\s*(end\s+)?(else\s+)?(if|unique\s+case|priority\s+case|case|casez)\s*\(",
                    code) is not None


def is_control(code, last_target):
    if is_condition(code):
        return True
    names = target_names(code)
    if names is None:
        names = last_target or []
    for name in names:
        for part in name.lower().split("_"):
            if part in CONTROL_PARTS or part.endswith(CONTROL_ENDINGS):
                return True
    return False


# ---- operators ----
def load_operators(path):
    ops = []
    for raw in open(path):
        if raw.startswith("#") or not raw.strip():
            continue
        name, old, new, _ = raw.rstrip("\n").split("\t")
        ops.append((name, old, new))
    return ops


def depth_map(code):
    """Bracket and brace depth at every character."""
    depth = []
    level = 0
    for ch in code:
        if ch in "[{":
            level += 1
        depth.append(level)
        if ch in "]}":
            level -= 1
    return depth


def close_paren(code, start):
    level = 0
    for i in range(start, len(code)):
        if code[i] == "(":
            level += 1
        elif code[i] == ")":
            level -= 1
            if level == 0:
                return i
    return -1


def balanced(text):
    level = 0
    for ch in text:
        level += {"(": 1, ")": -1}.get(ch, 0)
        if level < 0:
            return False
    return level == 0


def apply_text(code, old, new):
    depth = depth_map(code)
    start = 0
    while True:
        at = code.find(old, start)
        if at < 0:
            return None
        if depth[at] == 0:
            return code[:at] + new + code[at + len(old):]
        start = at + 1


def apply_special(name, code):
    depth = depth_map(code)
    if name == "invert_cond":
        match = re.match(r"(\s*(end\s+)?(else\s+)?if\s*)\(", code)
        if not match:
            return None
        open_at = match.end() - 1
        shut = close_paren(code, open_at)
        if shut < 0:
            return None
        return code[:open_at] + "(!" + code[open_at:shut + 1] + ")" + code[shut + 1:]
    if name == "const_plus_one":
        for match in re.finditer(r"(?<![\w'.$])(\d+)(?![\w'.{])", code):
            if depth[match.start()] == 0:
                value = int(match.group(1)) + 1
                return code[:match.start()] + str(value) + code[match.end():]
        return None
    if name == "drop_term":
        operand = r"[!~]?[A-Za-z_][\w]*(\[[^\]]*\])*(\.[A-Za-z_]\w*(\[[^\]]*\])*)*"
        for match in re.finditer(r"\s(&&|\|\|)\s" + operand + r"(?=\s*[);]|\s+(&&|\|\|)\s)",
                                 code):
            if depth[match.start()] == 0:
                return code[:match.start()] + code[match.end():]
        return None
    if name == "swap_ternary":
        if code.count("?") != 1 or code.count(" : ") != 1 or not code.rstrip().endswith(";"):
            return None
        ask = code.index("?")
        colon = code.index(" : ")
        if colon < ask or depth[ask] != 0:
            return None
        body = code.rstrip()
        first = body[ask + 1:colon].strip()
        second = body[colon + 3:-1].strip()
        if not first or not second or first == second:
            return None
        if not (balanced(first) and balanced(second)):
            return None
        return body[:ask + 1] + " " + second + " : " + first + ";"
    if name == "enable_stuck0":
        names = target_names(code)
        if not names or is_condition(code):
            return None
        if not any({"en", "enable"} & set(n.lower().split("_")) for n in names):
            return None
        match = re.match(r"(.*?[^<>=!]=\s*)(.+);\s*$", code)
        if not match or match.group(2).strip() in ("'0", "1'b0"):
            return None
        return match.group(1) + "'0;"
    raise ValueError(name)


def mutations(code, ops):
    found = []
    for name, old, new in ops:
        if old == "-":
            mutated = apply_special(name, code)
        else:
            mutated = apply_text(code, old, new)
        if mutated is not None and mutated != code:
            found.append((name, mutated))
    return found


# ---- candidates ----
def unit_of(path):
    return path.split("/")[1]


def test_of(path):
    unit = unit_of(path)
    if unit == "exec":
        return EXEC_TEST[os.path.splitext(os.path.basename(path))[0]]
    return UNIT_TEST[unit]


def candidates(rev, ops):
    files = git("ls-tree", "-r", "--name-only", rev, "rtl/").split()
    rows = []
    for path in sorted(files):
        parts = path.split("/")
        if len(parts) != 3 or parts[1] not in UNITS or not path.endswith(".sv"):
            continue
        # unit packages hold types and constants that the testbenches share
        if path.endswith("_pkg.sv"):
            continue
        lines = git("show", f"{rev}:{path}").split("\n")
        last_target = None
        for number, code in logic_lines(lines):
            stripped = code.strip()
            names = target_names(code)
            if names is not None:
                last_target = names
            if "rst_n" in code or re.match(r"(for|while)\b", stripped) or "$" in stripped:
                continue
            found = mutations(code, ops)
            if not found:
                continue
            kind = "control" if is_control(code, last_target) else "datapath"
            rows.append((path, number, kind, lines[number - 1], found))
            if stripped.endswith(";"):
                last_target = None
    return rows


def random_source(seed, path):
    """A fixed byte stream for shuf, from a SHA-256 counter."""
    with open(path, "wb") as out:
        for block in range(4096):
            out.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuffled(keys, seed, work):
    source = os.path.join(work, f"random-{seed.replace('/', '-')}.bin")
    listing = os.path.join(work, f"lines-{seed.replace('/', '-')}.txt")
    random_source(seed, source)
    with open(listing, "w") as out:
        out.write("".join(k + "\n" for k in keys))
    result = subprocess.run(["shuf", f"--random-source={source}", listing], check=True,
                            capture_output=True, text=True).stdout
    return result.split()


def pick(order, count, first_unit, taken):
    """Round robin over the units, each taking its next line from the shuffled order."""
    queues = {u: [k for k in order if k.split("/")[1] == u and k not in taken] for u in UNITS}
    chosen = []
    turn = first_unit
    while len(chosen) < count and any(queues.values()):
        unit = UNITS[turn % len(UNITS)]
        if queues[unit]:
            chosen.append(queues[unit].pop(0))
        turn += 1
    return chosen


def choose_operator(path, number, found):
    digest = hashlib.sha256(f"{path}:{number}".encode()).digest()
    return found[int.from_bytes(digest[:4], "big") % len(found)]


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    for raw in open(path):
        if raw.startswith("#") or not raw.strip():
            continue
        fields = raw.rstrip("\n").split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rev", default="HEAD")
    parser.add_argument("--seed", required=True)
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--work", default="build/mutants/draw")
    parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    args = parser.parse_args()

    os.makedirs(args.work, exist_ok=True)
    ops = load_operators(os.path.join(HERE, "operators.tsv"))
    rev = git("rev-parse", args.rev).strip()
    pool = {f"{path}:{number}": (path, number, kind, text, found)
            for path, number, kind, text, found in candidates(rev, ops)}

    if args.list:
        for key, (path, number, kind, text, found) in pool.items():
            print(f"{kind:8s} {key:40s} {' '.join(n for n, _ in found)}")
        return 0

    existing = read_table(args.table)
    taken = {f"{r['file']}:{r['line']}" for r in existing}
    control = [k for k, v in pool.items() if v[2] == "control"]
    datapath = [k for k, v in pool.items() if v[2] == "datapath"]
    chosen = pick(shuffled(control, args.seed + "/control", args.work), args.control, 0, taken)
    chosen += pick(shuffled(datapath, args.seed + "/datapath", args.work), args.datapath, 1,
                   taken)
    chosen.sort(key=lambda k: (UNITS.index(k.split("/")[1]), k.split(":")[0],
                               int(k.split(":")[1])))

    # Rows whose line is gone leave the table, so numbering continues after the highest id
    next_id = max((int(r["id"][1:]) for r in existing), default=0) + 1
    new_rows = []
    for key in chosen:
        path, number, kind, text, found = pool[key]
        name, mutated = choose_operator(path, number, found)
        tail = text[text.index("//"):].strip() if "//" in text else ""
        new_text = (mutated.strip() + " " + tail).strip()
        new_rows.append([f"M{next_id:02d}", path, str(number), unit_of(path), kind, name,
                         test_of(path), text.strip(), new_text])
        next_id += 1

    fresh = not existing
    with open(args.table, "a") as out:
        if fresh:
            out.write(HEADER)
        out.write(f"# draw: seed {args.seed}, revision {rev}, {args.control} control and "
                  f"{args.datapath} datapath lines\n")
        if fresh:
            out.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            out.write("\t".join(row) + "\n")
    print(f"{len(new_rows)} rows added to {args.table} from {len(pool)} candidate lines")
    return 0


if __name__ == "__main__":
    sys.exit(main())
