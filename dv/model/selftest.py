#!/usr/bin/env python3
# Reference model self-test

import os
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import galois  # noqa: E402

import channel as chm  # noqa: E402
import receiver as rx  # noqa: E402
import viterbi  # noqa: E402
import waveform as wf  # noqa: E402

GF2 = galois.GF(2)
failures = []


def check(condition, text):
    if not condition:
        failures.append(text)
        print("FAIL " + text)


def crc_by_division(bits, cfg):
    """Check value from polynomial division over GF(2)."""
    d = cfg.degree
    n = len(bits)
    bits = list(bits)
    if cfg.reflect:
        bits = [b for s in range(0, n, 8) for b in bits[s:s + 8][::-1]]
    generator = galois.Poly.Int((1 << d) | cfg.poly, field=GF2)
    message = galois.Poly.Int(wf.bits_to_int(bits) << d, field=GF2) if n else galois.Poly.Int(0, field=GF2)
    start = galois.Poly.Int(cfg.init << n, field=GF2)
    remainder = int((message + start) % generator)
    if cfg.reflect:
        remainder = wf.reverse_bits(remainder, d)
    return remainder ^ cfg.xorout


def random_generator(rng, d, near_top=False):
    poly = int(rng.integers(0, 1 << d)) | 1
    if near_top:
        poly |= 1 << (d - 1 - int(rng.integers(0, 3)))
    return poly & ((1 << d) - 1)


def test_crc(rng):
    print("crc: against polynomial division")
    cases = 0
    for d in range(8, 33):
        for near_top in (False, True):
            for reflect in (False, True):
                cfg = wf.CrcConfig(d, random_generator(rng, d, near_top),
                                   int(rng.integers(0, 1 << d)), int(rng.integers(0, 1 << d)),
                                   reflect)
                for length in (256 - d, int(rng.integers(1, 257 - d))):
                    bits = [int(b) for b in rng.integers(0, 2, length)]
                    model = wf.crc_value(bits, cfg)
                    reference = crc_by_division(bits, cfg)
                    check(model == reference,
                          "crc d=%d poly=%X reflect=%d len=%d model %X division %X"
                          % (d, cfg.poly, reflect, length, model, reference))
                    cases += 1
    print("crc: %d cases against division" % cases)

    # named generators with terms just under x^d
    for d, poly in ((8, 0xFF), (16, 0xC001), (24, 0x864CFB), (24, 0xFFFFFF), (32, 0x04C11DB7),
                    (32, 0xF4ACFB13), (32, 0xC0000001)):
        cfg = wf.CrcConfig(d, poly)
        bits = [int(b) for b in rng.integers(0, 2, 256 - d)]
        check(wf.crc_value(bits, cfg) == crc_by_division(bits, cfg),
              "crc named generator d=%d poly=%X" % (d, poly))

    print("crc: against zlib crc32")
    cfg = wf.CrcConfig.crc32()
    for trial in range(50):
        bits = [int(b) for b in rng.integers(0, 2, 224)]
        packed = bytes(wf.bits_to_int(bits[8 * k:8 * k + 8]) for k in range(28))
        check(wf.crc_value(bits, cfg) == zlib.crc32(packed),
              "crc32 trial %d model %X zlib %X" % (trial, wf.crc_value(bits, cfg), zlib.crc32(packed)))
    check(wf.crc_value(wf.int_to_bits(int.from_bytes(b"123456789", "big"), 72), cfg) == 0xCBF43926,
          "crc32 check string")

    # message construction passes its own check and a flipped bit fails it
    cfg = wf.CrcConfig()
    for trial in range(20):
        msg = wf.make_message(rng, cfg)
        check(wf.check_message(msg, cfg)[0], "message passes")
        bad = list(msg)
        bad[int(rng.integers(0, 256))] ^= 1
        check(not wf.check_message(bad, cfg)[0], "message with flipped bit fails")


