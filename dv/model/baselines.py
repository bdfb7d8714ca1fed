#!/usr/bin/env python3
# Floating-point receiver baselines

import argparse
import math
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import channel as chm  # noqa: E402
import receiver as rx  # noqa: E402
import waveform as wf  # noqa: E402

RATES = (1.0e6, 2.5e6, 4.0e6)
OVERRIDES = {}


def params_with_overrides():
    return rx.RxParams(**OVERRIDES)


def settled_gain(symbol_rate, variance, params, rng):
    """AGC gain after a long stretch of noise alone."""
    if variance <= 0:
        return 1.0
    noise = np.zeros(8192, dtype=complex)
    chm.add_noise(noise, rng, variance)
    filtered = noise
    taps = rx.lowpass_taps(symbol_rate, params.antialias)
    if taps is not None:
        filtered = np.convolve(noise, taps, mode="same")
    power = np.mean(np.abs(filtered) ** 2)
    return math.sqrt(2.0 * params.agc_target ** 2 / power)


def burst_trial(seed, symbol_rate, esn0_db, count, freq, params, detect_only=False):
    """One burst in noise. Returns (found, header_ok, messages right, burst result)."""
    rng = np.random.default_rng(seed)
    crc = params.crc
    msgs = [wf.make_message(rng, crc) for _ in range(count)]
    burst = wf.Burst(msgs, uw=params.uw)
    symbols = burst.symbols()
    sps = chm.FS / symbol_rate
    amplitude, variance = chm.levels(sps, esn0_db)
    lead = int(rng.integers(100, 200))
    ppm = float(rng.uniform(-100, 100))
    phase = float(rng.uniform(-math.pi, math.pi))
    start = (lead + rng.uniform(0, 1)) * sps
    stream = np.zeros(int((lead + len(symbols) + 80) * sps), dtype=complex)
    place = chm.BurstPlacement(symbols, symbol_rate, start, ppm, freq, phase, amplitude)
    place.add_to(stream)
    chm.add_noise(stream, rng, variance)
    i, q = chm.quantize(stream)

    receiver = rx.ChannelReceiver(symbol_rate, params, settled_gain(symbol_rate, variance, params, rng))
    results = receiver.run(i + 1j * q, detect_only=detect_only)

    # find the declaration at the true UW end
    uw_end = place.centre(63)
    found = None
    for b in results:
        if abs(b.uw_time - uw_end) <= sps:
            found = b
            break
    if found is None:
        return False, False, 0, len(results), None
    right = sum(1 for m, t in zip(found.messages, msgs) if m == t)
    return True, found.header_ok, right, len(results) - 1, found


def run_pool(function, tasks, jobs):
    if jobs <= 1:
        return [function(t) for t in tasks]
    with multiprocessing.Pool(jobs) as pool:
        return pool.map(function, tasks, chunksize=4)


# message error rate ---------------------------------------------------------

def mer_task(task):
    seed, symbol_rate, esn0_db, count, freq = task
    found, header_ok, right, _, _ = burst_trial(seed, symbol_rate, esn0_db, count, freq, params_with_overrides())
    return found, header_ok, right


def mer(args):
    count = 8
    bursts = int(math.ceil(args.messages / count))
    print("model-mer: rate 1/2, %d Msym/s, %d bursts of %d messages a point, carrier offset +-1%%, "
          "random timing, phase and clock offset" % (args.rate / 1e6, bursts, count))
    points = []
    decode_points = []
    for ebn0 in args.ebn0:
        esn0 = ebn0 + 10 * math.log10(0.5)
        tasks = [(args.seed * 100000 + int(ebn0 * 100) * 1000 + b, args.rate, esn0, count,
                  0.01 if b % 2 == 0 else -0.01) for b in range(bursts)]
        start = time.time()
        out = run_pool(mer_task, tasks, args.jobs)
        sent = bursts * count
        right = sum(r[2] for r in out)
        missed = sum(1 for r in out if not r[0])
        no_header = sum(1 for r in out if r[0] and not r[1])
        rate = (sent - right) / sent
        decoded = sum(count for r in out if r[1])
        decode_rate = (decoded - right) / decoded if decoded else 1.0
        points.append((ebn0, rate))
        decode_points.append((ebn0, decode_rate))
        print("  Eb/N0 %4.2f dB (Es/N0 %5.2f): MER %.4f (%d of %d), bursts missed %d, no header %d, "
              "MER of decoded bursts %.4f, %.0f s"
              % (ebn0, esn0, rate, sent - right, sent, missed, no_header, decode_rate,
                 time.time() - start), flush=True)
    point = crossing(points, 0.01)
    decode_point = crossing(decode_points, 0.01)
    if decode_point is not None:
        print("model-mer: Eb/N0 at 1%% MER of decoded bursts %.2f dB" % decode_point)
    if point is None:
        print("model-mer: 1%% MER not bracketed by the sweep")
        return 1
    print("model-mer: Eb/N0 at 1%% MER %.2f dB, all messages sent counted" % point)
    return 0


def crossing(points, target):
    for (x0, y0), (x1, y1) in zip(points, points[1:]):
        if y0 >= target > y1 and y1 > 0:
            l0, l1, lt = math.log10(y0), math.log10(y1), math.log10(target)
            return x0 + (x1 - x0) * (lt - l0) / (l1 - l0)
        if y0 >= target > y1:
            return x1
    return None


