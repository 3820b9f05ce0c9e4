#!/usr/bin/env python3
"""Fixed-point decoder loss against floating-point log-MAP at FER 1e-2.

Both decoders see the same payloads and noise at every point. The FER curves
are fitted as log10(FER) linear in Es/N0 over the points with errors, and the
crossing of 1e-2 is reported for each, with the spread of their difference
(half its central 68% range) from a bootstrap over bursts. A crossing needs at least three points with
some but not all bursts in error. Exit status 1 when a loss exceeds the target
or a crossing cannot be fitted.
"""

import argparse
import multiprocessing
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model.erh_model import air, decoder  # noqa: E402

TARGET_FER = 1e-2
TARGET_LOSS_DB = 0.25

# (name, modcod, K, Es/N0 points in dB)
CASES = (
    ("QPSK 1/3", 0, 1024, (-1.6, -1.4, -1.2, -1.0, -0.8)),
    ("QPSK 1/3", 0, 6144, (-1.6, -1.45, -1.3, -1.15, -1.0)),
    ("16APSK 3/4", 10, 1024, (10.2, 10.6, 11.0, 11.4, 11.8)),
    ("16APSK 3/4", 10, 6144, (10.2, 10.5, 10.8, 11.1, 11.4)),
)


def run_burst(job):
    modcod, k, esn0_db, seed, llr_width, ext_scale, iter_cap, engines = job
    _, f1, f2 = air.block_sizes()[air.size_index(k)]
    bits, period = air.MODCODS[modcod]
    rng = np.random.default_rng(seed)
    payload = rng.integers(0, 2, k - air.CRC_WIDTH).astype(np.int8)
    u, _, symbols, _ = air.transmit(payload, k, modcod)
    esn0 = 10 ** (esn0_db / 10)
    noise = rng.normal(scale=np.sqrt(0.5 / esn0), size=(len(symbols), 2)) @ np.array([1, 1j])
    llr = air.demap_maxlog(symbols + noise, bits, esn0)

    fixed = decoder.decode_fixed(*air.depuncture(air.quantize_llr(llr, llr_width), k, period),
                                 f1, f2, engines, llr_width, ext_scale, iter_cap)
    floating = decoder.decode_float(*air.depuncture(llr, k, period), f1, f2, engines, iter_cap)
    return bool(np.any(fixed.hard != u)), bool(np.any(floating.hard != u))


def crossing(points, errors, bursts):
    """Es/N0 where the fitted log10(FER) meets the target, None if unfitted."""
    fer = errors / bursts
    usable = (errors > 0) & (errors < bursts)
    if usable.sum() < 3:
        return None
    slope, offset = np.polyfit(points[usable], np.log10(fer[usable]), 1)
    if slope >= 0:
        return None
    return (np.log10(TARGET_FER) - offset) / slope


def evaluate(points, outcomes, rng, resamples=200):
    """Crossings of both decoders, their difference and its bootstrap spread."""
    bursts = outcomes.shape[1]
    fixed = crossing(points, outcomes[:, :, 0].sum(axis=1), bursts)
    floating = crossing(points, outcomes[:, :, 1].sum(axis=1), bursts)
    differences = []
    for _ in range(resamples):
        pick = rng.integers(0, bursts, bursts)
        sample = outcomes[:, pick]
        a = crossing(points, sample[:, :, 0].sum(axis=1), bursts)
        b = crossing(points, sample[:, :, 1].sum(axis=1), bursts)
        if a is not None and b is not None:
            differences.append(a - b)
    # half the central 68% range, because a thin resample can fit a nearly flat curve
    spread = None
    if len(differences) > 1:
        low, high = np.percentile(differences, [16, 84])
        spread = float(high - low) / 2
    return fixed, floating, spread


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--bursts", type=int, default=2000, help="bursts per point")
    parser.add_argument("--llr-width", type=int, default=6)
    parser.add_argument("--ext-scale", type=int, default=16)
    parser.add_argument("--iter-cap", type=int, default=8)
    parser.add_argument("--engines", type=int, default=8)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--only", help="run the cases whose name and K contain this text")
    args = parser.parse_args()

    failed = False
    rng = np.random.default_rng(1)
    with multiprocessing.Pool(args.jobs) as pool:
        for name, modcod, k, points in CASES:
            label = f"{name} K={k}"
            if args.only and args.only not in label:
                continue
            jobs = [(modcod, k, esn0, 1000003 * p + n, args.llr_width, args.ext_scale,
                     args.iter_cap, args.engines)
                    for p, esn0 in enumerate(points) for n in range(args.bursts)]
            outcomes = np.array(pool.map(run_burst, jobs, chunksize=4)).reshape(len(points), args.bursts, 2)
            print(f"{label}, {args.bursts} bursts per point")
            print("  Es/N0 dB   fixed FER   float FER")
            for esn0, row in zip(points, outcomes):
                print(f"  {esn0:8.2f}   {row[:, 0].mean():9.4f}   {row[:, 1].mean():9.4f}")
            fixed, floating, spread = evaluate(np.array(points), outcomes, rng)
            if fixed is None or floating is None:
                print("  crossing not fitted: too few points with errors")
                failed = True
                continue
            loss = fixed - floating
            spread_text = "n/a" if spread is None else f"{spread:.3f}"
            verdict = "meets" if loss <= TARGET_LOSS_DB else "misses"
            print(f"  crossing at FER 1e-2: fixed {fixed:.3f} dB, float {floating:.3f} dB, "
                  f"loss {loss:.3f} dB, spread {spread_text} dB, {verdict} the 0.25 dB target")
            failed |= loss > TARGET_LOSS_DB
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
