#!/usr/bin/env python3
# Receiver performance figures from top-level runs

import argparse
import glob
import json
import math
import os
import re
import sys

import numpy as np
from scipy import stats

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import channel as chm  # noqa: E402
import receiver as rx  # noqa: E402
import rxcase  # noqa: E402

REG_ST_BASE = 0x2000
ST_STRIDE = 64
RING_LINE = re.compile(r"^ring: (\d+) records, (\d+) matched, (\d+) unmatched, (\d+) of (\d+) expected not found")
APB_LINE = re.compile(r"^ERROR: APB read 0x([0-9a-fA-F]+) gave 0x([0-9a-fA-F]+)")
BURST_LINE = re.compile(r"^# burst ch (\d+) seq (\d+) count (\d+) rate (\d+) spare \d+ ppm (\S+) freq (\S+) "
                        r"phase \S+ deg timing (\S+) first (\S+) last (\S+)")
SUMMARY_LINE = re.compile(r"^tb: errors: testbench (\d+), lanes (\d+) and (\d+), APB (\d+), memory (\d+), "
                          r"ring checker (\d+)")
KIND_LINE = re.compile(r"^ring: (\d+) failed checks of (\S+)$")
FIELD_ERROR_LINE = re.compile(r"^ERROR: ring: channel \d+ burst \d+ index \d+: (\S+) expected ")
FINAL_FAILED = "ERROR: tb: final.txt failed"
RESET_TIM_LOOP = 0x000D1007
RESET_CAR_LOOP = 0x08000801


class RunError(Exception):
    pass


def bursts_of(case_dir):
    """Bursts that the case sent, from the comments of its expected.txt."""
    out = []
    with open(os.path.join(case_dir, "expected.txt")) as handle:
        for line in handle:
            m = BURST_LINE.match(line)
            if m:
                out.append({"channel": int(m.group(1)), "seq": int(m.group(2)), "count": int(m.group(3)),
                            "ppm": float(m.group(5)), "freq": float(m.group(6)),
                            "first": float(m.group(8)), "last": float(m.group(9))})
    if not out:
        raise RunError("%s lists no bursts" % case_dir)
    return out


def read_log(path):
    """Ring summary and DETECTED reads of a finished run."""
    if not os.path.exists(path):
        raise RunError("%s is missing: the run did not finish" % path)
    ring = None
    reads = {}
    finished = False
    status = None
    with open(path) as handle:
        for line in handle:
            m = RING_LINE.match(line)
            if m:
                ring = tuple(int(v) for v in m.groups())
            m = APB_LINE.match(line)
            if m:
                reads[int(m.group(1), 16)] = int(m.group(2), 16)
                continue
            if ("Assertion failed" in line or "%Error" in line) and "finish_run" not in line \
                    and "$stop" not in line:
                raise RunError("%s: %s" % (path, line.strip()))
            if re.match(r"^tb: \d+ writes issued", line):
                finished = True
            if line.startswith("exit "):
                status = int(line.split()[1])
    if status in (None, 124) or not finished or ring is None:
        raise RunError("%s: the run did not finish (exit %s)" % (path, status))
    return ring, reads


def detected(reads, channels, path):
    out = {}
    for c in channels:
        address = REG_ST_BASE + ST_STRIDE * c
        if address not in reads:
            raise RunError("%s has no DETECTED read of channel %d" % (path, c))
        out[c] = reads[address]
    return out


