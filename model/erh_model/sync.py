"""Bit-exact model of the synchronizer, from matched-filter samples and a detection to the symbol stream.

``run_burst`` takes the filtered samples of the whole capture (indexed by sample
time), one detection and the loop registers, and returns the released stream of
that burst with its descriptor fields. ``run_stimulus`` runs every detection of
a stimulus in order, with the bank answers and capture ends of the testbench.
"""

from dataclasses import dataclass, field

import numpy as np

from . import air

SYM_UW = 0
SYM_PILOT = 1
SYM_PAYLOAD = 2

UW_SYMBOLS = air.UW_SYMBOLS
PILOT_SYMBOLS = air.PILOT_SYMBOLS
PILOT_PERIOD = air.PILOT_PERIOD
UW_SEGMENTS = 8
PREPASS_SEGMENTS = 16
TIMING_SCALE = 4096
TRUNCATION_MARGIN = 15
FILTER_SPAN = 12
PREPASS_LAST = 128

DESC_SLOT_LSB = 0
DESC_MODCOD_LSB = 6
DESC_SIZE_LSB = 10
DESC_BANK_LSB = 15
DESC_FREQ_LSB = 17
DESC_TIMING_LSB = 33
DESC_ESN0_LSB = 49
DESC_FADE_BIT = 65

CORDIC_ANGLES = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1)
CORDIC_GAIN_INVERSE = 19898
HALF_TURN = 1 << 15
TURN = 1 << 16
LOOP_TURN = 1 << 24
UW_SLOPE = 24966
FIRST_PILOT_SLOPE = 57456
PILOT_SLOPE = 63550
W_LIMIT = 1 << 18
# a burst without pilots tracks on a faster loop, because the uw leaves it a frequency error it must follow alone
OPEN_KP_CUT = 1
OPEN_KI_CUT = 2
# the error of a tracked symbol steers the loop this many symbols later
ERROR_DELAY = 3

HOLD_MAX = 4
COARSE_STEP = 1986
COARSE_HALF = 34
ALIAS_STEP = 63552
FINE_STEP = 993
FINE_HALF = 4
FOURTH_WEIGHT = 23
SQUARE_SHIFT = 7
FOURTH_SHIFT = 16
KNOWN_SHIFT = 6
POWER_SHIFT = 5
GROUP = 8
# round(2^16 K^2 / 56): 16 P - C is 896 times the symbol noise, and a noise-only pilot sum has K^2 16 times it
NOISE_SCALE = 3174
# the loop takes no errors from this many symbols after a faded pilot
FREEZE_SYMBOLS = 32

QPSK_SCALE = 16384
PSK8_SCALE = 8192
OUTER_SCALE = 5461
INNER_SCALE = 2048


def clamp(value, bits):
    high = (1 << (bits - 1)) - 1
    return max(-high - 1, min(high, value))


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def constellation_of(modcod):
    if modcod <= 4:
        return 0
    if modcod <= 8:
        return 1
    return 2


def known_points(value, count):
    """UW or pilot symbols as integer pairs (+-1, +-1)."""
    return [(1 - 2 * ((value >> (2 * n)) & 1), 1 - 2 * ((value >> (2 * n + 1)) & 1)) for n in range(count)]


UW = known_points(air.UW_BITS, UW_SYMBOLS)
PILOT = known_points(air.PILOT_BITS, PILOT_SYMBOLS)


# CORDICs, 16 bits to a turn

def cordic_vector(x, y):
    """Angle (0 .. 65535) and magnitude times the CORDIC gain."""
    z = 0
    if x < 0:
        x, y, z = -x, -y, HALF_TURN
    for i, angle in enumerate(CORDIC_ANGLES):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + angle
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - angle
    return z & (TURN - 1), x


def cordic_rotate(x, y, angle):
    """(x + jy) turned counter-clockwise by angle, times the CORDIC gain."""
    z = angle & (TURN - 1)
    if (z >> 14 & 1) != (z >> 15 & 1):
        x, y, z = -x, -y, z + HALF_TURN
    z = wrap(z, 16)
    for i, step in enumerate(CORDIC_ANGLES):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), wrap(z - step, 16)
        else:
            x, y, z = x + (y >> i), y - (x >> i), wrap(z + step, 16)
    return x, y


