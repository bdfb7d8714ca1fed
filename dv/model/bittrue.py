# Bit-true model of one lane

import os
import re

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
INCLUDE = os.path.join(ROOT, "rtl", "include")

ONE = 1 << 32
SAMPLE_MAX = 2047


def clamp(value, low, high):
    return low if value < low else high if value > high else value


def rounded_shift(value, shift):
    """Round: add half an LSB of the result, then shift right arithmetically."""
    if shift <= 0:
        return value << -shift
    return (value + (1 << (shift - 1))) >> shift


def sat_sample(value):
    return clamp(value, -SAMPLE_MAX, SAMPLE_MAX)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


# constant tables

def load_table(filename, name):
    """Read a generated case table of rtl/include as a list indexed by its input."""
    with open(os.path.join(INCLUDE, filename)) as handle:
        text = handle.read()
    head = re.search(r"function\s+automatic\s+(signed\s+)?\[(\d+):0\]\s+%s\s*;" % name, text)
    if head is None:
        raise ValueError("table %s not found in %s" % (name, filename))
    width = int(head.group(2)) + 1
    body = text[head.end():text.index("endfunction", head.end())]
    table = {}
    for index, base, value in re.findall(r"\d+'d(\d+)\s*:\s*%s\s*=\s*\d+'([dhb])([0-9a-fA-F_]+)"
                                         % name, body):
        number = int(value.replace("_", ""), {"d": 10, "h": 16, "b": 2}[base])
        table[int(index)] = signed(number, width) if head.group(1) else number
    if not table:
        raise ValueError("table %s in %s has no entries" % (name, filename))
    return [table.get(k, 0) for k in range(max(table) + 1)]


class Tables:
    def __init__(self):
        self.agc_mant = load_table("rb_ing_coef.vh", "rb_agc_mant")
        self.aaf = load_table("rb_tim_coef.vh", "rb_aaf_coef")
        self.mf = load_table("rb_tim_coef.vh", "rb_mf_coef")
        self.recip = load_table("rb_tim_coef.vh", "rb_recip_seed")
        self.det_atan = load_table("rb_det_tables.vh", "rb_det_atan")
        self.det_sine = load_table("rb_det_tables.vh", "rb_det_sine")
        self.det_tcorr = load_table("rb_det_tables.vh", "rb_det_tcorr")


# registers

class Registers:
    """Receiver registers as the lane sees them."""

    def __init__(self):
        self.uw = 0x4314F4725BB357E0
        self.det_thr = 0x3800
        self.hdr_thr = 0x60
        self.tim_loop = 0x000D1007
        self.car_loop = 0x08000801
        self.agc = 0x000C0200
        self.lock_thr = 0x2000
        self.punct23 = 0x00020007
        self.punct34 = 0x0003001B

    @property
    def agc_target(self):
        return bits(self.agc, 15, 0)

    @property
    def agc_shift(self):
        return bits(self.agc, 20, 16)

    @property
    def tim_kp(self):
        return bits(self.tim_loop, 4, 0)

    @property
    def tim_ki(self):
        return bits(self.tim_loop, 12, 8)

    @property
    def tim_clamp(self):
        return bits(self.tim_loop, 20, 16)


# ingest

G_MIN = -4 << 20
G_MAX = (6 << 20) - 1


class IngestChannel:
    def __init__(self):
        self.gain = 0

    def sample(self, tables, regs, i, q):
        exponent = signed(bits(self.gain, 23, 20), 4)
        mant = tables.agc_mant[bits(self.gain, 19, 13)]
        shift = 10 - exponent
        i_out = sat_sample(rounded_shift(i * mant, shift))
        q_out = sat_sample(rounded_shift(q * mant, shift))
        power = i_out * i_out + q_out * q_out
        target = regs.agc_target
        self.gain = clamp(self.gain + ((2 * target * target - power) >> regs.agc_shift), G_MIN,
                          G_MAX)
        return i_out, q_out


# timing

AAF_TAPS = 15
MF_TAPS = 33
MF_CENTRE = 16
SYMBOL_START = 8
U18 = (1 << 18) - 1


def aaf_band(step):
    top = step >> 24
    return 0 if top < 0x40 else 1 if top < 0x5B else 2 if top < 0x80 else 3


