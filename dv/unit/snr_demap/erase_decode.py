#!/usr/bin/env python3
"""Block errors of unfaded bursts decoded from the SNR and demapper model's LLRs, with and without erasure.

The bursts are those of the unit bench (known symbols, random payload, amplitude 400, Gaussian noise)
with a fresh detector reference. Each is decoded twice by the fixed-point decoder model: once with the
model's LLRs, where erased symbols read zero, and once with every payload symbol demapped.
"""

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.dont_write_bytecode = True
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from model.erh_model import air, decoder  # noqa: E402
from model.erh_model import snr_demap as model  # noqa: E402
import make_symbols  # noqa: E402

AMPLITUDE = 400.0
ENGINES = 8
LLR_WIDTH = 6
EXT_SCALE = 16
ITER_CAP = 8


def decode_pair(esn0_db, seed, modcod, k, snr_ref):
    rng = np.random.default_rng(seed)
    spec = dict(esn0_db=esn0_db, modcod=modcod, k=k, amplitude=AMPLITUDE, phase=0.0, fades=())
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
    with_erasure = [v for llrs in out.llr for v in llrs]
    without = [v for (x, y), amp, scale in zip(payload, out.amp, out.scale)
               for v in model.demap_symbol(x, y, amp, scale, constellation, geometry, table, LLR_WIDTH)]

    _, period = air.MODCODS[modcod]
    _, f1, f2 = air.block_sizes()[air.size_index(k)]
    sent = air.depuncture(np.asarray(coded[:air.coded_length(k, period)]), k, period)[0]
    errors = []
    for stream in (with_erasure, without):
        result = decoder.decode_fixed(*air.depuncture(np.array(stream, dtype=np.int64), k, period), f1, f2,
                                      ENGINES, LLR_WIDTH, EXT_SCALE, ITER_CAP)
        errors.append(bool(np.any(result.hard != sent)))
    return errors, sum(out.erased), len(payload)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--esn0", type=float, nargs="+", default=[-1.5, -1.0])
    parser.add_argument("--bursts", type=int, default=300)
    parser.add_argument("--modcod", type=int, default=0)
    parser.add_argument("--k", type=int, default=1024)
    parser.add_argument("--seed", type=int, default=1000)
    parser.add_argument("--snr-ref", type=lambda text: int(text, 0), default=model.SNR_REF_RESET,
                        help="SNR_REF register value; 0x16400 turns the erasure gate off")
    args = parser.parse_args()

    for esn0_db in args.esn0:
        failed = [0, 0]
        erased = symbols = 0
        for n in range(args.bursts):
            errors, count, total = decode_pair(esn0_db, args.seed + n, args.modcod, args.k, args.snr_ref)
            failed = [a + int(b) for a, b in zip(failed, errors)]
            erased += count
            symbols += total
        print(f"MODCOD {args.modcod} K {args.k} at {esn0_db} dB, SNR_REF {args.snr_ref:#x}: {args.bursts} bursts, "
              f"{erased} of {symbols} payload "
              f"symbols erased, block errors {failed[0]} with erasure and {failed[1]} without")


if __name__ == "__main__":
    main()
