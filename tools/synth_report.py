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
INSTANCE = re.compile(r"^\s+(\S+)\s+(\\\S+|[A-Za-z_][\w$\[\].]*)\s*\($")
FLOP = re.compile(r"^(ASYNC_)?DFF|^SDF|^DHL|^DLL")


def fail(message):
    print(f"synth report: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text()


def unit_of(name, top, split=()):
    if top != "rb_top":
        parts = name.split("/")
        if len(parts) == 1:
            return top
        unit, level = parts[0], 1
        while unit in split and level < len(parts) - 1:
            unit, level = f"{unit}/{parts[level]}", level + 1
        return unit
    parts = name.split(".")
    lane = parts[0][-1] if parts[0].startswith("u_lane") else None
    for part in parts[:3]:
        for prefix, unit in UNITS:
            if part == prefix:
                return f"{unit} (lane {lane})" if lane else unit
    return "top"


def family(pin, hierarchical=False):
    # A flat netlist has no / in its names but before a pin, a hierarchical one between levels.
    if not hierarchical:
        pin = pin.rsplit("/", 1)[0]
    register = re.sub(r"\$_[A-Z0-9_]+(/\w+)?$", "", pin)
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


def read_modules(text):
    """Instances of each module of a hierarchical netlist, as (type, name) pairs."""
    modules = {}
    body = None
    for line in text.splitlines():
        if line.startswith("module "):
            body = modules.setdefault(line.split()[1].split("(")[0], [])
        elif line.startswith("endmodule"):
            body = None
        elif body is not None:
            match = INSTANCE.match(line)
            if match:
                body.append((match.group(1), match.group(2).lstrip("\\")))
    return modules


def tally(modules, module, memo):
    """Cells, registers and macros by type of one module and everything below it."""
    if module in memo:
        return memo[module]
    cells, registers, macros = 0, 0, collections.Counter()
    for kind, _ in modules[module]:
        if kind in modules:
            below = tally(modules, kind, memo)
            cells += below[0]
            registers += below[1]
            macros += below[2]
        elif MACRO.match(f" {kind} x"):
            macros[kind] += 1
        else:
            cells += 1
            registers += bool(FLOP.match(kind))
    memo[module] = (cells, registers, macros)
    return memo[module]


def base_name(module):
    return re.sub(r"(__[0-9a-f]+)?(\$\d+)?$", "", module)


def census(modules, top, split):
    """Rows of the unit table: each instance below the top, the instances below those named in
    split (by path, levels joined by /), and the own cells of each module that is split."""
    memo = {}
    rows = []

    def own_row(depth, path, kind):
        inner = [(k, n) for k, n in modules[kind] if k not in modules]
        rows.append((depth, f"{path}/(own logic)" if path else "(top logic)", base_name(kind),
                     tally({**modules, "": inner}, "", {})))

    def walk(depth, prefix, kind):
        for child_kind, child in modules[kind]:
            if child_kind not in modules:
                continue
            path = f"{prefix}/{child}" if prefix else child
            rows.append((depth, path, base_name(child_kind), tally(modules, child_kind, memo)))
            if path in split:
                own_row(depth + 1, path, child_kind)
                walk(depth + 1, path, child_kind)

    walk(0, "", top)
    own_row(0, "", top)
    return rows, tally(modules, top, memo)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run_dir", type=Path)
    parser.add_argument("--top", default="rb_top")
    parser.add_argument("--log", type=Path, required=True)
    parser.add_argument("--worst", type=int, default=20)
    parser.add_argument("--units", action="store_true",
                        help="count cells, registers and macros by instance of a hierarchical netlist")
    parser.add_argument("--split", nargs="*", default=[],
                        help="instances, by path, whose own instances get rows too")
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

    netlist = read(run / f"{args.top}.v")
    macros = collections.Counter()
    for line in netlist.splitlines():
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
        key = (family(path["start"], args.units), family(path["end"], args.units))
        if key not in worst or path["slack"] < worst[key]["slack"]:
            worst[key] = path
    ranked = sorted(worst.values(), key=lambda p: p["slack"])[:args.worst]
    by_unit = collections.defaultdict(list)
    for path in ranked:
        by_unit[unit_of(path["end"], args.top, args.split)].append(path)

    unit_lines = []
    if args.units:
        modules = read_modules(netlist)
        if args.top not in modules:
            fail(f"the netlist has no module {args.top}")
        rows, total = census(modules, args.top, args.split)
        if total[1] != int(results["registers"]):
            fail(f"the unit table counts {total[1]} registers, results.txt {results['registers'].strip()}")
        if total[0] + sum(total[2].values()) != int(results["cells"]):
            fail(f"the unit table counts {total[0]} cells and {sum(total[2].values())} macros,"
                 f" results.txt {results['cells'].strip()} cells")
        # Macro lines of a hierarchical netlist name each module once, so count by instance.
        macros = total[2]
        unit_lines.append("Cells, registers and macros by unit (cells without the macros)")
        unit_lines.append(f"  {'instance':42s} {'module':22s} {'cells':>8s} {'registers':>10s}  macros")
        for depth, name, module, (cells, registers, unit_macros) in rows + [(0, "total", "", total)]:
            macro_text = ", ".join(f"{count} x {kind}" for kind, count in sorted(unit_macros.items()))
            label = "  " * depth + name.rsplit("/", 1)[-1] if depth else name
            unit_lines.append(f"  {label:42s} {module:22s} {cells:8d} {registers:10d}  {macro_text or '-'}")
        unit_lines.append("")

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
    out.extend(unit_lines)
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
                       f" (+{path['buffers']} buf)  {family(path['start'], args.units)}"
                       f" -> {family(path['end'], args.units)}")
    report = "\n".join(out) + "\n"
    (run / "report.txt").write_text(report)
    print(report, end="")
    print(f"synth report: wrote {run / 'report.txt'}")


if __name__ == "__main__":
    main()
