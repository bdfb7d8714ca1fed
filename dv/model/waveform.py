# Runner-BDM burst waveform

import numpy as np

MSG_BITS = 256
UW_LEN = 64
HDR_LEN = 32
TAIL = 6
MAX_MSGS = 8

UW_RESET = 0x4314F4725BB357E0
PUNCT23_RESET = 0x00020007
PUNCT34_RESET = 0x0003001B

RATE_12 = 0
RATE_23 = 1
RATE_34 = 2
RATE_RSVD = 3
RATE_NONE = -1
RATE_NAMES = {"1/2": RATE_12, "2/3": RATE_23, "3/4": RATE_34, "rsvd": RATE_RSVD,
              "none": RATE_NONE}

G0 = 0o171
G1 = 0o133


class CrcConfig:
    def __init__(self, degree=24, poly=0x864CFB, init=0, xorout=0, reflect=False):
        if not 8 <= degree <= 32:
            raise ValueError("CRC degree %d outside 8..32" % degree)
        mask = (1 << degree) - 1
        self.degree = degree
        self.poly = poly & mask
        self.init = init & mask
        self.xorout = xorout & mask
        self.reflect = bool(reflect)

    @classmethod
    def crc32(cls):
        return cls(32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, True)

    def cfg_word(self):
        return self.degree | (int(self.reflect) << 8)


def reverse_bits(value, width):
    out = 0
    for i in range(width):
        out = (out << 1) | ((value >> i) & 1)
    return out


def crc_value(bits, cfg):
    """Check value V of the covered bits, as the CRC section defines it."""
    d = cfg.degree
    mask = (1 << d) - 1
    top = d - 1
    reg = cfg.init
    poly = cfg.poly
    bits = [int(b) & 1 for b in bits]

    # feed groups of eight, reversed within a group when reflecting
    for start in range(0, len(bits), 8):
        group = bits[start:start + 8]
        if cfg.reflect:
            group = group[::-1]
        for b in group:
            feedback = b ^ ((reg >> top) & 1)
            reg = (reg << 1) & mask
            if feedback:
                reg ^= poly

    if cfg.reflect:
        reg = reverse_bits(reg, d)
    return reg ^ cfg.xorout


def int_to_bits(value, width):
    """Bits of value, most significant first."""
    return [(value >> (width - 1 - i)) & 1 for i in range(width)]


def bits_to_int(bits):
    value = 0
    for b in bits:
        value = (value << 1) | (int(b) & 1)
    return value


def make_message(rng, cfg, corrupt=None):
    """Random message with its CRC field; corrupt flips one bit after the CRC is set."""
    d = cfg.degree
    covered = [int(b) for b in rng.integers(0, 2, MSG_BITS - d)]
    bits = covered + int_to_bits(crc_value(covered, cfg), d)
    if corrupt is not None:
        bits[corrupt] ^= 1
    return bits


def check_message(bits, cfg):
    """Return (pass, V) for a 256-bit message."""
    d = cfg.degree
    v = crc_value(bits[:MSG_BITS - d], cfg)
    return bits_to_int(bits[MSG_BITS - d:]) == v, v


