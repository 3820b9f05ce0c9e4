#!/usr/bin/env python3
"""Block errors of bursts decoded from the SNR and demapper model's LLRs, with the erasure on and off.

The bursts are those of the unit bench (known symbols, random payload, amplitude 400, Gaussian noise)
with a fresh detector reference, unfaded or with a 30 dB fade of 56 symbols centred on a pilot block.
Each is decoded twice by the fixed-point decoder model: once with the model's LLRs, where erased symbols
read zero, and once with every payload symbol demapped, which is what SNR_REF.ERASE at 0 gives.
By default the bursts are sent at the FER 1e-2 point of their MODCOD and size at the reset decoder
setting, as make fade-points writes it, and 2 dB above it, or only 2 dB above it with a fade.
"""

import argparse
import multiprocessing
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.dont_write_bytecode = True
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from model.erh_model import air, decoder  # noqa: E402
from model.erh_model import snr_demap as model  # noqa: E402
from model.erh_model.fade_study import fade_point, fade_points  # noqa: E402
import make_symbols  # noqa: E402

AMPLITUDE = 400.0
ENGINES = 8
LLR_WIDTH = 6
EXT_SCALE = 16
ITER_CAP = 8
FADE_SYMBOLS = 56
FADE_GAIN = 10 ** (-30 / 20)


def fade_start(pilot):
    """First air position of a fade centred on pilot block ``pilot``, counted from 1."""
    return pilot * (air.PILOT_PERIOD + air.PILOT_SYMBOLS) - air.PILOT_SYMBOLS - (FADE_SYMBOLS - air.PILOT_SYMBOLS) // 2


def decode_pair(job):
    esn0_db, seed, modcod, k, snr_ref, pilot = job
    rng = np.random.default_rng(seed)
    fades = ((fade_start(pilot), FADE_SYMBOLS, FADE_GAIN),) if pilot else ()
    spec = dict(esn0_db=esn0_db, modcod=modcod, k=k, amplitude=AMPLITUDE, phase=0.0, fades=fades)
    kinds, xi, xq, coded = make_symbols.make_burst(rng, spec, make_symbols.DEFAULT_RING_RATIO)
    desc = make_symbols.descriptor(rng, modcod, False)
    n0 = AMPLITUDE ** 2 * 10 ** (-esn0_db / 10)
    racc, age, ready = make_symbols.reference_for(rng, "fresh", n0, desc)
    reference = model.Reference.from_register(snr_ref, racc, age, ready)
    out = model.run_burst(kinds, xi, xq, desc, make_symbols.DEFAULT_FADE_LEVEL, make_symbols.DEFAULT_RING_RATIO,
                          LLR_WIDTH, reference=reference)

    constellation = model.constellation_of(modcod)
    geometry = model.ring_geometry(make_symbols.DEFAULT_RING_RATIO, constellation)
    table = model.point_table(constellation, make_symbols.DEFAULT_RING_RATIO)
    payload = [(x, y) for kind, x, y in zip(kinds, xi, xq) if kind == model.SYM_PAYLOAD]
    positions = make_symbols.air_positions(kinds)[np.asarray(kinds) == model.SYM_PAYLOAD]
    faded = [bool(fades) and fades[0][0] <= p < fades[0][0] + FADE_SYMBOLS for p in positions]
    with_erasure = [v for llrs in out.llr for v in llrs]
    without = [v for (x, y), amp, scale in zip(payload, out.amp, out.scale)
               for v in model.demap_symbol(x, y, amp, scale, constellation, geometry, table, LLR_WIDTH)]

    _, period = air.MODCODS[modcod]
    _, f1, f2 = air.block_sizes()[air.size_index(k)]
    sent = air.depuncture(np.asarray(coded[:air.coded_length(k, period)]), k, period)[0]
    errors = []
    for stream in (with_erasure, without):
        if errors and not any(out.erased):
            # the same LLRs decode the same way
            errors.append(errors[0])
            continue
        result = decoder.decode_fixed(*air.depuncture(np.array(stream, dtype=np.int64), k, period), f1, f2,
                                      ENGINES, LLR_WIDTH, EXT_SCALE, ITER_CAP)
        errors.append(bool(np.any(result.hard != sent)))
    faded_erased = sum(e for e, f in zip(out.erased, faded) if f)
    clear_erased = sum(e for e, f in zip(out.erased, faded) if not f)
    return errors, faded_erased, sum(faded), clear_erased, len(payload) - sum(faded)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--esn0", type=float, nargs="+", help="Es/N0 in dB, in place of the FER 1e-2 point")
    parser.add_argument("--above", type=float, nargs="+",
                        help="Es/N0 above the FER 1e-2 point in dB (0 and 2, or 2 with a fade)")
    parser.add_argument("--bursts", type=int, default=1000)
    parser.add_argument("--modcod", type=int, default=0)
    parser.add_argument("--k", type=int, default=1024)
    parser.add_argument("--seed", type=int, default=1000)
    parser.add_argument("--fade-pilot", type=int, default=0,
                        help="centre a 30 dB fade of 56 symbols on this pilot block (1 is the first), 0 for none")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--snr-ref", type=lambda text: int(text, 0), default=model.SNR_REF_RESET,
                        help="SNR_REF register value")
    args = parser.parse_args()

    if args.esn0:
        points = args.esn0
    else:
        point = fade_point(fade_points(), args.modcod, args.k)
        above = args.above or ([2.0] if args.fade_pilot else [0.0, 2.0])
        points = [round(point + step, 2) for step in above]
        print(f"MODCOD {args.modcod} K {args.k}: FER 1e-2 point {point} dB at the reset decoder setting", flush=True)

    with multiprocessing.Pool(args.jobs) as pool:
        for esn0_db in points:
            jobs = [(esn0_db, args.seed + n, args.modcod, args.k, args.snr_ref, args.fade_pilot)
                    for n in range(args.bursts)]
            failed = [0, 0]
            faded_erased = faded = clear_erased = clear = 0
            for errors, a, b, c, d in pool.imap(decode_pair, jobs, chunksize=4):
                failed = [f + int(e) for f, e in zip(failed, errors)]
                faded_erased += a
                faded += b
                clear_erased += c
                clear += d
            print(f"MODCOD {args.modcod} K {args.k} at {esn0_db} dB, SNR_REF {args.snr_ref:#x}, "
                  f"fade on pilot block {args.fade_pilot}: {args.bursts} bursts, {faded_erased} of {faded} faded "
                  f"and {clear_erased} of {clear} other payload symbols erased, block errors {failed[0]} with "
                  f"erasure and {failed[1]} without", flush=True)


if __name__ == "__main__":
    main()
