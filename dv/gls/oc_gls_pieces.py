#!/usr/bin/env python3
# ============================================================================
# oc_gls_pieces.py : split a hierarchical netlist into simulation pieces
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

MODULE = re.compile(rb"^module (\\?[^\s(]+)")
INSTANCE = re.compile(rb"^  (\\?\S+) +(\\?\S+) +\($")
CELL_SUFFIXES = (b"_ASAP7_75t_R", )
MACRO_PREFIXES = (b"fakeram7_", b"fakeregfile_")


def read_modules(path):
    modules = {}
    order = []
    name = None
    with open(path, "rb") as netlist:
        offset = 0
        for line in netlist:
            if name is None:
                match = MODULE.match(line)
                if match:
                    name = match.group(1).lstrip(b"\\")
                    modules[name] = {"start": offset, "cells": 0, "types": []}
                    order.append(name)
            else:
                match = INSTANCE.match(line)
                if match:
                    cell_type = match.group(1).lstrip(b"\\")
                    if cell_type.endswith(CELL_SUFFIXES) or cell_type.startswith(MACRO_PREFIXES):
                        modules[name]["cells"] += 1
                    else:
                        modules[name]["types"].append(cell_type)
                elif line.startswith(b"endmodule"):
                    modules[name]["end"] = offset + len(line)
                    name = None
            offset += len(line)
    return modules, order


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("outdir")
    parser.add_argument("--top", default="oc_sm")
    parser.add_argument("--limit", type=int, default=200000)
    parser.add_argument("--minimum", type=int, default=3000)
    args = parser.parse_args()

    modules, order = read_modules(args.netlist)
    top = args.top.encode()
    if top not in modules:
        sys.exit(f"FAIL: no module {args.top} in {args.netlist}")

    # Subtree sizes
    size = {}

    def subtree(name):
        if name not in size:
            module = modules[name]
            size[name] = module["cells"] + sum(subtree(t) for t in module["types"] if t in modules)
        return size[name]

    def members(name):
        found = [name]
        for child in modules[name]["types"]:
            if child in modules:
                found += members(child)
        return found

    # Pieces: the largest subtrees under the limit, the rest stays in the top
    pieces = []

    def choose(name):
        for child in modules[name]["types"]:
            if child not in modules:
                continue
            if subtree(child) > args.limit:
                choose(child)
            elif subtree(child) >= args.minimum:
                pieces.append(child)

    if subtree(top) > args.limit:
        choose(top)

    outdir = Path(args.outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    names = {root: f"oc_gls_piece_{index:02d}".encode() for index, root in enumerate(pieces)}
    in_piece = set()

    def text(netlist, name):
        netlist.seek(modules[name]["start"])
        return netlist.read(modules[name]["end"] - modules[name]["start"])

    # Each piece root takes a plain name, in its own file and in the top
    with open(args.netlist, "rb") as netlist, open(outdir / "pieces.txt", "w") as table, \
            open(outdir / "oc_gls_stubs.v", "wb") as stubs:
        for root, piece in names.items():
            members_of_root = members(root)
            in_piece.update(members_of_root)
            with open(outdir / f"{piece.decode()}.v", "wb") as out:
                for name in members_of_root:
                    body = text(netlist, name)
                    if name == root:
                        body = b"module " + piece + b" (" + body.split(b"(", 1)[1]
                        ports = [line for line in body.splitlines(keepends=True)
                                 if line.startswith((b"  input ", b"  output ", b"  inout "))]
                        stubs.write(b"(* blackbox *)\n" + body.split(b";", 1)[0] + b";\n")
                        stubs.writelines(ports)
                        stubs.write(b"endmodule\n\n")
                    out.write(body)
            table.write(f"{piece.decode()} {subtree(root)} {root.decode()}\n")

        with open(outdir / "oc_gls_top.v", "wb") as out:
            for name in order:
                if name in in_piece:
                    continue
                for line in text(netlist, name).splitlines(keepends=True):
                    match = INSTANCE.match(line)
                    if match and match.group(1).lstrip(b"\\") in names:
                        line = b"  " + names[match.group(1).lstrip(b"\\")] + b" " + match.group(2) + b" (\n"
                    out.write(line)
    in_top = subtree(top) - sum(subtree(root) for root in pieces)
    print(f"{len(pieces)} pieces, {subtree(top) - in_top} cells, {in_top} cells in the top")


if __name__ == "__main__":
    main()
