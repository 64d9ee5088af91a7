#!/usr/bin/env python3
# ============================================================================
# coverage.py : merges test coverage and checks it against the goal
# ============================================================================
import argparse
import collections
import glob
import os
import re
import subprocess
import sys

# Exit status: a broken run and a figure below the goal are told apart
MET = 0
BROKEN = 1
BELOW_GOAL = 3

HEADER = "# SystemC::Coverage-3"
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
EXCLUSION_LINE = re.compile(r"^(\S+?)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)$")


class Broken(Exception):
    pass


def fields_of(key):
    """Verilator's point key: fields separated by 0x01, name and value by 0x02."""
    fields = {}
    for item in key.split("\x01"):
        if item:
            name, separator, value = item.partition("\x02")
            if not separator:
                raise Broken("field without a value: %r" % item)
            fields[name] = value
    return fields


def check_file(path):
    """Every line of a coverage file must be the header, a comment or a point."""
    try:
        with open(path, errors="strict") as handle:
            lines = handle.read().splitlines()
    except (OSError, UnicodeDecodeError) as error:
        raise Broken("%s: unreadable (%s)" % (path, error))
    if not lines or lines[0] != HEADER:
        raise Broken("%s: no coverage header" % path)
    points = 0
    for number, line in enumerate(lines[1:], 2):
        if line.startswith("C '") and POINT_LINE.match(line):
            points += 1
        elif not line.startswith("#"):
            raise Broken("%s:%d: line not parsed: %s" % (path, number, line[:80]))
    if points == 0:
        raise Broken("%s: no coverage points" % path)


def read_file_list(path, seen=None):
    """Source files of a Verilator file list, nested -F lists included."""
    seen = seen if seen is not None else set()
    base = os.path.dirname(path)
    files = []
    for line in open(path):
        line = line.split("//", 1)[0].strip()
        if not line or line.startswith("+"):
            continue
        if line.startswith("-F"):
            nested = os.path.normpath(os.path.join(base, line[2:].strip()))
            if nested not in seen:
                seen.add(nested)
                files += read_file_list(nested, seen)
        elif not line.startswith("-"):
            files.append(os.path.normpath(os.path.join(base, line)))
    return files


def read_exclusions(path):
    exclusions = []
    for number, raw in enumerate(open(path), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        match = EXCLUSION_LINE.match(line)
        if not match:
            raise Broken("%s:%d: exclusion without a reason: %s" % (path, number, line))
        name, first, last, reason = match.groups()
        first = int(first) if first else None
        last = int(last) if last else first
        exclusions.append({"where": "%s:%d" % (path, number), "file": name, "first": first,
                           "last": last, "reason": reason, "used": 0})
    return exclusions


def excluded(exclusions, source, line):
    for exclusion in exclusions:
        if exclusion["file"] != source:
            continue
        if exclusion["first"] is None or exclusion["first"] <= line <= exclusion["last"]:
            exclusion["used"] += 1
            return True
    return False


def merge(files, merged):
    """verilator_coverage sums the points of every file into one."""
    command = ["verilator_coverage", "--write", merged] + files
    proc = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if proc.returncode != 0 or not os.path.exists(merged):
        raise Broken("verilator_coverage failed with %d: %s" % (proc.returncode, proc.stdout[-400:]))


def lines_of(spans):
    """Source lines of a point, from Verilator's list of lines and ranges (106-108,117)."""
    numbers = []
    for span in spans.split(","):
        first, _, last = span.partition("-")
        numbers += range(int(first), int(last or first) + 1)
    return numbers


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def share(hit, total):
    return "%.1f%%" % percent(hit, total) if total else "-"


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, help="one folder of coverage files per test")
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--scope", nargs="+", required=True, help="file lists of the shipped RTL")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", default="", help="known failures of make test")
    parser.add_argument("tests", nargs="+")
    return parser.parse_args()


