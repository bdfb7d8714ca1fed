# Bit-true model of one lane

import os
import re

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
INCLUDE = os.path.join(ROOT, "rtl", "include")

ONE = 1 << 32
SAMPLE_MAX = 2047


def clamp(value, low, high):
    return low if value < low else high if value > high else value


def rounded_shift(value, shift):
    """Round: add half an LSB of the result, then shift right arithmetically."""
    if shift <= 0:
        return value << -shift
    return (value + (1 << (shift - 1))) >> shift


def sat_sample(value):
    return clamp(value, -SAMPLE_MAX, SAMPLE_MAX)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


# constant tables

def load_table(filename, name):
    """Read a generated case table of rtl/include as a list indexed by its input."""
    with open(os.path.join(INCLUDE, filename)) as handle:
        text = handle.read()
    head = re.search(r"function\s+automatic\s+(signed\s+)?\[(\d+):0\]\s+%s\s*;" % name, text)
    if head is None:
        raise ValueError("table %s not found in %s" % (name, filename))
    width = int(head.group(2)) + 1
    body = text[head.end():text.index("endfunction", head.end())]
    table = {}
    for index, base, value in re.findall(r"\d+'d(\d+)\s*:\s*%s\s*=\s*\d+'([dhb])([0-9a-fA-F_]+)"
                                         % name, body):
        number = int(value.replace("_", ""), {"d": 10, "h": 16, "b": 2}[base])
        table[int(index)] = signed(number, width) if head.group(1) else number
    if not table:
        raise ValueError("table %s in %s has no entries" % (name, filename))
    return [table.get(k, 0) for k in range(max(table) + 1)]


class Tables:
    def __init__(self):
        self.agc_mant = load_table("rb_ing_coef.vh", "rb_agc_mant")
        self.aaf = load_table("rb_tim_coef.vh", "rb_aaf_coef")
        self.mf = load_table("rb_tim_coef.vh", "rb_mf_coef")
        self.recip = load_table("rb_tim_coef.vh", "rb_recip_seed")


# registers

class Registers:
    """Receiver registers as the lane sees them."""

    def __init__(self):
        self.uw = 0x4314F4725BB357E0
        self.det_thr = 0x3800
        self.hdr_thr = 0x60
        self.tim_loop = 0x000D1007
        self.car_loop = 0x08000801
        self.agc = 0x000C0200
        self.lock_thr = 0x2000
        self.punct23 = 0x00020007
        self.punct34 = 0x0003001B

    @property
    def agc_target(self):
        return bits(self.agc, 15, 0)

    @property
    def agc_shift(self):
        return bits(self.agc, 20, 16)

    @property
    def tim_kp(self):
        return bits(self.tim_loop, 4, 0)

    @property
    def tim_ki(self):
        return bits(self.tim_loop, 12, 8)

    @property
    def tim_clamp(self):
        return bits(self.tim_loop, 20, 16)


# ingest

G_MIN = -4 << 20
G_MAX = (6 << 20) - 1


class IngestChannel:
    def __init__(self):
        self.gain = 0

    def sample(self, tables, regs, i, q):
        exponent = signed(bits(self.gain, 23, 20), 4)
        mant = tables.agc_mant[bits(self.gain, 19, 13)]
        shift = 10 - exponent
        i_out = sat_sample(rounded_shift(i * mant, shift))
        q_out = sat_sample(rounded_shift(q * mant, shift))
        power = i_out * i_out + q_out * q_out
        target = regs.agc_target
        self.gain = clamp(self.gain + ((2 * target * target - power) >> regs.agc_shift), G_MIN,
                          G_MAX)
        return i_out, q_out