def unexpected_errors(path, channels, allowed=()):
    """Testbench errors of a run other than the failed DETECTED reads of final.txt, which the
    case writes so that the testbench prints every count, and the ring checker's failed checks of
    the allowed kinds. The error summary must show exactly those reads, the one testbench error
    that final.txt failed, and ring checker errors that the counts by kind account for."""
    allowed_reads = set(REG_ST_BASE + ST_STRIDE * c for c in channels)
    summary = None
    other = []
    kinds = {}
    reads_failed = 0
    with open(path) as handle:
        for line in handle:
            m = SUMMARY_LINE.match(line)
            if m:
                summary = [int(v) for v in m.groups()]
            m = KIND_LINE.match(line)
            if m:
                kinds[m.group(2)] = kinds.get(m.group(2), 0) + int(m.group(1))
            if not line.startswith("ERROR:"):
                continue
            m = APB_LINE.match(line)
            if m and int(m.group(1), 16) in allowed_reads:
                reads_failed += 1
            elif line.strip() == FINAL_FAILED:
                continue
            elif line.startswith("ERROR: ring: ") and kind_of(line) in allowed:
                continue
            else:
                other.append(line.strip())
    if summary is None:
        raise RunError("%s has no error summary" % path)
    testbench, lane0, lane1, apb, memory, ring = summary
    if reads_failed != len(allowed_reads) or apb != reads_failed or testbench != 1 or lane0 or lane1 \
            or memory or ring != sum(kinds.values()):
        if not other:
            other.append("error summary: testbench %d, lanes %d and %d, APB %d, memory %d, ring "
                         "checker %d (%d by kind), with %d DETECTED reads of %d channels"
                         % (testbench, lane0, lane1, apb, memory, ring, sum(kinds.values()),
                            reads_failed, len(allowed_reads)))
    return other


def kind_of(line):
    """Kind of a ring checker error line: the field of a failed field check, otherwise other."""
    m = FIELD_ERROR_LINE.match(line)
    return m.group(1) if m else "other"


def show_unexpected(name, lines, allowed=()):
    besides = "the DETECTED reads" + "".join(" and %s checks" % k for k in allowed)
    if not lines:
        print("  %s: no testbench error besides %s" % (name, besides))
        return
    kinds = {}
    for line in lines:
        kind = re.sub(r"\d+", "N", line)[:90]
        kinds[kind] = kinds.get(kind, 0) + 1
    print("  %s: %d testbench errors besides %s:" % (name, len(lines), besides))
    for kind, count in sorted(kinds.items(), key=lambda x: -x[1])[:8]:
        print("    %5d x %s" % (count, kind))


def clean_run(case_dir, log, allowed):
    """Show a run's unexpected testbench errors and tell whether it has none."""
    channels = set(b["channel"] for b in bursts_of(case_dir))
    other = unexpected_errors(log, channels, allowed)
    show_unexpected(os.path.basename(case_dir), other, allowed)
    return not other


def error_verdict(target, clean):
    if not clean:
        print("%s: FAIL, testbench errors besides the DETECTED reads and the allowed checks" % target)
    return clean


def lower_bound(k, n, confidence=0.95):
    """One-sided Clopper-Pearson lower bound of a proportion."""
    if k == 0:
        return 0.0
    return float(stats.beta.ppf(1 - confidence, k, n - k + 1))


def crossing(points, target):
    for (x0, y0), (x1, y1) in zip(points, points[1:]):
        if y0 >= target > y1 and y1 > 0:
            l0, l1, lt = math.log10(y0), math.log10(y1), math.log10(target)
            return x0 + (x1 - x0) * (lt - l0) / (l1 - l0)
        if y0 >= target > y1:
            return x1
    return None


# message error rate ---------------------------------------------------------

def mer(args):
    points = []
    clean = True
    for case, case_dir, log in zip(args.files[0::3], args.files[1::3], args.files[2::3]):
        with open(case) as handle:
            spec = json.load(handle)
        ebn0 = float(spec["esn0_db"]) - 10 * math.log10(0.5)
        ring, _ = read_log(log)
        records, matched, unmatched, missing, expected = ring
        rate = missing / expected
        points.append((ebn0, rate))
        print("  Eb/N0 %.2f dB (Es/N0 %.2f dB): MER %.4f (%d of %d messages wrong or missing), "
              "%d records, %d unmatched, seed %d, %s"
              % (ebn0, spec["esn0_db"], rate, missing, expected, records, unmatched, spec["seed"], log))
        clean &= clean_run(case_dir, log, args.allow)
    points.sort()
    point = crossing(points, 0.01)
    if point is None:
        print("perf-mer: 1%% MER not bracketed by the sweep (%s), target within %.2f dB of %.2f dB: MISS"
              % (", ".join("%.2f dB %.4f" % p for p in points), args.target, args.baseline))
        error_verdict("perf-mer", clean)
        return 1
    diff = point - args.baseline
    verdict = "PASS" if diff <= args.target else "MISS"
    print("perf-mer: Eb/N0 at 1%% MER %.2f dB, floating-point %.2f dB, difference %.2f dB, "
          "target <= %.2f dB: %s" % (point, args.baseline, diff, args.target, verdict))
    return 0 if error_verdict("perf-mer", clean) and verdict == "PASS" else 1


