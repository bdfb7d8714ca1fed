#!/usr/bin/env python3
# Lane boundary comparator

import argparse
import bisect
import json
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import bittrue as bt  # noqa: E402
import waveform as wf  # noqa: E402

CHANNELS = 32
INGEST_LATENCY = 6
LANE_ERR_LATENCY = 1
KEEP_CHECK = 2
TIMING_LATENCY = 21
SEED_TAKE_LAG = 6
READ_LATENCY = 2
STATION_TIME_BASE = 1 << 40

# The section does not give the clock of the detector's context read, where a re-arm posted
# earlier is taken. It lies before the seeds leave, and any value from 1 to 24 gives the same
# take for a channel whose outputs are at least 32 clocks apart.
ARM_TAKE = 21

# The carrier and header outputs of an item this close before a reset may be lost, so they are
# optional.
CARRIER_CUT = 64

# fewest items a boundary must carry for the verdict
DEFAULT_MIN_ITEMS = {"ingest": 1000, "lane_error": 1, "timing": 500, "carrier_seed": 1,
                     "timing_seed": 1, "detector_event": 1, "carrier": 100, "soft_word": 100,
                     "burst_sequence": 1,
                     "detected_count": 1, "header_result": 1, "soft_signs": 1, "soft_read": 1}


def read_lines(folder, name):
    path = os.path.join(folder, name)
    if not os.path.exists(path):
        raise SystemExit("lanecmp: %s is missing" % path)
    with open(path) as handle:
        return [line.split() for line in handle if line.strip()]


class Config:
    """The configuration the lane saw, clock by clock, from cfg.txt."""

    def __init__(self, folder):
        self.events = []
        for words in read_lines(folder, "cfg.txt"):
            clock = int(words[0])
            kind = words[1]
            if kind == "reset":
                self.events.append((clock, "reset", int(words[2])))
            elif kind == "regs":
                self.events.append((clock, "regs", [int(words[2], 16)] + [int(w) for w in words[3:]]))
            elif kind == "step":
                self.events.append((clock, "step", (int(words[2]), int(words[3]))))
            elif kind == "enable":
                self.events.append((clock, "enable", tuple(int(w) for w in words[2:6])))
            else:
                raise SystemExit("lanecmp: cfg.txt line cannot be parsed: %s" % " ".join(words))
        self.clocks = [e[0] for e in self.events]
        self.resets = [e[0] for e in self.events if e[1] == "reset" and e[2] == 1]
        self.releases = [e[0] for e in self.events if e[1] == "reset" and e[2] == 0]

        # per-channel enable and epoch history: (clock, enabled, epoch)
        self.history = {c: [(-1, 0, 0)] for c in range(CHANNELS)}
        for clock, kind, value in self.events:
            if kind == "enable":
                c, enabled, _, epoch = value
                self.history[c].append((clock, enabled, epoch))
            elif kind == "reset" and value == 1:
                for c in range(CHANNELS):
                    self.history[c].append((clock, 0, 0))

    def enable_index(self, channel, clock):
        """(pass, enable): the resets before the clock, and the channel's enables since the
        last of them, less one."""
        passes = bisect.bisect_right(self.resets, clock)
        since = self.resets[passes - 1] if passes else -1
        count = 0
        enabled = 0
        for when, now, _ in self.history[channel]:
            if since < when <= clock:
                count += 1 if now and not enabled else 0
            enabled = now
        return passes, count - 1

    def cut(self, clock, latency):
        """True when a reset falls between an item's input and its output, so it is lost."""
        k = bisect.bisect_right(self.resets, clock)
        return k < len(self.resets) and self.resets[k] <= clock + latency

    def state(self, channel, clock):
        """(enabled, epoch) of a channel as the lane saw it in a clock."""
        entries = self.history[channel]
        k = bisect.bisect_right([e[0] for e in entries], clock) - 1
        return entries[k][1], entries[k][2]

    def replay(self):
        """Walk the events in order, yielding (clock, kind, value)."""
        return iter(self.events)


