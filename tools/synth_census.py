#!/usr/bin/env python3
"""Cells, registers, area and macros of each block synthesized alone."""

import argparse
import collections
import re
import sys
from pathlib import Path

MACRO = re.compile(r"^\s*(fake(?:ram7|ram|regfile)_\d+x\d+)\s+(\S+)")
ARRAY = re.compile(r"^(\S+) (\S+): (\d+) x (\d+) = (\d+) bits")


def fail(message):
    print(f"synth census: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", type=Path)
    parser.add_argument("blocks", nargs="+")
    parser.add_argument("--limit", type=int, default=40000)
    parser.add_argument("--arrays", type=int, default=6)
    parser.add_argument("--out", type=Path)
    args = parser.parse_args()

    lines = [f"{'block':10s} {'cells':>8s} {'registers':>10s} {'area um2':>10s}  layout  macros"]
    arrays = []
    for block in args.blocks:
        run = args.build / block
        results = dict(
            line.split(None, 1) for line in read(run / "results.txt").splitlines()
            if line and not line.startswith("#") and len(line.split(None, 1)) == 2)
        for key in ("cells", "registers", "area"):
            if key not in results:
                fail(f"{run / 'results.txt'} has no line '{key}'")
        cells = int(results["cells"])
        macros = collections.Counter()
        for line in read(run / f"{block}.v").splitlines():
            match = MACRO.match(line)
            if match:
                macros[match.group(1)] += 1
        macro_text = ", ".join(f"{count} x {name}" for name, count in sorted(macros.items()))
        fits = "whole" if cells <= args.limit else "too big"
        lines.append(f"{block:10s} {cells:8d} {int(results['registers']):10d} "
                     f"{float(results['area']):10.1f}  {fits:7s} {macro_text or '-'}")
        for line in read(run / "memories.txt").splitlines():
            match = ARRAY.match(line)
            if match:
                module, name, depth, width, bits = match.groups()
                arrays.append((int(bits), block, module, name, int(depth), int(width)))

    lines.append("")
    lines.append("Largest arrays kept in flops (each block's own count of copies)")
    seen = collections.Counter()
    for bits, block, module, name, depth, width in sorted(arrays, reverse=True):
        seen[(block, module, name)] += 1
    shown = 0
    for (block, module, name), copies in sorted(
            seen.items(), key=lambda item: -max(a[0] for a in arrays if a[1:4] == item[0])):
        bits, depth, width = next((a[0], a[4], a[5]) for a in arrays if a[1:4] == (block, module, name))
        lines.append(f"  {block:8s} {module} {name}: {depth} x {width} = {bits} bits"
                     f"{f' ({copies} copies)' if copies > 1 else ''}")
        shown += 1
        if shown == args.arrays:
            break
    report = "\n".join(lines) + "\n"
    print(report, end="")
    if args.out:
        args.out.write_text(report)
        print(f"synth census: wrote {args.out}")


if __name__ == "__main__":
    main()