def leading_zeros(value, width=32):
    count = 0
    for bit in range(width - 1, -1, -1):
        if (value >> bit) & 1:
            break
        count += 1
    return count


def fractional_delay(tables, step_reg, sigma, r):
    """mu of the interpolant from r and sigma, as the NCO's table seed and Newton step give it."""
    lam = min(leading_zeros(step_reg), 3)
    r0 = tables.recip[bits(step_reg << lam, 30, 25)]
    w = bits(sigma << lam, 32, 15)
    product = w * r0
    c = 0 if product > (1 << 29) else bits((1 << 29) - product, 28, 11)
    rho = bits(r0 * c, 29, 12)
    nu = bits(r << lam, 32, 15)
    delta = (nu * rho) >> 18
    return 0 if delta > (1 << 15) else (1 << 15) - delta


def farrow(window, mu):
    xm1, x0, x1, x2 = window
    d3 = x2 - xm1 + 3 * (x0 - x1)
    d1 = 6 * x1 - 2 * xm1 - 3 * x0 - x2
    c3 = (2731 * d3) >> 12
    c2 = 2 * (xm1 + x1) - 4 * x0
    c1 = (2731 * d1) >> 12
    c0 = 4 * x0
    h1 = (c3 * mu) >> 15
    h2 = ((h1 + c2) * mu) >> 15
    h3 = ((h2 + c1) * mu) >> 15
    return sat_sample(rounded_shift(h3 + c0, 2))


class TimingChannel:
    def __init__(self):
        self.aaf_i = [0] * (AAF_TAPS - 1)
        self.aaf_q = [0] * (AAF_TAPS - 1)
        self.phi = 0
        self.mid = 0
        self.symbol = SYMBOL_START
        self.toggle = 0
        self.nco_i = [0, 0, 0]
        self.nco_q = [0, 0, 0]
        self.sigma = None
        self.seed = None
        self.mf_i = [0] * (MF_TAPS - 1)
        self.mf_q = [0] * (MF_TAPS - 1)
        self.mf_toggle = [0] * (MF_TAPS - 1)
        self.on_time = None
        self.mid_out = None
        self.integrator = 0

    def post_seed(self, half, frac):
        self.seed = (half, signed(frac, 8))

    def aaf(self, tables, band, history, x):
        taps = [tables.aaf[band * 8 + k] for k in range(8)]
        window = [x] + history
        total = sum(taps[k] * (window[k] + window[AAF_TAPS - 1 - k]) for k in range(7))
        total += taps[7] * window[7]
        history.insert(0, x)
        history.pop()
        return sat_sample(rounded_shift(total, 11))

    def matched_filter(self, tables, history, z):
        window = [z] + history
        total = sum(tables.mf[k] * (window[k] + window[MF_TAPS - 1 - k]) for k in range(16))
        total += tables.mf[16] * window[MF_CENTRE]
        return sat_sample(rounded_shift(total, 11))

    def item(self, tables, regs, step_reg, i, q, take_seed):
        """One ingest item; returns the matched-filter output it causes, or None.
        take_seed tells whether a pending seed may be taken by a mid interpolant of this item."""
        band = aaf_band(step_reg)
        a_i = self.aaf(tables, band, self.aaf_i, i)
        a_q = self.aaf(tables, band, self.aaf_q, q)

        # NCO
        sigma = step_reg if self.sigma is None else self.sigma
        t = self.phi + sigma
        window_i = self.nco_i + [a_i]
        window_q = self.nco_q + [a_q]
        self.nco_i = window_i[1:]
        self.nco_q = window_q[1:]
        if t < ONE:
            self.phi = t
            return None
        r = t - ONE
        self.phi = r
        mu = fractional_delay(tables, step_reg, sigma, r)
        phase = self.mid
        symbol = self.symbol
        toggle = self.toggle
        took = False
        if phase == 1 and self.seed is not None and take_seed:
            half, frac = self.seed
            self.seed = None
            self.phi = r - (frac << 25) - half * ONE
            if self.phi >= ONE:
                self.phi = ONE - 1
            self.toggle ^= 1
            took = True
        if phase == 1:
            self.symbol = (self.symbol + 1) & 0xFFFF
        self.mid ^= 1

        # interpolator and matched filter
        z_i = farrow(window_i, mu)
        z_q = farrow(window_q, mu)
        y_i = self.matched_filter(tables, self.mf_i, z_i)
        y_q = self.matched_filter(tables, self.mf_q, z_q)
        centre_toggle = self.mf_toggle[MF_CENTRE - 1]
        self.mf_i = [z_i] + self.mf_i[:-1]
        self.mf_q = [z_q] + self.mf_q[:-1]
        self.mf_toggle = [toggle] + self.mf_toggle[:-1]
        out = {"phase": phase, "sym": (symbol - SYMBOL_START) & 0xFFFF, "tseq": centre_toggle,
               "i": y_i, "q": y_q, "took_seed": took}

        # Gardner loop
        if phase == 1:
            self.mid_out = (y_i, y_q, centre_toggle)
        else:
            self.loop(regs, step_reg, y_i, y_q, centre_toggle)
        return out

    def loop(self, regs, step_reg, y_i, y_q, toggle):
        enabled = (self.on_time is not None and self.mid_out is not None
                   and self.on_time[2] == toggle and self.mid_out[2] == toggle)
        p = q = 0
        if enabled:
            i_k, q_k, _ = self.on_time
            i_m, q_m, _ = self.mid_out
            e = i_m * (y_i - i_k) + q_m * (y_q - q_k)
            u = (e * (step_reg >> 16)) >> 4
            p = u >> regs.tim_kp
            q = u >> regs.tim_ki
        limit = step_reg >> regs.tim_clamp
        self.integrator = clamp(self.integrator + q, -limit, limit)
        low = max(step_reg - (step_reg >> 2), 1)
        high = min(step_reg + (step_reg >> 2), ONE - 1)
        self.sigma = clamp(step_reg + p + self.integrator, low, high)
        self.on_time = (y_i, y_q, toggle)


