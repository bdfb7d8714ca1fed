# LDPC code tables and encoding

import numpy as np

ENTRIES = 256
TE_SHIFT_LSB = 5
TE_LAST = 11
REG_SHIFT_LSB = 8
REG_LAST = 16


class TableError(Exception):
    pass


class NotEncodable(Exception):
    pass


def te_word(col, shift, last):
    return col | (shift << TE_SHIFT_LSB) | (int(last) << TE_LAST)


def reg_word(col, shift, last):
    return col | (shift << REG_SHIFT_LSB) | (int(last) << REG_LAST)


def from_te_word(word):
    return (word & 0x1F, (word >> TE_SHIFT_LSB) & 0x3F, (word >> TE_LAST) & 1)


def from_reg_word(word):
    return (word & 0x1F, (word >> REG_SHIFT_LSB) & 0x3F, (word >> REG_LAST) & 1)


class Code:
    """One profile: Z, nb, mb and its raw table entries (col, shift, last)."""

    def __init__(self, z, nb, mb, entries, name=""):
        self.z = z
        self.nb = nb
        self.mb = mb
        self.entries = [tuple(int(v) for v in e) for e in entries][:ENTRIES]
        self.name = name
        self._layers = None
        self._error = None
        self._check()

    @property
    def n(self):
        return self.nb * self.z

    @property
    def k(self):
        return (self.nb - self.mb) * self.z

    def _check(self):
        layers = []
        current = []
        for col, shift, last in self.entries:
            current.append((col, shift))
            if last:
                layers.append(current)
                current = []
                if len(layers) == self.mb:
                    break
        if len(layers) < self.mb:
            self._error = "fewer than mb last-of-layer flags"
            return
        for number, layer in enumerate(layers):
            cols = [c for c, _ in layer]
            if any(c >= self.nb for c in cols):
                self._error = "layer %d: column not less than nb" % number
                return
            if any(s >= self.z for _, s in layer):
                self._error = "layer %d: shift not less than Z" % number
                return
            if len(set(cols)) != len(cols):
                self._error = "layer %d: duplicate column" % number
                return
        self._layers = [(np.array([c for c, _ in layer]), np.array([s for _, s in layer]))
                        for layer in layers]

    @property
    def table_error(self):
        return self._error

    @property
    def layers(self):
        if self._error:
            raise TableError(self._error)
        return self._layers

    def used_entries(self):
        count = sum(len(cols) for cols, _ in self.layers)
        return self.entries[:count]

    # index arrays v(l, r, j), shape (w_l, Z)
    def layer_index(self):
        rows = np.arange(self.z)
        return [cols[:, None] * self.z + (rows[None, :] + shifts[:, None]) % self.z
                for cols, shifts in self.layers]

    def base_matrix(self):
        base = -np.ones((self.mb, self.nb), dtype=int)
        for row, (cols, shifts) in enumerate(self.layers):
            base[row, cols] = shifts
        return base

    def syndrome(self, bits):
        bits = np.asarray(bits, dtype=np.uint8)
        return np.concatenate([np.bitwise_xor.reduce(bits[..., index], axis=-2)
                               for index in self.layer_index()], axis=-1)

    def check(self, bits):
        return not np.any(self.syndrome(bits))

    def dense_h(self):
        h = np.zeros((self.mb * self.z, self.n), dtype=np.uint8)
        rows = np.arange(self.z)
        for layer, index in enumerate(self.layer_index()):
            for j in range(index.shape[0]):
                h[layer * self.z + rows, index[j]] ^= 1
        return h

    # table text
    def te_words(self):
        return [te_word(*e) for e in self.entries]

    def reg_words(self):
        return [reg_word(*e) for e in self.entries]


def code_from_words(z, nb, mb, words, register=False, name=""):
    decode = from_reg_word if register else from_te_word
    return Code(z, nb, mb, [decode(w) for w in words], name)


def code_from_layers(z, nb, mb, layers, name=""):
    entries = []
    for layer in layers:
        for j, (col, shift) in enumerate(layer):
            entries.append((col, shift, int(j == len(layer) - 1)))
    return Code(z, nb, mb, entries, name)


def write_code_file(path, code, header):
    with open(path, "w") as out:
        out.write("# %s\n" % header)
        out.write("# one layer a line, each block as column:shift, in table order\n")
        out.write("z %d\nnb %d\nmb %d\n" % (code.z, code.nb, code.mb))
        for cols, shifts in code.layers:
            out.write("layer %s\n" % " ".join("%d:%d" % (c, s) for c, s in zip(cols, shifts)))


def read_code_file(path, name=""):
    params = {}
    layers = []
    with open(path) as source:
        for number, line in enumerate(source, 1):
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            if words[0] in ("z", "nb", "mb") and len(words) == 2:
                params[words[0]] = int(words[1])
            elif words[0] == "layer":
                layers.append([tuple(int(v) for v in block.split(":")) for block in words[1:]])
            else:
                raise ValueError("%s:%d: cannot parse %r" % (path, number, line))
    return code_from_layers(params["z"], params["nb"], params["mb"], layers, name)


