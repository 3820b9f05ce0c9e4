"""Bit-exact model of the SNR estimator and the demapper, with a float twin.

A burst is given as the symbol stream that enters ``erh_snr``: kinds, I and Q
in stream order (UW, each pilot block followed by the payload segment before
it, then the tail). ``run_burst`` returns what leaves the two units for it.
"""

import functools
import math
from dataclasses import dataclass, field

import numpy as np

from . import air, detect

SYM_UW = 0
SYM_PILOT = 1
SYM_PAYLOAD = 2

CONST_QPSK = 0
CONST_8PSK = 1
CONST_16APSK = 2
CONST_BITS = {CONST_QPSK: 2, CONST_8PSK: 3, CONST_16APSK: 4}

DESC_MODCOD_LSB = 6
DESC_TIMING_LSB = 33
DESC_ESN0_LSB = 49
DESC_FADE_BIT = 65
DESC_ESN0_REF_BIT = 66
DESC_WIDTH = 67

UNIT = 1 << 14
K45 = 23170
C15 = 31651
S15 = 8481
LMIN = -27213
LMAX = 81640
# floor-aided estimate: weight in sixteenths
WEIGHT_FULL = 16
GAIN_ENTRIES = 64
LIMIT30 = (1 << 30) - 1

# thresholds on LDA: (LDD from, mean of LDA and LDC from, LMOM from); None is not used
CHOICE = {
    CONST_QPSK: (12246, None, 5443),
    CONST_8PSK: (17689, None, 5443),
    CONST_16APSK: (20410, 12246, None),
}

# correction of the 16APSK decision estimate, entries 1/8 of a log2 unit apart from DECISION_BASE
DECISION_BASE = 10240
DECISION_SHIFT = 9
DECISION_ENTRIES = 31
DECISION_RING_RATIO = 91
# decision_table() of RING_RATIO 91, which gen_tables.py checks
DECISION_TABLE = (5819, 5662, 5471, 5230, 4959, 4633, 4263, 3845, 3394, 2933, 2483, 2069, 1696, 1375, 1103, 876,
                  689, 537, 414, 314, 236, 174, 127, 90, 63, 42, 28, 18, 11, 7, 4)


def constellation_of(modcod):
    if modcod <= 4:
        return CONST_QPSK
    if modcod <= 8:
        return CONST_8PSK
    return CONST_16APSK


def desc_modcod(desc):
    return (desc >> DESC_MODCOD_LSB) & 0xF


# logarithm and power of two

def _round(value):
    return math.floor(value + 0.5)


LOG_TABLE = [_round(4096 * math.log2(1 + i / 64)) for i in range(65)]
EXP_TABLE = [_round(32768 * 2 ** (j / 64)) for j in range(65)]


def log2_fixed(x):
    x = int(x)
    if x < 0 or x >= 1 << 64:
        raise ValueError(f"log2 input {x} is outside 0 .. 2^64 - 1")
    if x == 0:
        return 0
    m = x.bit_length() - 1
    z = x << (63 - m)
    i = (z >> 57) & 63
    t = (z >> 49) & 255
    return 4096 * m + LOG_TABLE[i] + ((LOG_TABLE[i + 1] - LOG_TABLE[i]) * t + 128) // 256


def exp2_fixed(value):
    value = int(value)
    j = (value >> 6) & 63
    u = value & 63
    mant = EXP_TABLE[j] + ((EXP_TABLE[j + 1] - EXP_TABLE[j]) * u + 32) // 64
    return value >> 12, mant


def amp_ref_word(la):
    a, mant = exp2_fixed(la)
    if a > 11:
        return 4095
    if a < -1:
        return 0
    return min(4095, (mant + (1 << (14 - a))) >> (15 - a))


def llr_scale_word(ls):
    a, mant = exp2_fixed(ls)
    if a >= 0:
        return 127
    if a < -31:
        return 31 << 7
    return ((-a) << 7) | ((mant >> 8) & 127)


def scale_value(word):
    return (128 + (word & 127)) / 2 ** ((word >> 7) + 7)


# ring geometry

@dataclass(frozen=True)
class Geometry:
    r1: int
    r2: int
    c: int
    s1: int = UNIT
    s2: int = UNIT


