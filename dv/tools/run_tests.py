#!/usr/bin/env python3
# ============================================================================
# run_tests.py : runs make test targets and prints the tally
# ============================================================================
import argparse
import concurrent.futures
import os
import subprocess
import sys
import time


def run_one(target, log_dir):
    log_path = os.path.join(log_dir, target + ".log")
    start = time.time()
    with open(log_path, "w") as log:
        proc = subprocess.run(["make", "--no-print-directory", target],
                              stdout=log, stderr=subprocess.STDOUT)
    return target, proc.returncode, time.time() - start, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--known", default="")
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()

    known = {}
    if args.known and os.path.exists(args.known):
        for line in open(args.known):
            line = line.split("#", 1)[0].strip()
            if line:
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()

    if not args.targets:
        print("no test targets defined")
        print("0 passed, 1 failed")
        return 1

    log_dir = os.path.join(os.environ.get("BUILD", "build"), "results")
    os.makedirs(log_dir, exist_ok=True)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for target, code, seconds, log_path in pool.map(lambda t: run_one(t, log_dir), args.targets):
            results.append((target, code))
            if code == 0:
                state = "PASS" if target not in known else "PASS (listed as known failure)"
            else:
                state = "KNOWN FAIL" if target in known else "FAIL"
            print(f"{state:10s} {target:32s} {seconds:7.1f} s  {log_path}", flush=True)

    passed = sum(1 for t, c in results if c == 0)
    failed = [t for t, c in results if c != 0 and t not in known]
    known_failed = [t for t, c in results if c != 0 and t in known]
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