# detection ------------------------------------------------------------------

def detect(args):
    """Bursts found with their record, for each case and pooled. Every case must reach the
    target on its own, and no run may show a testbench error other than its DETECTED reads."""
    pairs = list(zip(args.files[0::2], args.files[1::2]))
    total = found = declared = capped = 0
    ok = True
    for case_dir, log in pairs:
        name = os.path.basename(case_dir)
        bursts = bursts_of(case_dir)
        if any(b["count"] != 1 for b in bursts):
            raise RunError("%s: detection cases send one-message bursts" % case_dir)
        ring, reads_ = read_log(log)
        per_channel = {}
        for b in bursts:
            per_channel[b["channel"]] = per_channel.get(b["channel"], 0) + 1
        counts = detected(reads_, per_channel, log)
        got = ring[4] - ring[3]
        over = sum(max(0, counts[c] - n) for c, n in per_channel.items())
        total += len(bursts)
        found += got
        declared += sum(counts.values())
        capped += sum(min(counts[c], n) for c, n in per_channel.items())

        # per-case figure and verdict
        rate = got / len(bursts)
        verdict = "PASS" if rate >= args.target / 100 else "MISS"
        print("  %s: %.2f%% of bursts found with their record (%d of %d, 95%% lower bound %.2f%%), "
              "DETECTED %d (%d over a channel's bursts), target >= %.0f%%: %s"
              % (name, 100 * rate, got, len(bursts), 100 * lower_bound(got, len(bursts)),
                 sum(counts.values()), over, args.target, verdict))
        other = unexpected_errors(log, per_channel)
        show_unexpected(name, other)
        ok &= verdict == "PASS" and not other
    rate = found / total
    verdict = "PASS" if rate >= args.target / 100 else "MISS"
    ok &= verdict == "PASS"
    print("perf-detect: pooled %.2f%% of bursts found with their record (%d of %d, 95%% lower bound "
          "%.2f%%), DETECTED %d (%.2f%% counting at most a channel's bursts), target >= %.0f%%: %s"
          % (100 * rate, found, total, 100 * lower_bound(found, total), declared, 100 * capped / total,
             args.target, verdict))
    print("perf-detect: %s" % ("PASS" if ok else "FAIL, a case below the target or a testbench error"))
    return 0 if ok else 1


# coarse frequency ------------------------------------------------------------

FREQ_ONE = 2.0 ** 16
LINES_PER_SAMPLE = 32


def dumped_records(case_dir, channel):
    """Burst sequence number, coarse frequency and detection line of every first record of the
    channel that the testbench dumped."""
    path = os.path.join(case_dir, "records_ch%d.txt" % channel)
    if not os.path.exists(path):
        raise RunError("%s is missing: the testbench wrote no dump" % path)
    out = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 14:
                raise RunError("%s: unparsed line %r" % (path, line.strip()))
            if int(fields[1]) != 0:
                continue
            out.append((int(fields[0]), int(fields[10]) / FREQ_ONE, int(fields[13])))
    return out


def owner(bursts, sample):
    for b in bursts:
        if b["first"] <= sample <= b["last"]:
            return b
    return None


def model_estimates(case_dir, channel):
    """Coarse frequency and UW time of every burst that the floating-point receiver declares on
    the channel's own samples."""
    regs, steps = rxcase.read_setup(os.path.join(case_dir, "setup.txt"))
    if channel not in steps:
        raise RunError("%s does not enable channel %d" % (case_dir, channel))
    rate = steps[channel] / 2.0 ** 32 * chm.FS / 2.0
    samples = rxcase.read_lanes(case_dir).get(channel)
    if samples is None:
        raise RunError("%s holds no samples of channel %d" % (case_dir, channel))
    receiver = rx.ChannelReceiver(rate, rxcase.params_from_regs(regs))
    return [(b.freq, b.uw_time) for b in receiver.run(samples, detect_only=True)]


