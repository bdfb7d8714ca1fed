#!/usr/bin/env python3
# LDPC pool performance runs

import argparse
import json
import math
import os
import sys

import numpy as np

import floatdec
import ldpccode
import ldpcgen
import packets

CLOCK_PS = 2778
CODED_RATE = 512e6
LATENCY_US = 20.0
MAX_BEHIND = 2
TARGET_FER = 0.01
MARGIN_DB = 0.3
ST_CORE = 36
ST_ITER = 48
ST_ITER_MASK = 0x3F


class RunError(Exception):
    pass


def period_ps(n):
    return int(round(n / CODED_RATE * 1e12))


# cases

def write_load(args):
    """Load case: one reference code, random codewords, early termination off."""
    description = {
        "name": os.path.basename(args.out), "kind": "top", "seed": args.seed,
        "profiles": {"0": {"table": {"ref": args.code}, "iter": args.iterations, "et": 0,
                           "offset": args.offset}},
        "packets": [{"profile": 0, "llr": "awgn", "ebn0": args.ebn0, "count": args.packets}],
        "tb": {"out_busy": args.out_busy, "watchdog": 40000 * args.packets + 200000},
    }
    os.makedirs(args.out, exist_ok=True)
    ldpcgen.write_top(description, args.out, np.random.default_rng(args.seed))
    code = packets.reference_code(args.code)
    with open(os.path.join(args.out, "perf.json"), "w") as out:
        json.dump({"code": args.code, "n": code.n, "packets": args.packets,
                   "schedule_ps": period_ps(code.n)}, out)
    print("case %s: %d packets of %s, a header every %d ps at %.0f Mbit/s"
          % (args.out, args.packets, args.code, period_ps(code.n), CODED_RATE / 1e6))


def write_fer(args):
    """Error-rate point: the same noisy frames for the pool and the floating-point decoder."""
    rng = np.random.default_rng([args.seed, int(round(100 * args.ebn0)),
                                 packets.REFERENCE.index(args.code)])
    code = packets.reference_code(args.code)
    encoder = ldpccode.Encoder(code)
    rate = code.k / code.n
    words = np.array([encoder.encode(rng.integers(0, 2, code.k, dtype=np.uint8))
                      for _ in range(args.frames)])
    received, variance = packets.awgn(words, rate, args.ebn0, rng)

    # floating-point baseline on the unquantized LLRs
    float_errors = 0
    float_iterations = 0
    for first in range(0, args.frames, 200):
        bits, used, _ = floatdec.decode(code, 2 * received[first:first + 200] / variance,
                                        args.iterations)
        float_errors += int(np.any(bits != words[first:first + 200], axis=1).sum())
        float_iterations += int(used.sum())
    print("%s %.2f dB: floating-point FER %.4f, %.2f iterations"
          % (args.code, args.ebn0, float_errors / args.frames, float_iterations / args.frames))

    # the pool's case, expected beats from the bit-true model
    llrs = packets.scale_llrs(received, variance)
    description = {
        "name": os.path.basename(args.out), "kind": "top", "seed": args.seed,
        "profiles": {"0": {"table": {"ref": args.code}, "iter": args.iterations, "et": 1,
                           "offset": args.offset}},
        "packets": [{"profile": 0, "llr": "given", "values": [int(v) for v in llr]}
                    for llr in llrs],
        "tb": {"out_busy": 0, "watchdog": 20000 * args.frames + 200000},
    }
    os.makedirs(args.out, exist_ok=True)
    ldpcgen.write_top(description, args.out, rng)
    np.save(os.path.join(args.out, "info.npy"), words[:, :code.k])
    with open(os.path.join(args.out, "perf.json"), "w") as out:
        json.dump({"code": args.code, "ebn0": args.ebn0, "frames": args.frames,
                   "offset": args.offset, "iterations": args.iterations,
                   "float_errors": float_errors, "float_iterations": float_iterations}, out)


# logs

