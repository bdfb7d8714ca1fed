#!/usr/bin/env python3
# Lane case generator

import argparse
import json
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import rbgen  # noqa: E402

LANE_KEYS = ("lines", "reset_line", "tail_clocks", "min_items", "drain", "foreign_lines")
FOREIGN_CHANNEL = 45


def main():
    parser = argparse.ArgumentParser(description="write a lane case from its description")
    parser.add_argument("case", help="case description (JSON)")
    parser.add_argument("outdir", help="output folder")
    args = parser.parse_args()
    name = os.path.splitext(os.path.basename(args.case))[0]
    with open(args.case) as handle:
        spec = json.load(handle)
    lane = spec.pop("lane", {})
    for key in lane:
        if key not in LANE_KEYS:
            raise SystemExit("case %s: unknown lane key %s" % (name, key))
    for chan in spec.get("channels", []):
        if int(chan["channel"]) >= 32:
            raise SystemExit("case %s: channel %d is not on lane 0" % (name, chan["channel"]))
    print("lanegen: case %s" % name)
    rbgen.Case(spec, name).write(args.outdir)

    # cut the lane file and its actions to the case's length
    path = os.path.join(args.outdir, "lane0.txt")
    with open(path) as handle:
        lines = handle.read().splitlines()
    count = int(lane.get("lines", len(lines)))

    # Insert samples for a channel of the other lane, for orders without empty slots.
    for k, line in enumerate(sorted(lane.get("foreign_lines", []), reverse=True)):
        lines.insert(int(line), "%d %d %d" % (FOREIGN_CHANNEL, 100 + k, -100 - k))
    with open(path, "w") as out:
        out.write("\n".join(lines[:count]) + "\n")
    print("  lane0.txt: %d of %d lines played" % (min(count, len(lines)), len(lines)))
    actions = os.path.join(args.outdir, "actions.txt")
    if os.path.exists(actions):
        with open(actions) as handle:
            kept = [a for a in handle.read().splitlines() if int(a.split()[0]) < count]
        # Without the drain wait, a channel is enabled again in the clocks after its disable.
        if not lane.get("drain", True):
            kept = [a for a in kept if a.split()[1] != "P"]
        with open(actions, "w") as out:
            out.write("".join(a + "\n" for a in kept))

    with open(os.path.join(args.outdir, "lane_params.txt"), "w") as out:
        out.write("tail_clocks %d\n" % int(lane.get("tail_clocks", 4000)))
        if "reset_line" in lane:
            out.write("reset_line %d\n" % int(lane["reset_line"]))
    with open(os.path.join(args.outdir, "lane_check.json"), "w") as out:
        json.dump({"name": name, "min_items": lane.get("min_items", {}),
                   "noiseless": bool(spec.get("noiseless", False)),
                   "punct23": rbgen.number(spec.get("punct23", rbgen.wf.PUNCT23_RESET)),
                   "punct34": rbgen.number(spec.get("punct34", rbgen.wf.PUNCT34_RESET))},
                  out, indent=1)


if __name__ == "__main__":
    main()