def error_stats(errors):
    values = 100.0 * np.array(errors)
    return float(np.mean(values)), float(np.sqrt(np.mean(values ** 2)))


def freq(args):
    pairs = list(zip(args.files[0::2], args.files[1::2]))
    rtl_errors, model_errors = [], []
    total = 0
    clean = True
    for case_dir, log in pairs:
        bursts = bursts_of(case_dir)
        channels = sorted(set(b["channel"] for b in bursts))
        if len(channels) != 1:
            raise RunError("%s: frequency cases send on one channel" % case_dir)
        channel = channels[0]
        read_log(log)
        clean &= clean_run(case_dir, log, args.allow)

        # match records and model declarations to the bursts sent, by time
        rtl = {}
        stray = 0
        for seq, value, line in dumped_records(case_dir, channel):
            b = owner(bursts, line / LINES_PER_SAMPLE)
            if b is None or b["seq"] in rtl:
                stray += 1
                continue
            rtl[b["seq"]] = value
        print("  %s: channel %d, %d bursts, running the floating-point receiver"
              % (os.path.basename(case_dir), channel, len(bursts)), flush=True)
        model = {}
        for value, time in model_estimates(case_dir, channel):
            b = owner(bursts, time)
            if b is not None and b["seq"] not in model:
                model[b["seq"]] = value
        both = [b for b in bursts if b["seq"] in rtl and b["seq"] in model]
        for b in both:
            rtl_errors.append(rtl[b["seq"]] - b["freq"])
            model_errors.append(model[b["seq"]] - b["freq"])
        total += len(bursts)
        print("  %s: %d with a record, %d declared by the model, %d by both, %d records outside a burst"
              % (os.path.basename(case_dir), len(rtl), len(model), len(both), stray))
    if len(rtl_errors) < args.minimum:
        raise RunError("%d bursts compared, fewer than %d" % (len(rtl_errors), args.minimum))
    rtl_mean, rtl_rms = error_stats(rtl_errors)
    model_mean, model_rms = error_stats(model_errors)
    worst = 100.0 * max(abs(e) for e in rtl_errors)
    ratio = rtl_rms / model_rms
    verdict = "PASS" if ratio <= 1 + args.margin / 100 else "MISS"
    print("  %d of %d bursts compared, RTL worst error %.4f%%" % (len(rtl_errors), total, worst))
    print("  floating-point receiver: mean %+.4f%%, rms %.4f%% of the symbol rate" % (model_mean, model_rms))
    print("perf-freq: coarse frequency error mean %+.4f%%, rms %.4f%% of the symbol rate, floating-point "
          "rms %.4f%%, ratio %.2f, target rms within +%d%% of floating-point: %s"
          % (rtl_mean, rtl_rms, model_rms, ratio, args.margin, verdict))
    return 0 if error_verdict("perf-freq", clean) and verdict == "PASS" else 1


# SNR estimate ----------------------------------------------------------------

FIELDS_LINE = re.compile(r"^ring: fields channel (\d+) burst (\d+) snr (-?\d+) model (\S+) ")
SNR_ONE = 256.0


def snr_fields(log):
    """RTL and model SNR of every burst's first record in a run, in record units."""
    out = []
    with open(log) as handle:
        for line in handle:
            m = FIELDS_LINE.match(line)
            if m:
                model = None if m.group(4).startswith("?") else int(m.group(4))
                out.append((int(m.group(1)), int(m.group(2)), int(m.group(3)), model))
    return out