def main(args):
    # Inputs. A known failure that stopped on an assertion wrote no file. It
    # is named and left out, and the figures are those of the other tests.
    known = set()
    if args.known:
        for line in open(args.known):
            known.update(line.split("#", 1)[0].split()[:1])
    missing = [t for t in args.tests if not glob.glob(os.path.join(args.dir, t, "*.dat"))]
    for test in missing:
        if test in known:
            print("KNOWN FAIL: %s wrote no coverage file and is left out of the figures" % test)
        else:
            print("BROKEN: %s wrote no coverage file under %s" % (test, os.path.join(args.dir, test)))
    if set(missing) - known:
        return BROKEN
    files = sorted(f for t in args.tests for f in glob.glob(os.path.join(args.dir, t, "*.dat")))
    for path in files:
        check_file(path)
    if not files:
        raise Broken("no coverage file")
    print("coverage files: %d from %d tests, %d known failures left out"
          % (len(files), len(args.tests) - len(missing), len(missing)))

    # Merge
    merged = os.path.join(args.dir, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    merge(files, merged)
    check_file(merged)

    # Points by source position, summed over instances and tests
    scope = {f for path in args.scope for f in read_file_list(path)}
    exclusions = read_exclusions(args.exclusions)
    lines = collections.Counter()
    branches = collections.Counter()
    covers = collections.Counter()
    for line in open(merged):
        match = POINT_LINE.match(line.rstrip("\n"))
        if not match:
            continue
        fields = fields_of(match.group(1))
        try:
            source, kind, number = fields["f"], fields["t"], int(fields["l"])
        except (KeyError, ValueError):
            raise Broken("point without file, type or line: %s" % line[:120])
        count = int(match.group(2))
        if kind == "user" or fields.get("page", "").startswith("v_user"):
            covers[(source, number, fields.get("o", ""))] += count
            continue
        if source not in scope:
            continue
        if kind not in ("line", "branch"):
            raise Broken("point of unknown type %s in %s:%d" % (kind, source, number))
        if kind == "branch":
            branches[(source, number, fields.get("n", ""), fields.get("o", ""))] += count
        for covered in lines_of(fields.get("S", str(number))):
            lines[(source, covered)] += count

    # A source line counts as hit when any point that spans it was hit
    table = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    misses = []
    points = [(("line", source, number, ""), count) for (source, number), count in lines.items()]
    points += [(("branch", source, number, comment), count)
               for (source, number, column, comment), count in branches.items()]
    for (kind, source, number, comment), count in sorted(points, key=lambda p: p[0][1:3]):
        if excluded(exclusions, source, number):
            continue
        unit = source.split(os.sep)[1] if source.count(os.sep) > 1 else source
        for name in (unit, "total"):
            table[name][kind][1] += 1
            table[name][kind][0] += 1 if count else 0
        if not count:
            misses.append("%s:%d %s %s" % (source, number, kind, comment))
    unused = [e for e in exclusions if not e["used"]]
    for exclusion in unused:
        print("BROKEN: %s excludes nothing" % exclusion["where"])
    if unused:
        return BROKEN
    if not table:
        raise Broken("no line or branch point of the shipped RTL")

    with open(os.path.join(args.dir, "missed.txt"), "w") as handle:
        handle.write("\n".join(misses) + "\n")
    print()
    print("%-10s %9s %9s %8s %9s %9s %8s" % ("unit", "lines", "hit", "lines", "branches", "hit",
                                            "branches"))
    for unit in sorted(table, key=lambda u: (u == "total", u)):
        line_hit, line_total = table[unit]["line"]
        branch_hit, branch_total = table[unit]["branch"]
        print("%-10s %9d %9d %8s %9d %9d %8s" % (
            unit, line_total, line_hit, share(line_hit, line_total), branch_total, branch_hit,
            share(branch_hit, branch_total)))
    print("points not hit: %s" % os.path.join(args.dir, "missed.txt"))

    # Cover properties of the checkers
    print()
    print("cover properties: %d" % len(covers))
    for (source, number, name), count in sorted(covers.items()):
        print("%10d  %s:%d %s" % (count, source, number, name))
    never = [key for key, count in covers.items() if count == 0]

    # Verdict
    line_figure = percent(*table["total"]["line"])
    branch_figure = percent(*table["total"]["branch"])
    shortfalls = []
    if line_figure < args.goal:
        shortfalls.append("line coverage %.1f%% is below the goal of %g%%" % (line_figure, args.goal))
    if branch_figure < args.goal:
        shortfalls.append("branch coverage %.1f%% is below the goal of %g%%"
                          % (branch_figure, args.goal))
    if never:
        shortfalls.append("%d of %d cover properties were never hit (count 0 above)"
                          % (len(never), len(covers)))
    print()
    if not shortfalls:
        print("coverage goal met: lines %.1f%%, branches %.1f%%, %d of %d cover properties hit"
              % (line_figure, branch_figure, len(covers), len(covers)))
        return MET
    for shortfall in shortfalls:
        print("MISS:", shortfall)
    return BELOW_GOAL


if __name__ == "__main__":
    try:
        status = main(parse_args())
    except Broken as error:
        print("BROKEN:", error)
        status = BROKEN
    sys.exit(status)
