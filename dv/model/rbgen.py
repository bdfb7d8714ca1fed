#!/usr/bin/env python3
# Top-level case generator

import argparse
import json
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import channel as chm  # noqa: E402
import waveform as wf  # noqa: E402

# register addresses
REG_ID = 0x0000
REG_STATUS = 0x0004
REG_UW_LO = 0x0010
REG_UW_HI = 0x0014
REG_PUNCT23 = 0x0030
REG_PUNCT34 = 0x0034
REG_CRC_POLY = 0x0040
REG_CRC_CFG = 0x0044
REG_CRC_INIT = 0x0048
REG_CRC_XOROUT = 0x004C
REG_RING_BASE_LO = 0x0060
REG_RING_BASE_HI = 0x0064
REG_RING_SIZE = 0x0068
REG_RING_CTRL = 0x006C
REG_IRQ_ENABLE = 0x0084
REG_CH_BASE = 0x1000
ID_VALUE = 0x52420100
RECEIVER_REGS = {"DET_THR": 0x018, "HDR_THR": 0x01C, "TIM_LOOP": 0x020, "CAR_LOOP": 0x024,
                 "AGC": 0x028, "LOCK_THR": 0x02C}

DEFAULTS = {
    "order": "round_robin",
    "lead_in_symbols": 32,
    "tail_symbols": 64,
    "guard_symbols": 16,
    "ring_base": "0x0080000000",
    "ring_size": 256,
    "backpressure": 0,
    "latency_us": 100,
    "tail_clocks": 40000,
    "irq_enable": "0x7F",
}


def number(value):
    if isinstance(value, str):
        return int(value, 0)
    return int(value)


def ch_step(symbol_rate):
    return int(round(2.0 * symbol_rate / chm.FS * 2 ** 32)) & 0xFFFFFFFF


def draw(value, rng, low, high):
    """A burst parameter: a number, or 'random' for uniform in [low, high]."""
    if value == "random":
        return float(rng.uniform(low, high))
    return float(value)


def crc_config(spec):
    if spec is None:
        return wf.CrcConfig()
    if spec == "crc32":
        return wf.CrcConfig.crc32()
    return wf.CrcConfig(number(spec.get("degree", 24)), number(spec.get("poly", "0x864CFB")),
                        number(spec.get("init", 0)), number(spec.get("xorout", 0)),
                        bool(spec.get("reflect", 0)))


