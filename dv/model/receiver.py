# Floating-point burst receiver

import math

import numpy as np
from scipy import signal as sps_signal

import channel as chm
import viterbi
import waveform as wf

MF_TAPS = 33
MF_DELAY = 16
SEG = 16
TWO_PI = 2.0 * math.pi
SNR_PAYLOAD = 96
SNR_LOW_DB = -10.0
SNR_HIGH_DB = 20.0


def mf_taps():
    """33-tap RRC at two samples per symbol, unity gain for a symbol."""
    p = chm.rrc_pulse((np.arange(MF_TAPS) - MF_DELAY) / 2.0)
    return p / np.sum(p * p)


def antialias_taps(symbol_rate, fs=chm.FS):
    """Low-pass ahead of the interpolator, selected by symbol rate.

    The passband holds the signal (0.675 Rs) and the stopband starts where
    noise would fold onto it at two samples per symbol (1.325 Rs).
    """
    stop = min(1.325 * symbol_rate, 0.5 * fs)
    width = (stop - 0.675 * symbol_rate) / (0.5 * fs)
    taps, beta = sps_signal.kaiserord(40.0, width)
    taps |= 1
    return sps_signal.firwin(taps, (0.675 * symbol_rate + stop) / fs, window=("kaiser", beta))


def segments_above_floor(window, floor):
    """Detection floor: the power of every 16-symbol segment of the window, with each rail
    quantized to five bits as the detector does, must be above the floor."""
    qr = np.clip(np.floor((window.real + 64.0) / 128.0), -16, 15)
    qi = np.clip(np.floor((window.imag + 64.0) / 128.0), -16, 15)
    power = (qr * qr + qi * qi).reshape(4, SEG).sum(axis=1)
    return bool(np.all(power > floor))


def snr_estimate(values):
    """M2M4 estimate in dB over a set of symbols, limited as the record field is."""
    k = len(values)
    power = np.abs(values) ** 2
    m2 = float(np.sum(power))
    m4 = float(np.sum(power * power))
    s = math.sqrt(max(2.0 * m2 * m2 - k * m4, 0.0))
    noise = m2 - s
    if s == 0.0:
        return SNR_LOW_DB
    if noise <= 0.0:
        return SNR_HIGH_DB
    return min(max(10.0 * math.log10(s / noise), SNR_LOW_DB), SNR_HIGH_DB)


def cluster_peaks(log, spacing=8):
    """Largest metric of each cluster of metric values."""
    peaks = []
    last = None
    for j, r in log:
        if last is not None and j - last <= spacing:
            peaks[-1] = max(peaks[-1], r)
        else:
            peaks.append(r)
        last = j
    return np.array(peaks)


def boxcar_taps(symbol_rate, fs=chm.FS):
    """Two cascaded moving averages of about half a symbol, as a cheap alternative."""
    length = max(1, int(round(fs / (2.0 * symbol_rate))))
    box = np.ones(length) / length
    taps = np.convolve(box, box)
    if len(taps) % 2 == 0:
        taps = np.convolve(taps, [0.5, 0.5])
    return taps


def lowpass_taps(symbol_rate, kind):
    """Taps of the low-pass ahead of the AGC: 0 none, 1 FIR, 2 moving averages."""
    if kind == 1:
        return antialias_taps(symbol_rate)
    if kind == 2:
        return boxcar_taps(symbol_rate)
    return None


class RxParams:
    """Receiver settings in the units of the receiver parameter registers."""

    def __init__(self, **kw):
        self.det_thr = 0x3800
        self.det_floor = 0x20
        self.hdr_q = 0x60
        self.tim_kp = 10
        self.tim_ki = 19
        self.tim_clamp = 13
        self.car_kp = 1
        self.car_ki = 8
        self.car_clamp = 0x0800
        self.agc_target = 512
        self.agc_shift = 12
        self.agc_hold = 0
        self.lock_thr = 0x2000
        self.lock_shift = 6
        self.antialias = 1
        self.seed_latency = 4
        self.uw = wf.UW_RESET
        self.punct23 = wf.PUNCT23_RESET
        self.punct34 = wf.PUNCT34_RESET
        self.crc = wf.CrcConfig()
        for key, value in kw.items():
            if not hasattr(self, key):
                raise AttributeError("no receiver parameter %s" % key)
            setattr(self, key, value)

    @property
    def det_ratio(self):
        return self.det_thr / 4096.0

    def registers(self):
        return {
            "DET_THR": self.det_thr & 0xFFFF,
            "DET_FLOOR": self.det_floor & 0xFFFF,
            "HDR_THR": self.hdr_q & 0xFF,
            "TIM_LOOP": (self.tim_kp & 31) | ((self.tim_ki & 31) << 8) | ((self.tim_clamp & 31) << 16),
            "CAR_LOOP": (self.car_kp & 31) | ((self.car_ki & 31) << 8) | ((self.car_clamp & 0xFFFF) << 16),
            "AGC": ((self.agc_target & 0xFFFF) | ((self.agc_shift & 31) << 16)
                    | ((self.agc_hold & 0xFF) << 24)),
            "LOCK_THR": self.lock_thr & 0xFFFF,
        }