def test_encoder(rng):
    print("encoder: against convolution")
    bits = [int(b) for b in rng.integers(0, 2, 300)]
    coded = wf.conv_encode(bits)
    taps0 = [(wf.G0 >> (6 - i)) & 1 for i in range(7)]
    taps1 = [(wf.G1 >> (6 - i)) & 1 for i in range(7)]
    ref0 = np.convolve(bits, taps0)[:len(bits)] % 2
    ref1 = np.convolve(bits, taps1)[:len(bits)] % 2
    check(np.array_equal(coded[:, 0], ref0), "encoder c0")
    check(np.array_equal(coded[:, 1], ref1), "encoder c1")

    print("puncturing: kept bit counts")
    for rate, expect in ((wf.RATE_12, 2 * 262), (wf.RATE_23, 393), (wf.RATE_34, 350)):
        kept = int(wf.keep_mask(rate, 262).sum())
        check(kept == expect, "rate %d keeps %d of 262 steps, expected %d" % (rate, kept, expect))


def test_header():
    print("header: all 64 words through the Hadamard decoder")
    for word in range(64):
        h = [(word >> i) & 1 for i in range(6)]
        soft = 1.0 - 2.0 * np.array(wf.header_codeword(h), dtype=float)
        decoded, c, ok = wf.decode_header(soft, 255)
        check(decoded == h and ok and c == 32, "header word %d" % word)
    rate, count, spare = wf.header_fields(wf.header_bits(wf.RATE_34, 8, 1))
    check((rate, count, spare) == (wf.RATE_34, 8, 1), "header fields")


def test_viterbi(rng):
    print("viterbi: noiseless bursts at every rate")
    cfg = wf.CrcConfig()
    for rate in (wf.RATE_12, wf.RATE_23, wf.RATE_34):
        for count in (1, 2, 8):
            msgs = [wf.make_message(rng, cfg) for _ in range(count)]
            burst = wf.Burst(msgs, rate=rate)
            symbols = burst.symbols()
            check(len(symbols) == 96 + int(wf.keep_mask(rate, wf.payload_steps(count)).sum()),
                  "burst length")
            soft = viterbi.depuncture(symbols[96:], wf.keep_mask(rate, wf.payload_steps(count)))
            check(viterbi.decode_burst(soft, count) == msgs,
                  "viterbi rate %d count %d" % (rate, count))


def test_receiver(rng):
    print("receiver: noiseless bursts through the signal model")
    cfg = wf.CrcConfig()
    for symbol_rate, rate, phase in ((1.0e6, wf.RATE_12, 0.3), (2.5e6, wf.RATE_23, 1.6),
                                     (4.0e6, wf.RATE_34, -3.1)):
        msgs = [wf.make_message(rng, cfg) for _ in range(2)]
        burst = wf.Burst(msgs, rate=rate)
        symbols = burst.symbols()
        sps = chm.FS / symbol_rate
        amplitude, _ = chm.levels(sps, None)
        stream = np.zeros(int((len(symbols) + 120) * sps), dtype=complex)
        chm.BurstPlacement(symbols, symbol_rate, 40.4 * sps, 50.0, 0.004, phase, amplitude).add_to(stream)
        i, q = chm.quantize(stream)
        results = rx.ChannelReceiver(symbol_rate).run(i + 1j * q)
        check(len(results) == 1, "receiver finds one burst at %g Msym/s" % (symbol_rate / 1e6))
        if results:
            b = results[0]
            check((b.rate, b.count) == (rate, 2), "receiver header at %g Msym/s" % (symbol_rate / 1e6))
            check(b.messages == msgs and all(b.crc_pass),
                  "receiver messages at %g Msym/s" % (symbol_rate / 1e6))


def main():
    rng = np.random.default_rng(20261220)
    test_crc(rng)
    test_encoder(rng)
    test_header()
    test_viterbi(rng)
    test_receiver(rng)
    if failures:
        print("model self-test FAILED: %d checks" % len(failures))
        return 1
    print("model self-test passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
