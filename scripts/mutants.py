#!/usr/bin/env python3
"""Mutant table draw and run.

These are deliberate test bugs: each row of the table is one fault applied to a
copy of the design, never to the product.
"""
import argparse
import concurrent.futures
import csv
import os
import random
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]

# fixed fault operators, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" > ", " >= "),
    (" < ", " <= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    (" ^ ", " & "),
    (" & ", " | "),
    (" | ", " & "),
    ("~", ""),
    ("!", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|state|busy|enable|abort|first|last|full|empty|"
    r"count|ptr|tag|grant|gnt|req|start|stop|done|drop|arm|gate|wait)\w*",
    re.IGNORECASE,
)
SKIP = re.compile(
    r"^\s*(//|module|endmodule|input|output|parameter|localparam|`|wire\s|reg\s|genvar|integer|for\s*\(|function)"
)


def unit_of(path):
    name = os.path.basename(path)[:-2]
    parts = name.split("_")
    return parts[1] if len(parts) > 1 else name


def candidates():
    rows = []
    for root, _, files in os.walk("rtl"):
        if "macros" in root or "include" in root:
            continue
        for name in sorted(files):
            if not name.endswith(".v") or name in ("rb_top.v", "rb_lane.v"):
                continue
            path = os.path.join(root, name)
            with open(path) as handle:
                for number, text in enumerate(handle, 1):
                    text = text.rstrip("\n")
                    if SKIP.match(text) or "assert" in text or "rst_n" in text:
                        continue
                    code = text.split("//")[0]
                    for old, new in OPERATORS:
                        if old in code:
                            kind = "control" if CONTROL_WORDS.search(code) else "data"
                            rows.append((path, number, text, old, new, kind))
                            break
    return rows


def shuf(lines, count, seed):
    """Pick lines with shuf from coreutils, seeded, so the draw is repeatable."""
    source = "build/mutants/random_source"
    os.makedirs(os.path.dirname(source), exist_ok=True)
    rng = random.Random(seed)
    with open(source, "wb") as handle:
        handle.write(bytes(rng.getrandbits(8) for _ in range(1 << 16)))
    result = subprocess.run(
        ["shuf", "-n", str(count), "--random-source=" + source],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [line for line in result.stdout.splitlines() if line]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is one fault applied to a copy of the design.\n")
        handle.write("# Drawn by scripts/mutants.py draw; later draws only add rows.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def default_test(unit):
    tests = {
        "dec": "unit:rb_dec",
        "par": "unit:rb_par_crc",
        "rec": "unit:rb_rec",
    }
    return tests.get(unit, "case:one_burst_r12")


UNITS = ["ing", "tim", "det", "car", "hdr", "sbuf", "dec", "par", "rec", "reg"]


def draw(args):
    """Draw three lines in each unit, five units two control and one data, five the reverse."""
    table = read_table()
    taken = {(row["file"], row["line"]) for row in table}
    pool = [c for c in candidates() if (c[0], str(c[1])) not in taken and unit_of(c[0]) in UNITS]
    index = {"%s:%d" % (c[0], c[1]): c for c in pool}
    picked = []
    per_unit = max(1, args.count // len(UNITS))
    for number, unit in enumerate(UNITS):
        control = [k for k, c in index.items() if unit_of(c[0]) == unit and c[5] == "control"]
        data = [k for k, c in index.items() if unit_of(c[0]) == unit and c[5] == "data"]
        want_control = (per_unit + 1) // 2 if number % 2 == 0 else per_unit // 2
        picked += shuf(sorted(control), want_control, args.seed + 2 * number)
        picked += shuf(sorted(data), per_unit - want_control, args.seed + 2 * number + 1)
    next_id = 1 + max([int(row["id"]) for row in table] or [0])
    for key in picked:
        path, number, text, old, new, kind = index[key]
        unit = unit_of(path)
        table.append({
            "id": str(next_id),
            "unit": unit,
            "kind": kind,
            "file": path,
            "line": str(number),
            "old": text.strip(),
            "new": text.strip().replace(old, new, 1),
            "test": default_test(unit),
        })
        next_id += 1
    write_table(table)
    print("drew %d rows, table has %d" % (len(picked), len(table)))


def locate(lines, row):
    """Find the drawn line: at its number, or else the one line elsewhere with its text."""
    number = int(row["line"]) - 1
    if number < len(lines) and lines[number].strip() == row["old"]:
        return number
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else -1


def apply(row, root):
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = locate(lines, row)
    if number < 0:
        return False
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run_one(row, tracked):
    """Run one mutant in its own copy and return its status."""
    root = os.path.join("build", "mutants", "m%s" % row["id"])
    shutil.rmtree(root, ignore_errors=True)
    for name in tracked:
        target = os.path.join(root, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(name, target)
    if not apply(row, root):
        return "gone"
    kind, name = row["test"].split(":", 1)
    if kind == "unit":
        build = ["make", "-C", root, "build/unit/%s/unit_tb" % name]
        result = "build/test/%s.unit-verilator.result" % name
    else:
        build = ["make", "-C", root, "build/rb_tb/rb_tb"]
        result = "build/test/%s.top-verilator.result" % name
    if subprocess.run(build, capture_output=True, text=True).returncode != 0:
        return "build-error"
    subprocess.run(["make", "-C", root, result], capture_output=True, text=True)
    try:
        with open(os.path.join(root, result)) as handle:
            verdict = handle.read().strip()
    except OSError:
        return "no-result"
    shutil.rmtree(root, ignore_errors=True)
    return "survived" if verdict == "PASS" else "killed"


def run(args):
    table = read_table()
    tracked = subprocess.run(["git", "ls-files"], capture_output=True, text=True, check=True).stdout.split()
    rows = [r for r in table if not args.units or r["unit"] in args.units.split(",")]
    known = set(args.known.split(",")) if args.known else set()
    statuses = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for row in rows:
            if row.get("waiver"):
                print("mutant %s: waived (%s)" % (row["id"], row["waiver"]), flush=True)
                statuses[row["id"]] = "waived"
                continue
            print("mutant %s (%s %s:%s %s) against %s" % (row["id"], row["unit"], row["file"], row["line"],
                                                        row["kind"], row["test"]), flush=True)
            futures[pool.submit(run_one, row, tracked)] = row
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            statuses[row["id"]] = future.result()
            print("mutant %s: %s" % (row["id"], statuses[row["id"]]), flush=True)
    counts = {}
    for status in statuses.values():
        counts[status] = counts.get(status, 0) + 1
    print("mutants: " + ", ".join("%d %s" % (n, k) for k, n in sorted(counts.items())))
    unexpected = [i for i, st in statuses.items() if st in ("survived", "no-result") and i not in known]
    for ident in sorted(known):
        if statuses.get(ident) == "killed":
            print("note: mutant %s is killed now and can leave the known survivors" % ident)
    if unexpected:
        print("survivors outside the known list: " + ", ".join(sorted(unexpected, key=int)))
    return 1 if unexpected else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", type=int, default=20261220)
    p_run = sub.add_parser("run")
    p_run.add_argument("--units", default="")
    p_run.add_argument("--jobs", type=int, default=2)
    p_run.add_argument("--known", default="", help="comma-separated ids of known survivors")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
