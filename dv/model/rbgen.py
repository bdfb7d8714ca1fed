#!/usr/bin/env python3
# Top-level case generator

import argparse
import json
import math
import os
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import channel as chm  # noqa: E402
import selftest  # noqa: E402
import record_fields  # noqa: E402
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
REG_RING_RSVD = 0x007C
REG_IRQ_STATUS = 0x0080
REG_IRQ_ENABLE = 0x0084
REG_IRQ_COAL = 0x0088
REG_LANE_ERR = 0x0090
REG_AXI_ERR = 0x0094
REG_DRAINED_LO = 0x00A0
REG_DRAINED_HI = 0x00A4
REG_CH_BASE = 0x1000
REG_ST_BASE = 0x2000
ID_VALUE = 0x52420101
CLOCK_MHZ = 360.0
LINES_PER_US = CLOCK_MHZ

# statistics counters, by index
ST_DETECTED, ST_NO_HEADER, ST_RESERVED, ST_MESSAGES, ST_CRC_FAIL, ST_BIT_ERRORS, ST_DROPPED, \
    ST_ABORTED, ST_OVERFLOW, ST_LOCK_LOSS = range(10)

# interrupt causes
IRQ_LANE = 1 << 1
IRQ_HEADER = 1 << 2
IRQ_OVERFLOW = 1 << 3
IRQ_DROP = 1 << 4
IRQ_AXI = 1 << 5
IRQ_ALARM = 1 << 6

# presence of an expected burst
PRESENCE = {"required": 0, "all_or_none": 1, "prefix": 2}

# parameters passed to params.txt as they are
TB_PARAMS = ("gaps", "b_latency", "b_jitter", "axi_error", "reset_line", "min_found", "poll_clocks",
             "watchdog_clocks", "incomplete_counters", "min_incomplete", "early_samples",
             "dump_channel", "min_full_clocks", "reset_busy", "calibrate")