# GF(2) elimination on bit-packed rows

def _rref(matrix):
    """Reduced row echelon form of a 0/1 matrix; returns packed rows and pivot columns."""
    rows, columns = matrix.shape
    packed = np.packbits(matrix.astype(np.uint8), axis=1)
    pivots = []
    row = 0
    for column in range(columns):
        if row == rows:
            break
        byte, bit = column >> 3, 7 - (column & 7)
        hits = np.nonzero((packed[row:, byte] >> bit) & 1)[0]
        if hits.size == 0:
            continue
        pivot = row + hits[0]
        if pivot != row:
            packed[[row, pivot]] = packed[[pivot, row]]
        mask = (packed[:, byte] >> bit) & 1 == 1
        mask[row] = False
        packed[mask] ^= packed[row]
        pivots.append(column)
        row += 1
    return packed[:row], pivots


class Encoder:
    """Systematic encoder: dual-diagonal back-substitution, else GF(2) elimination."""

    def __init__(self, code, elimination=False):
        self.code = code
        self.method = None
        self._dual = None if elimination else self._find_dual_diagonal()
        if self._dual is not None:
            self.method = "dual-diagonal"
            return
        h = code.dense_h()
        k = code.k
        reduced, pivots = _rref(np.concatenate([h[:, k:], h[:, :k]], axis=1))
        parity_bits = code.n - k
        if len(pivots) == parity_bits and pivots == list(range(parity_bits)):
            dense = np.unpackbits(reduced, axis=1)[:, :code.n]
            self._parity_map = dense[:, parity_bits:]
            self.method = "elimination"

    def _find_dual_diagonal(self):
        code = self.code
        mb, kb = code.mb, code.nb - code.mb
        if mb < 3:
            return None
        base = code.base_matrix()
        first = np.nonzero(base[:, kb] >= 0)[0]
        if len(first) != 3 or first[0] != 0 or first[2] != mb - 1:
            return None
        middle = first[1]
        if base[0, kb] != base[mb - 1, kb]:
            return None
        for i in range(mb - 1):
            column = base[:, kb + 1 + i]
            if list(np.nonzero(column >= 0)[0]) != [i, i + 1] or column[i] or column[i + 1]:
                return None
        return base[0, kb], middle, base[middle, kb]

    def encode(self, info):
        code = self.code
        info = np.asarray(info, dtype=np.uint8)
        if self.method == "dual-diagonal":
            return self._encode_dual(info)
        if self.method == "elimination":
            parity = (self._parity_map.astype(np.int64) @ info.astype(np.int64)) & 1
            return np.concatenate([info, parity.astype(np.uint8)])
        raise NotEncodable("%s: parity part not invertible" % (code.name or "table"))

    def _encode_dual(self, info):
        code = self.code
        z, kb, mb = code.z, code.nb - code.mb, code.mb
        edge, middle, middle_shift = self._dual
        word = np.concatenate([info, np.zeros(code.n - code.k, dtype=np.uint8)])
        rows = np.arange(z)

        # partial syndromes of the information part
        partial = np.zeros((mb, z), dtype=np.uint8)
        for layer, (cols, shifts) in enumerate(code.layers):
            for col, shift in zip(cols, shifts):
                if col < kb:
                    partial[layer] ^= info[col * z + (rows + shift) % z]

        # first parity column from the sum of all rows
        parity = np.zeros((mb, z), dtype=np.uint8)
        parity[0] = np.roll(np.bitwise_xor.reduce(partial, axis=0), middle_shift)

        # back-substitute down the dual diagonal
        parity[1] = partial[0] ^ parity[0][(rows + edge) % z]
        for i in range(1, mb - 1):
            parity[i + 1] = partial[i] ^ parity[i]
            if i == middle:
                parity[i + 1] ^= parity[0][(rows + middle_shift) % z]
        word[code.k:] = parity.reshape(-1)
        return word


class CodewordSource:
    """Random codewords of any legal table, from a basis of the null space."""

    def __init__(self, code):
        self.code = code
        self.encoder = Encoder(code)
        if self.encoder.method is None:
            reduced, pivots = _rref(code.dense_h())
            self._reduced = np.unpackbits(reduced, axis=1)[:, :code.n]
            self._pivots = np.array(pivots, dtype=int)
            self._free = np.setdiff1d(np.arange(code.n), self._pivots)

    @property
    def method(self):
        return self.encoder.method or "null space"

    def random(self, rng):
        code = self.code
        if self.encoder.method is not None:
            return self.encoder.encode(rng.integers(0, 2, code.k, dtype=np.uint8))
        word = np.zeros(code.n, dtype=np.uint8)
        word[self._free] = rng.integers(0, 2, self._free.size, dtype=np.uint8)
        word[self._pivots] = (self._reduced.astype(np.int64) @ word.astype(np.int64)) & 1
        return word
