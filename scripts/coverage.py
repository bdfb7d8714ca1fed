#!/usr/bin/env python3
"""Coverage report by unit."""
import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys

# units by source file, first match wins
UNITS = [
    ("ingest", "rtl/lane/rb_ing*.v"),
    ("timing", "rtl/lane/rb_tim*.v"),
    ("detector", "rtl/lane/rb_det*.v"),
    ("carrier", "rtl/lane/rb_car*.v"),
    ("header and soft path", "rtl/lane/rb_hdr*.v"),
    ("soft buffer", "rtl/lane/rb_sbuf*.v"),
    ("decoder", "rtl/dec/*.v"),
    ("parity", "rtl/par/*.v"),
    ("records", "rtl/rec/*.v"),
    ("registers", "rtl/reg/*.v"),
    ("common", "rtl/*.v"),
    ("common", "rtl/common/*.v"),
    ("common", "rtl/lane/rb_lane.v"),
]
BRANCH_ARMS = ("if", "else", "elsif", "case")
LIMIT = 90.0


def unit_of(path):
    for name, pattern in UNITS:
        if fnmatch.fnmatch(path, pattern):
            return name
    return None


def read_exclusions(path):
    """One exclusion a line: a file pattern, optionally :LINE or :FIRST-LAST, then its reason."""
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            match = re.fullmatch(r"([^:]+)(?::(\d+)(?:-(\d+))?)?", parts[0])
            if len(parts) < 2 or not match:
                sys.exit("coverage: %s:%d: an exclusion needs a file pattern and a reason" % (path, number))
            first = int(match.group(2)) if match.group(2) else None
            last = int(match.group(3)) if match.group(3) else first
            rules.append({"pattern": match.group(1), "first": first, "last": last,
                          "reason": parts[1], "used": 0})
    return rules


def write_config(rules, path):
    """Write the whole-file exclusions as a Verilator configuration, so those files get no points."""
    with open(path, "w") as handle:
        handle.write("`verilator_config\n")
        for rule in rules:
            if rule["first"] is None:
                handle.write('coverage_off -file "%s"\n' % rule["pattern"])


def excluded(rules, path, lines):
    for rule in rules:
        if not fnmatch.fnmatch(path, rule["pattern"]):
            continue
        if rule["first"] is None or any(rule["first"] <= line <= rule["last"] for line in lines):
            rule["used"] += 1
            return True
    return False