class Lane:
    """Registers and channel steps as they change, applied in clock order."""

    def __init__(self, config):
        self.events = config.events
        self.next = 0
        self.regs = bt.Registers()
        self.steps = [0xB60B60B6] * CHANNELS
        self.enabled = [0] * CHANNELS
        self.epoch = [0] * CHANNELS
        self.on_event = None

    def advance(self, clock):
        """Apply every event up to and including the clock."""
        while self.next < len(self.events) and self.events[self.next][0] <= clock:
            when, kind, value = self.events[self.next]
            self.next += 1
            if kind == "regs":
                (self.regs.uw, self.regs.det_thr, self.regs.hdr_thr, self.regs.tim_loop,
                 self.regs.car_loop, self.regs.agc, self.regs.lock_thr, self.regs.punct23,
                 self.regs.punct34) = value
            elif kind == "step":
                self.steps[value[0]] = value[1]
            elif kind == "enable":
                c, enabled, start, epoch = value
                if enabled and not self.enabled[c]:
                    self.on_event("start", c, when)
                self.enabled[c] = enabled
                self.epoch[c] = epoch
            elif kind == "reset" and value == 1:
                self.regs = bt.Registers()
                self.steps = [0xB60B60B6] * CHANNELS
                self.enabled = [0] * CHANNELS
                self.epoch = [0] * CHANNELS
                self.on_event("reset", None, when)


class Boundary:
    """Item-by-item comparison of one boundary, per channel in order."""

    def __init__(self, name, fields, position):
        self.name = name
        self.fields = fields
        self.position = position
        self.expected = {}
        self.seen = {}
        self.compared = 0
        self.first = None

    def expect(self, channel, clock, values, where, optional=False):
        self.expected.setdefault(channel, []).append((clock, tuple(values), where, optional))

    def observe(self, channel, clock, values):
        self.seen.setdefault(channel, []).append((clock, tuple(values)))

    def compare(self):
        """Compare in order. An optional expected item (one whose output may have been lost at
        a reset) is passed over when the next item seen differs from it."""
        mismatches = []
        for channel in sorted(set(self.expected) | set(self.seen)):
            expected = self.expected.get(channel, [])
            seen = self.seen.get(channel, [])
            k = m = 0
            while k < len(expected) or m < len(seen):
                if k < len(expected) and expected[k][3] and (
                        m >= len(seen) or (expected[k][0], expected[k][1]) != seen[m]):
                    k += 1
                    continue
                if k >= len(expected) or m >= len(seen):
                    if k < len(expected):
                        clock, values, where, _ = expected[k]
                        mismatches.append((clock, channel, m, where, "clock %d %s" % (
                            clock, self.show(values)), "nothing"))
                    else:
                        clock, values = seen[m]
                        mismatches.append((clock, channel, m, "-", "nothing", "clock %d %s" % (
                            clock, self.show(values))))
                    break
                e_clock, e_values, where, _ = expected[k]
                s_clock, s_values = seen[m]
                self.compared += 1
                if e_clock != s_clock or e_values != s_values:
                    mismatches.append((s_clock, channel, m, where,
                                       "clock %d %s" % (e_clock, self.show(e_values)),
                                       "clock %d %s" % (s_clock, self.show(s_values))))
                    break
                k += 1
                m += 1
        if mismatches:
            mismatches.sort()
            self.first = mismatches
        return not mismatches

    def show(self, values):
        return " ".join("%s=%s" % (name, value) for name, value in zip(self.fields, values))


def check_ingest(folder, config):
    """Ingest: the model takes the samples the lane accepted."""
    tables = bt.Tables()
    lane = Lane(config)
    gains = {}

    def on_event(kind, channel, clock):
        if kind == "start":
            gains[channel] = bt.IngestChannel()
        else:
            gains.clear()

    lane.on_event = on_event
    items = Boundary("ingest", ("epoch", "i", "q"), "sample")
    errors = Boundary("lane error", ("pulse",), "sample")
    counts = {}
    for words in read_lines(folder, "port.txt"):
        clock = int(words[0])
        if words[1] == "lane_err":
            errors.observe(-1, clock, (1,))
            continue
        channel, i, q = int(words[1]), int(words[2]), int(words[3])
        lane.advance(clock)
        if channel // CHANNELS != 0:
            if config.cut(clock, LANE_ERR_LATENCY):
                continue
            errors.expect(-1, clock + LANE_ERR_LATENCY, (1,), "clock %d" % clock)
            continue
        enabled, epoch = config.state(channel, clock)
        later_enabled, later_epoch = config.state(channel, clock + KEEP_CHECK)
        if not (enabled and later_enabled and later_epoch == epoch):
            continue
        index = counts.get(channel, 0)
        counts[channel] = index + 1
        i_out, q_out = gains.setdefault(channel, bt.IngestChannel()).sample(tables, lane.regs, i, q)
        if config.cut(clock, INGEST_LATENCY):
            continue
        items.expect(channel, clock + INGEST_LATENCY, (epoch, i_out, q_out),
                     "sample %d" % index)
    for words in read_lines(folder, "ig.txt"):
        items.observe(int(words[1]), int(words[0]), (int(words[2]), int(words[3]), int(words[4])))
    return [items, errors]