def ring_geometry(ring_ratio, constellation=CONST_16APSK):
    if constellation != CONST_16APSK:
        return Geometry(UNIT, UNIT, UNIT)
    weight = 1024 + 3 * ring_ratio * ring_ratio
    r1 = 0
    for position in range(15, -1, -1):
        trial = r1 | (1 << position)
        if trial * trial * weight <= 1 << 40:
            r1 = trial
    r2 = r1 * ring_ratio // 32
    s1 = r1 * r1 >> 14
    s2 = r2 * r2 >> 14
    kurtosis = ((s1 * s1 >> 14) + 3 * (s2 * s2 >> 14)) // 4
    # below RING_RATIO 32 the kurtosis passes 2 and the root has no real value
    radicand = ((1 << 15) - kurtosis) << 14
    c = math.isqrt(radicand) if radicand > 0 else 0
    return Geometry(r1, r2, c, s1, s2)


# noise reference of the detector

@dataclass(frozen=True)
class Reference:
    """det_ref, det_ref_age and det_ref_ready at the burst's first symbol, and the SNR_REF fields.

    ERASE and the two erasure margins are taken with the UW's thresholds, the other fields after the last symbol.
    """

    racc: int = 0
    age: int = 0
    ready: bool = False
    enable: bool = True
    age_full: int = 1024
    age_shift: int = 6
    erase: bool = True
    noise_margin: int = 24
    signal_margin: int = 27

    @staticmethod
    def from_register(value, racc=0, age=0, ready=False):
        return Reference(racc, age, bool(ready), bool((value >> 16) & 1), value & 0xFFF, (value >> 12) & 0xF,
                         bool((value >> 17) & 1), (value >> 18) & 0x1F, (value >> 23) & 0x1F)


SNR_REF_RESET = 0xDE36400


def _gain_table():
    taps = [float(v) for v in detect.rrc_taps()]
    total = sum(v * v for v in taps)
    rho = [sum(taps[n] * taps[n + i] for n in range(len(taps) - i)) / total for i in range(4)]
    table = []
    for j in range(GAIN_ENTRIES):
        m = (j + 0.5) / GAIN_ENTRIES
        w = [-m * (m - 1) * (m - 2) / 6, (m + 1) * (m - 1) * (m - 2) / 2,
             -(m + 1) * m * (m - 2) / 2, (m + 1) * m * (m - 1) / 6]
        gain = sum(w[i] * w[k] * rho[abs(i - k)] for i in range(4) for k in range(4))
        table.append(math.floor(32768 * gain + 0.5))
    return table


GAIN_TABLE = _gain_table()


def reference_weight(reference, sn):
    if reference is None or not reference.enable or not reference.ready or sn == 0:
        return 0
    if reference.age <= reference.age_full:
        return WEIGHT_FULL
    return max(0, WEIGHT_FULL - ((reference.age - reference.age_full) >> reference.age_shift))


def desc_gain_index(desc):
    return ((desc >> DESC_TIMING_LSB) >> 6) & 63


# fade flag settings, FADE_LEVEL bits 29:8

@dataclass(frozen=True)
class FadeFlag:
    pilot: int = 128
    level: int = 112
    window: int = 24

    @staticmethod
    def from_register(value):
        return FadeFlag((value >> 8) & 0xFF, (value >> 16) & 0xFF, (value >> 24) & 0x3F)

    def register_bits(self):
        return (self.pilot << 8) | (self.level << 16) | (self.window << 24)


FADE_FLAG_RESET = FadeFlag()


# burst thresholds from the UW

@dataclass(frozen=True)
class Thresholds:
    f: int = 0
    h: int = 0
    n0q: int = 0
    es: int = 0
    fp: int = 0
    hw: int = 0


def burst_thresholds(q, e, fade_level, flag=FADE_FLAG_RESET):
    f = q * fade_level
    h = f >> 17
    n0q = min(LIMIT30, max(e, 0) * 33288 >> 24)
    fp = q * flag.pilot
    hw = min(LIMIT30, q * flag.level >> 17)
    return Thresholds(f, h, n0q, q >> 9, fp, hw)


def ring_gain(amp, radius):
    return ((amp * radius >> 11) + 1) >> 1


# projections in sixteenths of an LSB

def projections(x, y):
    """u, v, a, b, c, d of a symbol, floored after adding half an LSB."""
    x = np.asarray(x, dtype=np.int64)
    y = np.asarray(y, dtype=np.int64)
    u = ((x + y) * K45 + 1024) >> 11
    v = ((x - y) * K45 + 1024) >> 11
    a = (x * C15 + y * S15 + 1024) >> 11
    b = (x * S15 + y * C15 + 1024) >> 11
    c = (x * C15 - y * S15 + 1024) >> 11
    d = (x * S15 - y * C15 + 1024) >> 11
    return dict(x=16 * x, y=16 * y, u=u, v=v, a=a, b=b, c=c, d=d)