def remove_gain(value):
    return (value * CORDIC_GAIN_INVERSE) >> 15


def turn_back(x, y, angle, bits):
    """Rotation by minus angle, gain removed, clamped."""
    rx, ry = cordic_rotate(x, y, -angle)
    return clamp(remove_gain(rx), bits), clamp(remove_gain(ry), bits)


# pre-pass

RECIPROCAL = [int(np.floor(2 ** 31 / ((32 + i + 0.5) * 2 ** 10) + 0.5)) for i in range(32)]


def segment_energy(xi, xq, t0, k):
    total = 0
    for j in range(PREPASS_SEGMENTS):
        re = im = 0
        for m in range(4):
            ur, ui = UW[4 * j + m]
            t = t0 + k + 8 * j + 2 * m
            re += ur * xi[t] + ui * xq[t]
            im += ur * xq[t] - ui * xi[t]
        total += re * re + im * im
    return total


def triangle_delta(num, den):
    if den <= 0:
        return 0
    shift = den.bit_length() - 16
    if shift >= 0:
        den_n, num_n = den >> shift, num >> shift
    else:
        den_n, num_n = den << -shift, num << -shift
    num_n = clamp(num_n, 18)
    index = (den_n >> 10) & 31
    delta = (num_n * RECIPROCAL[index]) >> 20
    return max(-TIMING_SCALE, min(TIMING_SCALE, delta))


@dataclass
class Prepass:
    energies: list
    centre: int
    delta: int
    offset: int
    lead: int


def prepass(xi, xq, t0):
    energies = [segment_energy(xi, xq, t0, k) for k in (-1, 0, 1, 2)]
    e = dict(zip((-1, 0, 1, 2), energies))
    c = 0 if max(e[-1], e[0]) >= max(e[1], e[2]) else 1
    num = e[c + 1] - e[c - 1]
    den = e[c] - min(e[c - 1], e[c + 1])
    delta = triangle_delta(num, den)
    largest = max(energies)
    return Prepass(energies, c, delta, TIMING_SCALE * c + delta, max(largest.bit_length() - 1, 0))


# main pass

def farrow(window, mu12):
    xm1, x0, x1, x2 = window
    c1 = -2 * xm1 - 3 * x0 + 6 * x1 - x2
    c2 = 3 * xm1 - 6 * x0 + 3 * x1
    c3 = -xm1 + 3 * x0 - 3 * x1 + x2
    a2 = ((c3 * mu12) >> 12) + c2
    a1 = ((a2 * mu12) >> 12) + c1
    return clamp(x0 + ((((a1 * mu12) >> 8) * 10923) >> 20), 14)


@dataclass
class Config:
    timing_p: int = 10
    timing_i: int = 18
    phase_p: int = 6
    phase_i: int = 12
    fade_level: int = 64
    freq_pilots: int = 0

    @classmethod
    def from_registers(cls, sync_timing=0x120A, sync_phase=0x0C06, fade_level=64, freq_pilots=0):
        return cls(sync_timing & 31, (sync_timing >> 8) & 31, sync_phase & 31, (sync_phase >> 8) & 31,
                   fade_level & 0xFF, freq_pilots)

    def hold(self, modcod):
        """Pilot blocks held before the frequency choice, the FREQ_PILOTS field clamped to the buffer."""
        return min((self.freq_pilots >> (4 * modcod)) & 15, HOLD_MAX)


def derotated(xi, xq, t0, arg_d, limit):
    """NCO output for sample t, zero past the fetch limit."""
    step = (wrap(arg_d, 12) << 9) & (LOOP_TURN - 1)
    cache = {}

    def sample(t):
        if t > limit:
            return 0, 0
        if t not in cache:
            phase = (step * (t - t0)) & (LOOP_TURN - 1)
            cache[t] = turn_back(int(xi[t]), int(xq[t]), phase >> 8, 13)
        return cache[t]

    return sample


