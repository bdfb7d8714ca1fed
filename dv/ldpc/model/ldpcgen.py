#!/usr/bin/env python3
# LDPC case generator

import copy
import json
import math
import os
import sys

import numpy as np

import bittrue
import ldpccode
import packets

# register map
REG_ID = 0x0000
REG_CTRL = 0x0004
REG_STATUS = 0x0008
REG_PROF_BUSY = 0x000C
REG_IRQ_STATUS = 0x0010
REG_IRQ_ENABLE = 0x0014
REG_STAT_PKT_IN = 0x0020
REG_STAT_PARITY_OK = 0x0024
REG_STAT_PARITY_FAIL = 0x0028
REG_STAT_FORMAT_ERR = 0x002C
REG_STAT_TABLE_ERR = 0x0030
REG_STAT_ITER_SUM = 0x0034
REG_STAT_CLEAR = 0x0038
ID_VALUE = 0x4C440001
STATUS_IDLE = 0x1
IRQ_ALL = 0x7
ALL = 0xFFFFFFFF
TB_KEYS = ("out_busy", "in_idle", "watchdog", "out_hold")


class CaseError(Exception):
    pass


def prof_reg(profile, offset):
    return 0x0100 + 0x10 * profile + offset


def table_reg(profile, entry):
    return 0x2000 + 0x400 * profile + 4 * entry


# tables

def random_shifts(layers, z, rng):
    return [[(c, int(rng.integers(0, z))) for c in layer] for layer in layers]


