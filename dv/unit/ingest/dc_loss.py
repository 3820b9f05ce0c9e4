#!/usr/bin/env python3
"""Loss of a burst through the DC removal of the front end, for every DC_CTRL.SHIFT.

Noise-free bursts at 2 samples per symbol, 256 LSB rms per component, pass the DC
removal of the interface specification with the estimate settled on a constant
offset. The matched-filter output at the symbol centres is compared with that of the
same burst without the offset and without the removal. The error power relative to
the symbol power is the distortion, and the loss at an Es/N0 is
10 log10(1 + distortion x Es/N0).
"""

import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, ROOT)

from model.erh_model import air, front  # noqa: E402

LEVEL = 256.0
MODCODS = (0, 4, 8, 11)
NAMES = {0: "QPSK 1/3", 4: "QPSK 4/5", 8: "8PSK 4/5", 11: "16APSK 4/5"}
# decoding threshold of the random traffic test plus its 1 dB margin
ESN0_DB = {0: 1.4, 4: 7.6, 8: 12.0, 11: 14.2}


def burst(modcod, k, rng, freq):
    bits, _ = air.MODCODS[modcod]
    length = air.payload_symbols(k, modcod) * bits
    symbols = air.frame(air.map_bits(rng.integers(0, 2, length).astype(np.int8), bits))
    shaped = air.shape(symbols)
    n = np.arange(len(shaped))
    return shaped * np.exp(2j * np.pi * freq * n / air.SAMPLES_PER_SYMBOL) * 2 * LEVEL, len(symbols)


def distortion(modcod, shift, k, seed, freq, offset):
    rng = np.random.default_rng(seed)
    clean, count = burst(modcod, k, rng, freq)
    taps = air.rrc_taps()
    centres = (air.RRC_TAPS - 1) + 2 * np.arange(count)
    error = 0.0
    power = 0.0
    for rail, value in ((0, clean.real), (1, clean.imag)):
        x = np.clip(np.floor(value + 0.5), -2048 - offset[rail], 2047 - offset[rail]).astype(np.int64)
        removal = front.DcRemoval()
        removal.estimate = offset[rail] << front.DC_FRACTION
        y = removal.run(x + offset[rail], shift)
        reference = np.convolve(x, taps)[centres]
        seen = np.convolve(y, taps)[centres]
        error += np.sum((seen - reference) ** 2)
        power += np.sum(reference ** 2)
    return error / power


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--k", type=int, default=1024)
    parser.add_argument("--seeds", type=int, default=2)
    parser.add_argument("--shifts", default="4-15")
    args = parser.parse_args()
    low, high = (int(v) for v in args.shifts.split("-"))
    print("shift  " + "  ".join(f"{NAMES[m]:>24}" for m in MODCODS))
    print("       " + "  ".join(f"{'distortion dB, loss dB':>24}" for _ in MODCODS))
    for shift in range(low, high + 1):
        cells = []
        for modcod in MODCODS:
            values = [distortion(modcod, shift, args.k, seed, freq, (21, -35))
                      for seed in range(args.seeds) for freq in (0.0, 0.03)]
            worst = max(values)
            loss = 10 * np.log10(1 + worst * 10 ** (ESN0_DB[modcod] / 10))
            cells.append(f"{10 * np.log10(worst):>14.1f} {loss:>9.3f}")
        print(f"{shift:>5}  " + "  ".join(cells))


if __name__ == "__main__":
    main()