class Log:
    def __init__(self, path):
        self.path = path
        self.headers = []
        self.in_last = []
        self.out_start = []
        self.status = []
        self.data = []
        self.busy = {0: [], 1: []}
        self.ld_start = {0: [], 1: []}
        self.res_valid = {0: [], 1: []}
        self.res_done = {0: [], 1: []}
        self.origin = None
        self.passed = False
        with open(path) as text:
            for line in text:
                self.parse(line.split())
        if not self.passed:
            raise RunError("%s: the testbench did not pass" % path)

    def parse(self, words):
        if not words:
            return
        if words[0] == "PASS" and words[1:2] == ["rb_ldpc_tb"]:
            self.passed = True
        if words[:4] == ["source:", "schedule", "from", "clock"]:
            self.origin = int(words[4].rstrip(","))
        if words[0] != "perf:":
            return
        kind = words[1]
        if kind == "header":
            self.headers.append(int(words[2]))
        elif kind == "in_last":
            self.in_last.append(int(words[2]))
        elif kind == "out_start":
            self.out_start.append(int(words[2]))
            self.status.append(int(words[4], 16))
        elif kind == "out_data":
            self.data.append(int(words[2], 16))
        elif kind == "core" and words[3] == "busy":
            self.busy[int(words[2])].append((int(words[5]), int(words[4])))
        elif kind == "core" and words[3] in ("ld_start", "res_valid", "res_done"):
            getattr(self, words[3])[int(words[2])].append(int(words[4]))
        else:
            raise RunError("%s: unknown line perf: %s" % (self.path, " ".join(words[1:])))

    def cores(self):
        return [(s >> ST_CORE) & 3 for s in self.status]

    def iterations(self):
        return [(s >> ST_ITER) & ST_ITER_MASK for s in self.status]

    def busy_clocks(self, core, start, end):
        total = 0
        level, since = 0, start
        for clock, value in self.busy[core]:
            clock = min(max(clock, start), end)
            if level:
                total += clock - since
            level, since = value, clock
        if level:
            total += end - since
        return total


def us(clocks):
    return clocks * CLOCK_PS / 1e6


