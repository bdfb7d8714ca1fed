#!/usr/bin/env python3
# LDPC model self-test

import filecmp
import math
import os
import subprocess
import sys
import tempfile
import time

import numpy as np
import scipy.sparse as sparse
from ldpc import BpDecoder

import bittrue
import floatdec
import ldpccode
import packets
from ldpcgen import dual_diagonal_layers, random_layers

failures = []


def expect(condition, text):
    if not condition:
        failures.append(text)
        print("  mismatch: %s" % text)


def plain_h(code):
    """Parity-check matrix built entry by entry, apart from the model's index arrays."""
    rows, cols = [], []
    layer = 0
    for col, shift, last in code.used_entries():
        for r in range(code.z):
            rows.append(layer * code.z + r)
            cols.append(col * code.z + (r + shift) % code.z)
        layer += last
    return sparse.csr_matrix((np.ones(len(rows), dtype=np.int64), (rows, cols)),
                             shape=(code.mb * code.z, code.n))


def satisfies(h, word):
    return not np.any((h @ np.asarray(word, dtype=np.int64)) % 2)


def small_code(rng, dual):
    z = int(rng.choice([8, 9, 13, 16]))
    nb = int(rng.integers(6, 13))
    mb = int(rng.integers(3, nb // 2 + 1))
    if dual:
        layers = dual_diagonal_layers({"z": z, "nb": nb, "mb": mb, "info_weight": 2}, rng)
        return ldpccode.code_from_layers(z, nb, mb, layers)
    weights = [int(rng.integers(1, nb + 1)) for _ in range(mb)]
    layers = random_layers({"z": z, "nb": nb, "weights": weights}, rng)
    return ldpccode.code_from_layers(z, nb, mb, layers)


# plain-loop references, written from the decoding arithmetic

def plain_layers(code):
    layers = []
    current = []
    for col, shift, last in code.used_entries():
        current.append((col, shift))
        if last:
            layers.append(current)
            current = []
    return layers


def slow_bit_true(code, llr, iterations, early_stop, offset):
    z = code.z
    layers = plain_layers(code)
    post = [max(-127, min(127, int(v))) for v in llr]
    message = {}
    done = 0
    for iteration in range(1, iterations + 1):
        settled = True
        for l, layer in enumerate(layers):
            for r in range(z):
                bits = [c * z + (r + s) % z for c, s in layer]
                q = [post[v] - message.get((l, r, j), 0) for j, v in enumerate(bits)]
                a = [min(abs(x), 31) for x in q]
                m1 = min(a)
                i1 = a.index(m1)
                m2 = min([a[j] for j in range(len(a)) if j != i1], default=31)
                sign = 0
                for x in q:
                    sign ^= x < 0
                ones = 0
                for j, v in enumerate(bits):
                    magnitude = max((m2 if j == i1 else m1) - offset, 0)
                    new = -magnitude if sign ^ (q[j] < 0) else magnitude
                    message[(l, r, j)] = new
                    value = max(-127, min(127, q[j] + new))
                    if (value < 0) != (post[v] < 0):
                        settled = False
                    ones += value < 0
                    post[v] = value
                if ones % 2:
                    settled = False
        done = iteration
        if early_stop and settled:
            break
    decided = [int(p < 0) for p in post]
    flips = sum(int(d != (int(v) < 0)) for d, v in zip(decided, llr))
    return decided, done, flips


def slow_float(code, llr, iterations):
    z = code.z
    layers = plain_layers(code)
    h = plain_h(code)
    post = [float(v) for v in llr]
    message = {}
    for iteration in range(1, iterations + 1):
        for l, layer in enumerate(layers):
            for r in range(z):
                bits = [c * z + (r + s) % z for c, s in layer]
                q = [post[v] - message.get((l, r, j), 0.0) for j, v in enumerate(bits)]
                t = [math.tanh(max(-floatdec.CLIP, min(floatdec.CLIP, x)) / 2) for x in q]
                for j, v in enumerate(bits):
                    product = 1.0
                    for i, value in enumerate(t):
                        if i != j:
                            product *= value
                    product = max(-1 + 1e-12, min(1 - 1e-12, product))
                    message[(l, r, j)] = 2 * math.atanh(product)
                    post[v] = q[j] + message[(l, r, j)]
        decided = [int(p < 0) for p in post]
        if satisfies(h, decided):
            return decided, iteration
    return decided, iterations


# sections

def test_committed_codes():
    print("committed reference codes")
    with tempfile.TemporaryDirectory() as folder:
        header = os.path.join(folder, "rb_ldpc_codes.h")
        run = subprocess.run([sys.executable, os.path.join(packets.ROOT, "scripts",
                                                           "gen_ldpc_codes.py"),
                              "--codes", folder, "--header", header, "--words", "4"],
                             capture_output=True, text=True)
        expect(run.returncode == 0, "reference code generator failed:\n" + run.stdout)
        pairs = [(header, os.path.join(packets.ROOT, "sw", "rb_ldpc_codes.h"))]
        pairs += [(os.path.join(folder, name + ".txt"), os.path.join(packets.CODE_FOLDER,
                                                                    name + ".txt"))
                  for name in packets.REFERENCE]
        for fresh, committed in pairs:
            expect(os.path.exists(fresh) and filecmp.cmp(fresh, committed, shallow=False),
                   "%s differs from its generator's output" % os.path.basename(committed))
    print("  code files and header match the generator")


def test_encoder(rng):
    print("encoder")
    for name in packets.REFERENCE:
        code = packets.reference_code(name)
        h = plain_h(code)
        encoder = ldpccode.Encoder(code)
        general = ldpccode.Encoder(code, elimination=True)
        expect(encoder.method == "dual-diagonal", "%s not encoded by back-substitution" % name)
        for _ in range(10):
            info = rng.integers(0, 2, code.k, dtype=np.uint8)
            word = encoder.encode(info)
            expect(satisfies(h, word), "%s: H c != 0" % name)
            expect(np.array_equal(word[:code.k], info), "%s: not systematic" % name)
            expect(np.array_equal(word, general.encode(info)),
                   "%s: back-substitution and elimination differ" % name)
        print("  %s: 10 words, H c = 0, elimination agrees" % name)
    count = 0
    for trial in range(12):
        code = small_code(rng, dual=trial % 2 == 0)
        h = plain_h(code)
        source = ldpccode.CodewordSource(code)
        for _ in range(4):
            word = source.random(rng)
            expect(satisfies(h, word), "random table (%s): H c != 0" % source.method)
            count += 1
    print("  12 random tables, %d codewords satisfy H c = 0" % count)


def test_table_errors():
    print("table errors")
    good = [(0, 1, 0), (2, 3, 1), (1, 0, 0), (3, 5, 1)]
    cases = [
        ("legal", good, None),
        ("legal with junk after layer mb", good + [(31, 63, 0), (0, 0, 0)], None),
        ("column not less than nb", [(0, 1, 0), (4, 3, 1)] + good[2:], "column"),
        ("shift not less than Z", [(0, 8, 0), (2, 3, 1)] + good[2:], "shift"),
        ("duplicate column", good[:2] + [(1, 0, 0), (1, 5, 1)], "duplicate"),
        ("too few last flags", good[:3], "fewer"),
        ("last flag past entry 255", [(0, 0, 1)] + [(1, 0, 0)] * 255 + [(2, 0, 1)], "fewer"),
    ]
    for text, entries, error in cases:
        code = ldpccode.Code(8, 4, 2, entries)
        result = bittrue.decode(code, np.zeros(32, dtype=int), 3, True, 1)
        if error is None:
            expect(code.table_error is None and not result.table_error, text)
        else:
            expect(code.table_error is not None and error in code.table_error, text)
            expect(result.res_status == 1 << bittrue.RES_TABLE_ERR, text + ": res_status")
    print("  %d tables checked" % len(cases))


def test_bit_true_loops(rng):
    print("bit-true decoder against plain loops")
    for trial in range(24):
        code = small_code(rng, dual=trial % 3 == 0)
        if trial % 2:
            word = ldpccode.CodewordSource(code).random(rng)
            llr = packets.noisy_llrs(word, code.k / code.n, float(rng.uniform(0, 6)), rng)
        else:
            llr = rng.integers(-128, 128, code.n)
        iterations = int(rng.integers(1, 9))
        early_stop = bool(rng.integers(0, 2))
        offset = int(rng.integers(0, 4))
        result = bittrue.decode(code, llr, iterations, early_stop, offset)
        bits, done, flips = slow_bit_true(code, llr, iterations, early_stop, offset)
        expect(list(result.bits) == bits, "trial %d: bits" % trial)
        expect(result.iterations == done, "trial %d: iterations" % trial)
        expect(result.flips == flips, "trial %d: flips" % trial)
        expect(result.parity == int(satisfies(plain_h(code), bits)), "trial %d: parity" % trial)
    print("  24 codewords on random tables")


def test_bit_true_reference(rng):
    print("bit-true decoder on reference codes")
    for name in packets.REFERENCE:
        code = packets.reference_code(name)
        h = plain_h(code)
        encoder = ldpccode.Encoder(code)
        word = encoder.encode(rng.integers(0, 2, code.k, dtype=np.uint8))
        noiseless = np.where(word == 1, -64, 64)
        result = bittrue.decode(code, noiseless, 10, True, 1)
        expect(np.array_equal(result.bits, word) and result.parity == 1
               and result.iterations == 1 and result.flips == 0, "%s noiseless" % name)

        # light noise with and without early termination
        for early_stop in (True, False):
            llr = packets.noisy_llrs(word, code.k / code.n, 5.0, rng)
            result = bittrue.decode(code, llr, 10, early_stop, 1)
            expect(np.array_equal(result.bits, word) and result.parity == 1,
                   "%s light noise, ET %d: not decoded" % (name, early_stop))
            expect(result.iterations < 10 if early_stop else result.iterations == 10,
                   "%s light noise, ET %d: %d iterations" % (name, early_stop,
                                                            result.iterations))
            expect(result.flips == np.count_nonzero(word != (llr < 0)),
                   "%s light noise: flips" % name)
            expect(satisfies(h, result.bits), "%s: parity flag" % name)
        print("  %s: noiseless after 1 iteration, light noise decoded, %d flips"
              % (name, result.flips))


def test_float_loops(rng):
    print("floating-point decoder against plain loops")
    for trial in range(6):
        code = small_code(rng, dual=True)
        word = ldpccode.CodewordSource(code).random(rng)
        received, variance = packets.awgn(word, code.k / code.n, 2.0, rng)
        llr = 2 * received / variance
        bits, used, parity = floatdec.decode(code, llr, 8)
        slow, done = slow_float(code, llr, 8)
        expect(list(bits[0]) == slow and used[0] == done, "trial %d" % trial)
    print("  6 frames on random dual-diagonal tables")


def test_float_bp(rng):
    print("floating-point layered decoder against flooding BP (ldpc package)")
    frames = 100
    for name, ebn0 in (("r12_n2048", 1.4), ("r34_n2048", 2.6)):
        code = packets.reference_code(name)
        h = plain_h(code)
        encoder = ldpccode.Encoder(code)
        words = np.array([encoder.encode(rng.integers(0, 2, code.k, dtype=np.uint8))
                          for _ in range(frames)])
        received, variance = packets.awgn(words, code.k / code.n, ebn0, rng)
        llr = 2 * received / variance
        bits, _, parity = floatdec.decode(code, llr, 50)
        both = differ = flood_ok = 0
        for f in range(frames):
            decoder = BpDecoder(h, error_channel=list(1 / (1 + np.exp(np.abs(llr[f])))),
                                max_iter=50, bp_method="product_sum",
                                input_vector_type="received_vector")
            flood = decoder.decode((llr[f] < 0).astype(np.uint8))
            flood_ok += bool(decoder.converge)
            if decoder.converge and parity[f]:
                both += 1
                expect(np.array_equal(flood, bits[f]), "%s frame %d: words differ" % (name, f))
            elif bool(decoder.converge) != bool(parity[f]):
                differ += 1
        print("  %s at %.1f dB: layered %d, flooding %d, both %d, one only %d of %d frames"
              % (name, ebn0, int(parity.sum()), flood_ok, both, differ, frames))
        expect(both >= frames // 2, "%s: fewer than half the frames decoded by both" % name)
        expect(differ <= frames // 10, "%s: %d frames converge in one decoder only"
               % (name, differ))


def main():
    start = time.time()
    rng = np.random.default_rng(7)
    test_committed_codes()
    test_encoder(rng)
    test_table_errors()
    test_bit_true_loops(rng)
    test_bit_true_reference(rng)
    test_float_loops(rng)
    test_float_bp(rng)
    print("%d mismatches in %.0f s" % (len(failures), time.time() - start))
    if failures:
        print("FAIL ldpc_model")
        return 1
    print("PASS ldpc_model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