def rounded(value, shift):
    """Shift right rounding to nearest, halves up."""
    if shift == 0:
        return value
    return (value >> shift) + ((value >> (shift - 1)) & 1)


def main_pass(sample, t0, offset, lead, symbols, config, limit=None, reached=None):
    """Strobes and midpoints; the error of strobe n sets the w of the two steps after strobe n + 3.

    With a limit, reached gets the number of strobes issued before the first interpolant that needs a
    sample past it, where a truncated main pass aborts.
    """
    m = t0 + (offset >> 12)
    mu = (offset & (TIMING_SCALE - 1)) << 8
    integral = 0
    w = 0
    out = []
    mids = []
    pending = []
    for n in range(2 * symbols - 1):
        if limit is not None and reached is not None and not reached and m + 2 > limit:
            reached.append(len(out))
        window = [sample(m + d) for d in (-1, 0, 1, 2)]
        u = mu >> 8
        y = (farrow([v[0] for v in window], u), farrow([v[1] for v in window], u))
        if n % 2 == 0:
            strobe = n // 2
            if out:
                prev, mid = out[-1], mids[-1]
                e = wrap(mid[0] * (prev[0] - y[0]) + mid[1] * (prev[1] - y[1]), 30)
                if lead > 19:
                    en = clamp(e >> (lead - 19), 24)
                else:
                    en = clamp(e << (19 - lead), 24)
                en <<= 10
                pending.append((strobe, max(-W_LIMIT, min(W_LIMIT, rounded(en, config.timing_p) + integral))))
                integral = max(-W_LIMIT, min(W_LIMIT, integral + rounded(en, config.timing_i)))
            out.append(y)
        else:
            mids.append(y)
        if pending and n == 2 * (pending[0][0] + ERROR_DELAY):
            w = pending.pop(0)[1]
        mu += (1 << 20) + w
        m += mu >> 20
        mu &= (1 << 20) - 1
    return out


# phase

@dataclass
class UwEstimate:
    segments: list
    angles: list
    unwrapped: list
    magnitudes: list
    slope: int
    mid: int
    level: int
    ring: int
    ref: int
    power: int = 0
    coherent: int = 0
    floor: int = 0


def uw_estimate(uw_symbols, fade_level):
    segments, angles, magnitudes = [], [], []
    power = sum(yr * yr + yi * yi for yr, yi in uw_symbols)
    for j in range(UW_SEGMENTS):
        re = im = 0
        for n in range(8 * j, 8 * j + 8):
            ur, ui = UW[n]
            yr, yi = uw_symbols[n]
            re += ur * yr + ui * yi
            im += ur * yi - ui * yr
        segments.append((re, im))
        angle, magnitude = cordic_vector(re, im)
        angles.append(angle)
        magnitudes.append(magnitude)
    unwrapped = [wrap(angles[0], 16)]
    for j in range(1, UW_SEGMENTS):
        unwrapped.append(unwrapped[-1] + wrap(angles[j] - angles[j - 1], 16))
    slope = wrap((sum((2 * j - 7) * u for j, u in enumerate(unwrapped)) * UW_SLOPE) >> 16, 24)
    mid = wrap(sum(unwrapped) << 5, 24)
    level = sum(magnitudes) >> 3
    ring = (level >> 4) + (level >> 7)
    coherent = sum(re * re + im * im for re, im in segments)
    noise = max(16 * power - coherent, 0)
    floor = (noise * NOISE_SCALE) >> 8
    return UwEstimate(segments, angles, unwrapped, magnitudes, slope, mid, level, ring, level * level * fade_level,
                      power, coherent, floor)