def check_timing(folder, config):
    """Timing: the model takes the RTL's ingest items and timing seeds."""
    tables = bt.Tables()
    lane = Lane(config)
    channels = {}

    started = {}

    def on_event(kind, channel, clock):
        if kind == "start":
            channels[channel] = bt.TimingChannel()
            started[channel] = clock
        else:
            channels.clear()

    lane.on_event = on_event
    seeds = {}
    for words in read_lines(folder, "tseed.txt"):
        seeds.setdefault(int(words[1]), []).append((int(words[0]), int(words[2]), int(words[3])))
    items = Boundary("timing", ("epoch", "phase", "sym", "tseq", "i", "q"), "interpolant")
    counts = {}
    sample_counts = {}
    for words in read_lines(folder, "ig.txt"):
        clock, channel, epoch = int(words[0]), int(words[1]), int(words[2])
        i, q = int(words[3]), int(words[4])
        lane.advance(clock)
        enabled, now_epoch = config.state(channel, clock)
        if not enabled or now_epoch != epoch or channel not in channels:
            continue
        state = channels[channel]
        pending = seeds.get(channel, [])
        while pending and pending[0][0] <= clock + SEED_TAKE_LAG:
            post, half, frac = pending.pop(0)
            # an enable clears the mailbox, so a seed posted up to the enable is lost
            if post >= clock - 200000 and config.state(channel, post)[0] and post > started[channel]:
                state.post_seed(half, frac)
        sample = sample_counts.get(channel, 0)
        sample_counts[channel] = sample + 1
        out = state.item(tables, lane.regs, lane.steps[channel], i, q, True)
        if out is None:
            continue
        if config.cut(clock, TIMING_LATENCY):
            continue
        index = counts.get(channel, 0)
        counts[channel] = index + 1
        items.expect(channel, clock + TIMING_LATENCY,
                     (epoch, out["phase"], out["sym"], out["tseq"], out["i"], out["q"]),
                     "interpolant %d (sample %d)" % (index, sample))
    for words in read_lines(folder, "tm.txt"):
        items.observe(int(words[1]), int(words[0]),
                      tuple(int(w) for w in words[2:8]))
    return [items]


def check_detector(folder, config):
    """Detector: the model takes the RTL's timing items and re-arms."""
    tables = bt.Tables()
    lane = Lane(config)
    channels = {}

    def on_event(kind, channel, clock):
        if kind == "start":
            channels[channel] = bt.DetectorChannel()
        else:
            channels.clear()

    lane.on_event = on_event
    arms = [(int(w[0]), int(w[1]), int(w[2]), int(w[3])) for w in read_lines(folder, "arm.txt")]
    seeds = Boundary("carrier seed", ("epoch", "hdr_sym", "half", "tseq", "freq", "phase", "m2",
                                      "m4", "time", "bseq"), "declaration")
    timing_seeds = Boundary("timing seed", ("half", "frac"), "declaration")
    events = Boundary("detector event", ("channel", "id", "inc"), "declaration")
    counts = {}
    for words in read_lines(folder, "tm.txt"):
        clock, channel, epoch = int(words[0]), int(words[1]), int(words[2])
        lane.advance(clock)
        while arms and arms[0][0] < clock + ARM_TAKE:
            _, arm_channel, abort, length = arms.pop(0)
            if arm_channel in channels:
                channels[arm_channel].post_arm(abort, length)
        enabled, now_epoch = config.state(channel, clock)
        if not enabled or now_epoch != epoch or channel not in channels:
            continue
        item = {"epoch": epoch, "phase": int(words[3]), "sym": int(words[4]),
                "tseq": int(words[5]), "i": int(words[6]), "q": int(words[7])}
        found = channels[channel].output(tables, lane.regs, bt.DET_FLOOR_RESET, item)
        if found is None or config.cut(clock, bt.SEED_LATENCY):
            continue
        index = counts.get(channel, 0)
        counts[channel] = index + 1
        when = clock + bt.SEED_LATENCY
        where = "declaration %d" % index
        seeds.expect(channel, when, (epoch, found["hdr_sym"], found["half"], found["tseq"],
                                     found["freq"], found["phase"], found["m2"], found["m4"],
                                     STATION_TIME_BASE + when - 1, found["bseq"]), where)
        timing_seeds.expect(channel, when, (found["half"], found["frac"]), where)
        events.expect(channel, when, (channel, 0, 1), where)
    for words in read_lines(folder, "cs.txt"):
        values = [int(w) for w in words]
        seeds.observe(values[1], values[0], (values[2], values[3], values[4], values[5],
                                             values[6], values[7], values[8], values[9],
                                             values[10], values[11]))
    for words in read_lines(folder, "tseed.txt"):
        timing_seeds.observe(int(words[1]), int(words[0]), (int(words[2]),
                                                            bt.signed(int(words[3]), 8)))
    for words in read_lines(folder, "dst.txt"):
        global_channel = int(words[1])
        events.observe(global_channel % CHANNELS if global_channel // CHANNELS == 0 else -1,
                       int(words[0]), (global_channel, int(words[2]), int(words[3])))
    return [seeds, timing_seeds, events]