def snr(args):
    ok = True
    clean = True
    for case, case_dir, log in zip(args.files[0::3], args.files[1::3], args.files[2::3]):
        with open(case) as handle:
            spec = json.load(handle)
        read_log(log)
        clean &= clean_run(case_dir, log, args.allow)
        rows = snr_fields(log)
        name = os.path.splitext(os.path.basename(case))[0]
        if len(rows) < args.minimum:
            raise RunError("%s: %d bursts with a record, fewer than %d" % (log, len(rows), args.minimum))
        rtl = np.array([r[2] for r in rows]) / SNR_ONE
        if spec.get("noiseless"):
            saturated = sum(r[2] == args.saturation for r in rows)
            verdict = "PASS" if saturated == len(rows) else "MISS"
            ok &= verdict == "PASS"
            print("perf-snr: %s noiseless, %d bursts, RTL mean %.2f dB spread %.2f dB, %d read the "
                  "saturation value 0x%04X, target all: %s"
                  % (name, len(rows), np.mean(rtl), np.std(rtl), saturated, args.saturation, verdict))
            continue
        true_db = float(spec["esn0_db"])
        paired = [r for r in rows if r[3] is not None]
        if len(paired) < args.minimum:
            raise RunError("%s: %d bursts with a model estimate, fewer than %d" % (log, len(paired), args.minimum))
        outside = 0
        with open(log) as handle:
            outside = sum(1 for line in handle if re.match(r"^ERROR: ring: channel \d+ burst \d+ index 0: snr ", line))
        rtl_paired = np.array([r[2] for r in paired]) / SNR_ONE
        model = np.array([r[3] for r in paired]) / SNR_ONE
        diff = rtl_paired - model
        verdict = "PASS" if abs(np.mean(diff)) <= args.target else "MISS"
        ok &= verdict == "PASS"
        print("  %s: RTL mean %.2f dB spread %.2f dB (error against the true %.1f dB: mean %+.2f dB, rms "
              "%.2f dB); floating-point mean %.2f dB spread %.2f dB"
              % (name, np.mean(rtl), np.std(rtl), true_db, np.mean(rtl - true_db),
                 math.sqrt(np.mean((rtl - true_db) ** 2)), np.mean(model), np.std(model)))
        print("  %s: %d of %d bursts outside the per-record range (0 to 32 header symbols, 0.125 dB)"
              % (name, outside, len(paired)))
        print("perf-snr: Es/N0 %.1f dB, %d bursts, RTL minus floating-point mean %+.2f dB spread %.2f dB, "
              "worst %+.2f dB, target mean within %.2f dB: %s"
              % (true_db, len(paired), np.mean(diff), np.std(diff), diff[np.argmax(np.abs(diff))],
                 args.target, verdict))
    return 0 if error_verdict("perf-snr", clean) and ok else 1


# false bursts ---------------------------------------------------------------

def channel_samples(case_dir):
    counts = {}
    for lane in (0, 1):
        with open(os.path.join(case_dir, "lane%d.txt" % lane)) as handle:
            for line in handle:
                if line[0] != "-":
                    c = int(line.split(None, 1)[0])
                    counts[c] = counts.get(c, 0) + 1
    return counts


def poisson_upper(k, confidence=0.95):
    """One-sided upper bound of a Poisson mean after k events."""
    return float(stats.chi2.ppf(confidence, 2 * (k + 1)) / 2)


def false_bursts(args):
    """False bursts per channel-millisecond of noise, scaled to the target's span. The verdict
    takes the measured rate, and the 95% upper bound of the rate is printed beside it."""
    bursts = bursts_of(args.case_dir)
    channels = sorted(set(b["channel"] for b in bursts))
    _, reads_ = read_log(args.log)
    counts = detected(reads_, channels, args.log)
    samples = channel_samples(args.case_dir)
    millis = sum(samples[c] for c in channels) / chm.FS * 1e3
    declared = sum(counts.values())
    other = unexpected_errors(args.log, channels)
    show_unexpected(os.path.basename(args.case_dir), other)
    print("  DETECTED per channel: %s" % " ".join("%d" % counts[c] for c in channels))
    scale = args.span / millis
    rate = declared * scale
    upper = poisson_upper(declared) * scale
    verdict = "PASS" if rate <= args.target else "MISS"
    print("perf-false: %d false bursts in %.1f channel-ms of noise (%d channels), %.2f in %g channel-ms, "
          "95%% upper bound %.2f in %g channel-ms, target <= %d in %g channel-ms: %s"
          % (declared, millis, len(channels), rate, args.span, upper, args.span, args.target, args.span,
             verdict))
    print("perf-false: the upper bound is %s the target, so the run %s the target at 95%% confidence"
          % ("within" if upper <= args.target else "above",
             "shows" if upper <= args.target else "does not show"))
    if other:
        print("perf-false: FAIL, testbench errors besides the DETECTED reads")
        return 1
    return 0 if verdict == "PASS" else 1