def symbol_error(theta, kind, constellation, magnitude, ring, pilot_index):
    if kind == SYM_PILOT:
        reference = {(1, 1): 8192, (-1, 1): 24576, (-1, -1): 40960, (1, -1): 57344}[PILOT[pilot_index]]
        return wrap(theta - reference, 16)
    if constellation == 0:
        value, scale = 4 * theta - HALF_TURN, QPSK_SCALE
    elif constellation == 1:
        value, scale = 8 * theta, PSK8_SCALE
    elif magnitude > ring:
        value, scale = 12 * theta - HALF_TURN, OUTER_SCALE
    else:
        value, scale = 4 * theta - HALF_TURN, INNER_SCALE
    return (wrap(value, 16) * scale) >> 16


@dataclass
class Job:
    kind: int
    symbols: list
    start: int
    slope: int


@dataclass
class BurstResult:
    symbols: list = field(default_factory=list)
    offset: int = 0
    freq: int = 0
    prepass: Prepass = None
    uw: UwEstimate = None
    interpolants: list = field(default_factory=list)
    residuals: list = field(default_factory=list)
    chosen: int = None


# frequency choice over the hold

@dataclass
class HeldBlock:
    gain: tuple
    angle: int
    faded: bool
    pilots: list
    payload: list
    fourth: list


