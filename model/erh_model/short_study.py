"""Phase loss of short bursts through the bit-exact model chain, against the truth of each burst.

Each burst comes from the model transmitter with a random offset of up to the given share of the symbol rate,
random timing and phase, and goes through the matched filter, synchronizer, SNR and demapper models and the
fixed-point decoder (4 iterations, EXT_SCALE 12). The same received samples are also turned by the true carrier
and filtered at the true instants (ideal path), and the synchronizer's own interpolants are turned by the true
carrier (true-phase path). Both are scaled to the released amplitude and go through the same SNR, demapper and
decoder models, so the three failure counts differ only in the synchronizer.

    python3 -m model.erh_model.short_study --modcod 10 --k 512 --esn0 13.0 --bursts 400
"""

import argparse
import math
import multiprocessing

import numpy as np

from . import air, chain, decoder, detect, sync
from . import snr_demap as snr
from .chain import stream_order
from .sync_study import arg_d

ENGINES = 8
LLR_WIDTH = 6
EXT_SCALE = 12
ITER_CAP = 4
FADE_LEVEL = 64
RING_RATIO = 91
FREQ_PILOTS = 0x44444
LEAD = 100


def make_burst(modcod, k, esn0_db, seed, offset):
    rng = np.random.default_rng(seed)
    freq = float(rng.uniform(-offset, offset))
    timing = float(rng.uniform(0.0, 1.0))
    phase = float(rng.uniform(-math.pi, math.pi))
    payload_bits = rng.integers(0, 2, k - air.CRC_WIDTH).astype(np.int8)
    u, _, _, symbols = air.transmit(payload_bits, k, modcod)
    length = air.burst_length(k, modcod)
    clean = chain.place(symbols, timing, length, LEAD)
    i, q = air.channel(clean, esn0_db, rng, freq, phase)
    return dict(i=i, q=q, start=LEAD + timing, length=length, u=u, sent=symbols, freq=freq, phase=phase)


def ideal_symbols(burst, count):
    """Received samples turned by the true carrier and filtered at the true symbol instants."""
    n = np.arange(len(burst["i"]))
    x = (burst["i"] + 1j * burst["q"]) * np.exp(-1j * (np.pi * burst["freq"] * n + burst["phase"]))
    taps = np.arange(-12, 13)
    out = np.empty(count, complex)
    for s in range(count):
        t = burst["start"] + 2 * s
        base = int(math.floor(t))
        out[s] = np.sum(x[base + taps] * air.rrc_pulse((taps - (t - base)) / 2))
    return out


def quantized(values):
    i = np.clip(np.floor(values.real + 0.5), -2048, 2047).astype(int)
    q = np.clip(np.floor(values.imag + 0.5), -2048, 2047).astype(int)
    return i, q


def decoded(kinds, xi, xq, modcod, k, result, n0, u):
    desc = sync.descriptor(0, modcod, air.size_index(k), 0, result.freq, result.offset, False)
    racc = int(min(max(round(8 * n0 * 32768 / snr.GAIN_TABLE[snr.desc_gain_index(desc)]), 1), (1 << 26) - 1))
    reference = snr.Reference.from_register(snr.SNR_REF_RESET, racc, 0, 1)
    out = snr.run_burst(kinds, xi, xq, desc, FADE_LEVEL, RING_RATIO, LLR_WIDTH, reference=reference)
    _, period = air.MODCODS[modcod]
    _, f1, f2 = air.block_sizes()[air.size_index(k)]
    llrs = np.array([v for values in out.llr for v in values], dtype=np.int64)[:air.coded_length(k, period)]
    hard = decoder.decode_fixed(*air.depuncture(llrs, k, period), f1, f2, ENGINES, LLR_WIDTH, EXT_SCALE, ITER_CAP).hard
    return bool(np.array_equal(hard, u))


