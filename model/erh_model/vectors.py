"""Write decoder test vectors for one block.

Every file is plain text with signed decimal values, one value or one record
a line, positions in natural order unless said otherwise:

meta.txt         ``name value`` lines: k, size_index, f1, f2, engines,
                 llr_width, modcod, bits_per_symbol, period, symbols,
                 ext_scale, iter_cap, half_iterations, esn0_db, seed
llr_stream.txt   channel LLRs in coded-bit order as the demapper delivers
                 them, pads included, bits_per_symbol lines per symbol
sys.txt          K systematic LLRs
par1.txt         K parity-1 LLRs, 0 where punctured
par2.txt         K parity-2 LLRs, 0 where punctured
tail.txt         the 12 tail LLRs in coded-bit order
half_NN.txt      after half-iteration NN: ``extrinsic hard`` per position
edges_NN.txt     after half-iteration NN, one line per lane: the alpha at the
                 lane end for states 0 to 7, then the beta at the lane start,
                 each less its state-0 value
final_hd.txt     K decoded bits
iterations.txt   half-iterations run
info_bits.txt    K transmitted bits, CRC included
siso_cases.txt   every lane of every half-iteration as a single-engine case:
                 count, then per case ``L scale tail_enable``, 8 alpha inits,
                 8 beta inits, 6 tail LLRs, L lines ``sys par apriori`` and L
                 lines ``extrinsic hard`` in lane order, 8 raw alpha end
                 metrics and 8 raw beta start metrics
"""

import argparse
import os

import numpy as np

from . import air
from . import decoder

MODULATION_BITS = {"qpsk": 2, "8psk": 3, "16apsk": 4}


def modcod_for(rate, modulation):
    bits = MODULATION_BITS[modulation]
    period = air.RATE_PERIODS[rate]
    for index, entry in enumerate(air.MODCODS):
        if entry == (bits, period):
            return index
    raise ValueError(f"no MODCOD for {modulation} {rate}")


def channel_llrs(k, modcod, esn0_db, llr_width, seed, ring_ratio=air.DEFAULT_RING_RATIO):
    """Quantized LLR stream of one random block through AWGN at the symbol rate."""
    rng = np.random.default_rng(seed)
    payload = rng.integers(0, 2, k - air.CRC_WIDTH).astype(np.int8)
    u, coded, symbols, _ = air.transmit(payload, k, modcod, ring_ratio)
    esn0 = 10 ** (esn0_db / 10)
    noise = rng.normal(scale=np.sqrt(0.5 / esn0), size=(len(symbols), 2)) @ np.array([1, 1j])
    bits = air.MODCODS[modcod][0]
    llr = air.demap_maxlog(symbols + noise, bits, esn0, ring_ratio)
    return u, coded, air.quantize_llr(llr, llr_width)


def write_values(path, values):
    with open(path, "w") as handle:
        handle.writelines(f"{int(v)}\n" for v in values)


def write_rows(path, rows):
    with open(path, "w") as handle:
        handle.writelines(" ".join(str(int(v)) for v in row) + "\n" for row in rows)


