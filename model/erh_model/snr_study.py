"""Float study of the low-end Es/N0 estimators and of the fade tests.

Run from the repository root as ``python3 -m model.erh_model.snr_study``.
"""

import argparse
import math
import multiprocessing
import os

import numpy as np

from . import air, snr_demap
from .fade_study import fade_point, fade_points

QPSK_PAYLOAD = 1542
QPSK_PILOTS = 6
APSK_PAYLOAD = 2051
APSK_PILOTS = 8
KNOWN_UW = 64
SHORT_PAYLOAD = 390
SHORT_PILOTS = 1
POINTS_DB = (-2, -1, 0, 2, 4, 6, 8, 12, 16)
ML_UP_TO_DB = 0
LOW_END_DB = 4
BURSTS = (("QPSK 1/3 K=1024", 2, QPSK_PAYLOAD, QPSK_PILOTS),
          ("16APSK 3/4 K=6144", 4, APSK_PAYLOAD, APSK_PILOTS),
          ("QPSK 1/3 K=256", 2, SHORT_PAYLOAD, SHORT_PILOTS))

BLOCK_POWERS = 1024
# relative spread of the detector's averaged noise reference
REFERENCE_SPREAD = 0.011
REFERENCE_SHIFT = 3
FLOOR_SHIFT = 11


# interpolator noise gain

def rrc_integer_taps():
    return np.array([4, 1, -8, 6, 13, -18, -18, 41, 23, -90, -25, 304, 511,
                     304, -25, -90, 23, 41, -18, -18, 13, 6, -8, 1, 4], dtype=float)


def noise_correlation(lags=4):
    taps = rrc_integer_taps()
    full = np.correlate(taps, taps, "full")
    centre = len(taps) - 1
    return full[centre:centre + lags] / full[centre]


def lagrange_weights(mu):
    return np.array([-mu * (mu - 1) * (mu - 2) / 6, (mu + 1) * (mu - 1) * (mu - 2) / 2,
                     -(mu + 1) * mu * (mu - 2) / 2, (mu + 1) * mu * (mu - 1) / 6])


def interpolator_gain(mu):
    """Noise power at a symbol instant with fraction mu over the filter output's."""
    rho = noise_correlation()
    weights = lagrange_weights(np.asarray(mu, dtype=float))
    matrix = np.array([[rho[abs(i - j)] for j in range(4)] for i in range(4)])
    return np.einsum("i...,ij,j...->...", weights, matrix, weights)


# bursts

def constellation_points(bits):
    return air.constellation(bits)


def draw_bursts(rng, bits, payload, pilots, esn0_db, bursts):
    """Known and payload symbols of unit power with complex noise of power N0 = 10^(-Es/N0 / 10)."""
    n0 = 10 ** (-esn0_db / 10)
    known = KNOWN_UW + 8 * pilots
    points = constellation_points(bits)
    labels = rng.integers(0, len(points), size=(bursts, payload))
    symbols = points[labels]
    known_symbols = np.exp(1j * np.pi / 4 * (1 + 2 * rng.integers(0, 4, size=(bursts, known))))
    noise = (rng.standard_normal((bursts, known + payload)) + 1j * rng.standard_normal((bursts, known + payload)))
    noise *= math.sqrt(n0 / 2)
    received_known = known_symbols + noise[:, :known]
    received = symbols + noise[:, known:]
    return known_symbols, received_known, received, n0


def errors_db(estimate, esn0_db):
    error = 10 * np.log10(np.maximum(estimate, 1e-6)) - esn0_db
    return float(np.mean(error)), float(np.std(error, ddof=1))


# data-aided estimate with the block means removed, as in the unit

def data_aided(known_symbols, received_known, pilots):
    derotated = received_known * np.conj(known_symbols)
    blocks = [(0, KNOWN_UW)] + [(KNOWN_UW + 8 * p, KNOWN_UW + 8 * p + 8) for p in range(pilots)]
    coherent = np.zeros(derotated.shape[0])
    residual = np.zeros(derotated.shape[0])
    dof = 0
    for start, stop in blocks:
        block = derotated[:, start:stop]
        mean = block.mean(axis=1)
        coherent += np.real(block.sum(axis=1))
        residual += np.sum(np.abs(block - mean[:, None]) ** 2, axis=1)
        dof += stop - start - 1
    amplitude = coherent / derotated.shape[1]
    return amplitude, residual / dof


# option a: maximum likelihood over known and payload symbols, by expectation-maximization