# detector

UW_LEN = 64
SEGMENT = 16
HEADER_LEN = 32
ROW_LEN = 63
PICK_OUTPUTS = 4
DET_FLOOR_RESET = 0x20
CORDIC_GAIN_Q14 = 26981
CORDIC_STEPS = 16
TURN = 1 << 20
SEED_LATENCY = 25
GATE_AFTER_SEED = 256


def det_quantize(y):
    return 15 if y + 64 > 2047 else (y + 64) >> 7


def cordic(tables, x, y):
    """Vectoring CORDIC: (magnitude u22.0, angle in 2^20 turns)."""
    x <<= 2
    y <<= 2
    z = 0
    if x < 0:
        x, y, z = -x, -y, TURN >> 1
    for i in range(CORDIC_STEPS):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + tables.det_atan[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - tables.det_atan[i]
    return bits(x, 23, 2), z % TURN


class DetectorChannel:
    """One channel's detector context, stepped once per matched-filter output."""

    def __init__(self):
        self.rows = {0: [], 1: []}
        self.fill = {0: 0, 1: 0}
        self.state = "armed"
        self.count = 0
        self.best = None
        self.after_pending = False
        self.previous_m = 0
        self.frac = 0
        self.gate = 0
        self.bursts = 0
        self.derotate = False
        self.mailbox = None

    def post_arm(self, abort, length):
        self.mailbox = (abort, length)

    def output(self, tables, regs, floor, item):
        """item: dict with phase, sym, tseq, i, q, epoch. Returns the seeds or None."""
        phase = item["phase"]
        row = self.rows[phase]
        q_new = (det_quantize(item["i"]), det_quantize(item["q"]))
        full = self.fill[phase] == ROW_LEN
        window = [(0, 0)] * (ROW_LEN - len(row)) + row + [q_new]
        powers_all = [qi * qi + qq * qq for qi, qq in window]
        energy = sum(powers_all)
        moment4 = sum(p * p for p in powers_all)
        sums = []
        powers = []
        for j in range(4):
            re = im = 0
            for k in range(SEGMENT * j, SEGMENT * (j + 1)):
                sign = -1 if (regs.uw >> k) & 1 else 1
                re += sign * window[k][0]
                im += sign * window[k][1]
            sums.append((re, im))
            powers.append(sum(powers_all[SEGMENT * j:SEGMENT * (j + 1)]))
        d_re = d_im = 0
        for j in range(1, 4):
            (a, b), (c, e) = sums[j], sums[j - 1]
            d_re += a * c + b * e
            d_im += b * c - a * e

        # row update
        row.append(q_new)
        if len(row) > ROW_LEN:
            row.pop(0)
        self.fill[phase] = min(self.fill[phase] + 1, ROW_LEN)

        # CORDIC input: D, or C for the derotation output
        derotation = self.derotate
        self.derotate = False
        if derotation:
            c_re, c_im = self.derotated(tables)
            m, z = cordic(tables, c_re >> 2, c_im >> 2)
        else:
            m, z = cordic(tables, d_re, d_im)

        threshold = (regs.det_thr * CORDIC_GAIN_Q14) >> 10
        eligible = full and not derotation and min(powers) > floor
        crossing = eligible and (m << 16) > threshold * energy
        if self.after_pending:
            self.after = m
            self.after_pending = False
        candidate = {"m": m, "before": self.previous_m, "sym": item["sym"], "phase": phase,
                     "z": z, "energy": energy, "m4": moment4, "sums": sums}
        self.previous_m = 0 if derotation else m

        # arm mailbox, taken at the context read in any state
        arm = self.mailbox
        self.mailbox = None

        seeds = None
        state = self.state
        if state == "armed":
            if crossing:
                self.take_best(candidate)
                self.state = "pick"
                self.count = 0
        elif state == "pick":
            if eligible and m > self.best["m"]:
                self.take_best(candidate)
            self.count += 1
            if self.count == PICK_OUTPUTS:
                self.state = "next"
        elif state == "next":
            self.fraction(tables)
            self.derotate = True
            self.state = "final"
        elif state == "final":
            if derotation:
                seeds = self.seeds(tables, item, z)
                self.bursts += 1
                self.gate = (item["sym"] + GATE_AFTER_SEED) & 0xFFFF
                self.state = "wait"
            else:
                self.state = "armed"
        elif state == "wait":
            if arm is not None and arm[0]:
                self.state = "armed"
            elif arm is not None:
                self.gate = (self.best["sym"] + HEADER_LEN + arm[1]) & 0xFFFF
                self.state = "gated"
            elif signed(item["sym"] - self.gate, 16) >= 0:
                self.state = "armed"
        elif state == "gated":
            if arm is not None and arm[0]:
                self.state = "armed"
            elif signed(item["sym"] - self.gate, 16) > 0:
                self.state = "armed"
        return seeds

    def take_best(self, candidate):
        self.best = candidate
        self.after_pending = True
        self.after = 0

    def fraction(self, tables):
        before, best, after = self.best["before"], self.best["m"], self.after
        n = after - before
        d = 2 * best - before - after
        if d <= 0 or abs(n) >= d:
            index = 64
        else:
            index = (128 * abs(n) + d) // (2 * d)
        offset = tables.det_tcorr[index]
        self.frac = -offset if n < 0 else offset

    def derotated(self, tables):
        """C: the best's segment sums turned to the first header symbol."""
        z = signed(self.best["z"], 20)
        c_re = c_im = 0
        for j in range(4):
            turn = (z * (113 - 32 * j)) % (1 << 25)
            index = turn >> 16
            step = index & 0x7F
            near = tables.det_sine[step]
            far = tables.det_sine[127 - step]
            quarter = index >> 7
            cos, sin = ((far, near), (-near, far), (-far, -near), (near, -far))[quarter]
            p_re, p_im = self.best["sums"][j]
            c_re += p_re * cos - p_im * sin
            c_im += p_re * sin + p_im * cos
        return c_re, c_im

    def seeds(self, tables, item, z):
        freq = signed(((self.best["z"] + 128) >> 8) % (1 << 12), 12)
        return {"hdr_sym": (self.best["sym"] + 1) & 0xFFFF, "half": self.best["phase"],
                "frac": self.frac, "tseq": item["tseq"] ^ 1, "freq": freq,
                "phase": ((z + 8) >> 4) % (1 << 16), "m2": self.best["energy"] << 14,
                "m4": self.best["m4"] << 12, "bseq": self.bursts}
