#!/usr/bin/env python3
"""Generate the constant tables of the ingest and timing units.

Writes two Verilog include files into rtl/include:
  rb_ing_coef.vh  AGC gain mantissa 2^(f) for the log2 gain
  rb_tim_coef.vh  matched filter, anti-alias filter sets and reciprocal seed

Run with --check to compare the committed files with a fresh build; the
script then exits 1 if they differ.
"""

import math
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
OUT_DIR = os.path.join(ROOT, "rtl", "include")

FS = 11.25e6
ROLLOFF = 0.35

# matched filter
MF_TAPS = 33
MF_COEF_W = 12
MF_FRAC = 11
MF_PEAK_GAIN = math.sqrt(2.0)

# anti-alias filter
AAF_TAPS = 15
AAF_COEF_W = 12
AAF_FRAC = 11
AAF_GRID = 4000
AAF_RATES_PER_BAND = 6
AAF_ALIAS_WEIGHT = 1e-3
AAF_ALIASES = 8
# CH_STEP[31:24] thresholds that separate the four bands
AAF_BAND_EDGES = [0x40, 0x5B, 0x80]
AAF_RATE_LOW = 1.0e6
AAF_RATE_HIGH = 4.0e6

# reciprocal seed over a step normalized to [0.5, 1)
RECIP_INDEX_W = 6
RECIP_W = 12
RECIP_FRAC = 11

# AGC mantissa
AGC_INDEX_W = 7
AGC_MANT_W = 11
AGC_MANT_FRAC = 10


def rrc_pulse(t, alpha=ROLLOFF):
    """Root-raised-cosine pulse at t in symbols, with energy one symbol period."""
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    small = np.abs(t) < 1e-9
    edge = np.abs(np.abs(4.0 * alpha * t) - 1.0) < 1e-9
    normal = ~(small | edge)
    tn = t[normal]
    out[normal] = ((np.sin(np.pi * tn * (1 - alpha)) + 4 * alpha * tn * np.cos(np.pi * tn * (1 + alpha)))
                   / (np.pi * tn * (1 - (4 * alpha * tn) ** 2)))
    out[small] = 1.0 - alpha + 4.0 * alpha / np.pi
    out[edge] = (alpha / math.sqrt(2.0)) * ((1 + 2 / np.pi) * math.sin(np.pi / (4 * alpha))
                                            + (1 - 2 / np.pi) * math.cos(np.pi / (4 * alpha)))
    return out


def rc_spectrum(f, rate, alpha=ROLLOFF):
    """Raised-cosine spectrum of the matched pair, one at DC."""
    x = np.abs(f) / rate
    out = np.where(x <= (1 - alpha) / 2, 1.0, 0.0)
    taper = (x > (1 - alpha) / 2) & (x < (1 + alpha) / 2)
    out[taper] = 0.5 * (1 + np.cos(np.pi / alpha * (x[taper] - (1 - alpha) / 2)))
    return out


