#!/usr/bin/env python3
# Floating-point receiver over a generated case

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import receiver as rx  # noqa: E402
import waveform as wf  # noqa: E402

REG_NAMES = {0x0010: "uw_lo", 0x0014: "uw_hi", 0x0030: "punct23", 0x0034: "punct34",
             0x0040: "crc_poly", 0x0044: "crc_cfg", 0x0048: "crc_init", 0x004C: "crc_xorout",
             0x0018: "DET_THR", 0x0038: "DET_FLOOR", 0x001C: "HDR_THR", 0x0020: "TIM_LOOP", 0x0024: "CAR_LOOP",
             0x0028: "AGC", 0x002C: "LOCK_THR"}


def read_setup(path):
    regs = {}
    steps = {}
    for line in open(path):
        parts = line.split()
        if not parts or parts[0] != "W":
            continue
        addr = int(parts[1], 16)
        value = int(parts[2], 16)
        if addr in REG_NAMES:
            regs[REG_NAMES[addr]] = value
        elif 0x1000 <= addr < 0x1400 and addr % 16 == 4:
            steps[(addr - 0x1000) // 16] = value
    return regs, steps


def params_from_regs(regs):
    p = rx.RxParams()
    p.uw = (regs.get("uw_hi", wf.UW_RESET >> 32) << 32) | regs.get("uw_lo", wf.UW_RESET & 0xFFFFFFFF)
    p.punct23 = regs.get("punct23", p.punct23)
    p.punct34 = regs.get("punct34", p.punct34)
    cfg = regs.get("crc_cfg", 0x18)
    p.crc = wf.CrcConfig(cfg & 0x3F, regs.get("crc_poly", 0x864CFB), regs.get("crc_init", 0),
                         regs.get("crc_xorout", 0), bool((cfg >> 8) & 1))
    if "DET_THR" in regs:
        p.det_thr = regs["DET_THR"] & 0xFFFF
    if "DET_FLOOR" in regs:
        p.det_floor = regs["DET_FLOOR"] & 0xFFFF
    if "HDR_THR" in regs:
        p.hdr_q = regs["HDR_THR"] & 0xFF
    if "TIM_LOOP" in regs:
        v = regs["TIM_LOOP"]
        p.tim_kp, p.tim_ki, p.tim_clamp = v & 31, (v >> 8) & 31, (v >> 16) & 31
    if "CAR_LOOP" in regs:
        v = regs["CAR_LOOP"]
        p.car_kp, p.car_ki, p.car_clamp = v & 31, (v >> 8) & 31, (v >> 16) & 0xFFFF
    if "AGC" in regs:
        p.agc_target, p.agc_shift = regs["AGC"] & 0xFFFF, (regs["AGC"] >> 16) & 31
        p.agc_hold = (regs["AGC"] >> 24) & 0xFF
    if "LOCK_THR" in regs:
        p.lock_thr = regs["LOCK_THR"] & 0xFFFF
    return p


def read_lanes(folder):
    samples = {}
    for lane in (0, 1):
        for line in open(os.path.join(folder, "lane%d.txt" % lane)):
            parts = line.split()
            if len(parts) == 3:
                # drop a sample for the other lane's channel, as the block does
                if int(parts[0]) // 32 != lane:
                    continue
                samples.setdefault(int(parts[0]), []).append(complex(int(parts[1]), int(parts[2])))
            elif parts != ["-"]:
                raise SystemExit("unparsed lane line: %r" % line)
    return {c: np.array(v) for c, v in samples.items()}


def read_expected(path):
    records = []
    for line in open(path):
        if line.startswith("#") or not line.strip():
            continue
        f = line.split()
        records.append((int(f[0]), int(f[1]), int(f[2]), int(f[3]), int(f[4]), int(f[5]), f[6].upper(),
                        int(f[7])))
    return records


def reconfigured(folder):
    """Channels whose configuration changes in the run, which one receiver cannot follow."""
    path = os.path.join(folder, "actions.txt")
    channels = set()
    if os.path.exists(path):
        for line in open(path):
            parts = line.split()
            if len(parts) >= 3 and parts[1] == "W":
                addr = int(parts[2], 16)
                if 0x1000 <= addr < 0x1400:
                    channels.add((addr - 0x1000) // 16)
    return channels


def decode_case(folder, verbose=True, skip=()):
    regs, steps = read_setup(os.path.join(folder, "setup.txt"))
    params = params_from_regs(regs)
    lanes = read_lanes(folder)
    records = []
    for c in sorted(steps):
        if c in skip:
            continue
        rate = steps[c] / 2.0 ** 32 * 11.25e6 / 2.0
        receiver = rx.ChannelReceiver(rate, params)
        bursts = receiver.run(lanes.get(c, np.zeros(0)))
        for seq, b in enumerate(bursts):
            if verbose:
                print("  ch %2d burst %d: metric %.2f freq %+.5f snr %5.1f dB header %s lock %s"
                      % (c, seq, b.metric, b.freq, b.snr_db if b.snr_db is not None else 0.0,
                         "ok" if b.header_ok else "rejected", b.lock))
            for m, bits in enumerate(b.messages):
                records.append((c, seq, m, b.count, b.rate, b.spare, wf.bits_to_hex(bits),
                                int(b.crc_pass[m])))
    return records


def main():
    parser = argparse.ArgumentParser(description="run the floating-point receiver over a case")
    parser.add_argument("folder", help="case folder written by rbgen.py")
    args = parser.parse_args()
    print("rxcase: %s" % args.folder)
    skip = reconfigured(args.folder)
    for c in sorted(skip):
        print("rxcase: channel %d is reconfigured in the run and is not decoded" % c)
    got = decode_case(args.folder, skip=skip)
    want = [r for r in read_expected(os.path.join(args.folder, "expected.txt")) if r[0] not in skip]
    missing = [r for r in want if r not in got]
    extra = [r for r in got if r not in want]
    print("rxcase: %d expected, %d decoded, %d missing, %d unexpected"
          % (len(want), len(got), len(missing), len(extra)))
    for r in missing:
        print("  missing ch %d seq %d index %d" % r[:3])
    for r in extra:
        print("  unexpected ch %d seq %d index %d crc %d" % (r[0], r[1], r[2], r[7]))
    if missing or extra:
        print("FAIL %s" % args.folder)
        return 1
    print("PASS %s" % args.folder)
    return 0


if __name__ == "__main__":
    sys.exit(main())