def dual_diagonal_layers(spec, rng):
    """Random dual-diagonal table with info blocks spread over the layers."""
    z, nb, mb = spec["z"], spec["nb"], spec["mb"]
    kb = nb - mb
    weight = spec.get("info_weight", 3)
    edge = int(rng.integers(1, z))
    layers = [[] for _ in range(mb)]
    layers[0].append((kb, edge))
    layers[mb // 2].append((kb, 0))
    layers[mb - 1].append((kb, edge))
    for i in range(mb - 1):
        layers[i].append((kb + 1 + i, 0))
        layers[i + 1].append((kb + 1 + i, 0))
    for col in range(kb):
        for row in rng.choice(mb, size=min(weight, mb), replace=False):
            layers[row].append((col, int(rng.integers(0, z))))
    for layer in layers:
        rng.shuffle(layer)
    return layers


def random_layers(spec, rng):
    """Layers of the given weights, covering every column where the weights allow."""
    nb = spec["nb"]
    layers = []
    uncovered = list(rng.permutation(nb))
    for weight in spec["weights"]:
        first = uncovered[:weight]
        uncovered = uncovered[weight:]
        rest = [c for c in rng.permutation(nb) if c not in first][:weight - len(first)]
        layer = [int(c) for c in first + rest]
        rng.shuffle(layer)
        layers.append(layer)
    return random_shifts(layers, spec["z"], rng)


def build_code(spec, rng, name):
    if "ref" in spec:
        return packets.reference_code(spec["ref"])
    kind = spec["kind"]
    if kind == "dual":
        layers = dual_diagonal_layers(spec, rng)
    elif kind == "random":
        layers = random_layers(spec, rng)
    elif kind == "layers":
        layers = random_shifts(spec["layers"], spec["z"], rng)
    else:
        raise CaseError("unknown table kind %r" % kind)
    entries = []
    for layer in layers:
        for j, (col, shift) in enumerate(layer):
            entries.append((col, shift, int(j == len(layer) - 1)))
    for col, shift, last in spec.get("patch", []):
        entries.append((col, shift, last))
    code = ldpccode.Code(spec["z"], spec["nb"], spec["mb"], entries, name)
    if "bad_shift" in spec:
        layer, block = spec["bad_shift"]
        index = sum(len(x) for x in layers[:layer]) + block
        col, _, last = code.entries[index]
        code.entries[index] = (col, spec["z"] + int(rng.integers(0, 64 - spec["z"])), last)
        code = ldpccode.Code(code.z, code.nb, code.mb, code.entries, name)
    return code


def build_profiles(description, rng):
    profiles = {}
    for number, spec in sorted(description["profiles"].items(), key=lambda x: int(x[0])):
        number = int(number)
        code = build_code(spec["table"], rng, "profile %d" % number)
        profiles[number] = packets.Profile(number, code, spec.get("iter", 10),
                                           spec.get("et", 0), spec.get("offset", 1))
        profiles[number].enabled = spec.get("enabled", True)
        error = code.table_error
        print("  profile %d: Z %d nb %d mb %d, %d entries, iter %d et %d offset %d, %s"
              % (number, code.z, code.nb, code.mb, len(code.entries),
                 profiles[number].iterations, profiles[number].early_stop,
                 profiles[number].offset, "table error: " + error if error else "legal"))
    return profiles


# codewords

def make_llrs(profile, spec, rng, sources):
    code = profile.code
    kind = spec.get("llr", "awgn")
    if kind == "random":
        amplitude = spec.get("amplitude", 40)
        return rng.integers(-amplitude, amplitude + 1, code.n)
    if kind == "given":
        return np.asarray(spec["values"], dtype=np.int64)
    if code.table_error:
        return rng.integers(-40, 41, code.n)
    if code not in sources:
        sources[code] = ldpccode.CodewordSource(code)
    word = sources[code].random(rng)
    if not code.check(word):
        raise CaseError("codeword of profile %d fails H c = 0" % profile.number)
    if kind == "noiseless":
        amplitude = spec.get("amplitude", 64)
        return np.where(word == 1, -amplitude, min(amplitude, 127))
    if kind == "awgn":
        return packets.noisy_llrs(word, code.k / code.n, spec["ebn0"], rng)
    raise CaseError("unknown llr kind %r" % kind)


def expand(items):
    """List of codeword or packet descriptions, each repeated by its count."""
    out = []
    for item in items:
        out += [item] * item.get("count", 1)
    return out


class Decoded:
    def __init__(self, profile, llr, result, spec):
        self.profile = profile
        self.llr = llr
        self.result = result
        self.spec = spec


def decode_all(profiles, items, rng, before=None):
    sources = {}
    decoded = []
    for index, spec in enumerate(items):
        if before:
            before(index)
        profile = profiles[spec["profile"]]
        llr = make_llrs(profile, spec, rng, sources)
        result = bittrue.decode(profile.code, llr, profile.iterations, profile.early_stop,
                                profile.offset)
        decoded.append(Decoded(profile, llr, result, spec))
    return decoded


# properties the cases must show

def layer_sets(code):
    return [set(int(c) for c in cols) for cols, _ in code.layers]


def require_shared(profiles, decoded):
    for profile in profiles.values():
        sets = layer_sets(profile.code)
        mb = len(sets)
        short = all(len(s) <= 3 for s in sets)
        no_next = all(not (sets[l] & sets[l - 1]) for l in range(mb))
        two = any(sets[l] & sets[l - 2] for l in range(mb))
        three = any((sets[l] & sets[l - 3]) and not (sets[l] & sets[l - 2]) for l in range(mb))
        if short and no_next and two and three:
            return
    raise CaseError("no table of short layers sharing columns two and three layers apart")


def require_full_layer(profiles, decoded):
    for profile in profiles.values():
        sets = layer_sets(profile.code)
        if any(len(s) == profile.code.nb and sets[l - 1] == s for l, s in enumerate(sets)):
            return
    raise CaseError("no two consecutive layers of weight nb")


def require_short_after_long(profiles, decoded):
    for profile in profiles.values():
        sets = layer_sets(profile.code)
        if any(len(sets[l]) == 2 and len(sets[l - 1]) >= 8 for l in range(1, len(sets))):
            return
    raise CaseError("no 2-block layer after a long one")


def require_dup(profiles, decoded):
    for first, later in zip(decoded, decoded[1:]):
        error = first.profile.code.table_error or ""
        if "duplicate" in error and not later.result.table_error and later.result.parity:
            return
    raise CaseError("no duplicate-column codeword followed by a good codeword")


def require_z(value):
    def check(profiles, decoded):
        if any(item.profile.code.z != value for item in decoded):
            raise CaseError("a codeword with Z other than %d" % value)
    return check


def require_mb2(profiles, decoded):
    if not any(d.profile.code.mb == 2 and d.profile.code.z == 64 and d.profile.code.k == 1920
               for d in decoded):
        raise CaseError("no codeword with mb 2, Z 64 and k 1,920")


def require_noconv(profiles, decoded):
    if not any(d.result.parity == 0 and d.result.iterations == d.profile.iterations
               and d.profile.early_stop for d in decoded):
        raise CaseError("no codeword ending with parity 0 at the limit with ET on")


def require_et1(profiles, decoded):
    if not all(d.result.iterations == 1 and d.profile.early_stop and d.result.parity
               and d.profile.iterations > 1 for d in decoded):
        raise CaseError("a codeword that does not stop after one iteration")


def require_reference(profiles, decoded):
    used = set(d.profile.code.name for d in decoded)
    if used != set(packets.REFERENCE) or not all(d.result.flips for d in decoded):
        raise CaseError("not every reference code decoded from noisy LLRs")


def require_converged(profiles, decoded):
    if not all(d.result.parity or d.result.table_error for d in decoded):
        raise CaseError("a codeword that fails parity")


REQUIRES = {
    "shared": require_shared,
    "full_layer": require_full_layer,
    "short_after_long": require_short_after_long,
    "dup": require_dup,
    "z8": require_z(8),
    "z27": require_z(27),
    "z64": require_z(64),
    "mb2": require_mb2,
    "noconv": require_noconv,
    "et1": require_et1,
    "reference": require_reference,
    "converged": require_converged,
}


def check_requires(description, profiles, decoded):
    for name in description.get("require", []):
        REQUIRES[name](profiles, decoded)
        print("  property %s holds" % name)


# writers

def hex_line(*fields):
    return " ".join(fields) + "\n"


def result_text(result):
    if result.table_error:
        return "table error"
    return "parity %d, %d iterations, %d flips" % (result.parity, result.iterations,
                                                   result.flips)


def write_core(description, outdir, rng):
    profiles = build_profiles(description, rng)
    decoded = decode_all(profiles, expand(description["codewords"]), rng)
    check_requires(description, profiles, decoded)

    with open(os.path.join(outdir, "core.txt"), "w") as out:
        out.write("# core case %s, generated by dv/ldpc/model/ldpcgen.py\n" % description["name"])
        for number, profile in sorted(profiles.items()):
            for entry, word in enumerate(profile.code.te_words()):
                out.write("T %03x %03x\n" % ((number << 8) | entry, word))
        for index, item in enumerate(decoded):
            code = item.profile.code
            result = item.result
            out.write("# codeword %d, profile %d: %s\n" % (index, item.profile.number,
                                                          result_text(result)))
            out.write("P %08x\n" % item.profile.params)
            for col, data in enumerate(packets.load_columns(code, item.llr)):
                out.write("L %d %0128x\n" % (col, data))
            out.write("E %05x\n" % result.res_status)
            if not result.table_error:
                for beat, data in enumerate(packets.info_beats(result.info)):
                    out.write("B %d %032x\n" % (beat, data))
            print("  codeword %d, profile %d: %s" % (index, item.profile.number,
                                                    result_text(result)))
    return len(decoded)


def program_profiles(profiles):
    ops = []
    for number, profile in sorted(profiles.items()):
        ops.append(("W", prof_reg(number, 0), profile.cfg_word))
        ops.append(("W", prof_reg(number, 4), profile.dec_word))
        for entry, word in enumerate(profile.code.reg_words()):
            ops.append(("W", table_reg(number, entry), word))
        if profile.enabled:
            ops.append(("W", prof_reg(number, 8), 1))
    return ops


def write_op(out, op):
    if op[0] == "W" or op[0] == "WE":
        out.write("%s %04x %08x\n" % op)
    elif op[0] == "R" or op[0] == "P":
        out.write("%s %04x %08x %08x\n" % op)
    elif op[0] == "RE":
        out.write("RE %04x\n" % op[1])
    elif op[0] == "HOLD":
        out.write("HOLD %d\n" % op[1])
    else:
        raise CaseError("unknown APB operation %r" % (op,))


def write_ops(path, ops):
    with open(path, "w") as out:
        for op in ops:
            write_op(out, op)


def refusals(profiles):
    """Writes to an enabled profile, refused, and reads showing it unchanged."""
    number, profile = min((n, p) for n, p in profiles.items() if p.enabled)
    first = profile.code.reg_words()[0]
    return [("WE", prof_reg(number, 0), profile.cfg_word ^ 0x1),
            ("WE", prof_reg(number, 4), profile.dec_word ^ 0x1),
            ("WE", table_reg(number, 0), first ^ 0x1),
            ("R", prof_reg(number, 0), profile.cfg_word, ALL),
            ("R", prof_reg(number, 4), profile.dec_word, ALL),
            ("R", table_reg(number, 0), first, ALL),
            ("R", prof_reg(number, 8), 1, ALL)]


# APB operations in traffic

TRIGGERS = ("header", "status", "clock")


def profile_of(address):
    """Profile and register offset of a profile register or table entry, else None."""
    if 0x0100 <= address < 0x0180 and address % 0x10 < 0xC:
        return (address - 0x0100) // 0x10, address % 0x10
    if 0x2000 <= address < 0x4000:
        return (address - 0x2000) // 0x400, "table"
    return None


class Traffic:
    """Operations of the case's traffic list and their effect on the profiles.

    An operation triggered at header N takes effect exactly before packet N, because the
    testbench holds header N until it has completed. Any other trigger is not tied to a packet,
    so a profile it changes must not be named by a packet until the next header trigger.
    """

    def __init__(self, items, profiles, packet_count, rng):
        self.profiles = profiles
        self.lines = []
        self.effects = {}
        self.unsettled = []
        header = 0
        pending = []
        for item in items:
            trigger, count = item["at"]
            if trigger not in TRIGGERS:
                raise CaseError("unknown trigger %r" % trigger)
            if trigger == "header":
                if count < header or count > packet_count:
                    raise CaseError("header triggers must rise and stay within the packets")
                self.close(pending, header, count)
                pending = []
                header = count
            ops, effect = self.expand(item, rng)
            for index, op in enumerate(ops):
                wait = 0 if trigger == "clock" and index > 0 else count
                self.lines.append((trigger, wait, op))
            if trigger == "header":
                self.effects.setdefault(count, []).append(effect)
            else:
                pending.append(effect)
        self.close(pending, header, packet_count)

    def close(self, pending, start, end):
        for effect in pending:
            self.effects.setdefault(end, []).append(effect)
            self.unsettled.append((start, end, effect[0]))

    def expand(self, item, rng):
        """APB lines of an item and its effect as (profiles touched, change)."""
        if "op" in item:
            op = (item["op"][0],) + tuple(int(v, 16) for v in item["op"][1:])
            return [op], self.op_effect(op)
        if "program" in item:
            number = item["program"]
            code = build_code(item["profile"]["table"], rng, "profile %d" % number)
            spec = item["profile"]
            profile = packets.Profile(number, code, spec.get("iter", 10), spec.get("et", 0),
                                      spec.get("offset", 1))
            profile.enabled = spec.get("enabled", True)
            print("  traffic: profile %d rewritten to Z %d nb %d mb %d, %s"
                  % (number, code.z, code.nb, code.mb,
                     "table error: " + code.table_error if code.table_error else "legal"))
            return program_profiles({number: profile}), ({number}, ("program", profile))
        if "poll_idle" in item:
            number = item["poll_idle"]
            return [("P", REG_PROF_BUSY, 0, 1 << number)], (set(), None)
        if "hold" in item:
            return [("HOLD", item["hold"])], (set(), None)
        raise CaseError("unknown traffic item %r" % item)

    def op_effect(self, op):
        kind, address = op[0], op[1]
        if kind not in ("W", "WE", "R", "RE", "P"):
            raise CaseError("unknown APB operation %r" % (op,))
        if kind != "W":
            return set(), None
        if address in (REG_IRQ_STATUS, REG_STAT_CLEAR) or (address == REG_CTRL and op[2] != 1):
            raise CaseError("the model does not follow a write to 0x%04x in traffic" % address)
        place = profile_of(address)
        if place is None:
            return set(), None
        if place[1] != 8:
            raise CaseError("a profile is rewritten with a program item, not with single writes")
        return {place[0]}, ("enable", place[0], op[2] & 1)

    def before(self, index):
        """Apply the effects due before packet index."""
        for _, change in self.effects.get(index, []):
            if change is None:
                continue
            if change[0] == "program":
                number = change[1].number
                if self.profiles[number].enabled:
                    raise CaseError("profile %d rewritten while enabled" % number)
                self.profiles[number] = change[1]
            else:
                profile = copy.copy(self.profiles[change[1]])
                profile.enabled = bool(change[2])
                self.profiles[change[1]] = profile

    def check_packet(self, index, number):
        for start, end, touched in self.unsettled:
            if start <= index < end and number in touched:
                raise CaseError("packet %d names profile %d while a change of it is unsettled"
                                % (index, number))

    def write(self, path):
        with open(path, "w") as out:
            out.write("# generated by dv/ldpc/model/ldpcgen.py\n")
            for trigger, count, op in self.lines:
                out.write("%s %d " % (trigger, count))
                write_op(out, op)


def packet_beats(profile, spec, llr, tag):
    """Input beats of one packet and its error code as the input sees it."""
    n = profile.code.n
    beats = packets.llr_beats(llr)
    form = spec.get("format", "good")
    header = packets.header_beat(tag, profile.number)
    if form == "header_last":
        return [(1, header)], packets.ERR_SHORT
    if form == "short":
        beats = beats[:-1]
    elif form == "long":
        beats = beats + [int.from_bytes(np.random.default_rng(tag).bytes(16), "little")]
    elif form != "good":
        raise CaseError("unknown packet format %r" % form)
    if len(beats) != math.ceil(n / packets.BEAT_LLRS) and form == "good":
        raise CaseError("packet length")
    stream = [(0, header)] + [(0, b) for b in beats]
    stream[-1] = (1, stream[-1][1])
    error = {"good": packets.ERR_NONE, "short": packets.ERR_SHORT,
             "long": packets.ERR_LONG}[form]
    return stream, error


def write_top(description, outdir, rng):
    profiles = build_profiles(description, rng)
    items = expand(description["packets"])
    if description.get("shuffle"):
        items = [items[i] for i in rng.permutation(len(items))]
    traffic = None
    before = None
    if description.get("traffic"):
        if description.get("shuffle"):
            raise CaseError("traffic triggers need the packets in their given order")
        traffic = Traffic(description["traffic"], dict(profiles), len(items), rng)
        before = traffic.before
    current = traffic.profiles if traffic else profiles
    decoded = decode_all(current, items, rng, before)
    if traffic:
        for index, item in enumerate(decoded):
            traffic.check_packet(index, item.profile.number)
        traffic.write(os.path.join(outdir, "traffic.txt"))
    check_requires(description, profiles, decoded)

    stream = []
    expected = []
    counts = dict(pkt_in=0, parity_ok=0, parity_fail=0, format_err=0, table_err=0, iter_sum=0)
    irq = 0
    for index, item in enumerate(decoded):
        profile = item.profile
        tag = int(rng.integers(0, 1 << 32))
        beats, error = packet_beats(profile, item.spec, item.llr, tag)
        if not profile.enabled:
            error = packets.ERR_DISABLED
        elif error == packets.ERR_NONE and item.result.table_error:
            error = packets.ERR_TABLE
        stream += beats
        counts["pkt_in"] += 1

        # expected output packet and its statistics
        code = profile.code
        status = packets.status_beat(tag, profile.number, error, item.result, code.k)
        if error == packets.ERR_NONE:
            info = packets.info_beats(item.result.info)
            expected.append((0 if info else 1, status, packets.ST_MASK))
            for beat, data in enumerate(info):
                expected.append((int(beat == len(info) - 1), data, (1 << 128) - 1))
            key = "parity_ok" if item.result.parity else "parity_fail"
            counts[key] += 1
            counts["iter_sum"] += item.result.iterations
            irq |= 0 if item.result.parity else 1
            text = result_text(item.result)
        else:
            expected.append((1, status, packets.ST_MASK))
            key = "table_err" if error == packets.ERR_TABLE else "format_err"
            counts[key] += 1
            irq |= 4 if error == packets.ERR_TABLE else 2
            text = "error code %d" % error
        print("  packet %d, profile %d, tag %08x: %s" % (index, profile.number, tag, text))

    # input and output beats
    with open(os.path.join(outdir, "in.txt"), "w") as out:
        for last, data in stream:
            out.write("%d %032x\n" % (last, data))
    with open(os.path.join(outdir, "out.txt"), "w") as out:
        for last, data, mask in expected:
            out.write("%d %032x %032x\n" % (last, data, mask))

    # registers before and after traffic
    ops = [("R", REG_ID, ID_VALUE, ALL), ("R", REG_STATUS, STATUS_IDLE, ALL)]
    ops += [(op[0],) + tuple(int(v, 16) for v in op[1:]) for op in description.get("apb", [])]
    ops += program_profiles(profiles)
    ops += [("W", REG_IRQ_ENABLE, IRQ_ALL), ("W", REG_CTRL, 1)]
    if description.get("refusals"):
        ops += refusals(profiles)
    write_ops(os.path.join(outdir, "apb.txt"), ops)
    final = [("R", REG_STATUS, STATUS_IDLE, ALL), ("R", REG_PROF_BUSY, 0, ALL),
             ("R", REG_STAT_PKT_IN, counts["pkt_in"], ALL),
             ("R", REG_STAT_PARITY_OK, counts["parity_ok"], ALL),
             ("R", REG_STAT_PARITY_FAIL, counts["parity_fail"], ALL),
             ("R", REG_STAT_FORMAT_ERR, counts["format_err"], ALL),
             ("R", REG_STAT_TABLE_ERR, counts["table_err"], ALL),
             ("R", REG_STAT_ITER_SUM, counts["iter_sum"], ALL),
             ("R", REG_IRQ_STATUS, irq, ALL),
             ("W", REG_IRQ_STATUS, IRQ_ALL), ("R", REG_IRQ_STATUS, 0, ALL)]
    write_ops(os.path.join(outdir, "final.txt"), final)

    # testbench settings
    settings = description.get("tb", {})
    for key in settings:
        if key not in TB_KEYS:
            raise CaseError("unknown testbench setting %r" % key)
    watchdog = settings.get("watchdog", 100000 + 40000 * len(decoded))
    with open(os.path.join(outdir, "tb.txt"), "w") as out:
        out.write("out_busy %d\n" % settings.get("out_busy", 0))
        out.write("in_idle %d\n" % settings.get("in_idle", 0))
        out.write("watchdog %d\n" % watchdog)
        if "out_hold" in settings:
            out.write("out_hold %d\n" % settings["out_hold"])
    print("  %d input beats, %d output beats" % (len(stream), len(expected)))
    return len(decoded)


def main(argv):
    if len(argv) != 3:
        print("usage: ldpcgen.py <case.json> <outdir>")
        return 2
    with open(argv[1]) as source:
        description = json.load(source)
    description.setdefault("name", os.path.splitext(os.path.basename(argv[1]))[0])
    os.makedirs(argv[2], exist_ok=True)
    rng = np.random.default_rng(description.get("seed", 1))
    print("case %s (%s)" % (description["name"], description["kind"]))
    try:
        if description["kind"] == "core":
            count = write_core(description, argv[2], rng)
        elif description["kind"] == "top":
            count = write_top(description, argv[2], rng)
        else:
            raise CaseError("unknown case kind %r" % description["kind"])
    except (CaseError, ldpccode.NotEncodable) as error:
        print("FAIL ldpcgen %s: %s" % (description["name"], error))
        return 1
    print("PASS ldpcgen %s: %d codewords in %s" % (description["name"], count, argv[2]))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
