#!/usr/bin/env python3
# ============================================================================
# oc_run_case.py : runs one modelled case on the testbench and compares
# ============================================================================
import argparse
import os
import re
import subprocess
import sys
import zlib

DRAIN_LIMIT = 64
DRAIN_LINE = re.compile(r"drain max (\d+) cycles")
FORCED_LINE = re.compile(r"exclusive write failures forced (\d+), left (\d+)")


def read_lines(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return [line.strip() for line in handle if line.strip() and not line.startswith("#")]


# TIME TAG ACCEPT DONE: the cycles of a descriptor's last beat and of its completion
def times_of(path):
    times = {}
    for line in read_lines(path):
        fields = line.split()
        if fields[0] == "TIME" and len(fields) == 4:
            times[int(fields[1], 16)] = (int(fields[2]), int(fields[3]))
    return times


def stats_of(path):
    stats = {}
    for line in read_lines(path):
        fields = line.split()
        if fields[0] == "STAT" and len(fields) == 3:
            stats[fields[1]] = int(fields[2])
    return stats


# Targets that a case must meet, measured from the testbench's counters
def check_targets(case, stats, config):
    failures = []
    subcores = 1 if config.startswith("pnr") else 4
    if stats.get("tb_errors", 1) != 0:
        failures.append("testbench reported %d errors" % stats.get("tb_errors", -1))
    if stats.get("axi_protocol_errors", 1) != 0:
        failures.append("AXI protocol errors: %d" % stats.get("axi_protocol_errors", -1))
    if case == "fma_loop":
        busy = stats["fp32_busy"]
        window = stats["issue_window_cycles"] if "issue_window_cycles" in stats else stats["cycles"]
        occupancy = busy / float(window * subcores)
        print("FP32 lane occupancy %.1f%% (%d half-warp cycles over %d cycles x %d sub-cores)"
              % (100.0 * occupancy, busy, window, subcores))
        if occupancy < 0.90:
            failures.append("FP32 occupancy %.1f%% below 90%%" % (100.0 * occupancy))
    if case == "vadd":
        print("AXI reads in flight, maximum %d" % stats["axi_reads_max_outstanding"])
        if stats["axi_reads_max_outstanding"] < 64:
            failures.append("only %d reads in flight, 64 required" % stats["axi_reads_max_outstanding"])
    return failures


# Clean CTAs whose load rate a case prints, per half of the run, and the
# bytes that each of them loads
LOAD_RATE_CASES = {
    "ret_flood": ((("without the flood", (0xE01, 0xE02)), ("with the flood", (0xE11, 0xE12))), 49152),
}

# Pairs of CTAs of which the first must complete before the second
ORDER_CASES = {
    "sfu_starve": ((0xE21, 0xE20), (0xE21, 0xE22), (0xE21, 0xE23)),
}

# CTAs that run a loop of dependent loads, printed as cycles per load from
# the last descriptor beat to the completion, and the loads of each
LOAD_LATENCY_CASES = {
    "hits_under_misses": ((("alone", 0xC60), ("beside the misses", 0xC62)), 100),
}


# Load rate: the clean CTAs' load bytes over the cycles from the first one's
# last descriptor beat to the last one's completion
def check_timing(case, times):
    failures = []
    if case in LOAD_RATE_CASES:
        halves, size = LOAD_RATE_CASES[case]
        for name, tags in halves:
            if any(tag not in times for tag in tags):
                failures.append("no completion time for the clean CTAs %s" % name)
                continue
            start = min(times[tag][0] for tag in tags)
            end = max(times[tag][1] for tag in tags)
            print("load rate %s: %d bytes in %d cycles, %.2f bytes per cycle"
                  % (name, size * len(tags), end - start, size * len(tags) / float(end - start)))
    if case in LOAD_LATENCY_CASES:
        runs, loads = LOAD_LATENCY_CASES[case]
        for name, tag in runs:
            if tag not in times:
                failures.append("no completion time for CTA %08x" % tag)
                continue
            cycles = times[tag][1] - times[tag][0]
            print("hit loop %s (CTA %08x): %d loads in %d cycles, %.1f cycles per load"
                  % (name, tag, loads, cycles, cycles / float(loads)))
    for first, second in ORDER_CASES.get(case, ()):
        if first not in times or second not in times:
            failures.append("no completion time for CTA %08x or %08x" % (first, second))
            continue
        print("CTA %08x completed at cycle %d, CTA %08x at cycle %d"
              % (first, times[first][1], second, times[second][1]))
        if times[first][1] >= times[second][1]:
            failures.append("CTA %08x completed after CTA %08x" % (first, second))
    return failures


# A case whose model expects a FAULT completion kills a CTA
def kills_a_cta(expect_path):
    for line in read_lines(expect_path):
        fields = line.split()
        if fields[0] == "DONE" and len(fields) == 4 and fields[2] == "1":
            return True
    return False


# The drain checker prints its largest drain at the end of the simulation
def check_drain(drains, expect_path):
    if drains:
        worst = max(drains)
        print("drain after kill, maximum %d cycles (limit %d)" % (worst, DRAIN_LIMIT))
        if worst > DRAIN_LIMIT:
            return ["drain of %d cycles exceeds %d" % (worst, DRAIN_LIMIT)]
        return []
    if kills_a_cta(expect_path):
        return ["no drain figure printed, although the case kills a CTA"]
    return []


# Every exclusive-write failure that the case forces must have been used
def check_forced(forced, case_dir):
    if not os.path.exists(os.path.join(case_dir, "excl_fail.txt")):
        return []
    if not forced:
        return ["the AXI memory printed no count of forced exclusive failures"]
    used, left = forced[-1]
    print("exclusive write failures forced %d, %d left unused" % (used, left))
    return ["%d forced exclusive failures left unused" % left] if left else []


# Every case starts from random initial values, drawn from a seed of its own
# that follows from its name. A case file that sets either option keeps it.
def initial_state(case, plusargs):
    options = []
    if not any(p.startswith("+verilator+rand+reset+") for p in plusargs):
        options.append("+verilator+rand+reset+2")
    if not any(p.startswith("+verilator+seed+") for p in plusargs):
        options.append("+verilator+seed+%d" % (zlib.crc32(case.encode()) % 0x7fffffff + 1))
    return options


def simulate(command):
    drains = []
    forced = []
    proc = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    for line in proc.stdout:
        sys.stdout.write(line)
        match = DRAIN_LINE.search(line)
        if match:
            drains.append(int(match.group(1)))
        match = FORCED_LINE.search(line)
        if match:
            forced.append((int(match.group(1)), int(match.group(2))))
    sys.stdout.flush()
    return proc.wait(), drains, forced


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("--build", default=os.environ.get("BUILD", "build"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--coverage", default="", help="coverage file that the run writes")
    args = parser.parse_args()

    case_dir = os.path.join(args.build, "model", "cases", args.case)
    config = (read_lines(os.path.join(case_dir, "config.txt")) or ["full-compute"])[0]
    binary = os.path.join(args.build, "tb", config, "Voc_tb_top")
    out = os.path.join(case_dir, "tb_out.txt")
    plusargs = [
        "+seed=%d" % args.seed,
        "+out=" + out,
        "+mem=" + os.path.join(case_dir, "mem.txt"),
        "+desc=" + os.path.join(case_dir, "desc.txt"),
        "+dump=" + os.path.join(case_dir, "dump.txt"),
    ]
    for name, plusarg in (("errors.txt", "errors"), ("kills.txt", "kills"),
                          ("desc_after_reset.txt", "desc_after_reset"), ("excl_fail.txt", "excl_fail"),
                          ("latency.txt", "latency")):
        if os.path.exists(os.path.join(case_dir, name)):
            plusargs.append("+%s=%s" % (plusarg, os.path.join(case_dir, name)))
    plusargs += read_lines(os.path.join(case_dir, "plusargs.txt"))
    plusargs += initial_state(args.case, plusargs)
    if args.coverage:
        os.makedirs(os.path.dirname(args.coverage), exist_ok=True)
        if os.path.exists(args.coverage):
            os.remove(args.coverage)
        plusargs.append("+verilator+coverage+file+" + args.coverage)

    # A stale result file must never be compared
    if os.path.exists(out):
        os.remove(out)
    print("run:", binary, " ".join(plusargs), flush=True)
    returncode, drains, forced = simulate([binary] + plusargs)
    if returncode != 0 or not os.path.exists(out):
        print("FAIL: testbench exited with %d" % returncode)
        return 1

    expect = os.path.join(case_dir, "expect.txt")
    compare = subprocess.run([sys.executable, os.path.join("dv", "model", "oc_compare.py"), expect, out])
    failures = [] if compare.returncode == 0 else ["results differ from the model"]
    failures += check_targets(args.case, stats_of(out), config)
    failures += check_timing(args.case, times_of(out))
    failures += check_drain(drains, expect)
    failures += check_forced(forced, case_dir)
    for failure in failures:
        print("FAIL:", failure)
    if not failures:
        print("PASS:", args.case)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