def parse_points(path):
    """Yield each point of a coverage file as a dict of its keys and its count."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            match = pattern.match(text.rstrip("\n"))
            if not match:
                if text.startswith("#") or not text.strip():
                    continue
                sys.exit("coverage: cannot parse a line of %s: %s" % (path, text.strip()))
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            fields["count"] = int(match.group(2))
            yield fields


def span(text, line):
    """Source lines of a point from its S key (for example 4-5,7)."""
    lines = set()
    for part in (text or str(line)).split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def plan_covers(path):
    """Cover points named in the test plan's cover point table: module.point or a whole module."""
    with open(path) as handle:
        text = handle.read()
    match = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=]{4,}\n)", text, re.M | re.S)
    if not match:
        sys.exit("coverage: %s has no cover point section" % path)
    names = re.findall(r"^\s+- ``(rb_\w+(?:\.\w+)?)``", match.group(1), re.M)
    if not names:
        sys.exit("coverage: the cover point table of %s names no cover point" % path)
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", help="folder of the runs' .dat files")
    parser.add_argument("--tests", help="test names that must have left a .dat file")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--out")
    parser.add_argument("--known-covers", default="", help="cover points allowed to miss")
    parser.add_argument("--plan", help="test plan whose cover point table must be found in the data")
    parser.add_argument("--write-config", help="write the whole-file exclusions for the build and stop")
    args = parser.parse_args()

    # exclusions for the instrumented builds
    rules = read_exclusions(args.exclusions)
    if args.write_config:
        write_config(rules, args.write_config)
        return 0
    if not (args.data and args.tests and args.out):
        parser.error("--data, --tests and --out are required for a report")

    # check that every test left its data
    tests = args.tests.split()
    missing = [t for t in tests if not os.path.exists(os.path.join(args.data, t + ".dat"))]
    if missing:
        print("coverage: no coverage data from " + ", ".join(missing))
        print("coverage: run make test first; a test that ends in a fatal error writes no data")
        return 1
    files = [os.path.join(args.data, t + ".dat") for t in tests]
    print("coverage: merging %d runs" % len(files))

    # merge and annotate with the standard tool
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                    "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)

    line_hits = {}
    branches = {}
    covers = {}
    for point in parse_points(merged):
        path = point.get("f", "")
        kind = point.get("t", "")
        if kind == "user":
            # one cover point per checker module and name, over every instance and testbench
            module = point.get("page", "?").split("/", 1)[-1].split("__")[0]
            name = "%s.%s" % (module, point.get("o", "?"))
            covers[name] = covers.get(name, 0) + point["count"]
            continue
        if kind not in ("line", "branch") or not path.startswith("rtl/"):
            continue
        lines = span(point.get("S"), int(point.get("l", "0")))
        if excluded(rules, path, lines):
            continue
        unit = unit_of(path)
        if unit is None:
            print("coverage: %s belongs to no unit" % path)
            return 1
        for line in lines:
            key = (unit, path, line)
            line_hits[key] = line_hits.get(key, 0) + point["count"]
        if kind == "branch" or point.get("o") in BRANCH_ARMS:
            key = (unit, path, int(point.get("l", "0")), point.get("n"), point.get("o"))
            branches[key] = branches.get(key, 0) + point["count"]

    # A whole-file exclusion leaves no points at all, so it must name at least one file.
    stale = []
    for rule in rules:
        if rule["first"] is None and not glob.glob(rule["pattern"]):
            stale.append(rule["pattern"])
        elif rule["first"] is not None and not rule["used"]:
            stale.append("%s:%d-%d" % (rule["pattern"], rule["first"], rule["last"]))
    for pattern in stale:
        print("coverage: exclusion %s matches nothing" % pattern)

    # table by unit
    names = []
    for name, _ in UNITS:
        if name not in names:
            names.append(name)
    print()
    print("%-22s %16s %8s %16s %8s" % ("unit", "lines", "%", "branches", "%"))
    totals = [0, 0, 0, 0]
    low_units = []
    empty_units = []
    for name in names:
        lh = sum(1 for k, v in line_hits.items() if k[0] == name and v)
        lt = sum(1 for k in line_hits if k[0] == name)
        bh = sum(1 for k, v in branches.items() if k[0] == name and v)
        bt = sum(1 for k in branches if k[0] == name)
        totals = [totals[0] + lh, totals[1] + lt, totals[2] + bh, totals[3] + bt]
        if not lt:
            print("%-22s %16s" % (name, "no data"))
            empty_units.append(name)
            continue
        print("%-22s %7d / %6d %7.1f%% %7d / %6d %7.1f%%" % (name, lh, lt, percent(lh, lt), bh, bt,
                                                         percent(bh, bt)))
        if percent(lh, lt) < LIMIT or percent(bh, bt) < LIMIT:
            low_units.append(name)
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    print("%-22s %7d / %6d %7.1f%% %7d / %6d %7.1f%%" % ("design", totals[0], totals[1], line_pct,
                                                     totals[2], totals[3], branch_pct))

    # missed lines and branches, for the units below the limit too
    with open(os.path.join(args.out, "missed.txt"), "w") as handle:
        for key in sorted(k for k, v in line_hits.items() if not v):
            handle.write("line   %-22s %s:%d\n" % (key[0], key[1], key[2]))
        for key in sorted((k for k, v in branches.items() if not v), key=lambda k: (k[1], k[2])):
            handle.write("branch %-22s %s:%d %s\n" % (key[0], key[1], key[2], key[4]))
    print("coverage: missed lines and branches in %s, annotated sources in %s" % (
        os.path.join(args.out, "missed.txt"), os.path.join(args.out, "annotated")))
    if low_units:
        print("coverage: units below %.0f%%: %s" % (LIMIT, ", ".join(low_units)))
    if empty_units:
        print("coverage: no test reached %s" % ", ".join(empty_units))

    # cover points, those of the test plan first
    known = set(args.known_covers.split())
    planned = set()
    failed = False
    for entry in plan_covers(args.plan) if args.plan else []:
        found = [n for n in covers if n == entry or n.startswith(entry + ".")]
        if not found:
            print("coverage: test plan cover point %s is not in the data" % entry)
            failed = True
        planned.update(found)
    for title, names in (("test plan cover points", sorted(planned)),
                         ("other cover points of the checkers", sorted(set(covers) - planned))):
        print()
        print("%s: %d of %d hit" % (title, sum(1 for n in names if covers[n]), len(names)))
        for name in names:
            if covers[name]:
                print("  hit    %8d  %s" % (covers[name], name))
            elif any(fnmatch.fnmatch(name, k) for k in known):
                print("  missed %8s  %s (known issue)" % ("", name))
            else:
                print("  missed %8s  %s" % ("", name))
                failed = True
    unused = [k for k in known if not any(fnmatch.fnmatch(n, k) and not covers[n] for n in covers)]
    for entry in unused:
        print("coverage: COVER_KNOWN entry %s is hit or not in the data" % entry)
    if not covers:
        print("coverage: no cover points in the data")
        failed = True

    print()
    verdict = line_pct >= LIMIT and branch_pct >= LIMIT and not failed and not empty_units and not stale
    print("coverage: lines %.1f%%, branches %.1f%% (limit %.0f%%), %s" % (
        line_pct, branch_pct, LIMIT, "PASS" if verdict else "FAIL"))
    return 0 if verdict else 1


if __name__ == "__main__":
    sys.exit(main())