def fourth_power_terms(payload):
    """Q terms of the payload of one pilot period, eight symbols to a term."""
    terms = []
    for q in range(PILOT_PERIOD // GROUP):
        x4 = y4 = 0
        for zr, zi in payload[GROUP * q:GROUP * q + GROUP]:
            u = clamp(((zr + zi) * (zr - zi)) >> SQUARE_SHIFT, 16)
            v = clamp((2 * zr * zi) >> SQUARE_SHIFT, 16)
            x4 += (u + v) * (u - v)
            y4 += 2 * u * v
        terms.append((clamp(x4 >> FOURTH_SHIFT, 16), clamp(y4 >> FOURTH_SHIFT, 16)))
    return terms


def turned_sum(terms):
    """Sum of (x, y, angle) terms, each turned back by the upper 16 bits of its 24-bit angle, gain kept."""
    re = im = 0
    for x, y, angle in terms:
        rx, ry = cordic_rotate(x, y, -(angle >> 8))
        re += rx
        im += ry
    return wrap(re, 24), wrap(im, 24)


def vectored(total, shift):
    return cordic_vector(clamp(total[0] >> shift, 18), clamp(total[1] >> shift, 18))


def amag(x, y):
    return max(abs(x), abs(y)) + (min(abs(x), abs(y)) >> 1)


def first_best(candidates, score):
    """The first candidate with the highest score, with its phase."""
    best = None
    for delta in candidates:
        value, theta = score(delta)
        if best is None or value > best[0]:
            best = (value, delta, theta)
    return best[1], best[2]


def choose_frequency(uw, blocks, qpsk):
    """Frequency relative to D and phase at the UW centre, from the UW, the held blocks and their fourth powers."""
    segments = [(x, y, 8 * j - 28) for j, (x, y) in enumerate(uw.segments)]
    pilots = [(b.gain[0], b.gain[1], 28 + (PILOT_PERIOD + PILOT_SYMBOLS) * (p + 1))
              for p, b in enumerate(blocks) if not b.faded]
    fourth = [(x, y, 36 + (PILOT_PERIOD + PILOT_SYMBOLS) * p + GROUP * q)
              for p, b in enumerate(blocks) for q, (x, y) in enumerate(b.fourth)] if qpsk else []

    def known(delta):
        total = turned_sum([(x, y, uw.mid + (uw.slope + delta) * d) for x, y, d in segments]
                           + [(x, y, delta * d) for x, y, d in pilots])
        angle, magnitude = vectored(total, KNOWN_SHIFT)
        return magnitude, angle

    order = sorted(range(-COARSE_HALF, COARSE_HALF + 1), key=lambda k: (abs(k), k > 0))
    coarse, theta = first_best([k * COARSE_STEP for k in order], known)
    if not fourth:
        return coarse, theta
    alias = first_best([coarse - ALIAS_STEP, coarse + ALIAS_STEP], known)[0] - coarse

    n_known = sum(amag(x, y) for x, y, _ in segments + pilots)
    n_fourth = sum(amag(x, y) for x, y, _ in fourth)

    def fine(delta):
        m_known, angle = known(delta)
        total = turned_sum([(x, y, 4 * delta * d) for x, y, d in fourth])
        # every QPSK point has a fourth power of minus its amplitude, so the sum is taken negated
        along, _ = cordic_rotate(clamp(total[0] >> POWER_SHIFT, 18), clamp(total[1] >> POWER_SHIFT, 18), -4 * angle)
        m_fourth = -along if along < 0 else 0
        return m_known * n_fourth + ((FOURTH_WEIGHT * m_fourth) >> 8) * n_known, angle

    candidates = [coarse + h + j * FINE_STEP for h in (0, alias) for j in range(-FINE_HALF, FINE_HALF + 1)]
    return first_best(candidates, fine)


def hold_jobs(delta, theta, blocks, result):
    """Pilot and payload jobs of the held blocks on the chosen line; the anchor and slope of the last block."""
    jobs = []
    anchor = wrap(theta << 8, 24)
    previous = 0
    slope = delta
    for p, block in enumerate(blocks):
        line = wrap((theta << 8) + delta * (28 + (PILOT_PERIOD + PILOT_SYMBOLS) * (p + 1)), 24)
        if block.faded:
            r, s = previous, 0
        else:
            r = wrap(block.angle - (line >> 8), 16) << 8
            s = ((r - previous) * (FIRST_PILOT_SLOPE if p == 0 else PILOT_SLOPE)) >> 24
        result.residuals.append((r, s, block.faded))
        slope = wrap(delta + s, 24)
        centre = wrap(line + r, 24)
        jobs.append(Job(SYM_PILOT, block.pilots, wrap(centre - 3 * slope - (slope >> 1), 24), slope))
        start = anchor + (32 * slope if p == 0 else 4 * slope) + (slope >> 1)
        jobs.append(Job(SYM_PAYLOAD, block.payload, wrap(start, 24), slope))
        anchor, previous = centre, r
    return jobs, anchor, slope


def track(symbols, uw, constellation, config, result, hold=0, burst_symbols=None, available=None):
    """Loop phase, rotated symbols and pilot residuals; returns the release jobs.

    burst_symbols is the burst's length in symbols when symbols holds fewer, and available, for a truncated
    burst, the number of symbols interpolated before its main pass aborted.
    """
    if burst_symbols is None:
        burst_symbols = len(symbols)
    payload_count = burst_symbols - UW_SYMBOLS
    payload_count -= PILOT_SYMBOLS * (payload_count // (PILOT_PERIOD + PILOT_SYMBOLS))
    has_pilots = payload_count >= PILOT_PERIOD
    holding = hold > 0 and has_pilots
    phi = wrap(uw.mid + 32 * uw.slope + (uw.slope >> 1), 24)
    nu = uw.slope
    steering = not has_pilots
    # after a faded pilot the loop runs on the frequency of the last good one and skips FREEZE_SYMBOLS errors
    frozen = 0
    nu_good = nu
    pending = []
    jobs = [Job(SYM_UW, [(clamp(yr, 12), clamp(yi, 12)) for yr, yi in symbols[:UW_SYMBOLS]],
                wrap(uw.mid - 32 * uw.slope + (uw.slope >> 1), 24), uw.slope)]
    held = []
    pilots = []
    blocks = []
    first_pilot = True
    chosen = None

    kp, ki = config.phase_p, config.phase_i
    if not has_pilots:
        kp, ki = max(kp - OPEN_KP_CUT, 0), max(ki - OPEN_KI_CUT, 0)

    def apply(error):
        nonlocal phi, nu
        phi = wrap(phi + ((wrap(error << 8, 24)) >> kp), 24)
        nu = wrap(nu + ((wrap(error << 8, 24)) >> ki), 24)

    def end_hold():
        nonlocal phi, nu, steering, first_pilot, holding, chosen
        delta, theta = choose_frequency(uw, blocks, constellation == 0)
        chosen = delta
        hold_list, anchor, slope = hold_jobs(delta, theta, blocks, result)
        jobs.extend(hold_list)
        holding = False
        steering = True
        first_pilot = False
        return anchor, slope

    for n in range(UW_SYMBOLS, len(symbols)):
        if holding and available is not None and n >= available:
            break
        position = n - UW_SYMBOLS
        in_period = position % (PILOT_PERIOD + PILOT_SYMBOLS)
        kind = SYM_PILOT if in_period >= PILOT_PERIOD else SYM_PAYLOAD
        yr, yi = symbols[n]
        angle, magnitude = cordic_vector(yr, yi)
        loop_angle = (phi >> 8) & (TURN - 1)
        z = turn_back(yr, yi, loop_angle, 12)
        theta = wrap(angle - loop_angle, 16)
        error = wrap(symbol_error(theta, kind, constellation, magnitude, uw.ring, in_period - PILOT_PERIOD), 16)
        phi = wrap(phi + nu, 24)
        # symbol k sees the errors up to symbol k - 3
        while pending and pending[0][0] + ERROR_DELAY - 1 <= n:
            apply(pending.pop(0)[1])
        if steering and frozen:
            frozen -= 1
        elif steering:
            pending.append((n, error))
        if kind == SYM_PAYLOAD:
            held.append(z)
            continue
        pilots.append(z)
        if len(pilots) < PILOT_SYMBOLS:
            continue
        re = im = 0
        for (pr, pi), (zr, zi) in zip(PILOT, pilots):
            re += pr * zr + pi * zi
            im += pr * zi - pi * zr
        angle_p, level_p = cordic_vector(re, im)
        faded = (level_p * level_p) << 8 < uw.ref + uw.floor
        if holding:
            fourth = fourth_power_terms(held) if constellation == 0 else []
            blocks.append(HeldBlock((re, im), angle_p, faded, pilots, held, fourth))
            held, pilots = [], []
            if len(blocks) == hold:
                anchor, slope = end_hold()
                nu = wrap(nu + slope, 24)
                phi = wrap(phi + anchor + 4 * slope + (slope >> 1), 24)
                nu_good = nu
                frozen = FREEZE_SYMBOLS if faded else 0
            continue
        r = wrap(angle_p << 8, 24)
        s = (r * (FIRST_PILOT_SLOPE if first_pilot else PILOT_SLOPE)) >> 24
        if faded:
            r = s = 0
        result.residuals.append((r, s, faded))
        start = wrap((32 * s if first_pilot else 4 * s) + (s >> 1), 24)
        jobs.append(Job(SYM_PILOT, pilots, r, 0))
        jobs.append(Job(SYM_PAYLOAD, held, start, s))
        if faded:
            # the block's own last errors are still queued and must not steer the restored loop
            nu = nu_good
            pending.clear()
        else:
            nu = wrap(nu + s, 24)
            nu_good = nu
        phi = wrap(phi + r + 4 * s + (s >> 1), 24)
        # before the first pilot the loop has only the UW line, which its own errors correct better
        frozen = FREEZE_SYMBOLS if faded and not first_pilot else 0
        steering = True
        first_pilot = False
        held, pilots = [], []
    if holding and blocks:
        # the hold ends with the burst; a truncated burst aborts in place of the rest
        anchor, slope = end_hold()
        if available is not None:
            held = []
        elif held:
            jobs.append(Job(SYM_PAYLOAD, held, wrap(anchor + 4 * slope + (slope >> 1), 24), slope))
            held = []
    if held:
        jobs.append(Job(SYM_PAYLOAD, held, 0, 0))
    result.chosen = chosen
    return jobs


def release(jobs):
    stream = []
    for job in jobs:
        phase = job.start
        for zr, zi in job.symbols:
            stream.append((job.kind,) + turn_back(zr, zi, (phase >> 8) & (TURN - 1), 12))
            phase = wrap(phase + job.slope, 24)
    return stream


def run_burst(xi, xq, t0, arg_d, modcod, burst_len, config, capture_end=None):
    xi = [int(v) for v in xi]
    xq = [int(v) for v in xq]
    result = BurstResult()
    pre = prepass(xi, xq, t0)
    result.prepass = pre
    result.offset = pre.offset
    start = t0 + ((pre.offset + TIMING_SCALE // 2) >> 12)
    limit_end = start + burst_len + TRUNCATION_MARGIN - 1
    truncated = capture_end is not None and capture_end < start + burst_len + TRUNCATION_MARGIN
    if capture_end is not None:
        limit_end = min(limit_end, capture_end - FILTER_SPAN)
    limit = min(limit_end, len(xi) - 1)
    sample = derotated(xi, xq, t0, arg_d, limit)
    count = burst_len // 2
    reached = []
    symbols = main_pass(sample, t0, pre.offset, pre.lead, count, config, limit if truncated else None, reached)
    available = (reached[0] if reached else count) if truncated else None
    result.interpolants = symbols
    uw = uw_estimate(symbols[:UW_SYMBOLS], config.fade_level)
    result.uw = uw
    jobs = track(symbols, uw, constellation_of(modcod), config, result, config.hold(modcod), count, available)
    # the descriptor leaves with the UW, so it keeps the UW frequency after a hold
    result.freq = wrap(4 * wrap(arg_d, 12) + (uw.slope >> 8), 16)
    result.symbols = release(jobs)
    return result


# stimulus of the unit testbench

def descriptor(slot, modcod, size, bank, freq, timing, fade):
    return (slot | modcod << DESC_MODCOD_LSB | size << DESC_SIZE_LSB | bank << DESC_BANK_LSB
            | (freq & 0xFFFF) << DESC_FREQ_LSB | (timing & 0xFFFF) << DESC_TIMING_LSB | int(fade) << DESC_FADE_BIT)


@dataclass
class Detection:
    release: int
    slot: int
    t0: int
    arg_d: int
    modcod: int
    size: int
    burst_len: int
    bank_ok: bool


@dataclass
class Outcome:
    """What leaves the unit for one detection."""
    detection: Detection
    dropped: bool = False
    truncated: bool = False
    capture_end: int = None
    bank: int = 0
    result: BurstResult = None
    desc: int = 0


def run_stimulus(xi, xq, last, detections, config, banks=None):
    """Every detection in order; banks holds the bank of each grant, by default the request count mod 3.

    config is one Config for every detection or a list with one per detection.
    """
    xi = [int(v) for v in xi]
    xq = [int(v) for v in xq]
    capture_ends = [int(t) for t in np.flatnonzero(last)]
    outcomes = []
    configs = config if isinstance(config, list) else [config] * len(detections)
    if len(configs) != len(detections):
        raise ValueError(f"{len(configs)} configurations for {len(detections)} detections")
    for request, (det, config) in enumerate(zip(detections, configs)):
        outcome = Outcome(det)
        outcomes.append(outcome)
        if not det.bank_ok:
            outcome.dropped = True
            continue
        outcome.bank = request % 3 if banks is None else banks[request]
        ends = [t for t in capture_ends if t >= det.t0]
        end = ends[0] if ends else None
        outcome.capture_end = end
        # a capture end that leaves no samples for the pre-pass abandons it with a timing of zero
        if end is not None and end - FILTER_SPAN < det.t0 + PREPASS_LAST:
            outcome.truncated = True
            outcome.desc = descriptor(det.slot, det.modcod, det.size, outcome.bank, 4 * wrap(det.arg_d, 12), 0,
                                      False)
            continue
        result = run_burst(xi, xq, det.t0, det.arg_d, det.modcod, det.burst_len, config, end)
        outcome.result = result
        start = det.t0 + ((result.offset + TIMING_SCALE // 2) >> 12)
        if end is not None and end < start + det.burst_len + TRUNCATION_MARGIN:
            outcome.truncated = True
        outcome.desc = descriptor(det.slot, det.modcod, det.size, outcome.bank, result.freq, result.offset, False)
    return outcomes
