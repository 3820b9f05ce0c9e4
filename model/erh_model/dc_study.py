"""Decoding of bursts behind a DC offset and DC removal, through the bit-exact model chain.

Each burst comes from the model transmitter with random timing, phase and an offset of up to 0.5 %, with the
noise at 128 LSB rms per component, at the MODCOD's traffic threshold (FER 1e-2 at K = 256 in the weakest
decoder setting) plus a margin. A DC offset is added to I and Q from the first sample of a noise lead that is
long enough for the estimate to settle (16 * 2^SHIFT samples, at least 2,000). The samples pass the front-end
model with the AGC at unity, then the matched filter, synchronizer, SNR and demapper models and the
fixed-point decoder with the reset registers, and a burst counts as decoded when the decoded payload equals the
transmitted one. The mean Es/N0 reported by the SNR model is given beside, with the floor-aided reference
taken from the filtered noise ahead of the burst unless --no-reference is given. Row SHIFT 0 is the reference
without offset and without DC removal.

    python3 -m model.erh_model.dc_study --bursts 40
"""

import argparse
import math
import multiprocessing

import numpy as np

from . import air, chain, detect, front, sync
from . import snr_demap as snr
from .chain import FADE_LEVEL, LLR_WIDTH, RING_RATIO
from .fade_study import FREQ_PILOTS, decode, thresholds
from .sync_study import arg_d

NOISE_RMS = 128.0
OFFSET = 0.005
SETTLE = 16
SHORTEST_LEAD = 2000
CASES = "0:1024,10:2048"
SHIFTS = ",".join(str(s) for s in range(16))


def burst_samples(modcod, k, esn0_db, seed, lead, dc_i, dc_q):
    rng = np.random.default_rng(seed)
    freq = float(rng.uniform(-OFFSET, OFFSET))
    timing = float(rng.uniform(0.0, 1.0))
    phase = float(rng.uniform(-math.pi, math.pi))
    payload_bits = rng.integers(0, 2, k - air.CRC_WIDTH).astype(np.int8)
    u, _, _, symbols = air.transmit(payload_bits, k, modcod)
    length = air.burst_length(k, modcod)
    clean = chain.place(symbols, timing, length, lead)
    level = NOISE_RMS * 10 ** (esn0_db / 20)
    i, q = air.channel(clean, esn0_db, rng, freq, phase, level)
    i = np.clip(i + dc_i, front.SAMPLE_MIN, front.SAMPLE_MAX)
    q = np.clip(q + dc_q, front.SAMPLE_MIN, front.SAMPLE_MAX)
    return i, q, lead + timing, length, u


def burst(job):
    """Decoded, the offset left by the estimate at the UW start in LSB, and the Es/N0 reported in dB."""
    modcod, k, esn0_db, seed, shift, dc_i, dc_q, aided = job
    lead = max(SHORTEST_LEAD, SETTLE << shift) if shift else SHORTEST_LEAD
    i, q, start, length, u = burst_samples(modcod, k, esn0_db, seed, lead, dc_i, dc_q)
    t0 = int(math.floor(start))
    conditioning = front.Front()
    ahead = conditioning.run(i[:t0], q[:t0], shift)
    scale = 1 << front.DC_FRACTION
    residual = abs(complex(dc_i - conditioning.dc_i.estimate / scale, dc_q - conditioning.dc_q.estimate / scale))
    behind = conditioning.run(i[t0:], q[t0:], shift)
    z_i = np.concatenate([ahead[0], behind[0]])
    z_q = np.concatenate([ahead[1], behind[1]])
    mf_i = detect.matched_filter(z_i)
    mf_q = detect.matched_filter(z_q)
    config = sync.Config.from_registers(freq_pilots=FREQ_PILOTS)
    result = sync.run_burst(mf_i, mf_q, t0, arg_d(mf_i + 1j * mf_q, t0), modcod, length, config)
    kinds = [s[0] for s in result.symbols]
    xi = [s[1] for s in result.symbols]
    xq = [s[2] for s in result.symbols]
    n0 = float(np.mean(mf_i[t0 - 1000:t0 - 20] ** 2 + mf_q[t0 - 1000:t0 - 20] ** 2))
    desc = sync.descriptor(0, modcod, air.size_index(k), 0, result.freq, result.offset, False)
    racc = int(min(max(round(8 * n0 * 32768 / snr.GAIN_TABLE[snr.desc_gain_index(desc)]), 1), (1 << 26) - 1))
    reference = snr.Reference.from_register(snr.SNR_REF_RESET, racc, 0, 1) if aided else None
    out = snr.run_burst(kinds, xi, xq, desc, FADE_LEVEL, RING_RATIO, LLR_WIDTH, reference=reference)
    reported = (out.esn0 - (1 << 16) if out.esn0 >= 1 << 15 else out.esn0) / 256
    return bool(np.array_equal(decode(out.llr, modcod, k), u)), residual, reported


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--bursts", type=int, default=40)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--margin", type=float, default=1.0, help="dB above the traffic threshold")
    parser.add_argument("--dc", default="200,-80", help="offset on I and Q in LSB")
    parser.add_argument("--cases", default=CASES, help="MODCOD:K pairs")
    parser.add_argument("--shifts", default=SHIFTS)
    parser.add_argument("--no-reference", action="store_true",
                        help="Es/N0 from the burst alone, as with SNR_REF.ENABLE clear")
    args = parser.parse_args()

    points = thresholds()
    dc_i, dc_q = (int(v) for v in args.dc.split(","))
    print(f"{args.bursts} bursts a case, offset ({dc_i}, {dc_q}) LSB, noise {NOISE_RMS:g} LSB rms per component, "
          f"traffic threshold plus {args.margin:g} dB")
    print(f"{'MODCOD':>6} {'K':>5} {'Es/N0':>6} {'SHIFT':>5} {'decoded':>8} {'DC left':>8} {'reported':>8}")
    with multiprocessing.Pool(args.processes) as pool:
        for case in args.cases.split(","):
            modcod, k = (int(v) for v in case.split(":"))
            esn0_db = points[modcod] + args.margin
            for shift in (int(v) for v in args.shifts.split(",")):
                offset = (dc_i, dc_q) if shift else (0, 0)
                jobs = [(modcod, k, esn0_db, 1000003 * args.seed + 7919 * modcod + n, shift) + offset
                        + (not args.no_reference,) for n in range(args.bursts)]
                rows = pool.map(burst, jobs, chunksize=2)
                decoded = sum(r[0] for r in rows)
                left = float(np.mean([r[1] for r in rows]))
                reported = float(np.mean([r[2] for r in rows]))
                print(f"{modcod:6d} {k:5d} {esn0_db:6.1f} {shift:5d} {decoded:8d} {left:8.2f} {reported:8.2f}",
                      flush=True)


if __name__ == "__main__":
    main()
