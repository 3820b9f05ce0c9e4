"""Write one received burst as 12-bit samples, with a JSON truth file.

The sample file holds one sample a line, I and Q as signed decimals. The truth
file (the sample file name plus .json) holds the payload, information and
coded bits as 0/1 strings, the UW start sample (the sample time of the centre
of the first UW symbol, fractional and rounded), the burst length in samples
and the channel settings.
"""

import argparse
import json

import numpy as np

from . import air


def make_burst(modcod, k, esn0_db, seed, freq=0.0, timing=0.0, phase=0.0, lead=100, trail=64,
               level=256.0, ring_ratio=air.DEFAULT_RING_RATIO):
    rng = np.random.default_rng(seed)
    payload_bits = rng.integers(0, 2, k - air.CRC_WIDTH).astype(np.int8)
    u, coded, _, symbols = air.transmit(payload_bits, k, modcod, ring_ratio)
    shaped = air.shape(symbols, timing)
    centre = (air.RRC_TAPS - 1) // 2
    length = air.burst_length(k, modcod)

    # lead samples of noise ahead of the first filter tap
    start = lead - centre
    if start < 0:
        raise ValueError(f"lead must be at least {centre} samples")
    total = lead + length + air.FILTER_TAIL + trail
    clean = np.zeros(total, complex)
    clean[start:start + len(shaped)] = shaped[:total - start]
    i, q = air.channel(clean, esn0_db, rng, freq, phase, level)
    truth = {
        "modcod": modcod,
        "k": k,
        "size_index": air.size_index(k),
        "esn0_db": esn0_db,
        "freq_cycles_per_symbol": freq,
        "timing_samples": timing,
        "phase_rad": phase,
        "ring_ratio": ring_ratio,
        "seed": seed,
        "uw_start_sample": lead + timing,
        "uw_start_index": int(np.floor(lead + timing + 0.5)),
        "burst_length": length,
        "samples": total,
        "payload_bits": "".join(map(str, payload_bits)),
        "info_bits": "".join(map(str, u)),
        "coded_bits": "".join(map(str, coded)),
    }
    return i, q, truth


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--modcod", type=int, required=True)
    parser.add_argument("--k", type=int, required=True)
    parser.add_argument("--esn0", type=float, required=True, help="dB")
    parser.add_argument("--freq", type=float, default=0.0, help="cycles per symbol")
    parser.add_argument("--timing", type=float, default=0.0, help="delay in samples")
    parser.add_argument("--phase", type=float, default=0.0, help="radians")
    parser.add_argument("--lead", type=int, default=100, help="samples before the UW start")
    parser.add_argument("--trail", type=int, default=64, help="samples after the filter tail")
    parser.add_argument("--level", type=float, default=256.0, help="signal rms per component in LSB")
    parser.add_argument("--ring-ratio", type=float, default=air.DEFAULT_RING_RATIO)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    i, q, truth = make_burst(args.modcod, args.k, args.esn0, args.seed, args.freq, args.timing,
                             args.phase, args.lead, args.trail, args.level, args.ring_ratio)
    with open(args.out, "w") as handle:
        handle.writelines(f"{a} {b}\n" for a, b in zip(i, q))
    with open(args.out + ".json", "w") as handle:
        json.dump(truth, handle, indent=1)


if __name__ == "__main__":
    main()