# the projection onto each point angle, in degrees, as (sign, name)
ANGLE_PROJECTION = {
    0: (1, "x"), 15: (1, "a"), 45: (1, "u"), 75: (1, "b"), 90: (1, "y"), 105: (-1, "d"),
    135: (-1, "v"), 165: (-1, "c"), 180: (-1, "x"), 195: (-1, "a"), 225: (-1, "u"),
    255: (-1, "b"), 270: (-1, "y"), 285: (1, "d"), 315: (1, "v"), 345: (1, "c"),
}


def point_table(constellation, ring_ratio):
    """Per label: (outer ring, angle in degrees); label bit m-1-j is coded bit j."""
    bits = CONST_BITS[constellation]
    points = air.constellation(bits, ring_ratio / 32)
    table = []
    for point in points:
        angle = int(round(math.degrees(math.atan2(point.imag, point.real)))) % 360
        outer = constellation != CONST_16APSK or abs(point) > 1.0
        table.append((outer, angle))
    return table


# data-aided blocks

def known_bits(kind, index):
    if kind == SYM_UW:
        value, n = air.UW_BITS, index
    else:
        value, n = air.PILOT_BITS, index % air.PILOT_SYMBOLS
    return (value >> (2 * n)) & 1, (value >> (2 * n + 1)) & 1


@dataclass
class DataAided:
    x: int = 0
    e: int = 0
    n: int = 0
    v: int = 0
    limits: Thresholds = field(default_factory=Thresholds)


@dataclass
class Burst:
    """Everything the two units give for one burst."""

    amp: list = field(default_factory=list)
    scale: list = field(default_factory=list)
    llr: list = field(default_factory=list)
    desc_first: int = 0
    desc: int = 0
    esn0: int = 0
    fade: bool = False
    esn0_ref: bool = False
    aborted: bool = False
    held: tuple = (0, 0)
    erased: list = field(default_factory=list)
    estimates: dict = field(default_factory=dict)


def nearest_residual(esn0, ring_ratio=DECISION_RING_RATIO, half=6.0, steps=121):
    """Mean squared distance of a 16APSK symbol in AWGN to its nearest point, over N0, at each linear Es/N0."""
    points = air.constellation(4, ring_ratio / 32)
    grid = np.linspace(-half, half, steps)
    weight = np.exp(-grid ** 2 / 2)
    weight = np.outer(weight, weight) / weight.sum() ** 2
    noise = (grid[None, :] + 1j * grid[:, None]) / math.sqrt(2)
    esn0 = np.asarray(esn0, dtype=float)
    sigma = np.sqrt(1 / esn0)[:, None, None]
    total = np.zeros(len(esn0))
    # one inner point and the two kinds of outer point stand for all sixteen
    for label, share in ((0b1100, 4), (0b0000, 8), (0b1000, 4)):
        received = points[label] + sigma * noise
        nearest = np.min(np.abs(received[..., None] - points) ** 2, axis=-1)
        total += share * np.sum(weight * nearest, axis=(1, 2)) * esn0
    return total / 16


@functools.lru_cache(maxsize=None)
def decision_table(ring_ratio=DECISION_RING_RATIO, iterations=30):
    """Per entry y, 4096 (y - log2 rho) with log2 rho - log2 f(rho) = y, f from nearest_residual."""
    y = (DECISION_BASE + (np.arange(DECISION_ENTRIES) << DECISION_SHIFT)) / 4096
    x = y.copy()
    # the map is a contraction, because log2 f changes by less than half of log2 rho
    for _ in range(iterations):
        x = y + np.log2(nearest_residual(2 ** x, ring_ratio))
    return tuple(int(math.floor(4096 * (a - b) + 0.5)) for a, b in zip(y, x))


def decision_correction(ldp):
    """B of the decision estimate LDP, interpolated in the table and held at its ends."""
    offset = ldp - DECISION_BASE
    last = DECISION_ENTRIES - 1
    if offset < 0:
        return DECISION_TABLE[0]
    if offset >= last << DECISION_SHIFT:
        return DECISION_TABLE[last]
    index = offset >> DECISION_SHIFT
    step = DECISION_TABLE[index + 1] - DECISION_TABLE[index]
    return DECISION_TABLE[index] + ((step * (offset & ((1 << DECISION_SHIFT) - 1))) >> DECISION_SHIFT)


def _choose(constellation, lda, ldd, lmom, ldc=None, count=0):
    ldd_from, mean_from, lmom_from = CHOICE[constellation]
    if lda >= ldd_from:
        return ldd
    if mean_from is not None and lda >= mean_from:
        return (lda + ldc) >> 1
    if constellation == CONST_16APSK and count < air.PILOT_PERIOD:
        return lda
    if lmom_from is not None and lda >= lmom_from:
        return lmom
    return (lmom + lda) >> 1