def ml_estimate(bits, known_symbols, received_known, received, iterations):
    points = constellation_points(bits)
    derotated = received_known * np.conj(known_symbols)
    count = derotated.shape[1] + received.shape[1]
    power = (np.sum(np.abs(derotated) ** 2, axis=1) + np.sum(np.abs(received) ** 2, axis=1)) / count
    amplitude = np.maximum(np.real(derotated.mean(axis=1)), 0.05)
    n0 = np.maximum(power - amplitude ** 2, 1e-3)
    point_power = np.mean(np.abs(points) ** 2)
    for _ in range(iterations):
        distance = np.abs(received[:, :, None] - amplitude[:, None, None] * points[None, None, :]) ** 2
        logits = -distance / n0[:, None, None]
        logits -= logits.max(axis=2, keepdims=True)
        weights = np.exp(logits)
        weights /= weights.sum(axis=2, keepdims=True)
        soft = weights @ points
        soft_power = weights @ (np.abs(points) ** 2)
        correlation = np.real(derotated.sum(axis=1)) + np.sum(np.real(received * np.conj(soft)), axis=1)
        energy = derotated.shape[1] + np.sum(soft_power, axis=1)
        amplitude = np.maximum(correlation / energy, 0.05)
        n0 = np.maximum(power - amplitude ** 2 * energy / count, 1e-3)
    return amplitude ** 2 * point_power / n0


# option b: payload power minus the reference noise measured outside bursts

def block_mean_spread(rng, blocks=400):
    """Relative standard deviation of a block mean of filter-output noise powers."""
    taps = rrc_integer_taps()
    length = blocks * BLOCK_POWERS + len(taps)
    white = rng.standard_normal(length) + 1j * rng.standard_normal(length)
    filtered = np.convolve(white, taps, "valid")[:blocks * BLOCK_POWERS]
    powers = np.abs(filtered) ** 2
    means = powers.reshape(blocks, BLOCK_POWERS).mean(axis=1)
    return float(np.std(means) / np.mean(powers))


def reference_errors(rng, bursts, spread, history=48):
    """Relative error of the averaged block means, 1/8 weight per new block."""
    means = 1 + spread * rng.standard_normal((bursts, history))
    reference = means[:, 0].copy()
    for block in range(1, history):
        reference += (means[:, block] - reference) / (1 << REFERENCE_SHIFT)
    return reference


def gated_floor_errors(rng, bursts, spread_sample, reload):
    """The gated floor with its gate bias taken out, steady or left at an escape reload."""
    if reload:
        return rng.uniform(0.95, 1.04, bursts) / 0.97
    effective = spread_sample / math.sqrt(2 ** (FLOOR_SHIFT + 1))
    return 1 + effective * rng.standard_normal(bursts)


def floor_aided(rng, received, n0, reference, table_bins=64):
    """Es/N0 of the symbols from their mean power and the reference corrected by the mu table.

    The symbols carry noise of power n0; the reference measured the filter
    output, whose noise is that over the interpolator's gain at the burst's mu.
    """
    bursts = received.shape[0]
    mu = rng.uniform(0, 1, bursts)
    gain = interpolator_gain(mu)
    table = interpolator_gain((np.floor(mu * table_bins) + 0.5) / table_bins)
    power = np.mean(np.abs(received) ** 2, axis=1)
    n0_symbol = n0 * reference * table / gain
    es = power - n0_symbol
    return np.maximum(es, 1e-6) / n0_symbol


def combined_reference(constellation_bits, received, n0, amplitude, noise_da):
    """Current unit's low-end form: payload moments averaged with the data-aided figure."""
    power = np.abs(received) ** 2
    t = power.sum(axis=1)
    m = (power ** 2).sum(axis=1)
    count = power.shape[1]
    points = constellation_points(constellation_bits)
    kurtosis = np.mean(np.abs(points) ** 4)
    g = 2 * t * t - count * m
    q = np.sqrt(np.maximum(g, 0))
    d = math.sqrt(max(2 - kurtosis, 0.0)) * t - q
    lmom = np.log2(np.maximum(q, 1e-9) / np.maximum(d, 1e-9))
    lda = np.log2(np.maximum(amplitude, 1e-6) ** 2 / noise_da)
    return 2 ** ((lmom + lda) / 2)


# fade tests

def pilot_fade_rates(rng, esn0_db, fade_level, trials):
    """False and missed pilot fades: in-phase sum, coherent power less N0 / 8, mean power less N0.

    The pilot keeps the phase error of its own 8-symbol estimate, as after the synchronizer.
    """
    n0 = 10 ** (-esn0_db / 10)
    noise = (rng.standard_normal((trials, 8)) + 1j * rng.standard_normal((trials, 8))) * math.sqrt(n0 / 2)
    noise_estimate = n0 * (1 + rng.standard_normal(trials) / math.sqrt(2 * 63))
    phase = rng.standard_normal(trials) * math.sqrt(n0 / 16)
    rates = {}
    for name, gain in (("clean", 1.0), ("faded", 10 ** (-30 / 20))):
        block = gain * np.exp(1j * phase)[:, None] + noise
        mean = block.mean(axis=1)
        inphase = (mean.real <= 0) | (mean.real ** 2 < fade_level)
        coherent = np.abs(mean) ** 2 - noise_estimate / 8 < fade_level
        mean_power = np.mean(np.abs(block) ** 2, axis=1) - noise_estimate < fade_level
        rates[name] = tuple(float(np.mean(test)) for test in (inphase, coherent, mean_power))
    return rates