def check_carrier(folder, config):
    """Carrier: the model takes the RTL's timing items and carrier seeds. The section gives no
    output latency, so clocks are not compared."""
    tables = bt.Tables()
    lane = Lane(config)
    channels = {}

    def on_event(kind, channel, clock):
        if kind == "start":
            channels[channel] = bt.CarrierChannel()
        else:
            channels.clear()

    lane.on_event = on_event
    seeds = []
    for words in read_lines(folder, "cs.txt"):
        values = [int(w) for w in words]
        seeds.append((values[0], values[1], {"epoch": values[2], "hdr_sym": values[3],
                                             "half": values[4], "tseq": values[5],
                                             "freq": values[6] & 0xFFFF, "phase": values[7],
                                             "time": values[10], "bseq": values[11]}))
    items = Boundary("carrier", ("epoch", "pos", "soft", "lock", "m2", "m4", "time", "freq",
                                 "bseq"), "pair")
    items.counts = {}
    counts = {}
    for words in read_lines(folder, "tm.txt"):
        clock, channel, epoch = int(words[0]), int(words[1]), int(words[2])
        lane.advance(clock)
        while seeds and seeds[0][0] < clock:
            post, seed_channel, seed = seeds.pop(0)
            enabled, now_epoch = config.state(seed_channel, post)
            if seed_channel in channels and enabled and now_epoch == seed["epoch"]:
                channels[seed_channel].post_seed(seed)
        enabled, now_epoch = config.state(channel, clock)
        if not enabled or now_epoch != epoch or channel not in channels:
            continue
        item = {"epoch": epoch, "phase": int(words[3]), "sym": int(words[4]),
                "tseq": int(words[5]), "i": int(words[6]), "q": int(words[7])}
        out = channels[channel].item(tables, lane.regs, item)
        if out is None:
            continue
        index = counts.get(channel, 0)
        counts[channel] = index + 1
        items.counts.setdefault(channel, []).append(out["count"])
        items.expect(channel, -1, (epoch, out["pos"], out["soft"], out["lock"], out["m2"],
                                   out["m4"], out["time"], out["freq"], out["bseq"]),
                     "pair %d, symbol %d, mid item at clock %d" % (index, item["sym"] - 12,
                                                                    clock),
                     config.cut(clock, CARRIER_CUT))
    for words in read_lines(folder, "cr.txt"):
        values = [int(w) for w in words]
        items.observe(values[1], -1, tuple(values[2:4]) + (values[4],) + tuple(values[5:11]))
    return [items]


# Header outputs by boundary: descriptors and aborts to the decoder form one stream, and so do
# the detector re-arms and the statistics events, each in order within a channel.
HEADER_OUTPUTS = (("wr", "soft word", ("address", "data")),
                  ("tk", "ticket", ("tag", "final")),
                  ("bd", "descriptor or abort", ("kind", "tag", "start", "count")),
                  ("arm", "re-arm or event", ("kind", "abort or channel", "length or id")),
                  ("bi", "burst information", ("tag", "time", "freq", "snr", "lock", "spare",
                                               "rate", "count", "bseq")))
