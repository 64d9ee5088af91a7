# ============================================================================
# report_blocks.py : block table and worst paths of the bottom-up run
# ============================================================================

import pathlib
import re
import sys

ELAPSED = re.compile(r"Elapsed time: (\S+)\[h:\]min:sec.*Peak memory: (\d+)KB")
CELLS = re.compile(r"^\s+(\d+)\s+\S+\s+cells$", re.M)
PIN = re.compile(r"[v^] (\S+) \((\S+)\)$")
BIT = re.compile(r"\[\d+\]")


def seconds(text):
    total = 0.0
    for part in text.split(":"):
        total = total * 60 + float(part)
    return total


def step(log):
    found = ELAPSED.findall(log.read_text()) if log.exists() else []
    if not found:
        sys.exit(f"no elapsed time in {log}")
    elapsed, peak = found[-1]
    return seconds(elapsed), int(peak) / 1e6


def cell_count(stat):
    found = CELLS.findall(stat.read_text()) if stat.exists() else []
    if not found:
        sys.exit(f"no cell count in {stat}")
    return int(found[-1])


# ---- units of a path ----
# A pin of a child block's model is named by that block, any other pin by
# the block that was timed and the kept module below it.
def crossed(lines, block, names):
    units = []
    pins = []
    for line in lines:
        found = PIN.search(line)
        if not found:
            continue
        parts = found.group(1).replace("\\", "").split("/")
        name = names.get(found.group(2), block)
        if found.group(2) in names:
            pins.append(BIT.sub("", found.group(1)))
        elif len(parts) > 2:
            name += "." + re.sub(r"^(g_\w+\[\d+\]\.)?u_", "", parts[0])
        if not units or units[-1] != name:
            units.append(name)
    return units, tuple(pins)


def paths(report, block, names):
    text = report.read_text()
    found = []
    for chunk in text.split("Startpoint: ")[1:]:
        start = chunk.split()[0]
        end = re.search(r"Endpoint: (\S+)", chunk).group(1)
        slack = re.search(r"(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", chunk)
        arrival = chunk.split("data arrival time")[0].splitlines()
        if slack is None:
            sys.exit(f"unreadable path in {report}")
        units, pins = crossed(arrival, block, names)
        found.append((float(slack.group(1)), block, start, end, units, pins))
    return found


# ---- blocks ----
build = pathlib.Path(sys.argv[1])
allow_missing = "--allow-missing" in sys.argv
rows = []
missing = []
for line in (build / "blocks.txt").read_text().splitlines():
    name, top, run = line.split()
    run = pathlib.Path(run)
    tag = run.name
    if not (run / "stamp").exists():
        missing.append(name)
        continue
    elapsed, peak = step(run / "logs/asap7/ocotea" / tag / "1_2_yosys.log")
    cells = cell_count(run / "reports/asap7/ocotea" / tag / "synth_stat.txt")
    rows.append((name, cells, elapsed, peak))

elaborate = build.parent / f"elaborate-{build.name}"
cut_time, cut_peak = step(
    elaborate / "logs/asap7/ocotea" / elaborate.name / "1_1_yosys_canonicalize.log"
)

print(f"{'Block':<16} {'Cells':>9} {'Time (s)':>9} {'Peak (GB)':>9}")
for name, cells, elapsed, peak in rows:
    print(f"{name:<16} {cells:>9,} {elapsed:>9.0f} {peak:>9.2f}")
print(f"{'elaboration':<16} {'':>9} {cut_time:>9.0f} {cut_peak:>9.2f}")
print(f"{'sum of blocks':<16} {sum(r[1] for r in rows):>9,} "
      f"{sum(r[2] for r in rows):>9.0f} {max((r[3] for r in rows), default=0):>9.2f}")
if missing:
    print(f"no netlist: {' '.join(missing)}")

# ---- timing over the child models ----
names = {}
for line in (build / "blocks.txt").read_text().splitlines():
    name, top, run = line.split()
    names[top] = name

timing = build / "timing"
found = []
boxes = []
print()
print(f"{'Timed block':<16} {'Cells':>9} {'WNS (ps)':>9} {'Time (s)':>9} {'Peak (GB)':>9}")
for line in (timing / "timed.txt").read_text().splitlines():
    name = line.split()[0]
    log = (timing / f"{name}.log").read_text()
    usage = (timing / f"{name}.time").read_text()
    linked = re.search(r"^cells (\d+)", log, re.M)
    worst = re.search(r"^worst slack max (\S+)", log, re.M)
    wall = re.search(r"Elapsed \(wall clock\) time.*: (\S+)", usage)
    rss = re.search(r"Maximum resident set size \(kbytes\): (\d+)", usage)
    if not (linked and worst and wall and rss):
        sys.exit(f"timing of {name} incomplete")
    boxes += [(name, box) for box in re.findall(r"^black box (\S+)", log, re.M)]
    print(f"{name:<16} {int(linked.group(1)):>9,} {worst.group(1):>9} "
          f"{seconds(wall.group(1)):>9.0f} {int(rss.group(1)) / 1e6:>9.2f}")
    found += paths(timing / f"{name}.rpt", name, names)

for name, box in boxes:
    print(f"{name}: {names.get(box, box)} is a black box")

# ---- worst paths ----
# The bits of one bus share a path, and the blocks of the four sub-cores
# repeat it, so a path is listed once, by its worst bit, with the blocks it
# was found in.
def family(name):
    return re.sub(r"\d+$", "", name)


found.sort(key=lambda path: path[0])
listed = {}
for slack, block, start, end, units, pins in found:
    key = (family(block), BIT.sub("", start), BIT.sub("", end),
           tuple(family(unit) for unit in units), pins)
    if key not in listed:
        listed[key] = [slack, [], start, end, units]
    if block not in listed[key][1]:
        listed[key][1].append(block)

worst = min((path[0] for path in found), default=None)
print()
print(f"worst slack {worst:.1f} ps" if worst is not None else "worst slack none")
for number, (slack, blocks, start, end, units) in enumerate(list(listed.values())[:20], 1):
    print(f"{number:>2} {slack:>8.1f} {', '.join(blocks)}: {start} -> {end}")
    print(f"   {' > '.join(units)}")

if missing and not allow_missing:
    sys.exit(f"{len(missing)} blocks have no netlist")