# idle noise, then clock offsets ----------------------------------------------

def idle(args):
    bursts = bursts_of(args.case_dir)
    ring, reads_ = read_log(args.log)
    channels = sorted(set(b["channel"] for b in bursts))
    counts = detected(reads_, channels, args.log)
    for c in channels:
        own = [b for b in bursts if b["channel"] == c]
        print("  channel %d: %.1f ms of noise before the first burst, bursts at %s ppm, DETECTED %d of %d"
              % (c, own[0]["first"] / chm.FS * 1e3, " ".join("%+.0f" % b["ppm"] for b in own),
                 counts[c], len(own)))
    clean = clean_run(args.case_dir, args.log, args.allow)
    records, matched, unmatched, missing, expected = ring
    verdict = "PASS" if missing == 0 else "MISS"
    print("perf-idle: %d of %d messages decoded after the idle noise, %d records, target all: %s"
          % (expected - missing, expected, records, verdict))
    return 0 if error_verdict("perf-idle", clean) and verdict == "PASS" else 1


# loop jitter ----------------------------------------------------------------

def noise_gain(proportional, integral, loop_gain, steps=400000):
    """Sum of squares of the closed loop's response from the detector noise to the loop's
    estimate: f(k+1) = f(k) + i·e(k), x(k+1) = x(k) + f(k+1) + p·e(k), e(k) = n(k) − L·x(k)."""
    x = f = 0.0
    total = 0.0
    for k in range(steps):
        e = (1.0 if k == 0 else 0.0) - loop_gain * x
        f += integral * e
        x += f + proportional * e
        total += x * x
        if k > 1000 and abs(x) < 1e-12 and abs(f) < 1e-14:
            break
    return total