class Case:
    def __init__(self, spec, name):
        self.spec = dict(DEFAULTS)
        self.spec.update(spec)
        self.name = name
        self.rng = np.random.default_rng(number(self.spec.get("seed", 1)))
        self.crc = crc_config(self.spec.get("crc"))
        self.uw = number(self.spec.get("uw", wf.UW_RESET))
        self.punct23 = number(self.spec.get("punct23", wf.PUNCT23_RESET))
        self.punct34 = number(self.spec.get("punct34", wf.PUNCT34_RESET))
        self.noiseless = bool(self.spec.get("noiseless", False))
        self.streams = {}
        self.records = []
        self.burst_log = []

    def esn0(self, chan):
        if self.noiseless:
            return None
        value = chan.get("esn0_db", self.spec.get("esn0_db"))
        if value is None:
            raise SystemExit("case %s: channel %d has no Es/N0 and the case is not noiseless"
                             % (self.name, chan["channel"]))
        return float(value)

    def build_channel(self, chan):
        c = int(chan["channel"])
        rate_sym = float(chan["symbol_rate"]) * 1e6
        nominal_sps = chm.FS / rate_sym
        amplitude, noise = chm.levels(nominal_sps, self.esn0(chan))
        rng = self.rng

        # place bursts one after another
        placements = []
        time = chan.get("lead_in_symbols", self.spec["lead_in_symbols"]) * nominal_sps
        for seq, b in enumerate(chan["bursts"]):
            count = int(b.get("messages", 1))
            rate = wf.RATE_NAMES[b.get("rate", "1/2")]
            spare = int(b.get("spare", 0))
            corrupt = set(int(i) for i in b.get("bad_crc", []))
            messages = []
            for m in range(count):
                flip = None
                if m in corrupt:
                    flip = int(rng.integers(0, wf.MSG_BITS))
                messages.append(wf.make_message(rng, self.crc, flip))
            burst = wf.Burst(messages, rate=rate, spare=spare, uw=self.uw,
                             punct23=self.punct23, punct34=self.punct34)
            symbols = burst.symbols()
            timing = draw(b.get("timing", "random"), rng, 0.0, 1.0)
            ppm = draw(b.get("ppm", 0), rng, -100.0, 100.0)
            freq = draw(b.get("freq", 0), rng, -0.01, 0.01)
            phase_deg = draw(b.get("phase_deg", "random"), rng, -180.0, 180.0)
            if seq > 0:
                guard = int(b.get("guard_symbols", self.spec["guard_symbols"]))
                time = placements[-1].last_centre() + (guard + 1) * nominal_sps
            placement = chm.BurstPlacement(symbols, rate_sym, time + timing * nominal_sps, ppm, freq,
                                           math.radians(phase_deg), amplitude)
            placements.append(placement)
            self.burst_log.append((c, seq, count, rate, spare, ppm, freq, phase_deg, timing,
                                   placement.start, placement.last_centre()))
            if rate != wf.RATE_RSVD:
                for m, bits in enumerate(messages):
                    passed, _ = wf.check_message(bits, self.crc)
                    self.records.append({"channel": c, "seq": seq, "index": m, "count": count,
                                         "rate": rate, "spare": spare, "bits": bits,
                                         "pass": int(passed), "last": placement.last_centre()})
            time = placement.last_centre()

        # build the sample stream
        length = int(math.ceil(time + self.spec["tail_symbols"] * nominal_sps))
        stream = np.zeros(length, dtype=complex)
        for p in placements:
            p.add_to(stream)
        chm.add_noise(stream, rng, noise)
        self.streams[c] = chm.quantize(stream)
        return rate_sym

    def setup_lines(self, rates):
        ops = ["P %04X %08X %08X" % (REG_STATUS, 1, 1),
               "R %04X %08X %08X" % (REG_ID, 0xFFFFFFFF, ID_VALUE)]

        def write(addr, value):
            ops.append("W %04X %08X" % (addr, value & 0xFFFFFFFF))

        write(REG_UW_LO, self.uw)
        write(REG_UW_HI, self.uw >> 32)
        write(REG_PUNCT23, self.punct23)
        write(REG_PUNCT34, self.punct34)
        write(REG_CRC_POLY, self.crc.poly)
        write(REG_CRC_CFG, self.crc.cfg_word())
        write(REG_CRC_INIT, self.crc.init)
        write(REG_CRC_XOROUT, self.crc.xorout)
        for name, value in sorted(self.spec.get("regs", {}).items()):
            write(RECEIVER_REGS[name], number(value))
        base = number(self.spec["ring_base"])
        write(REG_RING_BASE_LO, base & 0xFFFFFFC0)
        write(REG_RING_BASE_HI, (base >> 32) & 0xFF)
        write(REG_RING_SIZE, number(self.spec["ring_size"]))
        write(REG_IRQ_ENABLE, number(self.spec["irq_enable"]))
        write(REG_RING_CTRL, 1)
        for c in sorted(rates):
            write(REG_CH_BASE + 16 * c + 4, ch_step(rates[c]))
            write(REG_CH_BASE + 16 * c, 1)
        return ops

    def write(self, outdir):
        rates = {}
        for chan in self.spec["channels"]:
            rates[int(chan["channel"])] = self.build_channel(chan)
        os.makedirs(outdir, exist_ok=True)

        # lane files
        index = {}
        lane_lines = {}
        for lane in (0, 1):
            lines, lane_index = chm.lane_schedule(lane, self.streams, self.spec["order"], self.rng)
            lane_lines[lane] = len(lines)
            index.update(lane_index)
            with open(os.path.join(outdir, "lane%d.txt" % lane), "w") as out:
                out.write("\n".join(lines))
                if lines:
                    out.write("\n")
            print("  lane%d.txt: %d lines" % (lane, len(lines)))

        with open(os.path.join(outdir, "setup.txt"), "w") as out:
            out.write("\n".join(self.setup_lines(rates)) + "\n")

        # expected records in per-channel order
        self.records.sort(key=lambda r: (r["channel"], r["seq"], r["index"]))
        with open(os.path.join(outdir, "expected.txt"), "w") as out:
            out.write("# generated by dv/model/rbgen.py from %s, do not edit\n" % self.name)
            out.write("# crc degree %d poly %X init %X xorout %X reflect %d\n"
                      % (self.crc.degree, self.crc.poly, self.crc.init, self.crc.xorout,
                         int(self.crc.reflect)))
            for entry in self.burst_log:
                out.write("# burst ch %d seq %d count %d rate %d spare %d ppm %.2f freq %.5f "
                          "phase %.2f deg timing %.3f first %.2f last %.2f\n" % entry)
            out.write("# channel burst_seq index count rate spare bits crc_pass last_line\n")
            for r in self.records:
                sample = int(math.floor(r["last"])) + 1
                line = int(index[r["channel"]][sample])
                out.write("%d %d %d %d %d %d %s %d %d\n" % (
                    r["channel"], r["seq"], r["index"], r["count"], r["rate"], r["spare"],
                    wf.bits_to_hex(r["bits"]), r["pass"], line))
        print("  expected.txt: %d records" % len(self.records))

        exact = self.spec.get("exact", 1 if self.noiseless else 0)
        params = [("exact", int(exact)),
                  ("backpressure", self.spec["backpressure"]),
                  ("latency_us", self.spec["latency_us"]),
                  ("ring_base", "%010X" % number(self.spec["ring_base"])),
                  ("ring_size", number(self.spec["ring_size"])),
                  ("tail_clocks", self.spec["tail_clocks"]),
                  ("records", len(self.records)),
                  ("seed", number(self.spec.get("seed", 1)))]
        with open(os.path.join(outdir, "params.txt"), "w") as out:
            for key, value in params:
                out.write("%s %s\n" % (key, value))


def main():
    parser = argparse.ArgumentParser(description="write a top-level case from its description")
    parser.add_argument("case", help="case description (JSON)")
    parser.add_argument("outdir", help="output folder")
    args = parser.parse_args()
    name = os.path.splitext(os.path.basename(args.case))[0]
    with open(args.case) as handle:
        spec = json.load(handle)
    print("rbgen: case %s" % name)
    Case(spec, name).write(args.outdir)


if __name__ == "__main__":
    main()