ERASE_WINDOW = 24
FADE_PAYLOAD = 600


def erasure_rates(rng, bits, esn0_db, trials, noise_margin=3.0, signal_margin=3.375):
    """Share of faded and of clean payload symbols erased, with a 30 dB fade of 48 payload symbols across the
    first pilot block and the thresholds from a 64-symbol UW."""
    n0 = 10 ** (-esn0_db / 10)
    points = constellation_points(bits)
    received = points[rng.integers(0, len(points), size=(trials, FADE_PAYLOAD))]
    start = air.PILOT_PERIOD - 24
    received[:, start:start + 48] *= 10 ** (-30 / 20)
    received += (rng.standard_normal(received.shape) + 1j * rng.standard_normal(received.shape)) * math.sqrt(n0 / 2)
    uw = 1 + (rng.standard_normal((trials, KNOWN_UW)) + 1j * rng.standard_normal((trials, KNOWN_UW))) * math.sqrt(
        n0 / 2)
    mean = uw.mean(axis=1)
    es = np.abs(mean) ** 2
    noise = np.sum(np.abs(uw - mean[:, None]) ** 2, axis=1) / (KNOWN_UW - 1)
    root = math.sqrt(ERASE_WINDOW)
    threshold = np.minimum(noise * (ERASE_WINDOW + noise_margin * root),
                           ERASE_WINDOW * (es + noise) - signal_margin * root * np.sqrt(noise * (noise + 2 * es)))
    total = np.cumsum(np.abs(received) ** 2, axis=1)
    total = np.concatenate([np.zeros((trials, 1)), total], axis=1)
    fires = np.zeros(received.shape, dtype=bool)
    fires[:, ERASE_WINDOW - 1:] = (total[:, ERASE_WINDOW:] - total[:, :-ERASE_WINDOW]) < threshold[:, None]
    segment = np.arange(FADE_PAYLOAD) // air.PILOT_PERIOD
    erased = np.zeros(received.shape, dtype=bool)
    for k in range(FADE_PAYLOAD):
        last = min(k + ERASE_WINDOW - 1, (segment[k] + 1) * air.PILOT_PERIOD - 1, FADE_PAYLOAD - 1)
        erased[:, k] = fires[:, k:last + 1].any(axis=1)
    clear = np.ones(FADE_PAYLOAD, dtype=bool)
    clear[start - ERASE_WINDOW:start + 48 + ERASE_WINDOW] = False
    return float(np.mean(erased[:, start:start + 48])), float(np.mean(erased[:, clear]))


def inner_run_erased(esn0_db=16.0, trials=20000, seed=5):
    """Windows of 24 inner-ring 16APSK symbols at high Es/N0 that the noise margin erases."""
    rng = np.random.default_rng(seed)
    n0 = 10 ** (-esn0_db / 10)
    inner = np.abs(constellation_points(4)).min()
    noise = (rng.standard_normal((trials, ERASE_WINDOW)) + 1j * rng.standard_normal((trials, ERASE_WINDOW)))
    power = np.abs(inner * np.exp(1j * np.pi / 4) + noise * math.sqrt(n0 / 2)) ** 2
    return float(np.mean(power.sum(axis=1) < n0 * (ERASE_WINDOW + 3 * math.sqrt(ERASE_WINDOW))))


# fade flag over whole bursts, bit-exact to the unit

FLAG_FADE_DB = 30
FLAG_FADE_SYMBOLS = 56
FLAG_STEPS_DB = (0, 1, 2, 4, 8)
FLAG_PLACES = ("first", "middle", "last")
# the fade centred on the block, or the block and the payload wholly before or wholly after it
FLAG_ALIGNS = ("centred", "before", "after")
THRESHOLDS = os.path.join(air.ROOT, "dv", "top", "erh_traffic_thresholds.svh")


def traffic_thresholds(path=THRESHOLDS):
    """Es/N0 of FER 1e-2 per MODCOD, from the include that model/traffic_thresholds.py writes."""
    table = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) == 3 and words[1] == "return" and words[0].rstrip(":").isdigit():
                table[int(words[0].rstrip(":"))] = float(words[2].rstrip(";"))
    if len(table) != len(air.MODCODS):
        raise ValueError(f"{path}: {len(table)} thresholds for {len(air.MODCODS)} MODCODs")
    return table