def gardner_statistics(esn0_db, rng, symbols=400000, over=8, span=12):
    """Gardner detector slope per symbol of timing error and its noise spectrum at zero
    frequency, for a unit matched-filter peak and ideal root-raised-cosine filters."""
    t = np.arange(-span * over, span * over + 1) / over
    pulse = chm.rrc_pulse(t)
    pulse /= math.sqrt(np.sum(pulse ** 2))
    data = rng.choice([-1.0, 1.0], symbols)
    up = np.zeros(symbols * over)
    up[::over] = data
    tx = np.convolve(up, pulse)
    sigma = math.sqrt(0.5 / 10 ** (esn0_db / 10))
    noise = sigma * (rng.standard_normal(len(tx)) + 1j * rng.standard_normal(len(tx)))
    rx = np.convolve(tx + noise, pulse)
    delay = 2 * span * over

    def error(shift):
        base = delay + np.arange(10, symbols - 10) * over + shift
        on = rx[base]
        mid = rx[base + over // 2]
        late = rx[base + over]
        return np.real(np.conj(mid) * (late - on))

    slope = (np.mean(error(1)) - np.mean(error(-1))) / (2.0 / over)
    e0 = error(0)
    e0 = e0 - np.mean(e0)
    spectrum = np.mean(e0 * e0) + 2 * sum(np.mean(e0[lag:] * e0[:-lag]) for lag in range(1, 8))
    return abs(slope), spectrum


def read_probe(folder, kind):
    rows = {}
    paths = sorted(glob.glob(os.path.join(folder, "%s_*.txt" % kind)))
    if len(paths) != 2:
        raise RunError("%s holds %d %s probe files, expected one a lane" % (folder, len(paths), kind))
    for path in paths:
        lane = 1 if "u_lane1" in path else 0
        data = np.loadtxt(path, dtype=np.int64, ndmin=2)
        if data.size == 0:
            continue
        for c in np.unique(data[:, 0]):
            rows[lane * 32 + int(c)] = data[data[:, 0] == c][:, 1:]
    return rows


def jitter(args):
    bursts = bursts_of(args.case_dir)
    read_log(args.log)
    clean = clean_run(args.case_dir, args.log, args.allow)
    tim = read_probe(args.probe, "tim")
    car = read_probe(args.probe, "car")
    skip = args.skip
    tim_res, car_res, amps, sigmas = [], [], [], []
    used = 0
    for c in sorted(set(b["channel"] for b in bursts)):
        own = [b for b in bursts if b["channel"] == c]
        sps = chm.FS / 4.0e6

        # timing: interpolant times of one phase against a straight line
        rows = tim.get(c)
        if rows is None:
            raise RunError("channel %d has no interpolants in the probe" % c)
        phase, sym, samples, mu = rows[:, 0], rows[:, 1], rows[:, 2], rows[:, 3]
        times = samples + mu / 2.0 ** 15
        keep_phase = phase == 0
        for b in own:
            low = b["first"] + (96 + skip) * sps
            high = b["last"] - 20 * sps
            sel = keep_phase & (times > low) & (times < high)
            if np.count_nonzero(sel) < 1000:
                raise RunError("channel %d burst %d: %d interpolants in the window"
                               % (c, b["seq"], np.count_nonzero(sel)))
            k = np.unwrap(sym[sel].astype(float), period=65536)
            fit = np.polyfit(k, times[sel], 1)
            tim_res.append((times[sel] - np.polyval(fit, k)) / fit[0])

        # carrier: loop phase against a straight line, segments by position
        rows = car.get(c)
        if rows is None:
            raise RunError("channel %d has no derotated symbols in the probe" % c)
        pos, theta, i_rot, q_rot = rows[:, 0], rows[:, 1], rows[:, 2], rows[:, 3]
        starts = [0] + list(np.nonzero(np.diff(pos) < 0)[0] + 1) + [len(pos)]
        segments = [(s, e) for s, e in zip(starts, starts[1:]) if e - s > 2000]
        if len(segments) != len(own):
            raise RunError("channel %d: %d long carrier segments for %d bursts" % (c, len(segments), len(own)))
        for (s, e), b in zip(segments, own):
            length = 32 + 2 * (256 * b["count"] + 6)
            sel = np.arange(s, e)[(pos[s:e] >= skip) & (pos[s:e] < length - 20)]
            cycles = np.unwrap(theta[sel] / 2.0 ** 32 * 2 * np.pi) / (2 * np.pi)
            k = pos[sel].astype(float)
            fit = np.polyfit(k, cycles, 1)
            car_res.append(cycles - np.polyval(fit, k))
            decided = np.abs(i_rot[sel]).astype(float)
            amps.append(np.mean(decided))
            sigmas.append(np.std(decided))
            used += 1
    tim_rms = math.sqrt(np.mean(np.concatenate(tim_res) ** 2))
    car_rms = 2 * math.pi * math.sqrt(np.mean(np.concatenate(car_res) ** 2))
    amp = float(np.mean(amps))
    sigma = float(np.sqrt(np.mean(np.square(sigmas))))
    esn0 = 10 * math.log10(amp ** 2 / (2 * sigma ** 2))
    print("  %d bursts, symbols %d to 20 before the end of each, matched-filter peak %.1f, noise %.1f "
          "rms a rail (Es/N0 %.2f dB at the matched filter)" % (used, 96 + skip, amp, sigma, esn0))

    # timing theory: Gardner slope and noise from ideal filters at the measured Es/N0
    tim_kp = RESET_TIM_LOOP & 0x1F
    tim_ki = (RESET_TIM_LOOP >> 8) & 0x1F
    slope, spectrum = gardner_statistics(esn0, np.random.default_rng(args.seed))
    gain = amp ** 2 * slope
    p, i = 2.0 ** -(20 + tim_kp), 2.0 ** -(20 + tim_ki)
    tim_sum = noise_gain(p, i, gain)
    tim_theory = math.sqrt(spectrum * amp ** 4 * tim_sum)
    tim_bl = 0.5 * tim_sum * gain ** 2
    print("  timing: Gardner slope %.3f and noise spectrum %.4f at a unit peak, loop B_L·T %.5f, "
          "theory %.4f symbol rms" % (slope, spectrum, tim_bl, tim_theory))

    # carrier theory: decision-directed error slope 2π·A per cycle, noise sigma^2
    car_kp = RESET_CAR_LOOP & 0x1F
    car_ki = (RESET_CAR_LOOP >> 8) & 0x1F
    kd = 2 * math.pi * amp
    p, i = 2.0 ** -(car_kp + 16), 2.0 ** -(car_ki + 16)
    car_sum = noise_gain(p, i, kd)
    car_theory = 2 * math.pi * sigma * math.sqrt(car_sum)
    car_bl = 0.5 * car_sum * kd ** 2
    print("  carrier: detector slope %.0f per cycle, loop B_L·T %.5f, theory %.4f rad rms"
          % (kd, car_bl, car_theory))

    ok = True
    for name, measured, theory in (("timing", tim_rms, tim_theory), ("carrier", car_rms, car_theory)):
        ratio = measured / theory
        verdict = "PASS" if abs(ratio - 1) <= args.margin / 100 else "MISS"
        ok &= verdict == "PASS"
        unit = "symbol" if name == "timing" else "rad"
        print("perf-jitter: %s jitter %.4f %s rms, linear theory %.4f, ratio %.2f, target within %d%%: %s"
              % (name, measured, unit, theory, ratio, args.margin, verdict))
    return 0 if error_verdict("perf-jitter", clean) and ok else 1


def main():
    parser = argparse.ArgumentParser(description="receiver performance figures")
    sub = parser.add_subparsers(dest="command", required=True)
    allow = {"action": "append", "default": [], "metavar": "KIND",
             "help": "ring checker field whose failed checks the run expects"}
    p = sub.add_parser("mer")
    p.add_argument("--baseline", type=float, required=True)
    p.add_argument("--target", type=float, required=True)
    p.add_argument("--allow", **allow)
    p.add_argument("files", nargs="+", help="case description, case folder and log, in threes")
    p = sub.add_parser("detect")
    p.add_argument("--target", type=float, required=True)
    p.add_argument("files", nargs="+", help="case folder and log, in pairs")
    p = sub.add_parser("freq")
    p.add_argument("--margin", type=float, required=True)
    p.add_argument("--allow", **allow)
    p.add_argument("--minimum", type=int, default=100, help="fewest bursts compared")
    p.add_argument("files", nargs="+", help="case folder and log, in pairs")
    p = sub.add_parser("snr")
    p.add_argument("--target", type=float, required=True, help="largest mean difference in dB")
    p.add_argument("--saturation", type=lambda v: int(v, 0), required=True,
                   help="SNR field of a noiseless burst")
    p.add_argument("--minimum", type=int, default=20, help="fewest bursts a point")
    p.add_argument("--allow", **allow)
    p.add_argument("files", nargs="+", help="case description, case folder and log, in threes")
    p = sub.add_parser("false")
    p.add_argument("--target", type=int, required=True, help="most false bursts in the span")
    p.add_argument("--span", type=float, required=True, help="channel-milliseconds of the target")
    p.add_argument("case_dir")
    p.add_argument("log")
    p = sub.add_parser("idle")
    p.add_argument("--allow", **allow)
    p.add_argument("case_dir")
    p.add_argument("log")
    p = sub.add_parser("jitter")
    p.add_argument("--margin", type=float, required=True)
    p.add_argument("--skip", type=int, default=1000, help="symbols left out after the header")
    p.add_argument("--seed", type=int, default=1)
    p.add_argument("--allow", **allow)
    p.add_argument("case_dir")
    p.add_argument("log")
    p.add_argument("probe")
    args = parser.parse_args()
    handler = {"mer": mer, "detect": detect, "freq": freq, "false": false_bursts, "idle": idle, "snr": snr,
               "jitter": jitter}[args.command]
    try:
        return handler(args)
    except (RunError, OSError, ValueError) as problem:
        print("perf %s: FAIL, %s" % (args.command, problem))
        return 1


if __name__ == "__main__":
    sys.exit(main())