HEADER_STREAM = {"wr": "wr", "tk": "tk", "bd": "bd", "ab": "bd", "arm": "arm", "st": "arm",
                 "bi": "bi"}
# order of outputs of one channel in one clock
HEADER_ORDER = {"bd": 0, "ab": 1, "arm": 2, "st": 3, "wr": 4, "tk": 5, "bi": 6}


def check_header(folder, config, carrier):
    """Header and soft path: the model takes the RTL's carrier items and the free pointers. The
    carrier does not show K on its ports here, so K comes from the carrier model at the same
    item. Clocks are not compared."""
    lane = Lane(config)
    channels = {}

    def on_event(kind, channel, clock):
        if kind == "start":
            channels[channel] = bt.HeaderChannel(channel)
        else:
            channels.clear()

    lane.on_event = on_event
    frees = [(int(w[0]), int(w[2]), int(w[3])) for w in read_lines(folder, "sp_buf.txt")
             if w[1] == "free"]
    boundaries = {key: Boundary(name, fields, "event") for key, name, fields in HEADER_OUTPUTS}
    index = {}
    for words in read_lines(folder, "cr.txt"):
        values = [int(w) for w in words]
        clock, channel, epoch = values[0], values[1], values[2]
        lane.advance(clock)
        while frees and frees[0][0] < clock:
            _, free_channel, pointer = frees.pop(0)
            if free_channel in channels:
                channels[free_channel].take_free(pointer)
        k = index.get(channel, 0)
        index[channel] = k + 1
        enabled, now_epoch = config.state(channel, clock)
        if not enabled or now_epoch != epoch or channel not in channels:
            continue
        model_counts = carrier.counts.get(channel, [])
        item = {"pos": values[3], "soft": values[4], "lock": values[5], "m2": values[6],
                "m4": values[7], "time": values[8], "freq": values[9], "bseq": values[10],
                "count": model_counts[k] if k < len(model_counts) else 0}
        events = {key: [] for key in HEADER_STREAM}
        channels[channel].item(lane.regs, item, events)
        near_reset = config.cut(clock, CARRIER_CUT)
        for key in sorted(events, key=lambda name: HEADER_ORDER[name]):
            for entry in events[key]:
                stream = HEADER_STREAM[key]
                if stream in ("bd", "arm"):
                    entry = (key,) + tuple(entry) + (0,) * (3 - len(entry))
                boundaries[stream].expect(channel, -1, entry, "carrier item %d at clock %d"
                                          % (k, clock), near_reset)
    seen = []
    for words in read_lines(folder, "wr.txt"):
        seen.append((int(words[0]), "wr", int(words[1]), (int(words[2]), int(words[3], 16))))
    for words in read_lines(folder, "sp_buf.txt"):
        if words[1] in ("bd", "ab", "tk"):
            seen.append((int(words[0]), words[1], int(words[2]),
                         tuple(int(w) for w in words[3:])))
    for words in read_lines(folder, "arm.txt"):
        seen.append((int(words[0]), "arm", int(words[1]), (int(words[2]), int(words[3]))))
    for words in read_lines(folder, "bi.txt"):
        values = [int(w) for w in words]
        seen.append((values[0], "bi", values[1], tuple(values[2:])))
    for words in read_lines(folder, "sp_st.txt"):
        if words[1] == "st":
            global_channel = int(words[2])
            seen.append((int(words[0]), "st", global_channel % CHANNELS,
                         (global_channel, int(words[3]))))
    seen.sort(key=lambda entry: (entry[0], HEADER_ORDER[entry[1]]))
    for clock, key, channel, values in seen:
        stream = HEADER_STREAM[key]
        if stream in ("bd", "arm"):
            values = (key,) + tuple(values) + (0,) * (3 - len(values))
        boundaries[stream].observe(channel, -1, values)
    return [boundaries[key] for key, _, _ in HEADER_OUTPUTS]


