# LDPC packets, profiles and channel

import os

import numpy as np

import ldpccode

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
CODE_FOLDER = os.path.join(ROOT, "dv", "tests", "cases", "ldpc", "codes")
REFERENCE = ("r12_n2048", "r34_n2048", "r23_n1536", "r56_n1536")

BEAT_LLRS = 16
BEAT_BITS = 128
LLR_SCALE = 4
LLR_MAX = 127

# ld_params fields
PAR_NB_LSB = 7
PAR_MB_LSB = 13
PAR_ITER_LSB = 18
PAR_ET = 24
PAR_OFFSET_LSB = 25
PAR_PROF_LSB = 27

# status beat fields
ST_PROF_LSB = 32
ST_CORE_LSB = 36
ST_ERR_LSB = 40
ST_PARITY = 44
ST_ITER_LSB = 48
ST_FLIP_LSB = 64
ST_K_LSB = 80
ST_MASK = ((1 << BEAT_BITS) - 1) ^ (3 << ST_CORE_LSB)

ERR_NONE, ERR_SHORT, ERR_LONG, ERR_DISABLED, ERR_TABLE = range(5)


def reference_code(name):
    return ldpccode.read_code_file(os.path.join(CODE_FOLDER, name + ".txt"), name)


class Profile:
    """A profile's code and decoding settings."""

    def __init__(self, number, code, iterations=10, early_stop=False, offset=1):
        self.number = number
        self.code = code
        self.iterations = iterations
        self.early_stop = bool(early_stop)
        self.offset = offset

    @property
    def params(self):
        code = self.code
        return (code.z | (code.nb << PAR_NB_LSB) | (code.mb << PAR_MB_LSB)
                | (self.iterations << PAR_ITER_LSB) | (int(self.early_stop) << PAR_ET)
                | (self.offset << PAR_OFFSET_LSB) | (self.number << PAR_PROF_LSB))

    @property
    def cfg_word(self):
        return self.code.z | (self.code.nb << 8) | (self.code.mb << 16)

    @property
    def dec_word(self):
        return self.iterations | (int(self.early_stop) << 8) | (self.offset << 12)


# channel

def noise_variance(rate, ebn0_db):
    return 1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0))


def scale_llrs(received, variance):
    """Integer LLRs as the test generators scale them: 2 y / sigma^2 times 4."""
    value = np.floor(2.0 * received / variance * LLR_SCALE + 0.5)
    return np.clip(value, -LLR_MAX, LLR_MAX).astype(np.int64)


def awgn(word, rate, ebn0_db, rng):
    """BPSK (bit 0 as +1) through AWGN; returns received values and noise variance."""
    variance = noise_variance(rate, ebn0_db)
    symbols = 1.0 - 2.0 * np.asarray(word, dtype=float)
    return symbols + rng.normal(0.0, np.sqrt(variance), symbols.shape), variance


def noisy_llrs(word, rate, ebn0_db, rng):
    received, variance = awgn(word, rate, ebn0_db, rng)
    return scale_llrs(received, variance)


# beats

def pack_bytes(values):
    word = 0
    for i, value in enumerate(values):
        word |= (int(value) & 0xFF) << (8 * i)
    return word


def pack_bits(bits):
    word = 0
    for i in np.nonzero(np.asarray(bits))[0]:
        word |= 1 << int(i)
    return word


def llr_beats(llr):
    return [pack_bytes(llr[start:start + BEAT_LLRS]) for start in range(0, len(llr), BEAT_LLRS)]


def info_beats(info):
    return [pack_bits(info[start:start + BEAT_BITS]) for start in range(0, len(info), BEAT_BITS)]


def load_columns(code, llr):
    return [pack_bytes(llr[col * code.z:(col + 1) * code.z]) for col in range(code.nb)]


def header_beat(tag, profile):
    return tag | (profile << ST_PROF_LSB)


def status_beat(tag, profile, error=ERR_NONE, result=None, k=0):
    word = header_beat(tag, profile) | (error << ST_ERR_LSB)
    if error == ERR_NONE:
        word |= ((result.parity << ST_PARITY) | (result.iterations << ST_ITER_LSB)
                 | (result.flips << ST_FLIP_LSB) | (k << ST_K_LSB))
    return word