def floor_aided(reference, gain_index, t_sum, count):
    """LFA and its weight from the detector's noise reference."""
    racc = reference.racc if reference is not None else 0
    n = racc * GAIN_TABLE[gain_index] >> 15
    sn = count * n
    z = 8 * t_sum - sn
    lfa = LMIN if z <= 0 else log2_fixed(z) - log2_fixed(sn)
    return lfa, reference_weight(reference, sn), n


def esn0_fixed(constellation, geometry, da, t_sum, m_sum, count, d_sum, reference=None, gain_index=0,
               kept_sum=None, kept=None):
    """Es/N0 in dB with 8 fraction bits. T, M and S run over every payload symbol, Tk, Sk and D over the kept ones."""
    if kept_sum is None:
        kept_sum, kept = t_sum, count
    h = max(0, t_sum.bit_length() - 1 - 16) if t_sum > 0 else 0
    t = t_sum >> h
    w = m_sum >> (2 * h)
    g = 2 * t * t - count * w
    q = math.isqrt(g) if g > 0 else 0
    d = (geometry.c * t >> 14) - q
    x = max(da.x, 1)
    e = max(da.e, 1)
    et = max(da.e + 128 * kept_sum + 2 * d_sum, 1)
    ed = max(128 * kept_sum + 2 * d_sum, 1)
    lda = 2 * log2_fixed(x) + 24576 - 2 * log2_fixed(da.n) - log2_fixed(e) + log2_fixed(da.v)
    ldd = 2 * log2_fixed(x) + 24576 - 2 * log2_fixed(da.n) - log2_fixed(et) + log2_fixed(da.v + kept)
    ldp = 2 * log2_fixed(x) + 24576 - 2 * log2_fixed(da.n) - log2_fixed(ed) + log2_fixed(kept)
    ldc = ldp - decision_correction(ldp) if kept > 0 else lda
    if q == 0:
        lmom = LMIN
    elif d <= 0:
        lmom = LMAX
    else:
        lmom = log2_fixed(q) - log2_fixed(d)
    lc = _choose(constellation, lda, ldd, lmom, ldc, count)
    lfa, weight, n = floor_aided(reference, gain_index, t_sum, count)
    blended = lc + (weight * (lfa - lc) >> 4) if weight > 0 else lc
    chosen = min(max(blended, LMIN), LMAX)
    db = (chosen * 12330 + 32768) >> 16
    return db, dict(lda=lda, ldd=ldd, lmom=lmom, ldp=ldp, ldc=ldc, lc=lc, lfa=lfa, weight=weight, noise=n, chosen=chosen, q=q, d=d, h=h)


def demap_symbol(x, y, amp, scale_word, constellation, geometry, table, llr_width):
    """Integer max-log LLRs of one payload symbol, coded bit 0 first."""
    bits = CONST_BITS[constellation]
    proj = projections(x, y)
    outer_gain = ring_gain(amp, geometry.r2)
    inner_gain = ring_gain(amp, geometry.r1)
    metrics = []
    for outer, angle in table:
        gain = outer_gain if outer else inner_gain
        sign, name = ANGLE_PROJECTION[angle]
        metrics.append(gain * gain - gain * sign * int(proj[name]))
    e = scale_word >> 7
    f = scale_word & 127
    limit = (1 << (llr_width - 1)) - 1
    llrs = []
    for j in range(bits):
        mask = 1 << (bits - 1 - j)
        min1 = min(m for label, m in enumerate(metrics) if label & mask)
        min0 = min(m for label, m in enumerate(metrics) if not label & mask)
        delta = min1 - min0
        value = (delta * (128 + f) + (1 << (e + 12))) >> (e + 13)
        llrs.append(min(max(value, -limit), limit))
    return llrs


def tap_metric(x, y, amp, constellation, geometry):
    ax = abs(int(x))
    ay = abs(int(y))
    proj = projections(ax, ay)
    u = int(proj["u"])
    if constellation == CONST_QPSK:
        outer_proj = u
    elif constellation == CONST_8PSK:
        outer_proj = max(16 * ax, 16 * ay, u)
    else:
        outer_proj = max(int(proj["a"]), u, int(proj["b"]))
    outer_gain = ring_gain(amp, geometry.r2)
    metric = outer_gain * outer_gain - outer_gain * outer_proj
    if constellation == CONST_16APSK:
        inner_gain = ring_gain(amp, geometry.r1)
        metric = min(metric, inner_gain * inner_gain - inner_gain * u)
    return metric