def check_detections(folder, config):
    """Detector events against the interface specification: burst sequence numbers count from 0
    in every enable, and each declaration counts once in DETECTED. The clocks are not compared."""
    sequence = Boundary("burst sequence", ("epoch", "bseq"), "declaration")
    detected = Boundary("detected count", ("id", "inc"), "declaration")
    last = {}
    for words in read_lines(folder, "cs.txt"):
        clock, channel, epoch, bseq = int(words[0]), int(words[1]), int(words[2]), int(words[11])
        previous = last.get(channel)
        fresh = previous is None or previous[0] != epoch or config.cut(previous[2],
                                                                        clock - previous[2])
        expected = 0 if fresh else previous[1] + 1
        last[channel] = (epoch, bseq, clock)
        sequence.expect(channel, -1, (epoch, expected), "clock %s" % words[0])
        sequence.observe(channel, -1, (epoch, bseq))
        detected.expect(channel, -1, (0, 1), "clock %s" % words[0])
    for words in read_lines(folder, "dst.txt"):
        channel = int(words[1])
        if channel // CHANNELS != 0:
            detected.observe(-1, -1, (int(words[2]), int(words[3])))
        elif int(words[2]) == 0:
            detected.observe(channel, -1, (int(words[2]), int(words[3])))
    return [sequence, detected]


def case_bursts(case):
    """The case's bursts with a valid header, per channel in order, from expected.txt."""
    bursts = {}
    for words in read_lines(case, "expected.txt"):
        if words[0].startswith("#"):
            continue
        channel, seq, index, count = (int(w) for w in words[:4])
        rate, spare = int(words[4]), int(words[5])
        enable = int(words[10]) if len(words) > 10 else 0
        if channel // CHANNELS != 0:
            continue
        own = bursts.setdefault(channel, [])
        if index == 0:
            own.append({"seq": seq, "enable": enable, "count": count, "rate": rate,
                        "spare": spare, "messages": []})
        own[-1]["messages"].append(wf.hex_to_bits(words[6]))
    return bursts


def check_header_results(case, folder, config):
    """Header results against the headers the case sent: rate, count, spare and sequence."""
    bursts = case_bursts(case)
    results = Boundary("header result", ("bseq", "rate", "count", "spare"), "burst")
    seen = {}
    for words in read_lines(folder, "bi.txt"):
        clock, channel = int(words[0]), int(words[1])
        key = (channel,) + config.enable_index(channel, clock)
        seen.setdefault(key, []).append((int(words[10]), int(words[8]), int(words[9]),
                                         int(words[7])))
    for key in sorted(seen):
        channel, _, enable = key
        own = [b for b in bursts.get(channel, []) if b["enable"] == enable]
        for k, values in enumerate(seen[key]):
            results.observe(channel, -1, values)
            if k < len(own):
                b = own[k]
                results.expect(channel, -1, (b["seq"], b["rate"], b["count"] - 1, b["spare"]),
                               "enable %d burst %d" % (enable, k))
    return [results]


def check_soft_signs(case, folder, config, check):
    """Noiseless bursts: every soft value written has the sign of its coded bit, and exactly
    the punctured bits are erasures."""
    signs = Boundary("soft signs", ("step", "c0", "c1"), "step")
    if not check.get("noiseless"):
        return []
    bursts = case_bursts(case)
    words = {}
    for line in read_lines(folder, "wr.txt"):
        words.setdefault(int(line[1]), []).append((int(line[0]), int(line[2]), int(line[3], 16)))
    starts = {}
    for line in read_lines(folder, "sp_buf.txt"):
        if line[1] == "bd":
            starts.setdefault(int(line[2]), []).append((int(line[0]), int(line[4])))
    for channel, own in starts.items():
        written = words.get(channel, [])
        index = {}
        for k, (clock, start) in enumerate(own):
            key = config.enable_index(channel, clock)
            position = index.get(key, 0)
            index[key] = position + 1
            candidates = [b for b in bursts.get(channel, []) if b["enable"] == key[1]]
            if position >= len(candidates):
                signs.observe(channel, -1, ("descriptor without a burst", 0, 0))
                continue
            b = candidates[position]
            end = own[k + 1][0] if k + 1 < len(own) else None
            later = [w for w in written if w[0] >= clock and (end is None or w[0] < end)
                     and config.enable_index(channel, w[0]) == key]
            steps = wf.payload_steps(b["count"])
            bits = [bit for m in b["messages"] for bit in m] + [0] * wf.TAIL
            code = wf.conv_encode(bits)
            keep = wf.keep_mask(b["rate"], steps, check["punct23"], check["punct34"])
            for step in range(steps):
                word = step // 4
                if word >= len(later):
                    break
                w_clock, address, data = later[word]
                if address != ((start >> 2) + word) & 0xFF:
                    signs.observe(channel, -1, ("address %d" % address, 0, 0))
                    signs.expect(channel, -1, ("address %d" % (((start >> 2) + word) & 0xFF), 0,
                                               0), "burst %d word %d" % (k, word))
                    break
                value = (data >> (8 * (step % 4))) & 0xFF
                seen = []
                want = []
                for bit in range(2):
                    soft = bt.signed((value >> (4 * bit)) & 0xF, 4)
                    seen.append("0" if soft == 0 else "+" if soft > 0 else "-")
                    want.append("+-"[code[step, bit]] if keep[step, bit] else "0")
                signs.expect(channel, -1, (step, want[0], want[1]),
                             "burst %d step %d, written at clock %d" % (k, step, w_clock))
                signs.observe(channel, -1, (step, seen[0], seen[1]))
    return [signs]