def write_siso_cases(path, result, tail, ext_scale):
    cases = []
    for half, record in enumerate(result.halves):
        lanes = record.lane_inputs
        engines, length = lanes["ys"].shape
        encoder = half % 2
        for lane in range(engines):
            tail_enable = int(lane == engines - 1)
            lines = [f"{length} {ext_scale} {tail_enable}"]
            lines.append(" ".join(str(int(v)) for v in lanes["alpha_init"][lane]))
            lines.append(" ".join(str(int(v)) for v in lanes["beta_end"][lane]))
            lane_tail = tail[6 * encoder:6 * encoder + 6] if tail_enable else np.zeros(6, int)
            lines.append(" ".join(str(int(v)) for v in lane_tail))
            for t in range(length):
                lines.append(f"{lanes['ys'][lane, t]} {lanes['yp'][lane, t]} {lanes['la'][lane, t]}")
            llr = lanes["llr"][lane]
            ext = lanes["extrinsic"][lane]
            for t in range(length):
                lines.append(f"{ext[t]} {int(llr[t] < 0)}")
            lines.append(" ".join(str(int(v)) for v in record.alpha_end[lane]))
            lines.append(" ".join(str(int(v)) for v in record.beta_start[lane]))
            cases.append("\n".join(lines))
    with open(path, "w") as handle:
        handle.write(f"{len(cases)}\n" + "\n".join(cases) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--k", type=int, required=True)
    parser.add_argument("--engines", type=int, default=8)
    parser.add_argument("--llr-width", type=int, default=6)
    parser.add_argument("--rate", default="1/3", choices=sorted(air.RATE_PERIODS))
    parser.add_argument("--modulation", default="qpsk", choices=sorted(MODULATION_BITS))
    parser.add_argument("--esn0", type=float, default=1.0, help="dB")
    parser.add_argument("--ext-scale", type=int, default=11, help="sixteenths")
    parser.add_argument("--iter-cap", type=int, default=8, help="full iterations")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--no-siso", action="store_true", help="skip siso_cases.txt")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    modcod = modcod_for(args.rate, args.modulation)
    bits, period = air.MODCODS[modcod]
    index = air.size_index(args.k)
    _, f1, f2 = air.block_sizes()[index]
    if args.k % args.engines:
        parser.error("engines must divide K")
    if not 1 <= args.iter_cap <= 16 or not 0 <= args.ext_scale <= 16:
        parser.error("ITER_CAP runs 1 to 16 and EXT_SCALE 0 to 16")

    u, coded, stream = channel_llrs(args.k, modcod, args.esn0, args.llr_width, args.seed)
    sys_q, par1_q, par2_q, tail_q = air.depuncture(stream, args.k, period)
    result = decoder.decode_fixed(sys_q, par1_q, par2_q, tail_q, f1, f2, args.engines,
                                  args.llr_width, args.ext_scale, args.iter_cap,
                                  keep_lanes=not args.no_siso)

    os.makedirs(args.out, exist_ok=True)

    def out(name):
        return os.path.join(args.out, name)

    meta = {
        "k": args.k, "size_index": index, "f1": f1, "f2": f2, "engines": args.engines,
        "llr_width": args.llr_width, "modcod": modcod, "bits_per_symbol": bits,
        "period": period, "symbols": len(stream) // bits, "ext_scale": args.ext_scale,
        "iter_cap": args.iter_cap, "half_iterations": result.iterations,
        "esn0_db": args.esn0, "seed": args.seed,
    }
    with open(out("meta.txt"), "w") as handle:
        handle.writelines(f"{name} {value}\n" for name, value in meta.items())
    write_values(out("llr_stream.txt"), stream)
    write_values(out("sys.txt"), sys_q)
    write_values(out("par1.txt"), par1_q)
    write_values(out("par2.txt"), par2_q)
    write_values(out("tail.txt"), tail_q)
    for half, record in enumerate(result.halves):
        write_rows(out(f"half_{half:02d}.txt"), zip(record.extrinsic, record.hard))
        edges = np.concatenate([decoder.normalized(record.alpha_end),
                                decoder.normalized(record.beta_start)], axis=1)
        write_rows(out(f"edges_{half:02d}.txt"), edges)
    write_values(out("final_hd.txt"), result.hard)
    write_values(out("iterations.txt"), [result.iterations])
    write_values(out("info_bits.txt"), u)
    if not args.no_siso:
        write_siso_cases(out("siso_cases.txt"), result, tail_q, args.ext_scale)

    errors = int(np.count_nonzero(result.hard != u))
    print(f"K={args.k} modcod {modcod} Es/N0 {args.esn0} dB: {errors} bit errors after "
          f"{result.iterations} half-iterations, vectors in {args.out}")


if __name__ == "__main__":
    main()