# fade erasure

ERASE_WINDOW = 24
# 128 sqrt(24), rounded, for margins in eighths
ERASE_ROOT = 627


def erase_threshold(thresholds, reference):
    """Window sum of 16 p below which a window counts as faded, from the UW's N0q and 16 Es."""
    noise_margin = reference.noise_margin if reference is not None else Reference.noise_margin
    signal_margin = reference.signal_margin if reference is not None else Reference.signal_margin
    n = thresholds.n0q
    e = thresholds.es
    noise_side = n * (ERASE_WINDOW * 1024 + noise_margin * ERASE_ROOT) >> 10
    root = math.isqrt(n * (n + 2 * e))
    signal_side = ERASE_WINDOW * (e + n) - (root * (signal_margin * ERASE_ROOT) >> 10)
    return min(noise_side, signal_side)


def erasure_enabled(reference):
    return reference.erase if reference is not None else True


def window_fires(powers, threshold, enabled=True):
    """Whether the window of the last 24 payload symbols ending at each symbol reads as faded."""
    fires = []
    total = 0
    for j, power in enumerate(powers):
        total += 16 * power
        if j >= ERASE_WINDOW:
            total -= 16 * powers[j - ERASE_WINDOW]
        fires.append(enabled and j >= ERASE_WINDOW - 1 and total < threshold)
    return fires


def erased_payload(fires, segments, aborted=False):
    """A symbol is erased when a faded window ending at it or at one of the next 23 symbols of its segment
    covers it. A symbol whose deciding window and segment end never arrive before an abort stays."""
    count = len(fires)
    flags = []
    for k in range(count):
        last = min(k + ERASE_WINDOW - 1, count - 1)
        flags.append(any(fires[j] for j in range(k, last + 1) if segments[j] == segments[k]))
    if aborted and count:
        final = count - 1
        for k in range(count):
            segment_end = (segments[k] + 1) * air.PILOT_PERIOD - 1
            if k + ERASE_WINDOW - 1 > final and segment_end > final:
                flags[k] = False
    return flags


# fade flag

def pilot_low(ci, fp):
    """First stage of the flag: the pilot's in-phase sum at or below the pilot level of the UW's amplitude."""
    return ci <= 0 or ci * ci << 14 < fp


def flag_window_excess(power, thresholds):
    """Power of a payload symbol less the UW's noise estimate and the window level, in 1/16 LSB squared."""
    return 16 * power - thresholds.n0q - thresholds.hw


def flag_side_excess(power, thresholds):
    """The same excess against seven eighths of the window level, for the windows on one side of a block."""
    return 16 * power - thresholds.n0q - (thresholds.hw - (thresholds.hw >> 3))


def direct_flag(thresholds):
    """A faded pilot block raises the flag alone where the UW's noise estimate lies below the fade level."""
    return thresholds.h >= thresholds.n0q


def fade_flag(low_pilots, excess, window, faded_pilots=(), direct=False, side_excess=None):
    """A low pilot whose neighbouring payload, ``window`` symbols each side on air, has a negative excess sum,
    or with ``direct`` a pilot block that the data-aided statistics left out. With ``side_excess`` a low pilot
    is also confirmed by the ``2 window`` symbols wholly before it or wholly after it, the latter only where
    the burst holds all of them."""
    if direct and any(faded_pilots):
        return True
    count = len(excess)
    for block, low in enumerate(low_pilots):
        if not low:
            continue
        if window == 0:
            return True
        end = air.PILOT_PERIOD * (block + 1)
        span = range(max(0, end - window), min(count, end + window))
        if sum(excess[k] for k in span) < 0:
            return True
        if side_excess is None:
            continue
        side = 2 * window
        if sum(side_excess[end - side:end]) < 0:
            return True
        if end + side <= count and sum(side_excess[end:end + side]) < 0:
            return True
    return False