RECEIVER_REGS = {"DET_THR": 0x018, "DET_FLOOR": 0x038, "HDR_THR": 0x01C, "TIM_LOOP": 0x020, "CAR_LOOP": 0x024,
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


def expand_load(load, seed):
    """Channels of a load description: the same bursts on a range of channels, each channel
    starting after its own lead-in drawn uniformly from lead_in_us, then the bursts of then.
    only keeps some channels with the lead-ins they have in the whole set, and noiseless marks
    every channel noiseless in a noisy case."""
    rng = np.random.default_rng([seed, 1000])
    rate = float(load["symbol_rate"])
    low, high = load["lead_in_us"]
    channels = []
    for c in range(int(load["first"]), int(load["last"]) + 1):
        lead = float(rng.uniform(low, high))
        burst = {"messages": int(load["messages"]), "rate": load["rate"],
                 "timing": load.get("timing", "random"), "phase_deg": "random",
                 "freq": load.get("freq", 0)}
        channels.append({"channel": c, "symbol_rate": rate, "lead_in_symbols": lead * rate,
                         "bursts": [dict(burst) for _ in range(int(load["bursts"]))]
                         + [dict(b) for b in load.get("then", [])]})
    if load.get("noiseless"):
        for ch in channels:
            ch["noiseless"] = True
    if "only" in load:
        channels = [ch for ch in channels if ch["channel"] in load["only"]]
    return channels


def filled_message(burst, crc, index, flip):
    """A message of equal covered bits with the burst's flip_bits inverted before the CRC is
    set, in the messages that flip_messages lists (every one by default), so that isolated
    symbols stand in long runs; flip inverts one bit after it."""
    covered = [int(burst["fill"])] * (wf.MSG_BITS - crc.degree)
    if index in burst.get("flip_messages", [index]):
        for position in burst.get("flip_bits", []):
            covered[int(position)] ^= 1
    bits = covered + wf.int_to_bits(wf.crc_value(covered, crc), crc.degree)
    if flip is not None:
        bits[flip] ^= 1
    return bits


def add_channel_noise(chan, stream, rng, variance, placements):
    """Noise over the whole stream, or with "noise": "bursts" only over each burst and its
    pulse tails, so that the input is exactly zero between bursts."""
    if chan.get("noise", "always") == "always":
        chm.add_noise(stream, rng, variance)
        return
    if chan["noise"] != "bursts":
        raise SystemExit("channel %d: unknown noise setting %s" % (chan["channel"], chan["noise"]))
    spans = [(p.start - chm.PULSE_SPAN * p.sps, p.last_centre() + chm.PULSE_SPAN * p.sps)
             for p in placements]
    chm.add_noise_spans(stream, rng, variance, spans)


def line_of(us):
    """Lane line at a time in microseconds after the lanes start, one line a clock."""
    return int(round(float(us) * LINES_PER_US))


class Case:
    def __init__(self, spec, name):
        self.spec = dict(DEFAULTS)
        self.spec.update(spec)
        self.name = name
        self.seed = number(self.spec.get("seed", 1))
        if "load" in self.spec:
            self.spec["channels"] = self.spec.get("channels", []) + expand_load(self.spec["load"],
                                                                                self.seed)
        self.rng = np.random.default_rng(self.seed)
        self.per_channel_rng = self.spec.get("rng", "shared") == "per_channel"
        self.crc = crc_config(self.spec.get("crc"))
        self.uw = number(self.spec.get("uw", wf.UW_RESET))
        self.punct23 = number(self.spec.get("punct23", wf.PUNCT23_RESET))
        self.punct34 = number(self.spec.get("punct34", wf.PUNCT34_RESET))
        self.noiseless = bool(self.spec.get("noiseless", False))
        self.latency_lines = line_of(self.spec["latency_us"])
        self.streams = {}
        self.records = []
        self.burst_log = []
        self.bursts = []
        self.actions = []
        self.foreign = [0, 0]
        self.has_windows = bool(self.spec.get("optional_windows"))
        timed = self.has_windows or self.spec.get("actions") or self.spec.get("foreign") \
            or self.spec.get("cuts")
        if timed or "reconfigure" in json.dumps(self.spec["channels"]):
            if self.spec["order"] != "round_robin":
                raise SystemExit("case %s: timed events need the round_robin order" % self.name)

    def channel_noiseless(self, c):
        """True for a noiseless case, and for a channel marked noiseless in a noisy one."""
        return self.noiseless or any(int(chan["channel"]) == c and chan.get("noiseless")
                                     for chan in self.spec["channels"])

    def esn0(self, chan):
        if self.channel_noiseless(int(chan["channel"])):
            return None
        value = chan.get("esn0_db", self.spec.get("esn0_db"))
        if value is None:
            raise SystemExit("case %s: channel %d has no Es/N0 and the case is not noiseless"
                             % (self.name, chan["channel"]))
        return float(value)

    def line(self, c, sample):
        """Lane line of a channel's sample in round-robin order."""
        return 32 * int(sample) + c % 32

    def place(self, c, rng, bursts, rate_sym, amplitude, time, seq, enable):
        """Place a list of bursts from a start time; returns the placements and their info."""
        nominal_sps = chm.FS / rate_sym
        placements = []
        for b in bursts:
            count = int(b.get("messages", 1))
            rate = wf.RATE_NAMES[b.get("rate", "1/2")]
            spare = int(b.get("spare", 0))
            corrupt = set(int(i) for i in b.get("bad_crc", []))
            crc = self.burst_crc(b)
            messages = []
            for m in range(count):
                flip = None
                if m in corrupt:
                    flip = int(rng.integers(0, wf.MSG_BITS))
                if "fill" in b:
                    messages.append(filled_message(b, crc, m, flip))
                    continue
                messages.append(wf.make_message(rng, crc, flip))
            burst = wf.Burst(messages, rate=rate, spare=spare, uw=self.uw,
                             punct23=self.punct23, punct34=self.punct34)
            if rate == wf.RATE_NONE:
                burst.garbage = wf.garbage_header(rng)
            symbols = burst.symbols()
            timing = draw(b.get("timing", "random"), rng, 0.0, 1.0)
            ppm = draw(b.get("ppm", 0), rng, -100.0, 100.0)
            freq = draw(b.get("freq", 0), rng, -0.01, 0.01)
            phase_deg = draw(b.get("phase_deg", "random"), rng, -180.0, 180.0)
            if placements:
                guard = int(b.get("guard_symbols", self.spec["guard_symbols"]))
                time = placements[-1].last_centre() + (guard + 1) * nominal_sps
            time = self.burst_start(c, b, time)
            placement = chm.BurstPlacement(symbols, rate_sym, time + timing * nominal_sps, ppm, freq,
                                           math.radians(phase_deg), amplitude)
            placements.append(placement)
            self.burst_log.append((c, seq, count, rate, spare, ppm, freq, phase_deg, timing,
                                   placement.start, placement.last_centre()))
            # first chunk ready: 320 steps, or the whole payload of a one-message burst
            steps = min(wf.MSG_BITS + 64, wf.payload_steps(count))
            kept = int(np.count_nonzero(wf.keep_mask(max(rate, 0) if rate != wf.RATE_RSVD else 0,
                                                     steps, self.punct23, self.punct34)))
            first_record = placement.centre(min(wf.UW_LEN + wf.HDR_LEN + kept, len(symbols) - 1))
            self.bursts.append({"channel": c, "seq": seq, "enable": enable, "count": count,
                                "first_record": self.line(c, first_record),
                                "rate": rate, "spare": spare, "messages": messages, "crc": crc,
                                "crc_phase": int(b.get("crc_phase", 0)),
                                "bad": len(corrupt),
                                "first": self.line(c, placement.start),
                                "last": self.line(c, placement.last_centre()),
                                "placement": placement,
                                "presence": PRESENCE[b.get("presence", "required")]})
            seq += 1
            time = placement.last_centre()
        return placements, time, seq

    def build_channel(self, chan):
        c = int(chan["channel"])
        rate_sym = float(chan["symbol_rate"]) * 1e6
        nominal_sps = chm.FS / rate_sym
        amplitude, noise = chm.levels(nominal_sps, self.esn0(chan))
        rng = np.random.default_rng([self.seed, c]) if self.per_channel_rng else self.rng

        # place bursts one after another
        time = chan.get("lead_in_symbols", self.spec["lead_in_symbols"]) * nominal_sps
        placements, time, seq = self.place(c, rng, chan["bursts"], rate_sym, amplitude, time, 0, 0)

        # disable in a burst, then enable at another symbol rate
        reconf = chan.get("reconfigure")
        if reconf is not None:
            placements, time = self.reconfigure(c, chan, reconf, rng, placements, time)

        # build the sample stream
        length = int(math.ceil(time + self.spec["tail_symbols"] * chm.FS / self.last_rate))
        stream = np.zeros(length, dtype=complex)
        for p in placements:
            p.add_to(stream)
        add_channel_noise(chan, stream, rng, noise, placements)
        self.streams[c] = chm.quantize(stream)
        return rate_sym

    def reconfigure(self, c, chan, reconf, rng, placements, time):
        own = [b for b in self.bursts if b["channel"] == c]
        cut = own[int(reconf["burst"])]
        if cut is not own[-1]:
            raise SystemExit("case %s: channel %d is disabled in a burst that is not its last"
                             % (self.name, c))
        p = cut["placement"]
        if "at_symbol" in reconf:
            sample = p.centre(float(reconf["at_symbol"]))
        else:
            sample = p.start + float(reconf["fraction"]) * (p.last_centre() - p.start)
        disable = self.line(c, sample)
        for b in own:
            if b["last"] + self.latency_lines >= disable:
                b["presence"] = PRESENCE["prefix"]
        self.aborts[c] = [b for b in own if b["presence"] == PRESENCE["prefix"]]

        # new bursts after a quiet stretch, with burst sequence numbers from 0
        new_rate = float(reconf["symbol_rate"]) * 1e6
        amplitude, _ = chm.levels(chm.FS / new_rate, self.esn0(chan))
        start = sample + float(reconf["lead_in_us"]) * chm.FS / 1e6
        if start <= time + 64 * chm.FS / new_rate:
            raise SystemExit("case %s: channel %d starts again before its old burst has ended"
                             % (self.name, c))
        more, time, _ = self.place(c, rng, reconf["bursts"], new_rate, amplitude, start, 0, 1)
        self.last_rate = new_rate
        base = REG_CH_BASE + 16 * c
        self.actions += [(disable, "W %04X %08X" % (base, 0)),
                         (disable, "P %04X %08X %08X" % (base + 12, 1, 1)),
                         (disable, "E %d" % c),
                         (disable, "W %04X %08X" % (base + 4, ch_step(new_rate))),
                         (disable, "W %04X %08X" % (base, 1))]
        return placements + more, time

    def apply_windows(self):
        """Mark the bursts that a timed event may drop, by the case's windows."""
        for w in self.spec.get("optional_windows", []):
            low = line_of(w["from_us"])
            high = line_of(w["to_us"])
            margin = line_of(w.get("margin_us", 0))
            presence = PRESENCE[w.get("presence", "all_or_none")]
            for b in self.bursts:
                if "channels" in w and b["channel"] not in w["channels"]:
                    continue
                begin, end = b["first"], b["last"]
                if w.get("on") == "first_record":
                    begin = end = b["first_record"]
                if begin <= high and end + margin >= low:
                    b["presence"] = max(b["presence"], presence)

    def timed_actions(self):
        for a in self.spec.get("actions", []):
            self.actions.append((line_of(a["at_us"]), a["op"]))

    def cut_channels(self):
        """Channels that a sweep of cuts disables: the even ones of the case, or a list."""
        cuts = self.spec.get("cuts")
        if not cuts:
            return []
        present = sorted(set(b["channel"] for b in self.bursts))
        if cuts["channels"] == "even":
            return [c for c in present if c % 2 == 0]
        return [int(c) for c in cuts["channels"]]

    def cut_actions(self):
        """Disable each swept channel at its own offset before one record of its last burst,
        spread evenly over the range, and with enable_after set it again that many clocks
        later, taking the listed values in turn. The testbench times each cut at the ports."""
        cuts = self.spec.get("cuts")
        channels = self.cut_channels()
        if not channels:
            return
        handled = str(self.spec.get("tb", {}).get("incomplete_counters", "")).split(",")
        if str(ST_ABORTED) not in handled:
            raise SystemExit("case %s: a cut leaves ABORTED open, so incomplete_counters must "
                             "name it" % self.name)
        low, high = (int(v) for v in cuts["before"])
        gaps = [int(v) for v in cuts.get("enable_after", [])]
        for n, c in enumerate(channels):
            own = [b for b in self.bursts if b["channel"] == c]
            if not own or any(b["enable"] for b in own):
                raise SystemExit("case %s: channel %d has no burst to cut, or is reconfigured"
                                 % (self.name, c))
            burst = own[-1]
            index = {"first": 0, "last": burst["count"] - 1}.get(cuts["record"], cuts["record"])
            if not 0 <= int(index) < burst["count"]:
                raise SystemExit("case %s: burst of channel %d has no record %s"
                                 % (self.name, c, cuts["record"]))
            before = low + (high - low) * n / max(len(channels) - 1, 1)
            burst["presence"] = PRESENCE["prefix"]
            self.aborts[c] = [burst]
            op = "C %d %d %d %d" % (c, burst["seq"], int(index), int(round(before)))
            if gaps:
                op += " %d" % gaps[n % len(gaps)]
            self.actions.append((0, op))

    def add_foreign(self, lane_lines):
        """Put samples for the other lane's channels into empty slots."""
        for f in self.spec.get("foreign", []):
            lane = int(f["lane"])
            channel = int(f["channel"])
            if channel // 32 == lane:
                raise SystemExit("case %s: channel %d belongs to lane %d" % (self.name, channel, lane))
            lines = lane_lines[lane]
            for us in f["at_us"]:
                n = line_of(us)
                while n < len(lines) and lines[n] != "-":
                    n += 1
                if n >= len(lines):
                    raise SystemExit("case %s: no empty slot after %s us in lane %d"
                                     % (self.name, us, lane))
                i, q = (int(v) for v in self.rng.integers(-2048, 2048, 2))
                lines[n] = "%d %d %d" % (channel, i, q)
                self.foreign[lane] += 1

    def final_lines(self):
        """Counter and status checks at the end of the run."""
        ops = []

        def check(addr, mask, value, comment=None):
            if comment:
                ops.append("# " + comment)
            ops.append("R %04X %08X %08X" % (addr, mask, value & 0xFFFFFFFF))

        # After cuts, disable every channel and wait until each has drained, so that RING_RSVD
        # is read with nothing in flight.
        if self.cut_channels():
            ops.append("# drain")
            for c in sorted(set(int(chan["channel"]) for chan in self.spec["channels"])):
                ops.append("W %04X %08X" % (REG_CH_BASE + 16 * c, 0))
            ops.append("P %04X FFFFFFFF FFFFFFFF" % REG_DRAINED_LO)
            ops.append("P %04X FFFFFFFF FFFFFFFF" % REG_DRAINED_HI)

        handled = set(int(k) for k in
                      str(self.spec.get("tb", {}).get("incomplete_counters", "")).split(",") if k)
        irq_mask = IRQ_LANE | IRQ_HEADER | IRQ_AXI
        irq_value = IRQ_AXI if "axi_error" in self.spec.get("tb", {}) else 0
        if not handled & {ST_OVERFLOW, ST_ABORTED}:
            irq_mask |= IRQ_OVERFLOW
        if ST_DROPPED not in handled and "axi_error" not in self.spec.get("tb", {}) \
                and not any(a["op"].startswith("S") for a in self.spec.get("actions", [])):
            irq_mask |= IRQ_DROP
        for c in sorted(set(int(chan["channel"]) for chan in self.spec["channels"])):
            own = [b for b in self.bursts if b["channel"] == c]
            loose = any(b["presence"] for b in own)
            decoded = [b for b in own if b["rate"] not in (wf.RATE_RSVD, wf.RATE_NONE)]
            base = REG_ST_BASE + 64 * c
            ops.append("# channel %d" % c)
            check(base + 4 * ST_DETECTED, 0xFFFFFFFF, len(own))
            check(base + 4 * ST_NO_HEADER, 0xFFFFFFFF,
                  sum(b["rate"] == wf.RATE_NONE for b in own))
            check(base + 4 * ST_RESERVED, 0xFFFFFFFF,
                  sum(b["rate"] == wf.RATE_RSVD for b in own))
            if not loose:
                check(base + 4 * ST_MESSAGES, 0xFFFFFFFF, sum(b["count"] for b in decoded))
                check(base + 4 * ST_CRC_FAIL, 0xFFFFFFFF, sum(b["bad"] for b in decoded))
                if self.channel_noiseless(c):
                    check(base + 4 * ST_BIT_ERRORS, 0xFFFFFFFF, 0)
            for k in (ST_DROPPED, ST_ABORTED, ST_OVERFLOW):
                if k in handled and loose:
                    continue
                value = 0
                if k == ST_ABORTED and c in self.aborts:
                    if len(self.aborts[c]) != 1:
                        continue
                    value = 1
                check(base + 4 * k, 0xFFFFFFFF, value)
            if self.spec.get("lock_loss"):
                check(base + 4 * ST_LOCK_LOSS, 0xFFFFFFFF, self.lock_loss_count(c, own))
        if any(b["rate"] in (wf.RATE_RSVD, wf.RATE_NONE) for b in self.bursts):
            irq_value |= IRQ_HEADER
        if self.foreign[0] or self.foreign[1]:
            irq_value |= IRQ_LANE
        ops.append("# global")
        check(REG_LANE_ERR, 0xFFFFFFFF, self.foreign[0] | (self.foreign[1] << 16))
        check(REG_RING_RSVD, 0xFFFF, 0)
        check(REG_IRQ_STATUS, irq_mask, irq_value)
        return ops

    def lock_loss_count(self, c, own):
        """LOCK_LOSS of a channel from the receiver's lock ratios. A case that asks for the check
        stops where the model cannot predict one of the channel's bursts."""
        total = 0
        for b in own:
            if b["rate"] in (wf.RATE_RSVD, wf.RATE_NONE):
                continue
            value = self.lock_losses.get((c, b["enable"], b["seq"]), "?not_modelled")
            if b["presence"]:
                value = "?burst_may_be_cut"
            if isinstance(value, str):
                raise SystemExit("case %s: no lock loss prediction for channel %d burst %d (%s)"
                                 % (self.name, c, b["seq"], value))
            total += value
        return total

    # CRC settings reprogrammed between bursts

    def phase_crc(self, k):
        if k == 0:
            return self.crc
        return crc_config(self.spec["crc_phases"][k - 1]["crc"])

    def burst_crc(self, b):
        """CRC settings of a burst: phase 0 is the setup's, phase k the k-th reprogramming."""
        k = int(b.get("crc_phase", 0))
        if not 0 <= k <= len(self.spec.get("crc_phases", [])):
            raise SystemExit("case %s: CRC phase %d is not defined" % (self.name, k))
        return self.phase_crc(k)

    def burst_start(self, c, b, time):
        """A burst with start_us starts there, and never before its guard after the last one."""
        if "start_us" not in b:
            return time
        start = float(b["start_us"]) * chm.FS / 1e6
        if start < time:
            raise SystemExit("case %s: channel %d burst at %s us starts within the guard"
                             % (self.name, c, b["start_us"]))
        return start

    def crc_phase_actions(self):
        """Reprogram the CRC where no burst is in flight: each burst of an earlier phase has
        written its records (its last sample plus quiet_us), and no later one has started."""
        phases = self.spec.get("crc_phases", [])
        quiet = line_of(self.spec.get("crc_quiet_us", 20))
        for k, phase in enumerate(phases, start=1):
            line = line_of(phase["at_us"])
            for b in self.bursts:
                phase_of = b["crc_phase"]
                if phase_of < k and b["last"] + quiet > line:
                    raise SystemExit("case %s: channel %d burst %d may be in flight at the CRC "
                                     "change at %s us"
                                     % (self.name, b["channel"], b["seq"], phase["at_us"]))
                if phase_of >= k and b["first"] <= line:
                    raise SystemExit("case %s: channel %d burst %d starts before the CRC change at "
                                     "%s us" % (self.name, b["channel"], b["seq"], phase["at_us"]))
            crc = self.phase_crc(k)
            self.actions.append((line, "K"))
            for addr, value in ((REG_CRC_POLY, crc.poly), (REG_CRC_CFG, crc.cfg_word()),
                                (REG_CRC_INIT, crc.init), (REG_CRC_XOROUT, crc.xorout)):
                self.actions.append((line, "W %04X %08X" % (addr, value)))
            self.actions.append((line, "K"))

    def write_check_values(self, outdir):
        """Check value of every record by division over GF(2), and by zlib at CRC-32."""
        if not self.spec.get("check_values"):
            return
        zlib_checked = 0
        with open(os.path.join(outdir, "check_values.txt"), "w") as out:
            out.write("# generated by dv/model/rbgen.py from %s: channel enable burst_seq index V\n"
                      % self.name)
            for r in self.records:
                crc = r["crc"]
                covered = r["bits"][:wf.MSG_BITS - crc.degree]
                value = selftest.crc_by_division(covered, crc)
                if value != wf.crc_value(covered, crc):
                    raise SystemExit("case %s: the model's CRC differs from the division"
                                     % self.name)
                if (crc.degree, crc.poly, crc.init, crc.xorout, crc.reflect) == \
                        (32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, True):
                    packed = bytes(wf.bits_to_int(covered[8 * k:8 * k + 8]) for k in range(28))
                    if zlib.crc32(packed) != value:
                        raise SystemExit("case %s: zlib's crc32 differs from the division"
                                         % self.name)
                    zlib_checked += 1
                out.write("%d %d %d %d %08X\n" % (r["channel"], r["enable"], r["seq"], r["index"],
                                                   value))
        print("  check_values.txt: %d records, %d also by zlib" % (len(self.records), zlib_checked))

    # interrupt checks

    def irq_actions(self):
        """Run the RECORDS checks from records_at_us and the mask checks at masks_at_us, with
        the causes that the case's events must have set by then."""
        irq = self.spec.get("irq")
        if not irq:
            return
        tb = self.spec.get("tb", {})
        if "axi_error" in tb or "reset_line" in tb or self.spec.get("counters"):
            raise SystemExit("case %s: the interrupt checks clear the causes that other checks read"
                             % self.name)
        line = line_of(irq["masks_at_us"])
        for b in self.bursts:
            if b["last"] + line_of(irq.get("quiet_us", 100)) > line:
                raise SystemExit("case %s: channel %d burst %d ends too close to the mask checks"
                                 % (self.name, b["channel"], b["seq"]))
        causes = 0
        if any(b["rate"] in (wf.RATE_RSVD, wf.RATE_NONE) for b in self.bursts):
            causes |= IRQ_HEADER
        if self.spec.get("foreign"):
            causes |= IRQ_LANE
        if any(self.alarm_raised(a) for a in irq.get("alarms", [])):
            causes |= IRQ_ALARM
        self.actions.append((line_of(irq.get("records_at_us", 0)), "I"))
        self.actions.append((line, "M %02X" % causes))

    def alarm_raised(self, alarm):
        """A channel's alarm: more than T CRC failures within one of its windows of W messages."""
        passes = []
        for b in self.bursts:
            if b["channel"] == int(alarm["channel"]) and b["rate"] not in (wf.RATE_RSVD,
                                                                            wf.RATE_NONE):
                passes += [wf.check_message(bits, b["crc"])[0] for bits in b["messages"]]
        window = max(int(alarm["window"]), 1)
        for start in range(0, len(passes), window):
            if sum(not p for p in passes[start:start + window]) > int(alarm["threshold"]):
                return True
        return False

    def alarm_setup(self):
        irq = self.spec.get("irq") or {}
        return ["W %04X %08X" % (REG_CH_BASE + 16 * int(a["channel"]) + 8,
                                 (int(a["window"]) << 16) | int(a["threshold"]))
                for a in irq.get("alarms", [])]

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
        ops.extend(self.spec.get("setup_extra", []))
        ops.extend(self.alarm_setup())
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
        if self.spec.get("lock_loss") and not self.spec.get("counters"):
            raise SystemExit("case %s: the lock loss checks are part of the counter checks"
                             % self.name)
        rates = {}
        self.aborts = {}
        for chan in self.spec["channels"]:
            self.last_rate = float(chan["symbol_rate"]) * 1e6
            rates[int(chan["channel"])] = self.build_channel(chan)
        self.apply_windows()
        self.cut_actions()
        self.timed_actions()
        self.crc_phase_actions()
        self.irq_actions()
        os.makedirs(outdir, exist_ok=True)

        # lane files
        index = {}
        lane_lines = {}
        for lane in (0, 1):
            lines, lane_index = chm.lane_schedule(lane, self.streams, self.spec["order"], self.rng)
            lane_lines[lane] = lines
            index.update(lane_index)
        self.add_foreign(lane_lines)
        for lane in (0, 1):
            lines = lane_lines[lane]
            with open(os.path.join(outdir, "lane%d.txt" % lane), "w") as out:
                out.write("\n".join(lines))
                if lines:
                    out.write("\n")
            print("  lane%d.txt: %d lines" % (lane, len(lines)))

        with open(os.path.join(outdir, "setup.txt"), "w") as out:
            out.write("\n".join(self.setup_lines(rates)) + "\n")

        # expected records in per-channel order
        for b in self.bursts:
            if b["rate"] in (wf.RATE_RSVD, wf.RATE_NONE):
                continue
            for m, bits in enumerate(b["messages"]):
                passed, _ = wf.check_message(bits, b["crc"])
                self.records.append({"channel": b["channel"], "seq": b["seq"], "index": m,
                                     "count": b["count"], "rate": b["rate"],
                                     "spare": b["spare"], "crc": b["crc"],
                                     "bits": bits, "pass": int(passed),
                                     "last": b["placement"].last_centre(),
                                     "presence": b["presence"], "enable": b["enable"]})
        self.records.sort(key=lambda r: (r["channel"], r["enable"], r["seq"], r["index"]))
        self.write_check_values(outdir)
        extended = any(r["presence"] or r["enable"] for r in self.records)
        with open(os.path.join(outdir, "expected.txt"), "w") as out:
            out.write("# generated by dv/model/rbgen.py from %s, do not edit\n" % self.name)
            out.write("# crc degree %d poly %X init %X xorout %X reflect %d\n"
                      % (self.crc.degree, self.crc.poly, self.crc.init, self.crc.xorout,
                         int(self.crc.reflect)))
            for entry in self.burst_log:
                out.write("# burst ch %d seq %d count %d rate %d spare %d ppm %.2f freq %.5f "
                          "phase %.2f deg timing %.3f first %.2f last %.2f\n" % entry)
            out.write("# channel burst_seq index count rate spare bits crc_pass last_line%s\n"
                      % (" presence enable" if extended else ""))
            for r in self.records:
                sample = int(math.floor(r["last"])) + 1
                line = int(index[r["channel"]][sample])
                out.write("%d %d %d %d %d %d %s %d %d" % (
                    r["channel"], r["seq"], r["index"], r["count"], r["rate"], r["spare"],
                    wf.bits_to_hex(r["bits"]), r["pass"], line))
                out.write(" %d %d\n" % (r["presence"], r["enable"]) if extended else "\n")
        print("  expected.txt: %d records" % len(self.records))
        record_fields.write_fields(self, outdir, index, rates, self.setup_lines(rates))

        # timed actions in lane 0 line order, stable for one line
        if self.actions:
            self.actions.sort(key=lambda a: a[0])
            with open(os.path.join(outdir, "actions.txt"), "w") as out:
                for line, op in self.actions:
                    out.write("%d %s\n" % (line, op))
            print("  actions.txt: %d actions" % len(self.actions))
        if self.spec.get("counters"):
            with open(os.path.join(outdir, "final.txt"), "w") as out:
                out.write("\n".join(self.final_lines() + self.spec.get("final_extra", [])) + "\n")

        exact = self.spec.get("exact", 1 if self.noiseless else 0)
        params = [("exact", int(exact)),
                  ("backpressure", self.spec["backpressure"]),
                  ("latency_us", self.spec["latency_us"]),
                  ("ring_base", "%010X" % number(self.spec["ring_base"])),
                  ("ring_size", number(self.spec["ring_size"])),
                  ("tail_clocks", self.spec["tail_clocks"]),
                  ("records", len(self.records)),
                  ("seed", self.seed)]
        for key, value in sorted(self.spec.get("tb", {}).items()):
            if key not in TB_PARAMS:
                raise SystemExit("case %s: unknown testbench parameter %s" % (self.name, key))
            params.append((key, value))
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
