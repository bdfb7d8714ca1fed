# Signal and channelizer model

import math

import numpy as np

FS = 11.25e6
ROLLOFF = 0.35
PULSE_SPAN = 10
FULL_SCALE = 2047
BURST_RMS = 512.0
LANE_CH = 32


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


class BurstPlacement:
    """One burst in a channel's sample stream."""

    def __init__(self, symbols, symbol_rate, start, ppm=0.0, freq=0.0, phase=0.0, amplitude=1.0):
        self.symbols = np.asarray(symbols, dtype=float)
        self.symbol_rate = symbol_rate
        self.start = start
        self.ppm = ppm
        self.freq = freq
        self.phase = phase
        self.amplitude = amplitude

    @property
    def sps(self):
        """Input samples per transmitted symbol, with the clock offset."""
        return FS / (self.symbol_rate * (1.0 + 1e-6 * self.ppm))

    def centre(self, k):
        """Sample time of symbol k's centre."""
        return self.start + k * self.sps

    def last_centre(self):
        return self.centre(len(self.symbols) - 1)

    def add_to(self, stream):
        sps = self.sps
        n_first = max(0, int(math.floor(self.start - PULSE_SPAN * sps)))
        n_last = min(len(stream) - 1, int(math.ceil(self.last_centre() + PULSE_SPAN * sps)))
        if n_last < n_first:
            return
        n = np.arange(n_first, n_last + 1, dtype=float)
        pos = (n - self.start) / sps
        k0 = np.floor(pos).astype(int)
        signal = np.zeros(len(n))
        for m in range(-PULSE_SPAN, PULSE_SPAN + 1):
            k = k0 + m
            valid = (k >= 0) & (k < len(self.symbols))
            signal[valid] += self.symbols[k[valid]] * rrc_pulse(pos[valid] - k[valid])

        # carrier at freq cycles per nominal symbol, phase at the first symbol
        cycles_per_sample = self.freq * self.symbol_rate / FS
        carrier = np.exp(1j * (2 * np.pi * cycles_per_sample * (n - self.start) + self.phase))
        stream[n_first:n_last + 1] += self.amplitude * signal * carrier


def levels(sps, esn0_db):
    """Signal amplitude and complex noise variance per sample.

    During a burst the input has BURST_RMS per rail, signal plus noise.
    Es/N0 is the symbol energy over N0, which equals the ratio of signal
    power to noise power at the ideal matched filter output per symbol.
    """
    if esn0_db is None:
        return math.sqrt(2.0) * BURST_RMS, 0.0
    esn0 = 10.0 ** (esn0_db / 10.0)
    signal_power = 2.0 * BURST_RMS ** 2 / (1.0 + sps / esn0)
    return math.sqrt(signal_power), signal_power * sps / esn0


def add_noise(stream, rng, variance):
    if variance > 0:
        sigma = math.sqrt(variance / 2.0)
        stream += sigma * (rng.standard_normal(len(stream)) + 1j * rng.standard_normal(len(stream)))


def add_noise_spans(stream, rng, variance, spans):
    """Add noise only within the sample spans (first, last), so that the input is exactly zero
    elsewhere."""
    if variance <= 0:
        return
    sigma = math.sqrt(variance / 2.0)
    for first, last in spans:
        first = max(0, int(math.floor(first)))
        last = min(len(stream), int(math.ceil(last)) + 1)
        if last > first:
            count = last - first
            stream[first:last] += sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))


def quantize(stream):
    i = np.clip(np.round(stream.real), -FULL_SCALE - 1, FULL_SCALE).astype(int)
    q = np.clip(np.round(stream.imag), -FULL_SCALE - 1, FULL_SCALE).astype(int)
    return i, q


def lane_schedule(lane, streams, order="round_robin", rng=None):
    """Interleave channel streams onto one lane.

    streams maps channel to (I, Q) arrays. Returns the lane lines and, per
    channel, the line number of each of its samples.
    round_robin: 32 slots a period, '-' where a channel has no sample.
    compact: only channels with a sample, in channel order.
    shuffled: compact, in a random order each period.
    """
    channels = sorted(c for c in streams if c // LANE_CH == lane)
    periods = max([len(streams[c][0]) for c in channels], default=0)
    lines = []
    index = {c: np.zeros(len(streams[c][0]), dtype=np.int64) for c in channels}
    for n in range(periods):
        if order == "round_robin":
            slots = [lane * LANE_CH + s for s in range(LANE_CH)]
        else:
            slots = [c for c in channels if n < len(streams[c][0])]
            if order == "shuffled":
                slots = [slots[i] for i in rng.permutation(len(slots))]
            elif order != "compact":
                raise ValueError("unknown lane order %s" % order)
        for c in slots:
            if c in index and n < len(streams[c][0]):
                index[c][n] = len(lines)
                lines.append("%d %d %d" % (c, streams[c][0][n], streams[c][1][n]))
            else:
                lines.append("-")
    return lines, index