def run_burst(kinds, xi, xq, desc, fade_level, ring_ratio, llr_width, sync_fade=None, aborted=False,
              reference=None, flag=FADE_FLAG_RESET, held=(0, 0)):
    """Integer model of one burst.

    ``desc`` is the descriptor on ``sync_desc`` at the first symbol. Its fade
    bit and ``sync_fade``, the synchronizer's bit at every symbol, do not
    reach the result. ``reference`` is the detector's noise reference with the
    SNR_REF fields (default: not ready) and ``flag`` the fade flag fields of
    FADE_LEVEL. An aborted burst ends after the symbols given. ``held`` is the
    amplitude reference and LLR scale that the output holds from the bursts
    before. Payload ahead of the burst's first known block takes them, as the
    zero symbol of a burst cut before its UW does, and ``result.held`` gives
    them to the next burst.
    """
    constellation = constellation_of(desc_modcod(desc))
    geometry = ring_geometry(ring_ratio, constellation)
    table = point_table(constellation, ring_ratio)

    result = Burst(aborted=aborted)
    da = DataAided()
    block_kind = None
    block_count = 0
    ci = cq = power = 0
    uw_index = pilot_index = 0
    amp, scale = held
    low_pilots = []
    faded_pilots = []
    t_sum = m_sum = count = d_sum = 0
    payload = []

    for kind, x, y in zip(kinds, xi, xq):
        x = int(x)
        y = int(y)
        p = x * x + y * y
        if kind in (SYM_UW, SYM_PILOT):
            if kind == SYM_UW:
                bit_i, bit_q = known_bits(kind, uw_index)
                uw_index += 1
            else:
                bit_i, bit_q = known_bits(kind, pilot_index)
                pilot_index += 1
            if block_kind != kind:
                block_kind, block_count, ci, cq, power = kind, 0, 0, 0, 0
            s_i = 1 - 2 * bit_i
            s_q = 1 - 2 * bit_q
            ci += x * s_i + y * s_q
            cq += y * s_i - x * s_q
            power += p
            block_count += 1
            size = air.UW_SYMBOLS if kind == SYM_UW else air.PILOT_SYMBOLS
            if block_count == size:
                q = ci * ci + cq * cq
                if kind == SYM_UW:
                    e = 128 * power - q
                    da = DataAided(x=ci, e=e, n=64, v=63, limits=burst_thresholds(q, e, fade_level, flag))
                else:
                    low_pilots.append(pilot_low(ci, da.limits.fp))
                    faded_pilots.append(ci <= 0 or ci * ci << 14 < da.limits.f)
                    if not faded_pilots[-1]:
                        da.x += ci
                        da.e += 128 * power - 8 * q
                        da.n += 8
                        da.v += 7
                block_kind = None
                la = log2_fixed(max(da.x, 1)) + 2048 - log2_fixed(da.n)
                ls = 32768 + log2_fixed(da.v) - log2_fixed(max(da.e, 1))
                amp = amp_ref_word(la)
                scale = llr_scale_word(ls)
            continue

        result.amp.append(amp)
        result.scale.append(scale)
        payload.append((x, y, p, len(payload) // air.PILOT_PERIOD))

    threshold = erase_threshold(da.limits, reference)
    fires = window_fires([p for _, _, p, _ in payload], threshold, erasure_enabled(reference))
    result.erased = erased_payload(fires, [s for _, _, _, s in payload], aborted)
    kept_sum = kept = 0
    for (x, y, p, _), amp, scale, erased in zip(payload, result.amp, result.scale, result.erased):
        t_sum += p
        m_sum += p * p
        count += 1
        if erased:
            result.llr.append([0] * CONST_BITS[constellation])
            continue
        result.llr.append(demap_symbol(x, y, amp, scale, constellation, geometry, table, llr_width))
        kept_sum += p
        kept += 1
        d_sum += tap_metric(x, y, amp, constellation, geometry)

    result.held = (result.amp[-1], result.scale[-1]) if result.amp else held
    estimate_mask = (0xFFFF << DESC_ESN0_LSB) | (1 << DESC_FADE_BIT) | (1 << DESC_ESN0_REF_BIT)
    result.desc_first = desc & ~estimate_mask
    if aborted:
        return result
    db, result.estimates = esn0_fixed(constellation, geometry, da, t_sum, m_sum, count, d_sum, reference,
                                      desc_gain_index(desc), kept_sum, kept)
    result.esn0 = db & 0xFFFF
    fade = fade_flag(low_pilots, [flag_window_excess(p, da.limits) for _, _, p, _ in payload], flag.window,
                     faded_pilots, direct_flag(da.limits), [flag_side_excess(p, da.limits) for _, _, p, _ in payload])
    result.fade = fade
    result.esn0_ref = result.estimates["weight"] > 0
    result.desc = result.desc_first | (result.esn0 << DESC_ESN0_LSB) | (int(fade) << DESC_FADE_BIT) \
        | (int(result.esn0_ref) << DESC_ESN0_REF_BIT)
    result.estimates.update(x=da.x, e=da.e, n=da.n, v=da.v, t=t_sum, m=m_sum, s=count, tk=kept_sum, sk=kept,
                            dd=d_sum, erased=sum(result.erased), threshold=threshold)
    return result


# float path of the same estimator

def interpolator_gain(m):
    """Noise power gain of the cubic interpolator at fraction m, unrounded."""
    taps = [float(v) for v in detect.rrc_taps()]
    total = sum(v * v for v in taps)
    rho = [sum(taps[n] * taps[n + i] for n in range(len(taps) - i)) / total for i in range(4)]
    w = [-m * (m - 1) * (m - 2) / 6, (m + 1) * (m - 1) * (m - 2) / 2, -(m + 1) * m * (m - 2) / 2,
         (m + 1) * m * (m - 1) / 6]
    return sum(w[i] * w[k] * rho[abs(i - k)] for i in range(4) for k in range(4))


def erase_threshold_float(n0q, es, reference):
    noise_margin = (reference.noise_margin if reference is not None else Reference.noise_margin) / 8
    signal_margin = (reference.signal_margin if reference is not None else Reference.signal_margin) / 8
    root = math.sqrt(ERASE_WINDOW)
    noise_side = n0q * (ERASE_WINDOW + noise_margin * root)
    signal_side = ERASE_WINDOW * (es + n0q) - signal_margin * root * math.sqrt(n0q * (n0q + 2 * es))
    return min(noise_side, signal_side)


def covering_margins(powers, segments, threshold):
    """Per payload symbol, the window among those that decide it whose sum lies nearest the threshold,
    as (sum less threshold, sum plus the threshold's size)."""
    sums = []
    total = 0.0
    for j, power in enumerate(powers):
        total += 16 * power
        if j >= ERASE_WINDOW:
            total -= 16 * powers[j - ERASE_WINDOW]
        sums.append(total if j >= ERASE_WINDOW - 1 else None)
    margins = []
    for k in range(len(powers)):
        last = min(k + ERASE_WINDOW - 1, len(powers) - 1)
        near = [(sums[j] - threshold, sums[j] + abs(threshold)) for j in range(k, last + 1)
                if segments[j] == segments[k] and sums[j] is not None]
        margins.append(min(near, key=lambda m: abs(m[0])) if near else (math.inf, 0.0))
    return margins


def run_burst_float(kinds, xi, xq, constellation, fade_level, ring_ratio, aborted=False, reference=None,
                    gain_index=0, margins=None, details=None):
    """Same estimator in floating point: exact logs, roots, projections and thresholds.

    Returns the amplitude reference (2 A), LLR scale (2 / N0) and erasure flag
    per payload symbol and the Es/N0 in dB. ``margins``, a list, receives for
    each payload symbol the window sum nearest the erasure threshold among the
    windows that decide it, less the threshold, with the size of the two, and
    ``details``, a dict, the log2 figures.
    """
    gamma = ring_ratio / 32
    if constellation == CONST_16APSK:
        r1 = 2 / math.sqrt(1 + 3 * gamma * gamma)
        r2 = gamma * r1
        kurtosis = (4 * r1 ** 4 + 12 * r2 ** 4) / 16
        c = math.sqrt(max(2 - kurtosis, 0.0))
    else:
        r1 = r2 = c = 1.0
    points = air.constellation(CONST_BITS[constellation], gamma)

    x_sum = e_sum = 0.0
    n = v = 0
    n0q = es = f = 0.0
    ci = cq = power = 0.0
    block_kind = None
    block_count = uw_index = pilot_index = 0
    amp = scale = 0.0
    amps, scales = [], []
    t_sum = m_sum = d_sum = 0.0
    count = 0
    payload = []
    for kind, x, y in zip(kinds, xi, xq):
        x = float(x)
        y = float(y)
        p = x * x + y * y
        if kind in (SYM_UW, SYM_PILOT):
            index = uw_index if kind == SYM_UW else pilot_index
            bit_i, bit_q = known_bits(kind, index)
            if kind == SYM_UW:
                uw_index += 1
            else:
                pilot_index += 1
            if block_kind != kind:
                block_kind, block_count, ci, cq, power = kind, 0, 0.0, 0.0, 0.0
            s_i = 1 - 2 * bit_i
            s_q = 1 - 2 * bit_q
            ci += x * s_i + y * s_q
            cq += y * s_i - x * s_q
            power += p
            block_count += 1
            size = air.UW_SYMBOLS if kind == SYM_UW else air.PILOT_SYMBOLS
            if block_count == size:
                q = ci * ci + cq * cq
                if kind == SYM_UW:
                    x_sum, e_sum, n, v = ci, power - q / 128, 64, 63
                    n0q = 16 * e_sum / 63
                    es = q / 512
                    f = q * fade_level
                elif ci <= 0 or ci * ci * 16384 < f:
                    pass
                else:
                    x_sum += ci
                    e_sum += power - q / 16
                    n += 8
                    v += 7
                block_kind = None
                amplitude = max(x_sum, 1e-9) / (math.sqrt(2) * n)
                n0 = max(e_sum, 1e-9) / v
                amp = 2 * amplitude
                scale = 2 / n0
            continue
        amps.append(amp)
        scales.append(scale)
        payload.append((x, y, p, len(payload) // air.PILOT_PERIOD, amp))

    powers = [entry[2] for entry in payload]
    segments = [entry[3] for entry in payload]
    threshold = erase_threshold_float(n0q, es, reference)
    erased = erased_payload(window_fires(powers, threshold, erasure_enabled(reference)), segments, aborted)
    if margins is not None:
        margins.extend(covering_margins(powers, segments, threshold))
    kept_sum = 0.0
    kept = 0
    for (x, y, p, _, amp), gone in zip(payload, erased):
        t_sum += p
        m_sum += p * p
        count += 1
        if gone:
            continue
        kept_sum += p
        kept += 1
        nearest = np.min(np.abs(complex(x, y) - amp / 2 * points) ** 2)
        d_sum += nearest - p

    if n == 0:
        return np.array(amps), np.array(scales), float("nan"), erased
    amplitude = max(x_sum, 1e-9) / (math.sqrt(2) * n)
    lda = math.log2(amplitude ** 2 / (max(e_sum, 1e-9) / v))
    ldd = math.log2(amplitude ** 2 / ((max(e_sum, 1e-9) + kept_sum + d_sum) / (v + kept)))
    if kept > 0:
        ldp = math.log2(amplitude ** 2 / (max(kept_sum + d_sum, 1e-9) / kept))
        grid = (DECISION_BASE + (np.arange(DECISION_ENTRIES) << DECISION_SHIFT)) / 4096
        ldc = ldp - float(np.interp(ldp, grid, DECISION_TABLE)) / 4096
    else:
        ldc = lda
    g = 2 * t_sum * t_sum - count * m_sum
    q = math.sqrt(g) if g > 0 else 0.0
    d = c * t_sum - q
    lmin, lmax = LMIN / 4096, LMAX / 4096
    if q == 0:
        lmom = lmin
    elif d <= 0:
        lmom = lmax
    else:
        lmom = math.log2(q / d)
    ldd_from, mean_from, lmom_from = (None if v_ is None else v_ / 4096 for v_ in CHOICE[constellation])
    if lda >= ldd_from:
        chosen = ldd
    elif mean_from is not None and lda >= mean_from:
        chosen = (lda + ldc) / 2
    elif constellation == CONST_16APSK and count < air.PILOT_PERIOD:
        chosen = lda
    elif lmom_from is not None and lda >= lmom_from:
        chosen = lmom
    else:
        chosen = (lmom + lda) / 2
    noise = (reference.racc if reference is not None else 0) / 8 * interpolator_gain((gain_index + 0.5) / 64)
    weight = reference_weight(reference, count * noise)
    if details is not None:
        details.update(lda=lda, ldd=ldd, lmom=lmom, ldc=ldc, lc=chosen, weight=weight)
    if weight > 0:
        mean = t_sum / count
        lfa = math.log2((mean - noise) / noise) if mean > noise else lmin
        chosen += weight * (lfa - chosen) / 16
    chosen = min(max(chosen, lmin), lmax)
    return np.array(amps), np.array(scales), 10 * math.log10(2) * chosen, erased


def demap_float(x, y, amp, scale_word, constellation, ring_ratio, llr_width):
    """Float max-log LLRs on the demapper's own inputs, unrounded and unsaturated."""
    geometry = ring_geometry(ring_ratio, constellation)
    points = []
    for outer, angle in point_table(constellation, ring_ratio):
        radius = (geometry.r2 if outer else geometry.r1) / UNIT
        points.append(radius * complex(math.cos(math.radians(angle)), math.sin(math.radians(angle))))
    points = np.array(points)
    received = complex(x, y)
    distance = np.abs(received - amp / 2 * points) ** 2
    bits = CONST_BITS[constellation]
    labels = np.arange(len(points))
    scale = scale_value(scale_word)
    llrs = []
    for j in range(bits):
        one = (labels >> (bits - 1 - j)) & 1 == 1
        llrs.append(scale * (distance[one].min() - distance[~one].min()))
    return llrs
