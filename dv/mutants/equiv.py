#!/usr/bin/env python3
# ============================================================================
# equiv.py : proves a surviving mutant equivalent with eqy
# ============================================================================
import argparse
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))


def read_row(ident):
    columns = None
    for raw in open(os.path.join(HERE, "mutants.tsv")):
        if raw.startswith("#") or not raw.strip():
            continue
        fields = raw.rstrip("\n").split("\t")
        if columns is None:
            columns = fields
        elif fields[0] == ident:
            return dict(zip(columns, fields))
    sys.exit(f"{ident}: no row in the mutant table")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("ident")
    args = parser.parse_args()

    # ---- mutated copy of the drawn file ----
    # The old text must occur exactly once, so the copy differs from the
    # source in the drawn line and nowhere else.
    row = read_row(args.ident)
    work = os.path.abspath(args.work)
    os.makedirs(work, exist_ok=True)
    lines = open(os.path.join(ROOT, row["file"])).read().split("\n")
    hits = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if len(hits) != 1:
        sys.exit(f"{args.ident}: old text found {len(hits)} times in {row['file']}")
    indent = lines[hits[0]][:len(lines[hits[0]]) - len(lines[hits[0]].lstrip())]
    lines[hits[0]] = indent + row["new"]
    mutant = os.path.join(work, os.path.basename(row["file"]))
    with open(mutant, "w") as out:
        out.write("\n".join(lines))

    # ---- eqy configuration from the template ----
    template = open(os.path.join(HERE, f"equiv_{args.ident}.eqy")).read()
    config = os.path.join(work, f"{args.ident}.eqy")
    with open(config, "w") as out:
        out.write(template.replace("@ROOT@", ROOT).replace("@MUTANT@", mutant))

    # ---- proof ----
    log = os.path.join(work, f"{args.ident}.log")
    with open(log, "w") as out:
        result = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d",
                                 os.path.join(work, args.ident), config],
                                stdout=out, stderr=subprocess.STDOUT, cwd=work)
    text = open(log).read()
    if result.returncode != 0 or "DONE (PASS" not in text:
        print(text[-3000:])
        sys.exit(f"{args.ident}: not proved equivalent (log in {log})")
    print(f"{args.ident}: proved equivalent to the original by eqy")


if __name__ == "__main__":
    main()