def mf_coefficients():
    """Half of the 33-tap matched filter, centre last, scaled to a peak of sqrt(2)."""
    p = rrc_pulse((np.arange(MF_TAPS) - MF_TAPS // 2) / 2.0)
    scale = MF_PEAK_GAIN / float(np.sum(p * p))
    coef = np.round(p * scale * (1 << MF_FRAC)).astype(int)
    return [int(c) for c in coef[:MF_TAPS // 2 + 1]]


def band_rates():
    """Symbol-rate range of each band, from the CH_STEP thresholds."""
    edges = [AAF_RATE_LOW] + [e / 256.0 * FS / 2.0 for e in AAF_BAND_EDGES] + [AAF_RATE_HIGH]
    return [(edges[b], edges[b + 1]) for b in range(len(edges) - 1)]


def aaf_design(low, high):
    """Symmetric low-pass by weighted least squares over the band's rates.

    The passband error is weighted by the raised-cosine spectrum of each rate,
    so that the matched pair stays free of intersymbol interference, and the
    gain is weighted by the spectrum that folds onto the signal when the
    interpolator resamples to two samples per symbol.
    """
    half = AAF_TAPS // 2
    f = np.linspace(0.0, FS / 2, AAF_GRID)
    basis = np.stack([np.ones_like(f)] + [2 * np.cos(2 * np.pi * f * k / FS) for k in range(1, half + 1)], 1)
    normal = np.zeros((half + 1, half + 1))
    rhs = np.zeros(half + 1)
    for rate in np.linspace(low, high, AAF_RATES_PER_BAND):
        passband = rc_spectrum(f, rate)
        alias = np.zeros_like(f)
        for k in range(1, AAF_ALIASES):
            alias += rc_spectrum(f - 2 * k * rate, rate) + rc_spectrum(f + 2 * k * rate, rate)
            alias += rc_spectrum(FS - f - 2 * k * rate, rate)
        weight = passband + AAF_ALIAS_WEIGHT * alias
        normal += basis.T @ (basis * weight[:, None])
        rhs += basis.T @ passband
    c = np.linalg.solve(normal, rhs)
    taps = np.concatenate([c[:0:-1], c])
    coef = np.round(taps * (1 << AAF_FRAC)).astype(int)
    coef[half] += (1 << AAF_FRAC) - int(np.sum(coef))
    return [int(v) for v in coef[:half + 1]]


def response_edges(coef):
    """Frequencies where the filter falls to -3 dB and -20 dB."""
    half = len(coef) - 1
    taps = np.array(coef[:half] + [coef[half]] + coef[:half][::-1], dtype=float) / (1 << AAF_FRAC)
    f = np.linspace(0.0, FS / 2, 20000)
    h = np.abs(np.exp(-2j * np.pi * np.outer(f, np.arange(len(taps))) / FS) @ taps)
    db = 20 * np.log10(np.maximum(h, 1e-12))
    return f[np.argmax(db < -3.0)], f[np.argmax(db < -20.0)]


def recip_seed():
    """1/w at the middle of each segment of w in [0.5, 1)."""
    size = 1 << RECIP_INDEX_W
    out = []
    for i in range(size):
        w = 0.5 + (i + 0.5) / (2 * size)
        out.append(int(round((1 << RECIP_FRAC) / w)))
    return out


def agc_mantissa():
    """2^f at the middle of each segment of the gain's fraction bits."""
    size = 1 << AGC_INDEX_W
    return [int(round((1 << AGC_MANT_FRAC) * 2.0 ** ((i + 0.5) / size))) for i in range(size)]


def header(title):
    return "// Generated by scripts/gen_coef.py. Do not edit.\n// %s\n\n" % title


def case_function(name, width, index_width, entries, signed=False):
    mask = (1 << width) - 1
    lines = ["function automatic %s[%d:0] %s;" % ("signed " if signed else "", width - 1, name),
             "  input [%d:0] index;" % (index_width - 1),
             "  begin",
             "    case (index)"]
    for i, value in enumerate(entries):
        lines.append("      %d'd%d: %s = %d'h%0*X;" % (index_width, i, name, width, (width + 3) // 4, value & mask))
    lines += ["      default: %s = %d'h0;" % (name, width),
              "    endcase",
              "  end",
              "endfunction",
              ""]
    return "\n".join(lines)


def build():
    files = {}

    mant = agc_mantissa()
    files["rb_ing_coef.vh"] = (
        header("Ingest constant tables")
        + "localparam RB_AGC_INDEX_W = %d;\n" % AGC_INDEX_W
        + "localparam RB_AGC_MANT_W = %d;\n" % AGC_MANT_W
        + "localparam RB_AGC_MANT_FRAC = %d;\n\n" % AGC_MANT_FRAC
        + "// gain mantissa 2^((index + 0.5) / %d)\n" % (1 << AGC_INDEX_W)
        + case_function("rb_agc_mant", AGC_MANT_W, AGC_INDEX_W, mant))

    mf = mf_coefficients()
    print("gen_coef: matched filter centre tap %d, half sum %d" % (mf[-1], sum(mf)))
    bands = band_rates()
    aaf = []
    for b, (low, high) in enumerate(bands):
        coef = aaf_design(low, high)
        f3, f20 = response_edges(coef)
        print("gen_coef: band %d for %.3f to %.3f Msym/s, -3 dB at %.3f MHz, -20 dB at %.3f MHz"
              % (b, low / 1e6, high / 1e6, f3 / 1e6, f20 / 1e6))
        aaf.extend(coef)
    seed = recip_seed()
    half = AAF_TAPS // 2
    files["rb_tim_coef.vh"] = (
        header("Timing unit constant tables")
        + "localparam RB_MF_TAPS = %d;\n" % MF_TAPS
        + "localparam RB_MF_HALF = %d;\n" % (MF_TAPS // 2)
        + "localparam RB_MF_COEF_W = %d;\n" % MF_COEF_W
        + "localparam RB_MF_FRAC = %d;\n" % MF_FRAC
        + "localparam RB_AAF_TAPS = %d;\n" % AAF_TAPS
        + "localparam RB_AAF_HALF = %d;\n" % half
        + "localparam RB_AAF_COEF_W = %d;\n" % AAF_COEF_W
        + "localparam RB_AAF_FRAC = %d;\n" % AAF_FRAC
        + "localparam RB_AAF_BAND_W = 2;\n"
        + "localparam [7:0] RB_AAF_EDGE1 = 8'h%02X;\n" % AAF_BAND_EDGES[0]
        + "localparam [7:0] RB_AAF_EDGE2 = 8'h%02X;\n" % AAF_BAND_EDGES[1]
        + "localparam [7:0] RB_AAF_EDGE3 = 8'h%02X;\n" % AAF_BAND_EDGES[2]
        + "localparam RB_RECIP_INDEX_W = %d;\n" % RECIP_INDEX_W
        + "localparam RB_RECIP_W = %d;\n" % RECIP_W
        + "localparam RB_RECIP_FRAC = %d;\n\n" % RECIP_FRAC
        + "// matched filter taps 0 to 16, tap 16 is the centre\n"
        + case_function("rb_mf_coef", MF_COEF_W, 5, mf, signed=True)
        + "\n// anti-alias taps 0 to 7 of each band, index {band, tap}, tap 7 is the centre\n"
        + case_function("rb_aaf_coef", AAF_COEF_W, 5, _aaf_index(aaf, half), signed=True)
        + "\n// 1/w for w = 0.5 + (index + 0.5) / 128\n"
        + case_function("rb_recip_seed", RECIP_W, RECIP_INDEX_W, seed))
    return files


def _aaf_index(aaf, half):
    """Lay the band sets out at {band, tap} with eight taps a band."""
    per_band = half + 1
    out = []
    for b in range(len(AAF_BAND_EDGES) + 1):
        out.extend(aaf[b * per_band:(b + 1) * per_band] + [0] * (8 - per_band))
    return out


def main():
    check = "--check" in sys.argv[1:]
    files = build()
    failed = False
    for name, text in files.items():
        path = os.path.join(OUT_DIR, name)
        if check:
            with open(path) as handle:
                same = handle.read() == text
            print("gen_coef: %s %s" % (name, "matches" if same else "DIFFERS"))
            failed = failed or not same
        else:
            with open(path, "w") as handle:
                handle.write(text)
            print("gen_coef: wrote %s" % os.path.relpath(path, ROOT))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