def check_soft_reads(folder):
    """Soft buffer: every word the decoder reads is the last word written to its address."""
    writes = {}
    for words in read_lines(folder, "wr.txt"):
        writes.setdefault((int(words[1]), int(words[2])), []).append((int(words[0]), words[3]))
    reads = Boundary("soft read", ("data",), "read")
    grants = []
    for words in read_lines(folder, "sb.txt"):
        clock = int(words[0])
        if words[1] == "gnt":
            channel, address = int(words[2]), int(words[3])
            history = [w for w in writes.get((channel, address), []) if w[0] < clock]
            value = history[-1][1] if history else "unwritten"
            reads.expect(channel, clock + READ_LATENCY, (value,), "word %d" % address)
            grants.append(channel)
        elif words[1] == "data":
            if not grants:
                reads.observe(-1, clock, (words[2],))
            else:
                reads.observe(grants.pop(0), clock, (words[2],))
    return [reads]


def main():
    parser = argparse.ArgumentParser(description="compare a lane run with the bit-true model")
    parser.add_argument("case", help="case folder (lane_check.json)")
    parser.add_argument("run", help="folder with the boundary files of the run")
    args = parser.parse_args()
    with open(os.path.join(args.case, "lane_check.json")) as handle:
        check = json.load(handle)
    name = check["name"]
    minimum = dict(DEFAULT_MIN_ITEMS)
    minimum.update(check.get("min_items", {}))

    config = Config(args.run)
    boundaries = []
    print("lanecmp: ingest")
    boundaries += check_ingest(args.run, config)
    print("lanecmp: timing")
    boundaries += check_timing(args.run, config)
    print("lanecmp: detector")
    boundaries += check_detector(args.run, config)
    print("lanecmp: carrier")
    carrier = check_carrier(args.run, config)
    boundaries += carrier
    print("lanecmp: header and soft path")
    boundaries += check_header(args.run, config, carrier[0])
    print("lanecmp: detector events")
    boundaries += check_detections(args.run, config)
    print("lanecmp: header results and soft signs")
    boundaries += check_header_results(args.case, args.run, config)
    boundaries += check_soft_signs(args.case, args.run, config, check)
    print("lanecmp: soft buffer reads")
    boundaries += check_soft_reads(args.run)

    passed = True
    for b in boundaries:
        ok = b.compare()
        total = sum(len(v) for v in b.seen.values())
        need = max(1, minimum.get(b.name.replace(" ", "_"), 1))
        status = "match" if ok else "MISMATCH"
        if total < need:
            status += ", too few items (%d, at least %d)" % (total, need)
            ok = False
        print("  %-12s %7d items, %7d compared: %s" % (b.name, total, b.compared, status))
        if b.first:
            clock, channel, index, where, expected, seen = b.first[0]
            print("    first difference: channel %d, item %d (%s)" % (channel, index, where))
            print("      expected %s" % expected)
            print("      seen     %s" % seen)
        passed &= ok
    print("  clocks not compared: carrier, header and soft path (the section gives no latency)")
    if passed:
        print("PASS rb_lane_tb %s" % name)
    else:
        print("FAIL rb_lane_tb %s" % name)
        sys.exit(1)


if __name__ == "__main__":
    main()
