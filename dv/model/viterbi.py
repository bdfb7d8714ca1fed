# K=7 Viterbi decoder with chunking

import numpy as np

from waveform import G0, G1, MSG_BITS, TAIL, parity

STATES = 64
OVERLAP = 64
NEG = -1.0e30

_next = np.arange(STATES)
_pred0 = (_next & 31) << 1
_pred1 = _pred0 | 1
_input = _next >> 5


def _outputs(pred):
    c0 = np.array([parity(((b << 6) | p) & G0) for p, b in zip(pred, _input)])
    c1 = np.array([parity(((b << 6) | p) & G1) for p, b in zip(pred, _input)])
    return 1.0 - 2.0 * c0, 1.0 - 2.0 * c1


_sign00, _sign01 = _outputs(_pred0)
_sign10, _sign11 = _outputs(_pred1)


def start_metrics():
    pm = np.full(STATES, NEG)
    pm[0] = 0.0
    return pm


def run_chunk(soft, metrics, save_at=None, final=False):
    """Run ACS over soft (n, 2) from metrics.

    Returns (bits, saved metrics). A final chunk traces back from state 0
    and keeps every bit but the tail. Otherwise the traceback starts from the
    best state at the end and keeps save_at bits.
    """
    n = len(soft)
    decisions = np.zeros((n, STATES), dtype=np.uint8)
    pm = metrics.copy()
    saved = None

    # add, compare, select
    for i in range(n):
        s0, s1 = soft[i]
        m0 = pm[_pred0] + s0 * _sign00 + s1 * _sign01
        m1 = pm[_pred1] + s0 * _sign10 + s1 * _sign11
        choose1 = m1 > m0
        pm = np.where(choose1, m1, m0)
        decisions[i] = choose1
        if save_at is not None and i + 1 == save_at:
            saved = pm.copy()

    # trace back
    state = 0 if final else int(np.argmax(pm))
    bits = np.zeros(n, dtype=np.uint8)
    for i in range(n - 1, -1, -1):
        bits[i] = state >> 5
        state = ((state & 31) << 1) | int(decisions[i, state])
    keep = n - TAIL if final else save_at
    return bits[:keep], saved


def decode_burst(soft, count, overlap=OVERLAP):
    """Decode a burst's depunctured soft values (256*count + 6, 2) in chunks."""
    assert len(soft) == MSG_BITS * count + TAIL
    pm = start_metrics()
    messages = []
    for m in range(count):
        start = m * MSG_BITS
        if m == count - 1:
            bits, _ = run_chunk(soft[start:], pm, final=True)
        else:
            bits, pm = run_chunk(soft[start:start + MSG_BITS + overlap], pm,
                                 save_at=MSG_BITS)
        messages.append([int(b) for b in bits])
    return messages


def depuncture(values, keep):
    """Place received soft values at kept positions; erasures are 0."""
    soft = np.zeros(keep.shape, dtype=float)
    soft[keep] = values
    return soft
