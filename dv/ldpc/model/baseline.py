#!/usr/bin/env python3
# LDPC frame error rate baselines

import argparse
import sys
import time

import numpy as np

import bittrue
import floatdec
import ldpccode
import packets

TARGET_FER = 0.01
MARGIN_DB = 0.3
GRIDS = {
    "r12_n2048": [1.4, 1.5, 1.6, 1.7, 1.8, 1.9, 2.0, 2.1, 2.2, 2.3, 2.4, 2.5],
    "r34_n2048": [2.4, 2.5, 2.6, 2.7, 2.8, 2.9, 3.0, 3.1, 3.2, 3.3, 3.4],
    "r23_n1536": [2.0, 2.1, 2.2, 2.3, 2.4, 2.5, 2.6, 2.7, 2.8, 2.9, 3.0],
    "r56_n1536": [3.3, 3.4, 3.5, 3.6, 3.7, 3.8, 3.9, 4.0, 4.1, 4.2, 4.3],
}


def crossing(points, rates, frames):
    """Eb/N0 where the frame error rate falls through the target, by log-linear interpolation.

    A point without errors counts as half an error, which moves the crossing to higher Eb/N0.
    """
    rates = [max(rate, 0.5 / frames) for rate in rates]
    for (x0, y0), (x1, y1) in zip(zip(points, rates), zip(points[1:], rates[1:])):
        if y0 >= TARGET_FER > y1:
            fraction = (np.log10(y0) - np.log10(TARGET_FER)) / (np.log10(y0) - np.log10(y1))
            return x0 + (x1 - x0) * fraction
    return None


def run(name, frames, iterations, offset, batch, rng):
    code = packets.reference_code(name)
    encoder = ldpccode.Encoder(code)
    rate = code.k / code.n
    grid = GRIDS[name]
    float_rates = []
    fixed_rates = []
    print("%s: %d frames a point, iteration limit %d, early termination on, offset %d"
          % (name, frames, iterations, offset))
    for ebn0 in grid:
        start = time.time()
        float_errors = fixed_errors = 0
        for first in range(0, frames, batch):
            count = min(batch, frames - first)
            words = np.array([encoder.encode(rng.integers(0, 2, code.k, dtype=np.uint8))
                              for _ in range(count)])
            received, variance = packets.awgn(words, rate, ebn0, rng)
            bits, _, _ = floatdec.decode(code, 2 * received / variance, iterations)
            float_errors += int(np.any(bits != words, axis=1).sum())
            llr = packets.scale_llrs(received, variance)
            for f in range(count):
                result = bittrue.decode(code, llr[f], iterations, True, offset)
                fixed_errors += int(np.any(result.bits != words[f]))
        float_rates.append(float_errors / frames)
        fixed_rates.append(fixed_errors / frames)
        print("  %.2f dB: floating FER %.4f, bit-true FER %.4f (%.0f s)"
              % (ebn0, float_rates[-1], fixed_rates[-1], time.time() - start))
        sys.stdout.flush()
    float_point = crossing(grid, float_rates, frames)
    fixed_point = crossing(grid, fixed_rates, frames)
    if float_point is None or fixed_point is None:
        print("  FER %.2f not crossed inside the grid" % TARGET_FER)
        return False
    gap = fixed_point - float_point
    print("  FER %.2f at %.2f dB floating, %.2f dB bit-true: gap %.2f dB, limit %.1f dB"
          % (TARGET_FER, float_point, fixed_point, gap, MARGIN_DB))
    return gap <= MARGIN_DB


def main():
    parser = argparse.ArgumentParser(description="Frame error rate of the LDPC decoders.")
    parser.add_argument("codes", nargs="*", default=["r12_n2048", "r34_n2048"],
                        help="reference codes, each optionally as name:offset")
    parser.add_argument("--frames", type=int, default=2000)
    parser.add_argument("--iterations", type=int, default=10)
    parser.add_argument("--offset", type=int, default=1)
    parser.add_argument("--batch", type=int, default=200)
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    results = []
    for item in args.codes:
        name, _, offset = item.partition(":")
        offset = int(offset) if offset else args.offset
        results.append(run(name, args.frames, args.iterations, offset, args.batch, rng))
    if all(results):
        print("PASS ldpc_baseline")
        return 0
    print("FAIL ldpc_baseline")
    return 1


if __name__ == "__main__":
    sys.exit(main())