def behind_schedule(log, period):
    """Most packets due and not yet sent, at each header.

    The handshake's clock and the schedule's rounding to whole clocks count as no delay.
    """
    worst = 0
    worst_delay = 0
    for p, clock in enumerate(log.headers):
        delay = (clock - log.origin - 2) * CLOCK_PS - p * period
        worst = max(worst, -(-delay // period))
        worst_delay = max(worst_delay, delay)
    return worst, worst_delay / 1e6


def report_load(case, log):
    info = json.load(open(os.path.join(case, "perf.json")))
    count = info["packets"]
    ok = True
    if log.origin is None:
        raise RunError("%s: no schedule line" % log.path)
    if len(log.headers) != count or len(log.out_start) != count or len(log.in_last) != count:
        print("  FAIL %d packets scheduled, %d sent, %d out" % (count, len(log.headers),
                                                                len(log.out_start)))
        return False
    print("  %d packets in, %d out, none lost" % (count, len(log.out_start)))

    # schedule
    behind, delay = behind_schedule(log, info["schedule_ps"])
    span = log.in_last[-1] - log.origin
    offered = count * info["n"] / (span * CLOCK_PS * 1e-12) / 1e6
    verdict = "PASS" if behind <= MAX_BEHIND else "FAIL"
    ok &= behind <= MAX_BEHIND
    print("  %s source at most %d packets (%.2f us) behind its schedule (limit %d), "
          "%.1f Mbit/s taken" % (verdict, behind, delay, MAX_BEHIND, offered))

    # latency, output start after the input's last beat
    latency = [us(o - i) for i, o in zip(log.in_last, log.out_start)]
    worst = max(latency)
    verdict = "PASS" if worst <= LATENCY_US else "FAIL"
    ok &= worst <= LATENCY_US
    print("  %s latency worst %.2f us, mean %.2f us (limit %.0f us)"
          % (verdict, worst, sum(latency) / len(latency), LATENCY_US))

    # occupancy
    start, end = log.headers[0], log.out_start[-1]
    for core in (0, 1):
        share = log.busy_clocks(core, start, end) / (end - start)
        used = log.cores().count(core)
        print("  core %d occupancy %.1f%%, %d packets" % (core, 100 * share, used))
    return ok


def report_saturation(case, log):
    info = json.load(open(os.path.join(case, "perf.json")))
    count = info["packets"]
    if len(log.out_start) != count:
        print("  FAIL %d packets sent, %d out" % (count, len(log.out_start)))
        return False
    skip = min(16, count // 4)
    clocks = log.out_start[-1] - log.out_start[skip]
    rate = (count - 1 - skip) * info["n"] / (clocks * CLOCK_PS * 1e-12) / 1e6
    start, end = log.out_start[skip], log.out_start[-1]
    shares = [100 * log.busy_clocks(core, start, end) / (end - start) for core in (0, 1)]
    verdict = "PASS" if rate >= CODED_RATE / 1e6 else "FAIL"
    print("  %s %s rate at saturation %.1f Mbit/s of coded bits (target %.0f), "
          "core occupancy %.1f%% and %.1f%%" % (verdict, info["code"], rate, CODED_RATE / 1e6,
                                               shares[0], shares[1]))
    return rate >= CODED_RATE / 1e6


def decode_times(log):
    """Clocks from ld_start to res_valid of each codeword that met an idle core."""
    times = []
    for core in (0, 1):
        for start in log.ld_start[core]:
            later = [v for v in log.res_valid[core] if v > start]
            earlier = [v for v in log.res_valid[core] if v <= start]
            if later and all(v < start - 1 for v in earlier):
                times.append(later[0] - start)
    return times


def report_iterations(case, log):
    """Clocks per iteration from lone codewords at two iteration limits."""
    info = json.load(open(os.path.join(case, "perf.json")))
    times = decode_times(log)
    limits = info["limits"]
    per = len(times) // len(limits)
    if len(times) != per * len(limits) or per == 0:
        raise RunError("%s: %d lone decodes for %d limits" % (log.path, len(times), len(limits)))
    means = [np.mean(times[i * per:(i + 1) * per]) for i in range(len(limits))]
    slope = (means[0] - means[1]) / (limits[0] - limits[1])
    fixed = means[0] - slope * limits[0]
    print("  %s: %.1f clocks per iteration, %.0f clocks of load-to-result overhead, "
          "%.0f clocks a codeword at %d iterations" % (info["code"], slope, fixed, means[0],
                                                       limits[0]))
    print("  at %d iterations one core gives %.0f Mbit/s, two give %.0f Mbit/s"
          % (limits[0], info["n"] / (means[0] * CLOCK_PS * 1e-12) / 1e6,
             2 * info["n"] / (means[0] * CLOCK_PS * 1e-12) / 1e6))
    return True


def write_iterations(args):
    """Lone codewords of one code at two iteration limits, spaced so that each meets an idle core."""
    limits = [args.iterations, args.iterations // 2]
    description = {
        "name": os.path.basename(args.out), "kind": "top", "seed": args.seed,
        "profiles": {str(p): {"table": {"ref": args.code}, "iter": limit, "et": 0,
                              "offset": args.offset} for p, limit in enumerate(limits)},
        "packets": [{"profile": p, "llr": "awgn", "ebn0": args.ebn0, "count": args.packets}
                    for p in range(len(limits))],
        "tb": {"out_busy": 0},
    }
    os.makedirs(args.out, exist_ok=True)
    ldpcgen.write_top(description, args.out, np.random.default_rng(args.seed))
    code = packets.reference_code(args.code)
    with open(os.path.join(args.out, "perf.json"), "w") as out:
        json.dump({"code": args.code, "n": code.n, "limits": limits}, out)


def crossing(points, rates, frames):
    """Eb/N0 of the target FER, linear in log10 FER between the two points around it."""
    rates = [max(rate, 0.5 / frames) for rate in rates]
    for i in range(len(points) - 1):
        if rates[i] >= TARGET_FER > rates[i + 1]:
            fraction = ((math.log10(rates[i]) - math.log10(TARGET_FER))
                        / (math.log10(rates[i]) - math.log10(rates[i + 1])))
            return points[i] + (points[i + 1] - points[i]) * fraction, i, fraction
    return None


def report_fer(pairs):
    points = []
    for case, path in pairs:
        info = json.load(open(os.path.join(case, "perf.json")))
        log = Log(path)
        info_bits = np.load(os.path.join(case, "info.npy"))
        frames, k = info_bits.shape
        beats = math.ceil(k / packets.BEAT_BITS)
        if len(log.status) != frames or len(log.data) != frames * beats:
            raise RunError("%s: %d status and %d data beats for %d frames"
                           % (path, len(log.status), len(log.data), frames))
        errors = 0
        for f in range(frames):
            sent = packets.info_beats(info_bits[f])
            errors += int(log.data[f * beats:(f + 1) * beats] != sent)
        mean = sum(log.iterations()) / frames
        points.append((info["ebn0"], errors / frames, info["float_errors"] / frames, mean,
                       info["float_iterations"] / frames, info))
        print("  %s %.2f dB: pool FER %.4f (%d of %d), %.2f iterations; floating-point FER %.4f"
              % (info["code"], info["ebn0"], errors / frames, errors, frames, mean,
                 info["float_errors"] / frames))
    points.sort(key=lambda p: p[0])
    grid = [p[0] for p in points]
    frames = points[0][5]["frames"]
    design = crossing(grid, [p[1] for p in points], frames)
    baseline = crossing(grid, [p[2] for p in points], frames)
    code = points[0][5]["code"]
    if design is None or baseline is None:
        print("  FAIL %s: FER %.2f not crossed inside %.2f to %.2f dB"
              % (code, TARGET_FER, grid[0], grid[-1]))
        return False
    _, i, fraction = design
    mean = points[i][3] + (points[i + 1][3] - points[i][3]) * fraction
    gap = design[0] - baseline[0]
    verdict = "PASS" if gap <= MARGIN_DB else "FAIL"
    print("  %s %s: FER %.2f at %.2f dB (pool) and %.2f dB (floating point), gap %.2f dB "
          "(limit %.1f dB), %.2f iterations at the pool's point"
          % (verdict, code, TARGET_FER, design[0], baseline[0], gap, MARGIN_DB, mean))
    return gap <= MARGIN_DB


def report_cores(pairs):
    """Every copy of the codeword decoded to the model's bits, alone and at full load.

    Alone, the pool's choice puts every copy on the same core, so only the run at full load
    must show both cores.
    """
    ok = True
    for phase, (case, path) in zip(("alone", "full load"), pairs):
        info = json.load(open(os.path.join(case, "perf.json")))
        log = Log(path)
        cores = log.cores()
        if len(cores) != info["packets"]:
            raise RunError("%s: %d status beats for %d packets" % (path, len(cores),
                                                                 info["packets"]))
        print("  %s: %d copies of one codeword, %d on core 0 and %d on core 1, each equal to "
              "the model" % (phase, len(cores), cores.count(0), cores.count(1)))
        if phase == "full load" and sorted(set(cores)) != [0, 1]:
            print("  FAIL: not both cores at full load")
            ok = False
    return ok


def write_cores(args):
    """One noisy codeword repeated, each copy checked against the model."""
    rng = np.random.default_rng(args.seed)
    code = packets.reference_code(args.code)
    encoder = ldpccode.Encoder(code)
    word = encoder.encode(rng.integers(0, 2, code.k, dtype=np.uint8))
    llr = [int(v) for v in packets.noisy_llrs(word, code.k / code.n, args.ebn0, rng)]
    description = {
        "name": os.path.basename(args.out), "kind": "top", "seed": args.seed,
        "profiles": {"0": {"table": {"ref": args.code}, "iter": args.iterations, "et": 0,
                           "offset": args.offset}},
        "packets": [{"profile": 0, "llr": "given", "values": llr}] * args.packets,
        "tb": {"out_busy": args.out_busy},
    }
    os.makedirs(args.out, exist_ok=True)
    ldpcgen.write_top(description, args.out, rng)
    with open(os.path.join(args.out, "perf.json"), "w") as out:
        json.dump({"code": args.code, "n": code.n, "packets": args.packets}, out)


def main():
    parser = argparse.ArgumentParser(description="LDPC pool performance cases and figures.")
    parser.add_argument("command", choices=["load-case", "fer-case", "iter-case", "cores-case",
                                            "load", "sat", "fer", "iter", "cores"])
    parser.add_argument("paths", nargs="*")
    parser.add_argument("--out")
    parser.add_argument("--code", default="r12_n2048")
    parser.add_argument("--ebn0", type=float, default=2.5)
    parser.add_argument("--packets", type=int, default=500)
    parser.add_argument("--frames", type=int, default=2000)
    parser.add_argument("--iterations", type=int, default=10)
    parser.add_argument("--offset", type=int, default=1)
    parser.add_argument("--out-busy", type=int, default=25)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    writers = {"load-case": write_load, "fer-case": write_fer, "iter-case": write_iterations,
               "cores-case": write_cores}
    reports = {"load": report_load, "sat": report_saturation, "iter": report_iterations}
    try:
        if args.command in writers:
            writers[args.command](args)
            return 0
        pairs = list(zip(args.paths[0::2], args.paths[1::2]))
        if args.command == "fer":
            ok = report_fer(pairs)
        elif args.command == "cores":
            ok = report_cores(pairs)
        else:
            ok = True
            for case, path in pairs:
                print("%s %s" % (args.command, case))
                ok &= reports[args.command](case, Log(path))
    except (RunError, OSError, ValueError, ldpcgen.CaseError) as error:
        print("FAIL ldpc_perf %s: %s" % (args.command, error))
        return 1
    print("%s ldpc_perf %s" % ("PASS" if ok else "FAIL", args.command))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
