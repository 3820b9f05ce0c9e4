"""Float study of the low-end Es/N0 estimators and of the fade tests.

Run from the repository root as ``python3 -m model.erh_model.snr_study``.
"""

import argparse
import math

import numpy as np

from . import air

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
                 "of 56 symbols across a pilot block")
    for bits, label, points in ((2, "QPSK", (-1, 0.4, 2.4, 8)), (3, "8PSK", (10.3, 12.3)), (4, "16APSK", (12.5, 14.5))):
        for esn0_db in points:
            faded, clean = erasure_rates(rng, bits, esn0_db, 2000)
            lines.append(f"  {label} {esn0_db:+.1f} dB: {faded:.4f} / {clean:.5f}")
    lines.append(f"  16APSK runs of 24 inner-ring symbols at 16 dB erased: {inner_run_erased():.4f}")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bursts", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--iterations", type=int, default=40)
    parser.add_argument("--out")
    args = parser.parse_args()
    text = study(args.bursts, args.seed, args.iterations)
    print(text)
    if args.out:
        with open(args.out, "w") as handle:
            handle.write(text + "\n")


if __name__ == "__main__":
    main()
