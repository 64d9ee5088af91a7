#!/usr/bin/env python3
# ============================================================================
# oc_case.py : assembles a test case's kernels and runs the model
# ============================================================================

import argparse
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "asm"))
import oc_asm  # noqa: E402


def kernels_of(run_path):
    names = []
    with open(run_path) as run:
        for line in run:
            fields = line.split("#", 1)[0].split()
            if len(fields) == 3 and fields[0] == "kernel" and fields[1].endswith(".s"):
                names.append(fields[1])
    return names


def prepare(run_path, outdir, model):
    """Assemble every kernel the run file names, then run the model into outdir."""
    os.makedirs(outdir, exist_ok=True)
    rundir = os.path.dirname(os.path.abspath(run_path))
    for name in kernels_of(run_path):
        source = name if os.path.isabs(name) else os.path.join(rundir, name)
        with open(source) as src:
            words = oc_asm.assemble(src.read(), source)
        stem = re.sub(r"\.s$", "", os.path.basename(name))
        oc_asm.write_hex(words, os.path.join(outdir, stem + ".hex"))
    proc = subprocess.run([model, run_path, outdir, outdir], capture_output=True, text=True)
    if proc.returncode != 0:
        raise RuntimeError("model failed on %s: %s" % (run_path, proc.stderr.strip()))
    return proc.stderr


def main():
    parser = argparse.ArgumentParser(description="assemble and model one test case")
    parser.add_argument("run", help="run file")
    parser.add_argument("outdir")
    parser.add_argument("--model", default=os.path.join(os.environ.get("BUILD", "build"), "model", "oc_model"))
    args = parser.parse_args()
    try:
        warnings = prepare(args.run, args.outdir, args.model)
    except (oc_asm.AsmError, RuntimeError, OSError) as err:
        sys.exit("error: %s" % err)
    if warnings:
        sys.stderr.write(warnings)


if __name__ == "__main__":
    main()
