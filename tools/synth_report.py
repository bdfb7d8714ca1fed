#!/usr/bin/env python3
"""Synthesis summary from the gatesyn and laypnr reports of one run."""

import argparse
import collections
import re
import sys
from pathlib import Path

UNITS = [
    ("u_ing", "ingest"),
    ("u_tim", "timing"),
    ("u_det", "detector"),
    ("u_car", "carrier"),
    ("u_hdr", "header and soft path"),
    ("u_sbuf", "header and soft path"),
    ("u_dec", "decoder"),
    ("u_par", "parity"),
    ("u_rec", "records"),
    ("u_reg", "registers"),
    ("u_rst_sync", "reset"),
]
MACRO = re.compile(r"^\s*(fake(?:ram7|ram|regfile)_\d+x\d+)\s+(\S+)")


def fail(message):
    print(f"synth report: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text()


def unit_of(name, top):
    if top != "rb_top":
        return top
    parts = name.split(".")
    lane = parts[0][-1] if parts[0].startswith("u_lane") else None
    for part in parts[:3]:
        for prefix, unit in UNITS:
            if part == prefix:
                return f"{unit} (lane {lane})" if lane else unit
    return "top"


def family(pin):
    register = re.sub(r"\$_[A-Z0-9_]+$", "", pin.rsplit("/", 1)[0])
    return re.sub(r"\[\d+\]", "[*]", register)


def parse_paths(text):
    paths = []
    for block in text.split("Startpoint: ")[1:]:
        start = block.split()[0]
        end_match = re.search(r"Endpoint: (\S+)", block)
        slack_match = re.search(r"^\s*(-?\d+\.\d+)\s+slack", block, re.M)
        if not end_match or not slack_match:
            fail("a path without endpoint or slack in the timing report")
        cells = []
        for line in block.splitlines():
            step = re.match(r"^\s+\d+\s+-?\d+\.\d+\s+-?\d+\.\d+ [v^] (\S+)/\S+ \((\S+)\)", line)
            if step and step.group(1) not in cells:
                cells.append((step.group(1), step.group(2)))
        unique = list(dict.fromkeys(cells))
        buffers = sum(1 for _, cell in unique[1:] if cell.startswith("BUF"))
        paths.append({
            "start": start,
            "end": end_match.group(1),
            "slack": float(slack_match.group(1)),
            "depth": len(unique) - 1 - buffers,
            "buffers": buffers,
        })
    if not paths:
        fail("no path in the timing report")
    return paths


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run_dir", type=Path)
    parser.add_argument("--top", default="rb_top")
    parser.add_argument("--log", type=Path, required=True)
    parser.add_argument("--worst", type=int, default=20)
    args = parser.parse_args()
    run = args.run_dir
    print(f"synth report: reading {run}")

    results = dict(
        line.split(None, 1) for line in read(run / "results.txt").splitlines()
        if line and not line.startswith("#") and len(line.split(None, 1)) == 2)
    for key in ("cells", "registers", "area", "worst"):
        if key not in results:
            fail(f"results.txt has no line '{key}'")
    estimate = re.search(r"\[FLOW-04[02]\] (.*)", read(args.log))
    if not estimate:
        fail("the synthesis log has no FLOW-040 or FLOW-042 note")
    wns_text = read(run / "timing_wns.txt")
    wns = re.search(r"worst slack max (-?\d+\.\d+)", wns_text)
    tns = re.search(r"tns max (-?\d+\.\d+)", wns_text)
    if not wns or not tns:
        fail("timing_wns.txt has no worst or total slack")
    paths = parse_paths(read(run / "timing_paths.txt"))

    macros = collections.Counter()
    for line in read(run / f"{args.top}.v").splitlines():
        match = MACRO.match(line)
        if match:
            macros[match.group(1)] += 1

    flops = collections.Counter()
    for line in read(run / "registers.tsv").splitlines():
        fields = line.split("\t")
        if line.startswith("#") or len(fields) < 2 or fields[1] != "kept":
            continue
        flops[re.sub(r"\[\d+\]", "[*]", re.sub(r"(\[\d+\])+$", "", fields[0]))] += 1

    worst = {}
    for path in paths:
        key = (family(path["start"]), family(path["end"]))
        if key not in worst or path["slack"] < worst[key]["slack"]:
            worst[key] = path
    ranked = sorted(worst.values(), key=lambda p: p["slack"])[:args.worst]
    by_unit = collections.defaultdict(list)
    for path in ranked:
        by_unit[unit_of(path["end"], args.top)].append(path)

    out = []
    out.append(f"Synthesis of {args.top} at the slow corner (clock 2780 ps)")
    out.append("")
    out.append(f"cells                       {results['cells'].strip()}")
    out.append(f"registers                   {results['registers'].strip()}")
    out.append(f"area (um2)                  {results['area'].strip()}")
    out.append(f"slack, layout estimate      {estimate.group(1).split('; ')[-1].strip()}")
    out.append(f"slack, ideal, unbuffered    {results['worst'].split()[-1]} ps (before buffering wide nets)")
    out.append(f"slack, buffered, no wires   {wns.group(1)} ps, total negative {tns.group(1)} ps")
    out.append("")
    out.append("Macros")
    for name, count in sorted(macros.items()):
        out.append(f"  {count:5d}  {name}")
    if not macros:
        out.append("  none")
    out.append("")
    out.append("Largest register groups (bits)")
    for name, count in flops.most_common(12):
        out.append(f"  {count:6d}  {name}")
    out.append("")
    out.append(f"Worst {len(ranked)} path groups (one per start and end register) by unit,"
               " buffered, no wires")
    for unit in sorted(by_unit, key=lambda u: min(p["slack"] for p in by_unit[u])):
        out.append(f"  {unit}")
        for path in by_unit[unit]:
            out.append(f"    {path['slack']:8.1f} ps  depth {path['depth']:3d}"
                       f" (+{path['buffers']} buf)  {family(path['start'])} -> {family(path['end'])}")
    report = "\n".join(out) + "\n"
    (run / "report.txt").write_text(report)
    print(report, end="")
    print(f"synth report: wrote {run / 'report.txt'}")


if __name__ == "__main__":
    main()