# detection ------------------------------------------------------------------

def detect_task(task):
    seed, symbol_rate, esn0_db = task
    rng = np.random.default_rng(seed + 7)
    freq = float(rng.uniform(-0.01, 0.01))
    found, header_ok, _, extra, b = burst_trial(seed, symbol_rate, esn0_db, 1, freq, params_with_overrides(),
                                                detect_only=True)
    ferr = (b.freq - freq) if b is not None else None
    metric = b.metric if b is not None else 0.0
    return found, header_ok, extra, ferr, metric


def detect(args):
    print("model-detect: Es/N0 %.1f dB, %d bursts over %s Msym/s, carrier offset uniform +-1%%, "
          "random timing, phase and clock offset"
          % (args.esn0, args.bursts, ", ".join("%g" % (r / 1e6) for r in RATES)))
    tasks = [(args.seed * 1000000 + b, RATES[b % len(RATES)], args.esn0) for b in range(args.bursts)]
    start = time.time()
    out = run_pool(detect_task, tasks, args.jobs)
    found = sum(1 for r in out if r[0])
    header = sum(1 for r in out if r[1])
    extra = sum(r[2] for r in out if r[2] > 0)
    ferr = np.array([r[3] for r in out if r[3] is not None])
    for k, rate in enumerate(RATES):
        part = out[k::len(RATES)]
        print("  %g Msym/s: found %d of %d, header accepted %d"
              % (rate / 1e6, sum(1 for r in part if r[0]), len(part), sum(1 for r in part if r[1])))
    print("  coarse frequency error: rms %.5f, max %.5f cycles per symbol"
          % (math.sqrt(np.mean(ferr ** 2)), np.max(np.abs(ferr))))
    metrics = np.sort([r[4] for r in out if r[0]])
    print("  metric of found bursts: 0.5%% %.2f, 1%% %.2f, 5%% %.2f, median %.2f"
          % tuple(np.percentile(metrics, [0.5, 1, 5, 50])))
    print("  other declarations: %d, %.0f s" % (extra, time.time() - start))
    rate = found / len(out)
    print("model-detect: found %.2f%% of bursts (%d of %d), header accepted %.2f%%, target >= 99%%"
          % (100 * rate, found, len(out), 100 * header / len(out)))
    return 0 if rate >= 0.99 else 1


# false alarms ---------------------------------------------------------------

def false_task(task):
    seed, symbol_rate, millis = task
    rng = np.random.default_rng(seed)
    params = params_with_overrides()
    amplitude, variance = chm.levels(chm.FS / symbol_rate, 2.0)
    stream = np.zeros(int(round(millis * 1e-3 * chm.FS)), dtype=complex)
    chm.add_noise(stream, rng, variance)
    i, q = chm.quantize(stream)
    receiver = rx.ChannelReceiver(symbol_rate, params, settled_gain(symbol_rate, variance, params, rng))
    results = receiver.run(i + 1j * q, detect_only=True)
    return len(results), sum(1 for b in results if b.header_ok), receiver.noise_peaks


def false_alarms(args):
    rate = args.rate
    pieces = 16
    millis = args.millis / pieces
    print("model-false: %g channel-ms of noise at %g Msym/s in %d pieces"
          % (args.millis, rate / 1e6, pieces))
    tasks = [(args.seed * 1000 + k, rate, millis) for k in range(pieces)]
    start = time.time()
    out = run_pool(false_task, tasks, args.jobs)
    declared = sum(r[0] for r in out)
    accepted = sum(r[1] for r in out)
    peaks = np.sort(np.concatenate([r[2] for r in out]))[::-1]
    print("  largest detection metrics on noise: %s" % " ".join("%.2f" % v for v in peaks[:8]))
    print("  %.0f s" % (time.time() - start))
    print("model-false: %d false bursts declared (%d with an accepted header) in %g channel-ms, "
          "target <= 2" % (declared, accepted, args.millis))
    return 0 if declared <= 2 else 1


def main():
    parser = argparse.ArgumentParser(description="floating-point receiver baselines")
    sub = parser.add_subparsers(dest="command", required=True)
    p = sub.add_parser("mer")
    p.add_argument("--ebn0", type=float, nargs="+", default=[3.0, 3.5, 4.0, 4.5, 5.0])
    p.add_argument("--messages", type=int, default=2000)
    p.add_argument("--rate", type=float, default=4.0e6)
    p = sub.add_parser("detect")
    p.add_argument("--esn0", type=float, default=2.0)
    p.add_argument("--bursts", type=int, default=1500)
    p = sub.add_parser("false")
    p.add_argument("--millis", type=float, default=64.0)
    p.add_argument("--rate", type=float, default=4.0e6)
    for p in sub.choices.values():
        p.add_argument("--jobs", type=int, default=2)
        p.add_argument("--seed", type=int, default=1)
        p.add_argument("--param", action="append", default=[],
                       help="receiver parameter override, name=value")
    args = parser.parse_args()
    for item in args.param:
        name, value = item.split("=", 1)
        OVERRIDES[name] = int(value, 0)
    if OVERRIDES:
        print("receiver parameter overrides: %s" % OVERRIDES)
    return {"mer": mer, "detect": detect, "false": false_alarms}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