def _known(value, count):
    bits_i = np.array([(value >> (2 * n)) & 1 for n in range(count)])
    bits_q = np.array([(value >> (2 * n + 1)) & 1 for n in range(count)])
    return bits_i, bits_q


def flag_bursts(rng, modcod, k, esn0_db, bursts, faded=None, ring_ratio=91, fade_symbols=FLAG_FADE_SYMBOLS,
                align="centred"):
    """Integer symbols of whole bursts as the unit bench draws them, optionally with a 30 dB fade of 56
    symbols across the first, middle or last pilot block, centred on it or with one of its edges at the
    block's. Returns UW, pilot and payload symbols and the noise power of each burst in LSB squared."""
    bits, _ = air.MODCODS[modcod]
    count = air.payload_symbols(k, modcod)
    pilots = count // air.PILOT_PERIOD
    points = air.constellation(bits, ring_ratio / 32)
    amplitude = rng.uniform(300, 500, bursts)
    sigma = amplitude * math.sqrt(0.5 * 10 ** (-esn0_db / 10))
    uw_i, uw_q = _known(air.UW_BITS, air.UW_SYMBOLS)
    pilot_i, pilot_q = _known(air.PILOT_BITS, air.PILOT_SYMBOLS)
    uw = ((1 - 2 * uw_i) + 1j * (1 - 2 * uw_q)) / math.sqrt(2)
    pilot = ((1 - 2 * pilot_i) + 1j * (1 - 2 * pilot_q)) / math.sqrt(2)
    payload = points[rng.integers(0, len(points), (bursts, count))]

    index = np.arange(count)
    payload_air = air.UW_SYMBOLS + index + air.PILOT_SYMBOLS * (index // air.PILOT_PERIOD)
    block = np.arange(pilots)[:, None]
    pilot_air = air.UW_SYMBOLS + air.PILOT_PERIOD * (block + 1) + air.PILOT_SYMBOLS * block + \
        np.arange(air.PILOT_SYMBOLS)[None, :]
    payload_gain = np.ones(count)
    pilot_gain = np.ones((pilots, air.PILOT_SYMBOLS))
    if faded is not None:
        centre = {"first": 0, "middle": pilots // 2, "last": pilots - 1}[faded]
        first = air.UW_SYMBOLS + air.PILOT_PERIOD * (centre + 1) + air.PILOT_SYMBOLS * centre - \
            {"centred": (fade_symbols - air.PILOT_SYMBOLS) // 2, "before": fade_symbols - air.PILOT_SYMBOLS,
             "after": 0}[align]
        gain = 10 ** (-FLAG_FADE_DB / 20)
        payload_gain = np.where((payload_air >= first) & (payload_air < first + fade_symbols), gain, 1.0)
        pilot_gain = np.where((pilot_air >= first) & (pilot_air < first + fade_symbols), gain, 1.0)

    def receive(clean):
        shape = (bursts,) + (1,) * (clean.ndim - 1)
        noise = rng.standard_normal(clean.shape) + 1j * rng.standard_normal(clean.shape)
        value = amplitude.reshape(shape) * clean + sigma.reshape(shape) * noise
        return (np.clip(np.floor(value.real + 0.5), -2047, 2047).astype(np.int64),
                np.clip(np.floor(value.imag + 0.5), -2047, 2047).astype(np.int64))

    received_uw = receive(np.broadcast_to(uw, (bursts, air.UW_SYMBOLS)))
    received_pilots = receive(np.broadcast_to(pilot * pilot_gain, (bursts, pilots, air.PILOT_SYMBOLS)))
    received_payload = receive(payload * payload_gain[None, :])
    return received_uw, received_pilots, received_payload, 2 * sigma ** 2


def stream_of(received_uw, received_pilots, received_payload, burst):
    """Kinds, I and Q of one burst in stream order: UW, each pilot block and the segment before it, tail."""
    kinds, xi, xq = [], [], []
    kinds += [snr_demap.SYM_UW] * air.UW_SYMBOLS
    xi += list(received_uw[0][burst])
    xq += list(received_uw[1][burst])
    pilots = received_pilots[0].shape[1]
    count = received_payload[0].shape[1]
    for block in range(pilots):
        kinds += [snr_demap.SYM_PILOT] * air.PILOT_SYMBOLS
        xi += list(received_pilots[0][burst, block])
        xq += list(received_pilots[1][burst, block])
        segment = slice(block * air.PILOT_PERIOD, (block + 1) * air.PILOT_PERIOD)
        kinds += [snr_demap.SYM_PAYLOAD] * air.PILOT_PERIOD
        xi += list(received_payload[0][burst, segment])
        xq += list(received_payload[1][burst, segment])
    kinds += [snr_demap.SYM_PAYLOAD] * (count - pilots * air.PILOT_PERIOD)
    xi += list(received_payload[0][burst, pilots * air.PILOT_PERIOD:])
    xq += list(received_payload[1][burst, pilots * air.PILOT_PERIOD:])
    return kinds, xi, xq


def flag_of_bursts(received_uw, received_pilots, received_payload, noise, flag, reference=None, level=64):
    """The unit's fade flag of every burst, in the integer arithmetic of snr_demap.run_burst.

    With ``reference``, a random generator, the UW's noise estimate is replaced by the burst's true noise
    with the detector reference's relative spread, to show what a better noise figure would give.
    """
    uw_i, uw_q = _known(air.UW_BITS, air.UW_SYMBOLS)
    pilot_i, pilot_q = _known(air.PILOT_BITS, air.PILOT_SYMBOLS)
    x, y = received_uw
    sign_i, sign_q = 1 - 2 * uw_i, 1 - 2 * uw_q
    ci = (x * sign_i + y * sign_q).sum(axis=1)
    cq = (y * sign_i - x * sign_q).sum(axis=1)
    q = ci * ci + cq * cq
    e = 128 * (x * x + y * y).sum(axis=1) - q
    n0q = np.minimum(snr_demap.LIMIT30, (np.maximum(e, 0) * 33288) >> 24)
    if reference is not None:
        spread = 1 + REFERENCE_SPREAD * reference.standard_normal(len(noise))
        n0q = np.floor(16 * noise * spread).astype(np.int64)
    hw = np.minimum(snr_demap.LIMIT30, (q * flag.level) >> 17)
    x, y = received_pilots
    sign_i, sign_q = 1 - 2 * pilot_i, 1 - 2 * pilot_q
    pilot_ci = (x * sign_i + y * sign_q).sum(axis=2)
    low = (pilot_ci <= 0) | ((pilot_ci * pilot_ci) << 14 < (q * flag.pilot)[:, None])
    faded = (pilot_ci <= 0) | ((pilot_ci * pilot_ci) << 14 < (q * level)[:, None])
    direct = (((q * level) >> 17) >= n0q) & faded.any(axis=1)
    if flag.window == 0:
        return direct | low.any(axis=1)
    x, y = received_payload
    count = x.shape[1]
    pilots = pilot_ci.shape[1]
    excess = 16 * (x * x + y * y) - (n0q + hw)[:, None]
    running = np.concatenate([np.zeros((x.shape[0], 1), np.int64), np.cumsum(excess, axis=1)], axis=1)
    ends = air.PILOT_PERIOD * (np.arange(pilots) + 1)
    sums = running[:, np.minimum(count, ends + flag.window)] - running[:, np.maximum(0, ends - flag.window)]
    # the windows of twice the length wholly on one side, against seven eighths of the level
    side = 2 * flag.window
    side_excess = excess + (hw >> 3)[:, None]
    side_running = np.concatenate([np.zeros((x.shape[0], 1), np.int64), np.cumsum(side_excess, axis=1)], axis=1)
    before = side_running[:, ends] - side_running[:, ends - side] < 0
    after_end = np.minimum(count, ends + side)
    after = (side_running[:, after_end] - side_running[:, ends] < 0) & (ends + side <= count)
    return direct | (low & ((sums < 0) | before | after)).any(axis=1)


def flag_rates(rng, modcod, k, esn0_db, bursts, flags, reference=False):
    """Share of unfaded bursts flagged and of bursts faded at each place and alignment left unflagged, per
    setting. A fade after the last block is left out where the burst ends less than its length after it."""
    clean = flag_bursts(rng, modcod, k, esn0_db, bursts)
    tail = air.payload_symbols(k, modcod) % air.PILOT_PERIOD
    cases = [(place, align) for align in FLAG_ALIGNS for place in FLAG_PLACES
             if not (place == "last" and align == "after" and tail < FLAG_FADE_SYMBOLS - air.PILOT_SYMBOLS)]
    faded = {case: flag_bursts(rng, modcod, k, esn0_db, bursts, case[0], align=case[1]) for case in cases}
    noise_rng = rng if reference else None
    rates = []
    for flag in flags:
        false = float(np.mean(flag_of_bursts(*clean, flag, noise_rng)))
        missed = {case: 1 - float(np.mean(flag_of_bursts(*faded[case], flag, noise_rng))) for case in cases}
        rates.append((false, missed))
    return rates


def flag_self_check(rng, flag, bursts=4, level=64):
    """The vectorized flag against snr_demap.run_burst on a few bursts of each kind."""
    for modcod, k, esn0_db, place, symbols, align in ((0, 256, 0.0, "first", 56, "centred"),
                                                      (0, 1024, 0.4, "last", 56, "centred"),
                                                      (1, 1024, 2.7, "middle", 56, "centred"),
                                                      (10, 2048, 12.5, "middle", 56, "centred"),
                                                      (0, 1024, 0.4, None, 56, "centred"),
                                                      (0, 1024, 8.0, "middle", 12, "centred"),
                                                      (0, 1024, 4.0, "first", 12, "centred"),
                                                      (0, 1024, 0.4, "middle", 56, "before"),
                                                      (0, 2048, 1.4, "first", 56, "after"),
                                                      (0, 1024, 1.4, "last", 56, "after")):
        received = flag_bursts(rng, modcod, k, esn0_db, bursts, place, fade_symbols=symbols, align=align)
        fast = flag_of_bursts(*received, flag)
        desc = modcod << snr_demap.DESC_MODCOD_LSB
        for burst in range(bursts):
            kinds, xi, xq = stream_of(*received[:3], burst)
            exact = snr_demap.run_burst(kinds, xi, xq, desc, level, 91, 6, flag=flag).fade
            if exact != bool(fast[burst]):
                raise AssertionError(f"MODCOD {modcod} K {k} burst {burst}: model flag {exact}, study {fast[burst]}")


def flag_study(bursts, seed, sizes, settings, reference=False, modcods=None, lowest=None):
    rng = np.random.default_rng(seed)
    chosen = snr_demap.FADE_FLAG_RESET
    flag_self_check(rng, chosen)
    alone = snr_demap.FadeFlag(pilot=chosen.pilot, level=chosen.level, window=0)
    settings = [chosen, alone] + list(settings)
    points = fade_points()
    noise = "the true noise with the reference's spread" if reference else "the UW's noise estimate"
    start = "the FER 1e-2 point of each MODCOD and size at the reset decoder setting" if lowest is None else \
        f"{lowest} dB"
    lines = [f"fade flag over {bursts:,} bursts a point, 30 dB over 56 symbols across the first, middle or "
             f"last pilot block, centred on it or wholly before or after it with the block, from {start}, "
             f"{noise}; a fade after the last block is left out (-) where the burst ends sooner"]
    columns = " | ".join(f"{align} {place}" for align in FLAG_ALIGNS for place in FLAG_PLACES)
    lines.append(f"| MODCOD | K | Es/N0 | pilot | level | window | unfaded flagged | {columns} |")
    lines.append("| --- " * (7 + len(FLAG_ALIGNS) * len(FLAG_PLACES)) + "|")
    for line in lines:
        print(line, flush=True)
    for k in sizes:
        for modcod in modcods if modcods is not None else range(len(air.MODCODS)):
            if air.payload_symbols(k, modcod) < air.PILOT_PERIOD:
                continue
            point = fade_point(points, modcod, k) if lowest is None else lowest
            for step in FLAG_STEPS_DB:
                esn0_db = point + step
                rates = flag_rates(rng, modcod, k, esn0_db, bursts, settings, reference)
                for flag, (false, missed) in zip(settings, rates):
                    cells = " | ".join([f"{false:.3f}"] + [f"{missed[(place, align)]:.3f}"
                                                          if (place, align) in missed else "-"
                                                          for align in FLAG_ALIGNS for place in FLAG_PLACES])
                    lines.append(f"| {modcod} | {k} | {esn0_db:.1f} | {flag.pilot} | {flag.level} | {flag.window} | "
                                 f"{cells} |")
                    print(lines[-1], flush=True)
    return "\n".join(lines)


# report

def study(bursts, seed, iterations):
    rng = np.random.default_rng(seed)
    spread = block_mean_spread(rng)
    sample_spread = spread * math.sqrt(BLOCK_POWERS)
    lines = []
    lines.append(f"block mean of 1,024 filter-output noise powers: relative std {spread:.4f}")
    reference = reference_errors(rng, 20000, spread)
    lines.append(f"reference (1/8 per block): relative std {np.std(reference):.4f}, "
                 f"mean {np.mean(reference):.4f}")
    gains = [float(interpolator_gain(m)) for m in (0.0, 0.25, 0.5)]
    lines.append("interpolator noise gain at mu 0, 1/4, 1/2: " + ", ".join(f"{g:.4f}" for g in gains))
    lines.append("")
    lines.append("Es/N0 error in dB (bias / std) over %d bursts a point" % bursts)
    header = ("| burst | Es/N0 | (LDA + LMOM) / 2 | ML (a) | floor, fresh ref (b) | "
              "gated floor, corrected | gated floor, reload |")
    lines.append(header)
    lines.append("| --- | --- | --- | --- | --- | --- | --- |")
    for name, bits, payload, pilots in BURSTS:
        for esn0_db in POINTS_DB:
            known, received_known, received, n0 = draw_bursts(rng, bits, payload, pilots, esn0_db, bursts)
            amplitude, noise_da = data_aided(known, received_known, pilots)
            if esn0_db <= LOW_END_DB:
                cells = [errors_db(combined_reference(bits, received, n0, amplitude, noise_da), esn0_db)]
            else:
                cells = [None]
            if esn0_db <= ML_UP_TO_DB and (bits == 2 or esn0_db == POINTS_DB[0]):
                cells.append(errors_db(ml_estimate(bits, known, received_known, received, iterations), esn0_db))
            else:
                cells.append(None)
            cells.append(errors_db(floor_aided(rng, received, n0, reference_errors(rng, bursts, spread)), esn0_db))
            cells.append(errors_db(floor_aided(rng, received, n0,
                                               gated_floor_errors(rng, bursts, sample_spread, False)), esn0_db))
            cells.append(errors_db(floor_aided(rng, received, n0,
                                               gated_floor_errors(rng, bursts, sample_spread, True)), esn0_db))
            text = " | ".join("-" if c is None else f"{c[0]:+.2f} / {c[1]:.2f}" for c in cells)
            lines.append(f"| {name} | {esn0_db} | {text} |")
    lines.append("")
    lines.append("pilot fade test, FADE_LEVEL 0.25: false and missed per pilot block for the in-phase sum, "
                 "the coherent power less N0 / 8 and the mean power less N0")
    for esn0_db in (-2, -1, 0, 2, 3, 4, 6):
        rates = pilot_fade_rates(rng, esn0_db, 0.25, 400000)
        false = ", ".join(f"{v:.5f}" for v in rates["clean"])
        missed = ", ".join(f"{1 - v:.5f}" for v in rates["faded"])
        lines.append(f"  {esn0_db:+d} dB: false {false}; missed {missed}")
    lines.append("")
    lines.append("erasure of 24-symbol windows, margins 3 and 3.375: (faded erased, clean erased), 30 dB fade "
                 "of 56 symbols across a pilot block, at the FER 1e-2 point and 2 dB above it")
    points = fade_points()
    for bits, label, modcod, k in ((2, "QPSK", 0, 1024), (3, "8PSK", 7, 2048), (4, "16APSK", 10, 6144)):
        point = fade_point(points, modcod, k)
        for esn0_db in (point, point + 2, 8.0) if bits == 2 else (point, point + 2):
            faded, clean = erasure_rates(rng, bits, esn0_db, 2000)
            lines.append(f"  {label} {esn0_db:+.1f} dB: {faded:.4f} / {clean:.5f}")
    lines.append(f"  16APSK runs of 24 inner-ring symbols at 16 dB erased: {inner_run_erased():.4f}")
    return "\n".join(lines)


# whole bursts through the model chain

CHAIN_CASES = "9:1408,9:2816,10:2816,11:256"
CHAIN_POINTS = "8,9,10,11,12,13,14,15,16"
CHAIN_OFFSET = 0.03
CHAIN_LEAD = 400
CHAIN_NOISE = 16384
# FREQ_PILOTS and the loop settings of the random traffic
CHAIN_SYNC = (0x120A, 0x0C06, 64, 0x44444)


def chain_burst(job):
    """Es/N0 in dB of one burst from the transmitter through the matched filter, synchronizer and SNR models."""
    from . import detect, sync
    from .sync_study import arg_d
    modcod, k, esn0_db, seed, ready = job
    rng = np.random.default_rng(seed)
    freq = float(rng.uniform(-CHAIN_OFFSET, CHAIN_OFFSET))
    timing = float(rng.uniform(0.0, 1.0))
    phase = float(rng.uniform(-math.pi, math.pi))
    payload_bits = rng.integers(0, 2, k - air.CRC_WIDTH).astype(np.int8)
    _, _, _, symbols = air.transmit(payload_bits, k, modcod)
    shaped = air.shape(symbols, timing)
    centre = (air.RRC_TAPS - 1) // 2
    length = air.burst_length(k, modcod)
    total = CHAIN_LEAD + length + air.FILTER_TAIL + 64
    clean = np.zeros(total, complex)
    clean[CHAIN_LEAD - centre:CHAIN_LEAD - centre + len(shaped)] = shaped[:total - CHAIN_LEAD + centre]
    i, q = air.channel(clean, esn0_db, rng, freq, phase)
    mf_i = detect.matched_filter(i)
    mf_q = detect.matched_filter(q)
    t0 = int(math.floor(CHAIN_LEAD + timing))
    result = sync.run_burst(mf_i, mf_q, t0, arg_d(mf_i + 1j * mf_q, t0), modcod, length,
                            sync.Config.from_registers(*CHAIN_SYNC))
    desc = sync.descriptor(0, modcod, air.size_index(k), 0, result.freq, result.offset, False)
    # the reference as the detector measures it, the filtered power of noise alone over 16 blocks
    noise_i, noise_q = air.channel(np.zeros(CHAIN_NOISE), esn0_db, rng)
    noise = float(np.mean(detect.matched_filter(noise_i)[64:] ** 2 + detect.matched_filter(noise_q)[64:] ** 2))
    racc = 8 * noise * 32768 / snr_demap.GAIN_TABLE[snr_demap.desc_gain_index(desc)]
    racc = int(min(max(round(racc), 1), (1 << 26) - 1))
    reference = snr_demap.Reference.from_register(snr_demap.SNR_REF_RESET, racc, 0, ready)
    out = snr_demap.run_burst([s[0] for s in result.symbols], [s[1] for s in result.symbols],
                              [s[2] for s in result.symbols], desc, 64, 91, 6, reference=reference)
    esn0 = out.esn0 - (1 << 16) if out.esn0 >= 1 << 15 else out.esn0
    return esn0 / 256


def chain_study(bursts, seed, cases, points, ready, processes):
    lines = [f"Es/N0 of whole bursts through the model chain, {bursts} bursts a point, offsets up to "
             f"{100 * CHAIN_OFFSET:g} %, detector's reference {'ready' if ready else 'not ready'}",
             f"{'MODCOD':>6} {'K':>5} {'Es/N0':>6} {'bias':>6} {'std':>5} {'> 1 dB':>6} {'> 1.5 dB':>8}"]
    with multiprocessing.Pool(processes) as pool:
        for case in cases.split(","):
            modcod, k = (int(v) for v in case.split(":"))
            for point in points.split(","):
                esn0_db = float(point)
                jobs = [(modcod, k, esn0_db, 1000003 * seed + 7919 * modcod + 131 * k + 17 * int(10 * esn0_db) + n,
                         ready) for n in range(bursts)]
                errors = np.array(pool.map(chain_burst, jobs, chunksize=4)) - esn0_db
                lines.append(f"{modcod:6d} {k:5d} {esn0_db:6.1f} {errors.mean():6.2f} {errors.std():5.2f} "
                             f"{int(np.sum(np.abs(errors) > 1)):6d} {int(np.sum(np.abs(errors) > 1.5)):8d}")
                print(lines[-1], flush=True)
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bursts", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--iterations", type=int, default=40)
    parser.add_argument("--out")
    parser.add_argument("--flag", action="store_true", help="the fade flag over whole bursts instead")
    parser.add_argument("--flag-bursts", type=int, default=1000)
    parser.add_argument("--flag-k", type=int, nargs="+", default=[1024])
    parser.add_argument("--flag-modcods", type=int, nargs="+", help="MODCODs of the flag study, all by default")
    parser.add_argument("--flag-at", type=float, help="lowest Es/N0 of the flag study in dB, in place of the point")
    parser.add_argument("--flag-reference", action="store_true",
                        help="the true noise with the reference's spread in place of the UW's estimate")
    parser.add_argument("--flag-setting", nargs=3, type=int, action="append", default=[],
                        metavar=("PILOT", "LEVEL", "WINDOW"), help="another FADE_LEVEL flag setting to compare")
    parser.add_argument("--chain", action="store_true", help="Es/N0 of whole bursts through the model chain instead")
    parser.add_argument("--chain-cases", default=CHAIN_CASES, help="MODCOD:K pairs")
    parser.add_argument("--chain-points", default=CHAIN_POINTS, help="Es/N0 points in dB")
    parser.add_argument("--chain-ready", type=int, default=0, help="1 when the detector's reference is ready")
    parser.add_argument("--processes", type=int, default=2)
    args = parser.parse_args()
    if args.chain:
        text = chain_study(args.bursts, args.seed, args.chain_cases, args.chain_points, bool(args.chain_ready),
                           args.processes)
    elif args.flag:
        settings = [snr_demap.FadeFlag(*values) for values in args.flag_setting]
        text = flag_study(args.flag_bursts, args.seed, args.flag_k, settings, args.flag_reference, args.flag_modcods,
                          args.flag_at)
    else:
        text = study(args.bursts, args.seed, args.iterations)
    if not args.flag:
        print(text)
    if args.out:
        with open(args.out, "w") as handle:
            handle.write(text + "\n")


if __name__ == "__main__":
    main()