def bits_to_hex(bits):
    return "%0*X" % (len(bits) // 4, bits_to_int(bits))


def hex_to_bits(text, width=MSG_BITS):
    return int_to_bits(int(text, 16), width)


def uw_symbols(uw=UW_RESET):
    """UW symbol k is bit k of UW_HI:UW_LO, bit 0 sent as +1."""
    return np.array([1 - 2 * ((uw >> k) & 1) for k in range(UW_LEN)], dtype=float)


def header_bits(rate, count, spare=0):
    h = [spare & 1, rate & 1, (rate >> 1) & 1]
    n = count - 1
    h += [n & 1, (n >> 1) & 1, (n >> 2) & 1]
    return h


def header_codeword(h):
    out = []
    for j in range(HDR_LEN):
        bit = h[0]
        for i in range(5):
            bit ^= h[i + 1] & ((j >> i) & 1)
        out.append(bit)
    return out


def header_fields(h):
    rate = h[1] | (h[2] << 1)
    count = (h[3] | (h[4] << 1) | (h[5] << 2)) + 1
    return rate, count, h[0]


def parity(x):
    return bin(x).count("1") & 1


def conv_encode(bits):
    """K=7 encoder from state 0; returns an array of (c0, c1) per step."""
    state = 0
    out = np.zeros((len(bits), 2), dtype=np.int8)
    for i, b in enumerate(bits):
        reg = (int(b) << 6) | state
        out[i, 0] = parity(reg & G0)
        out[i, 1] = parity(reg & G1)
        state = reg >> 1
    return out


def punct_fields(word):
    return (word >> 16) & 0xF, word & 0xFFFF


def keep_mask(rate, steps, punct23=PUNCT23_RESET, punct34=PUNCT34_RESET):
    """Boolean (steps, 2) array of kept coded bits."""
    keep = np.ones((steps, 2), dtype=bool)
    if rate == RATE_12:
        return keep
    period, mask = punct_fields(punct23 if rate == RATE_23 else punct34)
    if period == 0:
        raise ValueError("puncturing period 0")
    for i in range(steps):
        s = i % period
        keep[i, 0] = bool((mask >> (2 * s)) & 1)
        keep[i, 1] = bool((mask >> (2 * s + 1)) & 1)
    return keep


def payload_steps(count):
    return MSG_BITS * count + TAIL


class Burst:
    """Bit-level content of one burst."""

    def __init__(self, messages, rate=RATE_12, spare=0, uw=UW_RESET,
                 punct23=PUNCT23_RESET, punct34=PUNCT34_RESET, count=None):
        self.messages = [list(m) for m in messages]
        self.count = len(self.messages) if count is None else count
        if not 1 <= self.count <= MAX_MSGS:
            raise ValueError("message count %d outside 1..8" % self.count)
        self.rate = rate
        self.spare = spare
        self.garbage = None
        self.uw = uw
        self.punct23 = punct23
        self.punct34 = punct34

    def header(self):
        return header_bits(self.rate, self.count, self.spare)

    def header_symbols(self):
        if self.rate == RATE_NONE:
            return 1.0 - 2.0 * np.array(self.garbage, dtype=float)
        return 1.0 - 2.0 * np.array(header_codeword(self.header()), dtype=float)

    def payload_bits(self):
        bits = []
        for m in self.messages:
            bits += m
        return bits + [0] * TAIL

    def coded(self):
        steps = payload_steps(len(self.messages))
        code = conv_encode(self.payload_bits())
        keep = keep_mask(self.rate, steps, self.punct23, self.punct34)
        return code[keep]

    def symbols(self):
        """Burst symbols: UW, header, punctured payload (bit 0 as +1)."""
        parts = [uw_symbols(self.uw), self.header_symbols()]
        if self.rate not in (RATE_RSVD, RATE_NONE):
            parts.append(1.0 - 2.0 * self.coded().astype(float))
        return np.concatenate(parts)


def garbage_header(rng, limit=12):
    """32 header bits far from every RM(1,5) codeword: no Hadamard coefficient above limit."""
    while True:
        bits = [int(b) for b in rng.integers(0, 2, HDR_LEN)]
        if np.max(np.abs(hadamard(1.0 - 2.0 * np.array(bits, dtype=float)))) <= limit:
            return bits


def hadamard(values):
    """Fast Hadamard transform of 32 values, natural order."""
    w = np.array(values, dtype=float).copy()
    h = 1
    while h < len(w):
        for i in range(0, len(w), 2 * h):
            a = w[i:i + h].copy()
            b = w[i + h:i + 2 * h].copy()
            w[i:i + h] = a + b
            w[i + h:i + 2 * h] = a - b
        h *= 2
    return w


def decode_header(soft, quality_q=None):
    """Decode 32 header soft values (positive for bit 0).

    Returns (h bits, C, accepted) where C is the largest coefficient magnitude.
    """
    w = hadamard(soft)
    v = int(np.argmax(np.abs(w)))
    c = abs(w[v])
    h = [0 if w[v] >= 0 else 1] + [(v >> i) & 1 for i in range(5)]
    accepted = True
    if quality_q is not None:
        energy = float(np.sum(np.square(soft)))
        accepted = c * c >= (quality_q / 256.0) * 32.0 * energy and energy > 0
    return h, c, accepted
