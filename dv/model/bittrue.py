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
        self.car_sincos = load_table("rb_car_sincos.vh", "rb_car_sincos")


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
    def agc_hold(self):
        return bits(self.agc, 31, 24)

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
        if abs(i) <= regs.agc_hold and abs(q) <= regs.agc_hold:
            return i_out, q_out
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
DRIFT_BITS = 19
DRIFT_SHIFT = 16
SNAPSHOT_SHIFT = 9
SNAPSHOT_SLOTS = 8
SNAPSHOT_SPACING = 8
SLIP_LOOKBACK = 39
SLIP_LIMIT = 64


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
        self.drift = 0
        self.snapshots = [0] * SNAPSHOT_SLOTS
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

        # add the loop's drift
        self.drift = (self.drift + ((sigma - step_reg) >> DRIFT_SHIFT)) % (1 << DRIFT_BITS)
        drift_top = self.drift >> SNAPSHOT_SHIFT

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

            # take back the drift since the window centre
            slot = ((symbol - SLIP_LOOKBACK) // SNAPSHOT_SPACING) % SNAPSHOT_SLOTS
            slip = signed(drift_top - self.snapshots[slot], DRIFT_BITS - SNAPSHOT_SHIFT)
            slip = clamp(slip, -SLIP_LIMIT, SLIP_LIMIT)
            self.phi = r - ((frac + slip) << 25) - half * ONE
            if self.phi >= ONE:
                self.phi = ONE - 1
            self.toggle ^= 1
            took = True
        if phase == 1:
            self.symbol = (self.symbol + 1) & 0xFFFF

            # snapshot the drift every 8 symbols
            if self.symbol % SNAPSHOT_SPACING == 0:
                slot = (self.symbol // SNAPSHOT_SPACING) % SNAPSHOT_SLOTS
                self.snapshots[slot] = drift_top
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
        if self.on_time is not None and self.on_time[2] != toggle:
            self.integrator = 0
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


# carrier

DELAY = 12
LINE_PAIRS = 16
FILL_MAX = 15
POS_MAX = 8191
MOMENT_PAIRS = 127
REPORT_POSITIONS = (31, 127)
HEADER_PAIRS = 31
STREAK_MAX = 9


def sat(value, width):
    return clamp(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


class CarrierChannel:
    def __init__(self):
        self.held = (0, 0)
        self.fill = 0
        self.line = [None] * LINE_PAIRS
        self.active = False
        self.pos = 0
        self.burst_tseq = 0
        self.half = 0
        self.theta = 0
        self.freq = 0
        self.lock_a = 0
        self.lock_b = 0
        self.streak = 0
        self.streak_tseq = 0
        self.moments = [[0, 0, 0], [0, 0, 0]]
        self.mailbox = None
        self.store = None

    def post_seed(self, seed):
        self.mailbox = seed
        self.store = (seed["time"], seed["freq"], seed["bseq"])

    def item(self, tables, regs, item):
        """One timing item; returns the processed pair's output or None."""
        if item["phase"] == 0:
            self.held = (item["i"], item["q"])
            return None
        n = item["sym"]
        filled = self.fill
        self.line[n % LINE_PAIRS] = (item["tseq"], self.held, (item["i"], item["q"]))
        self.fill = min(self.fill + 1, FILL_MAX)

        # seed mailbox
        if self.mailbox is not None:
            seed = self.mailbox
            gap = (n - DELAY - seed["hdr_sym"]) & 0xFFFF
            stale = seed["epoch"] != item["epoch"]
            if stale or gap < 0x8000:
                self.mailbox = None
                if not stale and gap == 0 and filled >= DELAY:
                    self.start(regs, seed)
        # streak of one tseq
        if filled < DELAY:
            self.streak = 0
        else:
            tseq = self.line[(n - DELAY) % LINE_PAIRS][0]
            same = self.streak != 0 and tseq == self.streak_tseq
            self.streak = min(self.streak + 1, STREAK_MAX) if same else 1
            self.streak_tseq = tseq

        if not self.active or filled < DELAY:
            return None
        return self.process(tables, regs, self.line[(n - DELAY) % LINE_PAIRS])

    def clamp_limit(self, regs):
        limit = bits(regs.car_loop, 31, 16)
        return 0x7FFF if limit >> 15 else limit

    def start(self, regs, seed):
        limit = self.clamp_limit(regs)
        self.active = True
        self.pos = -1
        self.burst_tseq = seed["tseq"]
        self.half = seed["half"]
        self.theta = seed["phase"] << 16
        self.freq = clamp(signed(seed["freq"], 16), -limit, limit) << 16
        self.lock_a = self.lock_b = 0
        self.moments = [[0, 0, 0], [0, 0, 0]]

    def process(self, tables, regs, pair):
        self.pos = min(self.pos + 1, POS_MAX)
        tseq, on_time, mid = pair
        seeded = tseq == self.burst_tseq
        i, q = on_time if seeded or not self.half else mid

        # rotation
        index = ((self.theta >> 22) + ((self.theta >> 21) & 1)) % 1024
        entry = tables.car_sincos[index & 0xFF]
        c, s = signed(entry >> 12, 12), signed(entry & 0xFFF, 12)
        c, s = ((c, s), (-s, c), (-c, -s), (s, -c))[index >> 8]
        i_rot = (i * c + q * s + 1024) >> 11
        q_rot = (q * c - i * s + 1024) >> 11

        # loop
        error = q_rot if i_rot >= 0 else -q_rot
        kp = bits(regs.car_loop, 4, 0)
        ki = bits(regs.car_loop, 12, 8)
        limit = self.clamp_limit(regs) << 16
        self.theta = (self.theta + self.freq + ((error << 16) >> kp)) % ONE
        self.freq = clamp(self.freq + ((error << 16) >> ki), -limit, limit)

        # lock
        self.lock_a = self.lock_a - (self.lock_a >> 6) + i_rot * i_rot - q_rot * q_rot
        self.lock_b = self.lock_b - (self.lock_b >> 6) + i_rot * i_rot + q_rot * q_rot
        lock = int(self.lock_a >= 0 and (self.lock_a << 16) >= regs.lock_thr * self.lock_b)

        # moments
        # moments, header set and record set
        clean = seeded and self.streak == STREAK_MAX
        power = i * i + q * q
        for index, taken in enumerate((seeded and self.pos <= HEADER_PAIRS,
                                       clean and self.pos <= MOMENT_PAIRS)):
            if taken:
                self.moments[index][0] += power
                self.moments[index][1] += (power >> 4) ** 2
                self.moments[index][2] += 1
        report = self.pos in REPORT_POSITIONS
        m2, m4, count = self.moments[0 if self.pos == HEADER_PAIRS else 1]
        time, freq, bseq = self.store if self.pos == 31 else (0, 0, 0)
        return {"pos": self.pos, "soft": sat(i_rot, 12), "lock": lock,
                "m2": m2 if report else 0, "m4": m4 if report else 0,
                "count": count if report else 0, "time": time, "freq": signed(freq, 16),
                "bseq": bseq}


# header and soft path

LOG_POINTS = [round(65536 * __import__("math").log2(1 + i / 256)) for i in range(257)]
EXP_POINTS = [round(65536 * 2 ** (i / 256)) for i in range(257)]
SNR_LOW = -2560
SNR_HIGH = 5120
BUF_PTR = 2048
BUF_STEPS = 1024
CHUNK = 256
TICKET_STEP = 319
TICKET_MARGIN = 193
ST_NO_HEADER = 1
ST_RESERVED = 2
ST_OVERFLOW = 8
ST_LOCK_LOSS = 9


def hdr_log2(x):
    if x <= 1:
        return 0
    e = x.bit_length() - 1
    t = ((x << 16) >> e) - (1 << 16) if e <= 16 else (x >> (e - 16)) - (1 << 16)
    i, j = t >> 8, t & 0xFF
    return (e << 16) + LOG_POINTS[i] + ((LOG_POINTS[i + 1] - LOG_POINTS[i]) * j >> 8)


def hdr_exp2(u):
    i, j = u >> 8, u & 0xFF
    return EXP_POINTS[i] + ((EXP_POINTS[i + 1] - EXP_POINTS[i]) * j >> 8)


def snr_estimate(m2, m4, count, header_set):
    """(G, mant, shift) of one moment set."""
    x = max(2 * m2 * m2 - 256 * count * m4, 0)
    level = hdr_log2(x)
    r = level >> 17
    u = (level >> 1) & 0xFFFF
    value = hdr_exp2(u)
    s0 = value << (r - 16) if r >= 16 else value >> (16 - r)
    signal = max(s0, m2 >> 2 if header_set else m2 >> 4)
    floor_n = 1 if m2 < 1024 else m2 >> 10
    noise = max(m2 - signal, floor_n)
    ls, ln, lk = hdr_log2(signal), hdr_log2(noise), hdr_log2(count)
    g = clamp(((ls - ln) * 12330) >> 20, SNR_LOW, SNR_HIGH)
    a_log = (1 << 17) + ((ls + lk) >> 1) - ln
    a = a_log >> 16
    m = hdr_exp2(a_log & 0xFFFF)
    if 7 - a < 0:
        mant, shift = 255, 0
    else:
        mant = (m + 256) >> 9
        mant = 255 if mant == 256 else mant
        shift = min(7 - a, 38)
    return g, mant, shift


def hadamard(values):
    w = list(values)
    h = 1
    while h < len(w):
        for start in range(0, len(w), 2 * h):
            for k in range(start, start + h):
                w[k], w[k + h] = w[k] + w[k + h], w[k] - w[k + h]
        h *= 2
    return w


def punct_pattern(regs, rate):
    if rate == 0:
        return 1, 0x3
    word = regs.punct23 if rate == 1 else regs.punct34
    period = bits(word, 19, 16)
    period = 1 if period == 0 else min(period, 8)
    return period, bits(word, 15, 0)


def payload_symbols(regs, rate, count):
    steps = CHUNK * count + 6
    if rate == 0:
        return 2 * steps
    period, mask = punct_pattern(regs, rate)

    def kept(n):
        return bin(mask & ((1 << (2 * n)) - 1)).count("1")

    return (steps // period) * kept(period) + kept(steps % period)


def quantize(x, mant, shift):
    h = 0 if shift == 0 else 1 << (shift - 1)
    v = min(7, (abs(x) * mant + h) >> shift)
    return -v if x < 0 else v


class HeaderChannel:
    def __init__(self, channel):
        self.channel = channel
        self.state = "idle"
        self.values = [0] * 32
        self.energy = 0
        self.result = None
        self.word_ptr = 0
        self.free = 0
        self.tag = 0
        self.info = None

    def take_free(self, pointer):
        if ((4 * self.word_ptr - pointer) % BUF_PTR) <= BUF_STEPS:
            self.free = pointer

    def item(self, regs, item, events):
        p, x = item["pos"], item["soft"]
        if p == 0:
            if self.state == "payload" or (self.state == "wait" and self.result["valid"]):
                self.abort(events)
            self.values[0] = x
            self.energy = x * x
            self.state = "header"
            self.burst = {"time": 0, "freq": 0, "bseq": 0}
            return
        if self.state == "header" and 1 <= p <= 31:
            self.values[p] = x
            self.energy += x * x
            if p == 31:
                self.burst = {"time": item["time"], "freq": item["freq"], "bseq": item["bseq"]}
                self.launch(regs, item, events)
                self.state = "wait"
            return
        if self.state == "wait":
            if p == 32 and self.result["valid"]:
                self.state = "payload"
                self.begin_payload(regs)
                self.payload(regs, item, events)
            else:
                if self.result["valid"]:
                    self.abort(events)
                self.state = "idle"
            return
        if self.state == "payload":
            self.payload(regs, item, events)

    def launch(self, regs, item, events):
        w = hadamard(self.values)
        best = max(range(32), key=lambda v: (abs(w[v]), -v))
        c = abs(w[best])
        passed = self.energy != 0 and 8 * c * c >= bits(regs.hdr_thr, 7, 0) * self.energy
        rate, count = best & 3, (best >> 2) + 1
        valid = passed and rate != 3
        _, mant, shift = snr_estimate(item["m2"], item["m4"], item["count"], True)
        self.result = {"valid": valid, "rate": rate, "count": count, "spare": int(w[best] < 0),
                       "mant": mant, "shift": shift}
        if valid:
            length = payload_symbols(regs, rate, count)
            events["bd"].append((self.tag, 4 * self.word_ptr % BUF_PTR, count - 1))
            events["arm"].append((0, length))
            self.result["tag"] = self.tag
            self.result["length"] = length
            self.tag = (self.tag + 1) & 0xF
        else:
            events["arm"].append((1, 0))
            events["st"].append((self.channel, ST_NO_HEADER if not passed else ST_RESERVED))

    def begin_payload(self, regs):
        period, mask = punct_pattern(regs, self.result["rate"])
        self.period, self.mask = period, mask
        self.step = 0
        self.phase = 0
        self.half = 0 if mask & 1 else 1
        self.word = 0
        self.left = self.result["length"]
        self.first_lock = None
        self.lost = False
        self.steps = CHUNK * self.result["count"] + 6

    def payload(self, regs, item, events):
        r = self.result
        if self.first_lock is None:
            self.first_lock = item["lock"]
        if not item["lock"]:
            self.lost = True
        if item["pos"] == 127:
            self.record_snr, _, _ = snr_estimate(item["m2"], item["m4"], item["count"], False)
        if item["pos"] == 128:
            events["bi"].append((r["tag"], self.burst["time"], self.burst["freq"], self.record_snr,
                                 self.first_lock, r["spare"], r["rate"], r["count"] - 1,
                                 self.burst["bseq"]))
        v = quantize(item["soft"], r["mant"], r["shift"])
        self.word |= (v & 0xF) << (8 * (self.step % 4) + 4 * self.half)
        self.left -= 1
        complete = self.half == 1 or not (self.mask >> (2 * self.phase + 1)) & 1
        completed = None
        if complete:
            completed = self.step
            self.step += 1
            self.phase = (self.phase + 1) % self.period
            self.half = 0 if (self.mask >> (2 * self.phase)) & 1 else 1
        else:
            self.half = 1
        last = self.left == 0
        if (completed is not None and completed % 4 == 3) or last:
            fill = (4 * self.word_ptr + 4 - self.free) % BUF_PTR
            if fill > BUF_STEPS:
                self.abort(events)
                events["arm"].append((1, 0))
                events["st"].append((self.channel, ST_OVERFLOW))
                self.state = "idle"
                return
            events["wr"].append((self.word_ptr & 0xFF, self.word))
            self.word_ptr = (self.word_ptr + 1) & 0x1FF
            self.word = 0
            if completed is not None and (completed - TICKET_STEP) % CHUNK == 0 \
                    and completed >= TICKET_STEP and completed + TICKET_MARGIN <= CHUNK * r["count"]:
                events["tk"].append((r["tag"], 0))
            if last:
                events["tk"].append((r["tag"], 1))
        if last:
            if self.lost:
                events["st"].append((self.channel, ST_LOCK_LOSS))
            self.state = "idle"

    def abort(self, events):
        events["ab"].append((self.result["tag"], 4 * self.word_ptr % BUF_PTR))
