# Floating-point layered sum-product decoder

import numpy as np

CLIP = 19.0


def decode(code, llr, iterations, early_stop=True):
    """Decode a batch of real LLRs (frames x n) in table layer order.

    Returns hard decisions, iterations run and whether each frame satisfies every check.
    """
    llr = np.atleast_2d(np.asarray(llr, dtype=float))
    frames = llr.shape[0]
    posterior = llr.copy()
    indices = code.layer_index()
    messages = [np.zeros((frames,) + index.shape) for index in indices]
    active = np.ones(frames, dtype=bool)
    used = np.zeros(frames, dtype=int)

    for iteration in range(1, iterations + 1):
        rows = np.nonzero(active)[0]
        for index, old in zip(indices, messages):
            difference = posterior[rows][:, index] - old[rows]
            half = np.tanh(np.clip(difference, -CLIP, CLIP) / 2)
            half = np.where(np.abs(half) < 1e-12, np.copysign(1e-12, half), half)
            product = np.prod(half, axis=1, keepdims=True)
            extrinsic = np.clip(product / half, -1 + 1e-12, 1 - 1e-12)
            new = 2 * np.arctanh(extrinsic)
            old[rows] = new
            posterior[rows[:, None, None], index[None]] = difference + new
        used[rows] = iteration
        if early_stop:
            good = ~np.any(code.syndrome((posterior < 0).astype(np.uint8)), axis=1)
            active &= ~good
            if not active.any():
                break

    bits = (posterior < 0).astype(np.uint8)
    parity = ~np.any(code.syndrome(bits), axis=1)
    return bits, used, parity
