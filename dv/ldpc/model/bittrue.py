# Bit-true layered offset min-sum decoder

import numpy as np

POST_MAX = 127
MAG_MAX = 31

RES_ITER_LSB = 12
RES_PARITY = 18
RES_TABLE_ERR = 19


class Result:
    def __init__(self, table_error=None, bits=None, iterations=0, parity=0, flips=0, k=0):
        self.table_error = table_error
        self.bits = bits
        self.iterations = iterations
        self.parity = parity
        self.flips = flips
        self.k = k

    @property
    def info(self):
        return None if self.bits is None else self.bits[:self.k]

    @property
    def res_status(self):
        """Core result word; a table error leaves the other fields 0."""
        if self.table_error:
            return 1 << RES_TABLE_ERR
        return self.flips | (self.iterations << RES_ITER_LSB) | (self.parity << RES_PARITY)


def decode(code, llr, iterations, early_stop, offset):
    """Decode one codeword of 8-bit LLRs as the decoding arithmetic specifies."""
    if code.table_error:
        return Result(table_error=code.table_error)
    llr = np.asarray(llr, dtype=np.int64)
    posterior = np.clip(llr, -POST_MAX, POST_MAX)
    indices = code.layer_index()
    messages = [np.zeros(index.shape, dtype=np.int64) for index in indices]

    done = 0
    for iteration in range(1, iterations + 1):
        settled = True
        for index, old in zip(indices, messages):
            # differences and their magnitudes
            before = posterior[index]
            difference = before - old
            magnitude = np.minimum(np.abs(difference), MAG_MAX)
            negative = difference < 0

            # two minima, first index of the least, sign product
            first = np.argmin(magnitude, axis=0)
            columns = np.arange(magnitude.shape[1])
            least = magnitude[first, columns]
            others = magnitude.copy()
            others[first, columns] = MAG_MAX
            second = others.min(axis=0)
            product = np.bitwise_xor.reduce(negative, axis=0)

            # new messages and posteriors
            chosen = np.where(np.arange(magnitude.shape[0])[:, None] == first[None, :],
                              second[None, :], least[None, :])
            chosen = np.maximum(chosen - offset, 0)
            new = np.where(negative ^ product[None, :], -chosen, chosen)
            after = np.clip(difference + new, -POST_MAX, POST_MAX)
            old[...] = new
            posterior[index] = after

            # early termination evidence
            hard = after < 0
            if np.any(np.bitwise_xor.reduce(hard, axis=0)) or np.any(hard != (before < 0)):
                settled = False
        done = iteration
        if early_stop and settled:
            break

    bits = (posterior < 0).astype(np.uint8)
    flips = int(np.count_nonzero(bits != (llr < 0)))
    parity = int(code.check(bits))
    return Result(bits=bits, iterations=done, parity=parity, flips=flips, k=code.k)