def burst(job):
    modcod, k, esn0_db, seed, offset, sync_phase = job
    b = make_burst(modcod, k, esn0_db, seed, offset)
    mf_i = detect.matched_filter(b["i"])
    mf_q = detect.matched_filter(b["q"])
    t0 = int(math.floor(b["start"]))
    code = arg_d(mf_i + 1j * mf_q, t0)
    config = sync.Config.from_registers(sync_phase=sync_phase, freq_pilots=FREQ_PILOTS)
    result = sync.run_burst(mf_i, mf_q, t0, code, modcod, b["length"], config)
    kinds = [s[0] for s in result.symbols]
    received = np.array([complex(s[1], s[2]) for s in result.symbols])
    n0 = float(np.mean(mf_i[20:t0 - 20] ** 2 + mf_q[20:t0 - 20] ** 2))

    # true carrier left at each interpolant after the nco
    count = b["length"] // 2
    instants = b["start"] + 2 * np.arange(count)
    step = sync.wrap(code, 12) * 2 ** 9 / 2 ** 24
    carrier = 2 * np.pi * (b["freq"] * instants / 2 - step * (instants - t0)) + b["phase"]
    order = stream_order(np.arange(count))[:len(received)]
    truth = stream_order(b["sent"])[:len(received)]
    interpolants = np.array([complex(a, c) for a, c in result.interpolants])[order]
    turned = interpolants * np.exp(-1j * carrier[order])
    gain = np.vdot(truth, turned) / np.vdot(truth, truth)
    amplitude = abs(np.vdot(truth, received) / np.vdot(truth, truth))

    # the loop phase less the true carrier, from the turn between interpolant and released symbol
    payload = np.array(kinds) == sync.SYM_PAYLOAD
    loop_error = np.angle(interpolants * np.conj(received) * np.exp(-1j * carrier[order]) * np.conj(gain))[payload]

    ideal = stream_order(ideal_symbols(b, count))[:len(received)]
    ideal *= amplitude / (np.vdot(truth, ideal) / np.vdot(truth, truth))
    true_phase = turned * amplitude / gain
    return dict(chain=decoded(kinds, [int(s[1]) for s in result.symbols], [int(s[2]) for s in result.symbols],
                              modcod, k, result, n0, b["u"]),
                ideal=decoded(kinds, *quantized(ideal), modcod, k, result, n0, b["u"]),
                true_phase=decoded(kinds, *quantized(true_phase), modcod, k, result, n0, b["u"]),
                freq_error=sync.wrap(result.freq, 16) / 65536 - b["freq"],
                timing_error=t0 + result.offset / 4096 - b["start"],
                loop_rms=float(np.sqrt(np.mean(loop_error ** 2))), loop_mean=float(np.mean(loop_error)),
                loop_worst=float(np.max(np.abs(loop_error))), seed=seed)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--modcod", type=int, default=10)
    parser.add_argument("--k", type=int, default=512)
    parser.add_argument("--esn0", type=float, default=13.0)
    parser.add_argument("--bursts", type=int, default=400)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--offset", type=float, default=0.03, help="largest offset, share of the symbol rate")
    parser.add_argument("--sync-phase", type=lambda v: int(v, 0), default=0x0C06, help="SYNC_PHASE register")
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--failures", action="store_true", help="one line per burst the chain fails")
    args = parser.parse_args()

    jobs = [(args.modcod, args.k, args.esn0, 1000003 * args.seed + 7919 * args.modcod + n, args.offset,
             args.sync_phase) for n in range(args.bursts)]
    with multiprocessing.Pool(args.processes) as pool:
        rows = pool.map(burst, jobs, chunksize=2)

    freq = np.array([r["freq_error"] for r in rows])
    timing = np.array([r["timing_error"] for r in rows])
    print(f"MODCOD {args.modcod}, K = {args.k}, {args.esn0:g} dB, offsets up to {100 * args.offset:g} %, "
          f"{args.bursts} bursts, SYNC_PHASE 0x{args.sync_phase:04X}")
    print(f"  failed: chain {sum(not r['chain'] for r in rows)}, ideal {sum(not r['ideal'] for r in rows)}, "
          f"true phase {sum(not r['true_phase'] for r in rows)}")
    print(f"  UW frequency error: rms {np.sqrt(np.mean(freq ** 2)):.2e}, largest {np.max(np.abs(freq)):.2e} "
          f"cycles per symbol")
    print(f"  pre-pass timing error: rms {np.sqrt(np.mean(timing ** 2)):.3f}, largest {np.max(np.abs(timing)):.3f} "
          f"sample")
    print(f"  loop phase error over the payload: rms {np.sqrt(np.mean([r['loop_rms'] ** 2 for r in rows])):.3f}, "
          f"burst mean rms {np.sqrt(np.mean([r['loop_mean'] ** 2 for r in rows])):.3f}, "
          f"over 15 degrees in {sum(r['loop_worst'] > math.radians(15) for r in rows)} bursts, "
          f"largest {max(r['loop_worst'] for r in rows):.2f} rad")
    if args.failures:
        for r in rows:
            if not r["chain"]:
                print(f"  seed {r['seed']}: UW frequency error {r['freq_error']:+.2e}, loop mean "
                      f"{r['loop_mean']:+.3f} rad, largest {r['loop_worst']:.3f} rad")


if __name__ == "__main__":
    main()
