#!/usr/bin/env python3
# ============================================================================
# run_tests.py : runs make test targets and prints the tally
# ============================================================================
import argparse
import concurrent.futures
import os
import subprocess
import sys
import threading
import time


def run_make(targets, log_path, extra=()):
    """Exit code, wall seconds and CPU seconds of one make and everything it ran."""
    start = time.time()
    with open(log_path, "w") as log:
        proc = subprocess.Popen(["make", "--no-print-directory", *extra, *targets],
                                stdout=log, stderr=subprocess.STDOUT)
        _, status, usage = os.wait4(proc.pid, 0)
        proc.returncode = os.waitstatus_to_exitcode(status)
    return proc.returncode, time.time() - start, usage.ru_utime + usage.ru_stime


def read_known(path):
    known = {}
    if path and os.path.exists(path):
        for line in open(path):
            line = line.split("#", 1)[0].strip()
            if line:
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def read_durations(path):
    """Expected seconds per target; a target not listed counts as the longest."""
    durations = {}
    if path and os.path.exists(path):
        for line in open(path):
            line = line.split("#", 1)[0].split()
            if len(line) == 2:
                durations[line[0]] = float(line[1])
    return durations


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--known", default="")
    parser.add_argument("--first", default="",
                        help="targets built once, before any test starts")
    parser.add_argument("--prereq", default="",
                        help="targets built once, before any target that starts with --after")
    parser.add_argument("--prereq-jobs", type=int, default=3)
    parser.add_argument("--after", default="top-")
    parser.add_argument("--chains", default="",
                        help="comma-joined targets that share a build and run in turn")
    parser.add_argument("--summary", default="summary",
                        help="name of the result table and end marker in the log folder")
    parser.add_argument("--durations", default="",
                        help="expected seconds per target, so the longest start first")
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()

    known = read_known(args.known)
    if not args.targets:
        print("no test targets defined")
        print("0 passed, 1 failed")
        return 1

    log_dir = os.path.join(os.environ.get("BUILD", "build"), "results")
    os.makedirs(log_dir, exist_ok=True)
    # The build logs carry the run's name, so make test and make long keep their own
    first_log = os.path.join(log_dir, args.summary + ".first.log")
    prereq_log = os.path.join(log_dir, args.summary + ".prereq.log")

    # Outputs that several tests read are built by this make alone
    if args.first.split():
        code, seconds, cpu = run_make(args.first.split(), first_log, [f"-j{args.jobs}"])
        state = "built" if code == 0 else "FAILED"
        print(f"{state:10s} {'first binaries':32s} {seconds:7.1f} s {cpu:7.1f} s CPU  "
              f"{first_log}", flush=True)
        if code != 0:
            with open(first_log) as log:
                print("".join(log.readlines()[-25:]))
            print(f"0 passed, {len(args.targets)} failed")
            return 1

    # Shared binaries build beside the tests that do not need them
    prereq_done = threading.Event()
    prereq_state = {"code": 0}
    prereqs = args.prereq.split()

    def build_prereqs():
        if prereqs:
            code, seconds, cpu = run_make(prereqs, prereq_log, [f"-j{args.prereq_jobs}"])
            prereq_state["code"] = code
            state = "built" if code == 0 else "FAILED"
            print(f"{state:10s} {'shared binaries':32s} {seconds:7.1f} s {cpu:7.1f} s CPU  "
                  f"{prereq_log}", flush=True)
        prereq_done.set()

    builder = threading.Thread(target=build_prereqs)
    builder.start()

    def run_one(target):
        log_path = os.path.join(log_dir, target + ".log")
        if target.startswith(args.after):
            prereq_done.wait()
            if prereq_state["code"] != 0:
                with open(log_path, "w") as log:
                    log.write(f"shared binaries failed to build, see {prereq_log}\n")
                return target, 1, 0.0, 0.0, log_path
        code, seconds, cpu = run_make([target], log_path)
        return target, code, seconds, cpu, log_path

    # Targets that wait for the shared binaries go last, so the others fill the wait.
    # Within each group the longest start first, so none of them ends the run alone.
    durations = read_durations(args.durations)
    longest = max(durations.values(), default=0.0) + 1.0

    def expected(target):
        return -durations.get(target, longest)

    ordered = (sorted([t for t in args.targets if not t.startswith(args.after)], key=expected) +
               sorted([t for t in args.targets if t.startswith(args.after)], key=expected))
    early = {t for t in ordered if not t.startswith(args.after)}
    summary_path = os.path.join(log_dir, args.summary + ".tsv")
    done_path = os.path.join(log_dir, args.summary + ".early")
    for path in (summary_path, done_path):
        if os.path.exists(path):
            os.remove(path)
    summary = open(summary_path, "w")
    summary.write("target\tcode\tseconds\n")
    results = []
    rows = []

    # The early table is written once under a temporary name and renamed, so
    # a step that waits for it never reads a table that is still growing
    def write_early():
        partial = done_path + ".tmp"
        with open(partial, "w") as early_table:
            early_table.write("target\tcode\tseconds\n")
            early_table.writelines(rows)
        os.replace(partial, done_path)

    # Targets that build into one folder must never build at the same time
    follows = {}
    for chain in args.chains.split():
        members = [t for t in chain.split(",") if t in ordered]
        if len(members) > 1:
            follows[members[0]] = members[1:]
    chained = {t for rest in follows.values() for t in rest}
    ordered = [t for t in ordered if t not in chained]

    def run_chain(target):
        return [run_one(t) for t in [target] + follows.get(target, [])]

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_chain, t) for t in ordered]
        finished = (result for future in concurrent.futures.as_completed(futures)
                    for result in future.result())
        for target, code, seconds, cpu, log_path in finished:
            results.append((target, code))
            rows.append(f"{target}\t{code}\t{seconds:.1f}\n")
            summary.write(rows[-1])
            summary.flush()
            early.discard(target)
            # The tests that need no shared binary are done, so later steps can use their results
            if not early and not os.path.exists(done_path):
                write_early()
            if code == 0:
                state = "PASS" if target not in known else "PASS (listed as known failure)"
            else:
                state = "KNOWN FAIL" if target in known else "FAIL"
            print(f"{state:10s} {target:32s} {seconds:7.1f} s {cpu:7.1f} s CPU  {log_path}",
                  flush=True)
    builder.join()
    summary.close()
    if not os.path.exists(done_path):
        write_early()

    passed = sum(1 for t, c in results if c == 0)
    failed = sorted(t for t, c in results if c != 0 and t not in known)
    known_failed = sorted(t for t, c in results if c != 0 and t in known)
    if prereq_state["code"] != 0:
        print("--- tail of prereq ---")
        with open(prereq_log) as log:
            print("".join(log.readlines()[-25:]))
    for t in failed:
        print(f"--- tail of {t} ---")
        with open(os.path.join(log_dir, t + ".log")) as log:
            print("".join(log.readlines()[-25:]))
    if known_failed:
        print(f"known failures, listed in doc/known_issues.rst: {' '.join(known_failed)}")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
