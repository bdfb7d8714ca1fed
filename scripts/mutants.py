#!/usr/bin/env python3
"""Mutant table draw and run.

These are deliberate test bugs: each row of the table is one fault applied to a
copy of the design, never to the product.
"""
import argparse
import concurrent.futures
import csv
import glob
import os
import random
import re
import shlex
import shutil
import subprocess
import sys
import time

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
        rows = list(csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t"))
    for row in rows:
        row["waiver"] = row.get("waiver") or ""
    return rows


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
    units = [unit for unit in UNITS if not args.units or unit in args.units.split(",")]
    pool = [c for c in candidates() if (c[0], str(c[1])) not in taken and unit_of(c[0]) in units]
    index = {"%s:%d" % (c[0], c[1]): c for c in pool}
    picked = []
    per_unit = max(1, args.count // len(units))
    for number, unit in enumerate(UNITS):
        if unit not in units:
            continue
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


def copy_tree(row, tracked):
    """Copy the tracked files and apply the row's fault to the copy."""
    root = os.path.join("build", "mutants", "m%s" % row["id"])
    shutil.rmtree(root, ignore_errors=True)
    for name in tracked:
        target = os.path.join(root, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(name, target)
    return root if apply(row, root) else None


def make(root, target, args, log):
    # The copies build with the options of make test, which the Makefile passes down, and through
    # its compiler cache, so that a copy recompiles only the files that its fault changes.
    command = ["make", "-C", root, "-j%d" % args.build_jobs, target]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=args.build_timeout)
    except subprocess.TimeoutExpired:
        return "build-timeout"
    if result.returncode != 0:
        with open(log, "w") as handle:
            handle.write(result.stdout + result.stderr)
        return "build-error"
    return None


def simulate(command, pass_line, log, args, cwd=None, started=None):
    """Run a test binary: killed by a failed check or the testbench watchdog, never by a time-out."""
    if not command:
        return "no-simulator"
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=args.run_timeout, cwd=cwd)
    except subprocess.TimeoutExpired:
        return "timeout"
    with open(log, "w") as handle:
        handle.write(result.stdout + result.stderr)
    if result.returncode < 0:
        return "crash"
    if started and not re.search(started, result.stdout, re.M):
        return "build-error"
    last = [line for line in result.stdout.splitlines() if line.strip()]
    passed = result.returncode == 0 and (pass_line is None or any(
        re.match(r"^PASS %s( |$)" % re.escape(pass_line), line) for line in last))
    return "survived" if passed else "killed"


def prove(row, root, args):
    """Prove the mutant equal to the design with a miter of the two copies."""
    name = row["test"].split(":", 1)[1]
    work = os.path.join(root, "proof")
    os.makedirs(work, exist_ok=True)
    module = os.path.basename(row["file"])[:-2]
    with open(os.path.join(root, row["file"])) as handle:
        text = handle.read()
    text, count = re.subn(r"^module %s\b" % module, "module %s_mut" % module, text, count=1, flags=re.M)
    if count != 1:
        return "build-error"
    with open(os.path.join(work, module + "_mut.v"), "w") as handle:
        handle.write(text)
    script = os.path.join("formal", name + ".sby")
    with open(script) as handle:
        files = handle.read().split("[files]", 1)[1].split()
    for entry in files:
        if entry == module + "_mut.v":
            continue
        found = [p for p in [os.path.join("formal", entry)] + glob.glob("rtl/**/" + entry, recursive=True)
                 if os.path.exists(p)]
        if not found:
            return "build-error"
        shutil.copy2(found[0], work)
    shutil.copy2(script, work)
    try:
        result = subprocess.run(["sby", "-f", name + ".sby"], cwd=work, capture_output=True, text=True,
                                timeout=args.run_timeout)
    except subprocess.TimeoutExpired:
        return "timeout"
    with open(os.path.join(root, "mutant_run.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    if result.returncode == 0 and re.search(r"DONE \(PASS", result.stdout):
        return "equivalent"
    if re.search(r"DONE \(FAIL", result.stdout):
        return "not-equivalent"
    return "undecided"


def testbench(test):
    """The Verilator build that a test runs on, or None where the test builds nothing there."""
    kind, name = test.split(":", 1)
    return {"unit": "build/unit/%s/unit_tb" % name, "case": "build/rb_tb/rb_tb",
            "lane": "build/rb_lane_tb/rb_lane_tb"}.get(kind)


def passed_in_make_test(test):
    """Whether make test passed the test at seed 1 on the same build and case files."""
    kind, name = test.split(":", 1)
    suffix = {"unit": "unit-verilator", "case": "top-verilator", "lane": "lane-verilator"}.get(kind)
    if suffix is None:
        return False
    result = os.path.join("build", "test", "%s.%s" % (name, suffix))
    inputs = [testbench(test)] + {"case": ["build/cases/%s/expected.txt" % name],
                                  "lane": ["build/lane/%s/lane_params.txt" % name]}.get(kind, [])
    try:
        with open(result + ".result") as handle:
            verdict = handle.read().strip()
        with open(result + ".seed") as handle:
            seed = handle.read().strip()
        newest = max(os.path.getmtime(path) for path in inputs)
        return verdict == "PASS" and seed == "1" and os.path.getmtime(result + ".result") >= newest
    except OSError:
        return False


def keep_log(path, label):
    """Keep the end of a build or run log."""
    if not os.path.exists(path):
        return
    logs = os.path.join("build", "mutants", "logs")
    os.makedirs(logs, exist_ok=True)
    with open(path) as handle:
        tail = handle.read().splitlines()[-40:]
    with open(os.path.join(logs, label), "w") as handle:
        handle.write("\n".join(tail) + "\n")


DESIGN_LOGS = os.path.join("build", "mutants", "design")


def build_design(target, args):
    """Build one testbench in this tree, as make test does, which also fills the compiler cache."""
    os.makedirs(DESIGN_LOGS, exist_ok=True)
    log = os.path.join(DESIGN_LOGS, "%s.build.log" % target.replace("/", "_"))
    status = make(".", target, args, log)
    keep_log(log, "design." + os.path.basename(log))
    return status or "built"


def run_one(row, tracked, args, test=None):
    """Run one mutant in its own copy, or a test on the design's own build in this tree."""
    root = copy_tree(row, tracked) if row is not None else "."
    if root is None:
        return "gone"
    test = test or row["test"]
    kind, name = test.split(":", 1)
    if row is None:
        label = "design." + test.replace(":", "_")
        work = os.path.join(DESIGN_LOGS, label)
        build_log = os.path.join(work, "build.log")
        run_log = os.path.join(work, "run.log")
    else:
        label = os.path.basename(root)
        work = root
        build_log = os.path.join(root, "mutant_build.log")
        run_log = os.path.join(root, "mutant_run.log")
    os.makedirs(work, exist_ok=True)
    target = testbench(test)
    status = make(root, target, args, build_log) if row is not None and target else None
    # A build with coverage writes its counts at the end of a run, here away from those of make test.
    sim_flags = ["+seed=1", "+verilator+rand+reset+2", "+verilator+seed+1",
                 "+verilator+coverage+file+" + os.path.abspath(os.path.join(work, "coverage.dat"))]
    if status:
        pass
    elif kind == "unit":
        status = simulate([os.path.join(root, "build/unit", name, "unit_tb")] + sim_flags, name, run_log, args)
    elif kind == "case":
        status = simulate(
            [os.path.join(root, "build/rb_tb/rb_tb"), "+case=" + os.path.abspath(os.path.join("build/cases", name))]
            + sim_flags, "rb_tb", run_log, args)
    elif kind in ("lane", "lane-sim"):
        # The tests on the design share its copy, so each writes its own output folder.
        out = os.path.abspath(os.path.join(work, "lane_out", kind + "_" + name))
        shutil.rmtree(out, ignore_errors=True)
        os.makedirs(out)
        case = os.path.abspath(os.path.join("build", "lane", name))
        if kind == "lane":
            status = simulate(
                [os.path.join(root, "build/rb_lane_tb/rb_lane_tb"), "+case=" + case, "+out=" + out] + sim_flags,
                None, run_log, args)
        else:
            # The simulator compiles and runs in one call, so only a log that shows the testbench
            # started tells a failed run from a build error.
            status = simulate(shlex.split(args.sim_lane) + ["+seed=1", "+case=" + case, "+out=" + out], None,
                              run_log, args, cwd=root, started=r"^lane tb: case ")
        if status == "survived":
            # the run passes only when its boundary files match the bit-true model
            compare = subprocess.run([sys.executable, "dv/model/lanecmp.py", case, out], capture_output=True,
                                     text=True)
            with open(run_log, "a") as handle:
                handle.write(compare.stdout + compare.stderr)
            lines = [line for line in compare.stdout.splitlines() if line.strip()]
            if compare.returncode != 0 or not lines or not lines[-1].startswith("PASS rb_lane_tb"):
                status = "killed"
    elif kind == "proof":
        status = prove(row, root, args)
    else:
        status = "no-test"
    for path, suffix in ((build_log, "mutant_build.log"), (run_log, "mutant_run.log")):
        keep_log(path, "%s.%s" % (label, suffix))
    if row is not None and status in ("killed", "equivalent"):
        shutil.rmtree(root, ignore_errors=True)
    return status


# Start order, longest work first: a top-level row rebuilds the whole testbench, and a proof can
# take minutes of solver time.
ORDER = {"case": 1, "proof": 2, "lane": 3, "lane-sim": 4, "unit": 6}


def schedule(tasks, jobs, results):
    """Run tasks of (key, order, needs, work) on jobs threads, each once the keys it needs are done."""
    waiting = sorted(tasks, key=lambda task: task[1])
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        while waiting or running:
            for task in list(waiting):
                if len(running) >= jobs:
                    break
                if all(need in results for need in task[2]):
                    waiting.remove(task)
                    running[pool.submit(task[3])] = task[0]
            if not running:
                raise RuntimeError("mutants: tasks wait on work that never runs")
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                results[running.pop(future)] = future.result()
    return results


def known_issues(documents):
    """The Known issues section of each document, from its heading to the next heading."""
    underline = re.compile(r"^([-=~^])\1*$")
    sections = []
    for document in documents:
        with open(document) as handle:
            lines = handle.read().splitlines()
        for start in range(len(lines) - 1):
            if lines[start] == "Known issues" and underline.match(lines[start + 1]):
                end = start + 2
                while end < len(lines) and not (end + 1 < len(lines) and lines[end].strip()
                                                and underline.match(lines[end + 1])):
                    end += 1
                sections += lines[start + 2:end]
    return "\n".join(sections)


def run(args):
    table = read_table()
    tracked = subprocess.run(["git", "ls-files"], capture_output=True, text=True, check=True).stdout.split()
    units = args.units.split(",") if args.units and args.units != "all" else None
    kinds = args.kinds.split(",") if args.kinds else None
    idents = args.rows.split(",") if args.rows and args.rows != "all" else None
    rows = [r for r in table if (units is None or r["unit"] in units) and
            (kinds is None or r["test"].split(":", 1)[0] in kinds) and
            (idents is None or r["id"] in idents)]
    if idents is not None and len(rows) != len(idents):
        print("mutants: rows %s are not in the table" % ",".join(sorted(set(idents) - {r["id"] for r in rows})))
        return 1
    known = set(args.known.split(",")) - {""} if args.known else set()

    # every known survivor is named under Known issues
    issues = known_issues(args.issues.split())
    unlisted = [k for k in sorted(known, key=int) if not re.search(r"\bmutants?\b[^.]*\b%s\b" % k, issues, re.I)]
    for ident in unlisted:
        print("known survivor %s is not under Known issues in %s" % (ident, args.issues))

    # generate the top-level cases once, in this tree, from the model
    cases = sorted({r["test"].split(":", 1)[1] for r in rows if r["test"].startswith("case:") and not r.get("waiver")})
    lane_cases = sorted({r["test"].split(":", 1)[1] for r in rows
                         if r["test"].split(":", 1)[0] in ("lane", "lane-sim") and not r.get("waiver")})
    targets = ["build/cases/%s/expected.txt" % c for c in cases] + \
        ["build/lane/%s/lane_params.txt" % c for c in lane_cases]
    for target in targets:
        print("mutants: %s from the model" % target, flush=True)
        if subprocess.run(["make", target], capture_output=True).returncode != 0:
            print("mutants: %s could not be generated" % target)
            return 1

    # Every simulated test must pass on the design itself, or a failure would count as a kill.
    # The design's testbenches are those of make test in this tree, built first where make test
    # has not built them, so that the copies find the unchanged files in the compiler cache. A
    # test that make test passed at seed 1 on the same build and case files is not run again.
    # The mutants run alongside the tests on the design, and a row whose test fails there is
    # reported as such.
    tests = sorted({r["test"] for r in rows if not r.get("waiver") and not r["test"].startswith("proof:")})
    targets = sorted({testbench(test) for test in tests if testbench(test)},
                     key=lambda target: (not target.endswith("rb_tb"), target))
    results_of = {}
    tasks = []
    for number, target in enumerate(targets):
        def work(target=target):
            print("mutants: build %s on the design" % target, flush=True)
            start = time.time()
            status = build_design(target, args)
            print("mutants: build %s on the design: %s, %d s" % (target, status, time.time() - start), flush=True)
            return status
        tasks.append(("build " + target, (0, number), [], work))
    for number, test in enumerate(tests):
        def work(test=test):
            start = time.time()
            if testbench(test) and results_of.get("build " + testbench(test)) != "built":
                status = "build-error"
            elif passed_in_make_test(test):
                print("mutants: %s passed in make test on this build" % test, flush=True)
                status = "survived"
            else:
                print("mutants: %s on the design" % test, flush=True)
                status = run_one(None, tracked, args, test)
            print("mutants: %s on the design: %s, %d s" % (test, "passes" if status == "survived" else status,
                                                           time.time() - start), flush=True)
            return status
        needs = ["build " + testbench(test)] if testbench(test) else []
        tasks.append(("design " + test, (5, number), needs, work))

    statuses = {}
    for row in rows:
        if row.get("waiver"):
            statuses[row["id"]] = "waived"
            print("mutant %s: waived (%s)" % (row["id"], row["waiver"]), flush=True)
            continue

        def work(row=row):
            print("mutant %s (%s %s:%s %s) against %s" % (row["id"], row["unit"], row["file"], row["line"],
                                                        row["kind"], row["test"]), flush=True)
            start = time.time()
            status = run_one(row, tracked, args)
            print("mutant %s: %s, %d s" % (row["id"], status, time.time() - start), flush=True)
            return status
        kind = row["test"].split(":", 1)[0]
        needs = ["build " + testbench(row["test"])] if testbench(row["test"]) else []
        tasks.append(("mutant " + row["id"], (ORDER.get(kind, 6), int(row["id"])), needs, work))

    schedule(tasks, args.jobs, results_of)
    for row in rows:
        if row.get("waiver"):
            continue
        baseline = results_of.get("design " + row["test"], "survived")
        if baseline != "survived":
            statuses[row["id"]] = "no-baseline"
            print("mutant %s: %s fails on the design (%s)" % (row["id"], row["test"], baseline), flush=True)
        else:
            statuses[row["id"]] = results_of["mutant " + row["id"]]

    # results in table order
    print()
    print("%4s  %-5s %-7s %-16s %-34s %s" % ("id", "unit", "kind", "result", "test", "file:line"))
    for row in rows:
        status = statuses[row["id"]]
        note = " (known)" if row["id"] in known and status not in ("killed", "equivalent") else ""
        print("%4s  %-5s %-7s %-16s %-34s %s:%s" % (row["id"], row["unit"], row["kind"], status + note,
                                                   row["test"], row["file"], row["line"]))
    counts = {}
    for status in statuses.values():
        counts[status] = counts.get(status, 0) + 1
    print("mutants: " + ", ".join("%d %s" % (n, k) for k, n in sorted(counts.items())))

    waived = [i for i, st in statuses.items() if st == "waived"]
    if len([r for r in table if r.get("waiver")]) > 2:
        print("mutants: more than two rows are waived")
        unlisted.append("waivers")
    unexpected = [i for i, st in statuses.items()
                  if st not in ("killed", "equivalent", "waived") and
                  not (i in known and st in ("survived", "not-equivalent", "undecided"))]
    for ident in sorted(known, key=int):
        if statuses.get(ident) in ("killed", "equivalent"):
            print("note: mutant %s is %s now and can leave the known survivors" % (ident, statuses[ident]))
    if unexpected:
        print("mutants not killed or proved, outside the known list: " + ", ".join(sorted(unexpected, key=int)))
    if waived:
        print("mutants waived: " + ", ".join(sorted(waived, key=int)))
    return 1 if unexpected or unlisted else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", type=int, default=20261220)
    p_draw.add_argument("--units", default="", help="comma-separated units, all by default")
    p_run = sub.add_parser("run")
    p_run.add_argument("--units", default="")
    p_run.add_argument("--kinds", default="", help="comma-separated test kinds: unit, case, lane, lane-sim, proof")
    p_run.add_argument("--rows", default="", help="comma-separated row ids, all rows by default")
    p_run.add_argument("--sim-lane", default="", help="simulator command that compiles and runs the lane testbench")
    p_run.add_argument("--jobs", type=int, default=2)
    p_run.add_argument("--known", default="", help="comma-separated ids of known survivors")
    p_run.add_argument("--issues", required=True,
                       help="documents whose Known issues section names every known survivor")
    p_run.add_argument("--build-jobs", type=int, default=2)
    p_run.add_argument("--build-timeout", type=int, default=3600)
    p_run.add_argument("--run-timeout", type=int, default=1800)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