class BurstResult:
    def __init__(self):
        self.uw_index = None
        self.uw_time = None
        self.metric = 0.0
        self.freq = 0.0
        self.phase = 0.0
        self.fraction = 0.0
        self.header = None
        self.header_ok = False
        self.rate = None
        self.count = None
        self.spare = None
        self.snr_db = None
        self.lock = None
        self.lock_ratio = None
        self.lock_lost = False
        self.lock_min = 1.0
        self.messages = []
        self.crc_pass = []
        self.check = []


class ChannelReceiver:
    """One channel's receive chain over a whole sample stream."""

    def __init__(self, symbol_rate, params=None, agc_gain=1.0):
        self.p = params or RxParams()
        self.symbol_rate = symbol_rate
        self.step_nom = int(round(2.0 * symbol_rate / chm.FS * 2 ** 32))
        self.agc_gain = agc_gain
        self.mf = mf_taps()
        self.uw = wf.uw_symbols(self.p.uw).reshape(4, SEG)
        self.metrics = []

    # front end ---------------------------------------------------------

    def front_end(self, x):
        taps = lowpass_taps(self.symbol_rate, self.p.antialias)
        held = (np.abs(x.real) <= self.p.agc_hold) & (np.abs(x.imag) <= self.p.agc_hold)
        if taps is not None:
            x = np.convolve(x, taps)[len(taps) // 2:len(taps) // 2 + len(x)]
        return self.agc(x, held)

    def agc(self, x, held):
        """held: the input samples within the hold level, which leave the gain unchanged."""
        target = 2.0 * self.p.agc_target ** 2
        mu = 2.0 ** -self.p.agc_shift
        g = self.agc_gain
        out = np.empty_like(x)
        power = (x.real * x.real + x.imag * x.imag).tolist()
        gains = np.empty(len(x))
        for n, pw in enumerate(power):
            gains[n] = g
            if held[n]:
                continue
            g *= 1.0 + mu * (1.0 - g * g * pw / target)
            g = min(max(g, 1.0 / 16), 64.0)
        self.agc_gain = g
        out = x * gains
        return out

    # main loop ---------------------------------------------------------

    def run(self, samples, detect_only=False, trace=False):
        """Process a stream of complex input samples; returns burst results."""
        x = self.front_end(np.asarray(samples, dtype=complex))
        xr = x.real.tolist()
        xi = x.imag.tolist()
        n_samples = len(x)
        p = self.p
        mf = self.mf.tolist()
        uw = self.uw

        step_nom = float(self.step_nom)
        integ = 0.0
        clamp = 2.0 ** -p.tim_clamp
        gain_p = 2.0 ** -(p.tim_kp + 16)
        gain_i = 2.0 ** -(p.tim_ki + 16)
        step = step_nom
        period_nom = 2.0 ** 32 / step_nom
        t = 2.0
        parity = 0
        next_parity = 0
        moved_from = None
        last_on_time = None

        zr = [0.0] * MF_TAPS
        zi = [0.0] * MF_TAPS
        y = []
        times = []
        results = []

        armed = True
        gate_until = -1
        crossing = None
        pending = None
        seed_at = None
        ratio = p.det_ratio
        i = 0
        history = []
        metric_log = []

        while True:
            # interpolant i at input time t
            n = int(t)
            if n + 2 >= n_samples:
                break
            mu = t - n
            if n >= 1:
                c0 = -mu * (mu - 1) * (mu - 2) / 6.0
                c1 = (mu + 1) * (mu - 1) * (mu - 2) / 2.0
                c2 = -(mu + 1) * mu * (mu - 2) / 2.0
                c3 = (mu + 1) * mu * (mu - 1) / 6.0
                re = c0 * xr[n - 1] + c1 * xr[n] + c2 * xr[n + 1] + c3 * xr[n + 2]
                im = c0 * xi[n - 1] + c1 * xi[n] + c2 * xi[n + 1] + c3 * xi[n + 2]
            else:
                re = im = 0.0
            zr.pop(0)
            zi.pop(0)
            zr.append(re)
            zi.append(im)
            times.append(t)

            # matched filter output for interpolant j = i - 16
            j = i - MF_DELAY
            if j >= 0:
                yr = 0.0
                yi = 0.0
                for m in range(MF_TAPS):
                    yr += mf[m] * zr[m]
                    yi += mf[m] * zi[m]
                y.append(complex(yr, yi))

                # relabel on-time outputs from the first moved centre
                if j == moved_from:
                    parity = next_parity

                # Gardner on on-time outputs
                if j >= 2 and (j & 1) == parity:
                    # Skip the update that straddles a seed's move and restart the integrator,
                    # because the pull-in on the unique word can leave it near its clamp.
                    if moved_from is not None and last_on_time is not None \
                            and last_on_time < moved_from <= j:
                        integ = 0.0
                        step = step_nom
                    else:
                        a = y[j]
                        b = y[j - 2]
                        mid = y[j - 1]
                        e = (a.real - b.real) * mid.real + (a.imag - b.imag) * mid.imag
                        integ = min(max(integ + e * gain_i, -clamp), clamp)
                        step = step_nom * (1.0 + integ + e * gain_p)
                        if trace:
                            history.append((j, e, integ, step))
                    last_on_time = j

                # detector
                if armed and j >= gate_until and j >= 2 * 63:
                    window = np.array(y[j - 126:j + 1:2])
                    segs = (window.reshape(4, SEG) * uw).sum(axis=1)
                    d = np.sum(segs[1:] * np.conj(segs[:-1]))
                    energy = float(np.sum(window.real ** 2 + window.imag ** 2))
                    r = abs(d) / energy if energy > 0 else 0.0
                    if r > 1.0:
                        metric_log.append((j, r))
                    floor_ok = segments_above_floor(window, p.det_floor)
                    if crossing is None and floor_ok and abs(d) > ratio * energy:
                        crossing = j
                        pending = (r, j, d, segs, window)
                    elif crossing is not None and floor_ok and abs(d) > abs(pending[2]):
                        pending = (r, j, d, segs, window)
                    if crossing is not None and j >= crossing + 4:
                        burst = self.declare(pending, y, times)
                        results.append(burst)
                        crossing = None
                        armed = False
                        seed_at = j + 2 * p.seed_latency
                        self.metrics.append(pending[0])

                # apply the seeds and process the burst
                # Add back the loop's pull-in since the window's centre, which the detector's
                # fraction does not see, limited to a quarter symbol.
                if seed_at is not None and j >= seed_at:
                    burst = results[-1]
                    centre = burst.uw_index - 63
                    pull = (i - centre) * period_nom - (times[i] - times[centre])
                    pull = min(max(pull, -0.5 * period_nom), 0.5 * period_nom)
                    t += burst.fraction * 2.0 * period_nom + pull
                    burst.pull = pull / (2.0 * period_nom)
                    next_parity = burst.uw_index & 1
                    moved_from = i + 1
                    seed_at = None
                    burst.seeded_at = j

                if not armed and results and results[-1].header is None:
                    burst = results[-1]
                    last_hdr = burst.uw_index + 2 * (wf.HDR_LEN)
                    if j >= last_hdr:
                        self.header(burst, y)
                        if not burst.header_ok:
                            armed = True
                            gate_until = j + 1
                        else:
                            burst.symbols = self.payload_symbols(burst)
                            burst.end_index = burst.uw_index + 2 * (wf.HDR_LEN + burst.symbols)
                if not armed and results and results[-1].header_ok and j >= results[-1].end_index:
                    if not detect_only:
                        self.payload(results[-1], y)
                    armed = True
                    gate_until = j + 1

            i += 1
            t += 2.0 ** 32 / step

        # finish a burst cut off by the end of the stream
        self.y = y
        self.times = times
        self.history = history
        self.noise_peaks = cluster_peaks(metric_log)
        return results

    # detector seeds ------------------------------------------------------

    def declare(self, pending, y, times):
        r, j, d, segs, window = pending
        burst = BurstResult()
        burst.uw_index = j
        burst.metric = r
        burst.uw_time = times[j]

        # fractional timing from the neighbouring half-symbol correlations
        def coherent(k):
            w = np.array(y[k - 126:k + 1:2]) if k + 1 <= len(y) else None
            if w is None or len(w) != 64:
                return 0.0
            s = (w.reshape(4, SEG) * self.uw).sum(axis=1)
            return math.sqrt(abs(np.sum(s[1:] * np.conj(s[:-1]))))

        before = coherent(j - 1)
        peak = math.sqrt(abs(d))
        after = coherent(j + 1)
        denom = before - 2 * peak + after
        offset = 0.5 * (before - after) / denom if denom < 0 else 0.0
        burst.fraction = max(-0.25, min(0.25, 0.5 * offset))

        # coarse frequency in cycles per symbol
        f = np.angle(d) / (TWO_PI * SEG)
        burst.freq = f

        # carrier phase at the first header symbol
        rot = np.exp(-1j * TWO_PI * f * SEG * np.arange(4))
        c = np.sum(segs * rot)
        burst.phase = (np.angle(c) / TWO_PI + f * (64 - 7.5)) % 1.0
        return burst

    # carrier loop ----------------------------------------------------------

    def carrier_start(self, burst):
        burst.car_phase = burst.phase * 65536.0
        burst.car_freq = burst.freq * 65536.0
        burst.lock_dot = 0.0
        burst.lock_pow = 0.0

    def carrier(self, burst, values, lock_check=False):
        p = self.p
        kp = 2.0 ** -p.car_kp
        ki = 2.0 ** -p.car_ki
        clamp = float(p.car_clamp)
        lw = 2.0 ** -p.lock_shift
        thr = p.lock_thr / 65536.0
        out = np.empty(len(values), dtype=complex)
        theta = burst.car_phase
        freq = burst.car_freq
        dot = burst.lock_dot
        pw = burst.lock_pow
        for k, v in enumerate(values):
            z = v * complex(math.cos(TWO_PI * theta / 65536.0), -math.sin(TWO_PI * theta / 65536.0))
            out[k] = z
            e = z.imag if z.real >= 0 else -z.imag
            dot += lw * (z.real * z.real - z.imag * z.imag - dot)
            pw += lw * (z.real * z.real + z.imag * z.imag - pw)
            if lock_check:
                ratio = dot / pw if pw > 0 else 0.0
                burst.lock_min = min(burst.lock_min, ratio)
                locked = dot >= thr * pw
                if burst.lock is None:
                    burst.lock = locked
                    burst.lock_ratio = ratio
                if not locked:
                    burst.lock_lost = True
            freq = min(max(freq + e * ki, -clamp), clamp)
            theta = theta + freq + e * kp
        burst.car_phase = theta
        burst.car_freq = freq
        burst.lock_dot = dot
        burst.lock_pow = pw
        return out

    # header ------------------------------------------------------------

    def symbol_values(self, burst, y, first, count):
        base = burst.uw_index - 126
        return np.array([y[base + 2 * k] for k in range(first, first + count)])

    def header(self, burst, y):
        self.carrier_start(burst)
        values = self.symbol_values(burst, y, 64, wf.HDR_LEN)
        z = self.carrier(burst, values)
        soft = z.real
        h, c, ok = wf.decode_header(soft, self.p.hdr_q)
        burst.header = h
        burst.header_soft = soft
        burst.rate, burst.count, burst.spare = wf.header_fields(h)
        burst.header_ok = ok and burst.rate != wf.RATE_RSVD
        burst.no_header = not ok
        burst.header_values = values

    def snr(self, burst, payload):
        """SNR estimates of the record field over the first payload symbols and the last n header
        symbols, for every n, and over the header symbols whose matched-filter window lies wholly
        after this receiver's seed."""
        first = payload[:SNR_PAYLOAD]
        burst.snr_sets = [snr_estimate(np.concatenate([burst.header_values[wf.HDR_LEN - n:], first]))
                          for n in range(wf.HDR_LEN + 1)]

        # count header symbols whose oldest interpolant follows the move
        last_unmoved = getattr(burst, "seeded_at", burst.uw_index) + MF_DELAY
        seeded = sum(1 for k in range(wf.HDR_LEN)
                     if burst.uw_index + 2 * (k + 1) - MF_DELAY > last_unmoved)
        burst.snr_header = seeded
        burst.snr_db = burst.snr_sets[seeded]

    def payload_symbols(self, burst):
        keep = wf.keep_mask(burst.rate, wf.payload_steps(burst.count), self.p.punct23, self.p.punct34)
        burst.keep = keep
        return int(keep.sum())

    def payload(self, burst, y):
        values = self.symbol_values(burst, y, 64 + wf.HDR_LEN, burst.symbols)
        self.snr(burst, values)
        z = self.carrier(burst, values, lock_check=True)
        burst.payload_soft = z.real
        soft = viterbi.depuncture(z.real, burst.keep)
        burst.messages = viterbi.decode_burst(soft, burst.count)
        for bits in burst.messages:
            ok, v = wf.check_message(bits, self.p.crc)
            burst.crc_pass.append(ok)
            burst.check.append(v)
