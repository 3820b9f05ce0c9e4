"""Write decoder test vectors for one block or a set of blocks.

Every file is plain text with signed decimal values, one value or one record
a line, positions in natural order unless said otherwise:

meta.txt         ``name value`` lines: k, size_index, f1, f2, engines,
                 llr_width, modcod, bits_per_symbol, period, symbols,
                 ext_scale, iter_cap (CAP as driven), stop_enable, esn0_field
                 (the descriptor's ESN0), block_cap, half_iterations,
                 esn0_db, seed
thresholds.txt   the 12 MODCOD_THRESH words
margin_table.txt the 16 MARGIN_TABLE entries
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
stop_checks.txt  one ``n crc unchanged`` line per stopping check
final_hd.txt     K decoded bits
iterations.txt   half-iterations run
info_bits.txt    K transmitted bits, CRC included
siso_cases.txt   every lane of every half-iteration as a single-engine case:
                 count, then per case ``L scale tail_enable``, 8 alpha inits,
                 8 beta inits, 6 tail LLRs, L lines ``sys par apriori`` and L
                 lines ``extrinsic hard`` in lane order, 8 raw alpha end
                 metrics and 8 raw beta start metrics

With --sets FILE every line of FILE holds the options of one block, added to
those of the command line, and block n goes to the folder ``set_NNN`` under
--out, and ``sets.txt`` holds their count. With --mix N the N blocks are drawn at
random. Neither writes the half-iteration or SISO files.
"""

import argparse
import os
import shlex
import sys

import numpy as np

from . import air
from . import decoder

MODULATION_BITS = {"qpsk": 2, "8psk": 3, "16apsk": 4}
RATE_NAMES = {period: name for name, period in air.RATE_PERIODS.items()}
MODULATION_NAMES = {bits: name for name, bits in MODULATION_BITS.items()}

# Es/N0 in dB near the waterfall of every MODCOD at K = 1,024, the centre of a random mix
MIX_ESN0_DB = (-1.0, 0.5, 2.0, 3.0, 3.5, 3.0, 5.0, 6.0, 7.0, 8.0, 9.5, 10.5)
MIX_SPREAD_DB = (-1.5, 3.0)
MIX_MARGIN_TABLE = (1, 2, 3, 4, 5, 6, 8, 8, 10, 12, 12, 14, 16, 16, 16, 16)


def modcod_for(rate, modulation):
    bits = MODULATION_BITS[modulation]
    period = air.RATE_PERIODS[rate]
    for index, entry in enumerate(air.MODCODS):
        if entry == (bits, period):
            return index
    raise ValueError(f"no MODCOD for {modulation} {rate}")


def channel_llrs(k, modcod, esn0_db, llr_width, seed, ring_ratio=air.DEFAULT_RING_RATIO,
                 crc_error=False):
    """Quantized LLR stream of one random block through AWGN at the symbol rate.

    With crc_error the last CRC bit is inverted before the turbo encoder.
    """
    rng = np.random.default_rng(seed)
    payload = rng.integers(0, 2, k - air.CRC_WIDTH).astype(np.int8)
    u, coded, symbols, _ = air.transmit(payload, k, modcod, ring_ratio)
    bits, period = air.MODCODS[modcod]
    if crc_error:
        u = u.copy()
        u[-1] ^= 1
        _, f1, f2 = air.block_sizes()[air.size_index(k)]
        z1, z2, tail = air.turbo_encode(u, f1, f2)
        coded = air.coded_stream(u, z1, z2, tail, period)
        coded = np.concatenate([coded, np.zeros(-len(coded) % bits, np.int8)])
        symbols = air.map_bits(coded, bits, ring_ratio)
    esn0 = 10 ** (esn0_db / 10)
    noise = rng.normal(scale=np.sqrt(0.5 / esn0), size=(len(symbols), 2)) @ np.array([1, 1j])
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


def value_list(text, count, name, parser):
    """One value for every entry, or exactly count values separated by commas."""
    try:
        values = [int(v, 0) for v in text.split(",")]
    except ValueError:
        parser.error(f"{name}: {text} is not a list of integers")
    if len(values) == 1:
        values = values * count
    if len(values) != count:
        parser.error(f"{name} takes 1 or {count} values, not {len(values)}")
    return values


def build_parser():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--k", type=int)
    parser.add_argument("--engines", type=int, default=8)
    parser.add_argument("--llr-width", type=int, default=6)
    parser.add_argument("--rate", default="1/3", choices=sorted(air.RATE_PERIODS))
    parser.add_argument("--modulation", default="qpsk", choices=sorted(MODULATION_BITS))
    parser.add_argument("--esn0", type=float, default=1.0, help="dB")
    parser.add_argument("--esn0-field", type=lambda v: int(v, 0),
                        help="descriptor ESN0 in 1/256 dB, the channel's Es/N0 by default")
    parser.add_argument("--ext-scale", type=int, default=11, help="sixteenths")
    parser.add_argument("--iter-cap", type=int, default=8, help="CAP as driven to the decoder, 0 to 31")
    parser.add_argument("--stop", action="store_true", help="STOP_ENABLE set")
    parser.add_argument("--thresholds", default="0", help="MODCOD_THRESH words, 1/256 dB")
    parser.add_argument("--margin-table", default="16", help="MARGIN_TABLE entries")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--crc-error", action="store_true", help="send a block whose CRC fails")
    parser.add_argument("--no-siso", action="store_true", help="skip siso_cases.txt")
    parser.add_argument("--no-halves", action="store_true", help="skip half_NN.txt and edges_NN.txt")
    parser.add_argument("--expect-iterations", type=int,
                        help="fail unless the model runs exactly this many half-iterations")
    parser.add_argument("--expect-unstable-crc", action="store_true",
                        help="fail unless some stopping check passes the CRC on changed decisions")
    parser.add_argument("--sets", help="file of per-block options")
    parser.add_argument("--mix", type=int, help="number of random blocks")
    parser.add_argument("--out", required=True)
    return parser


def write_block(args, parser):
    if args.k is None:
        parser.error("--k is required")
    modcod = modcod_for(args.rate, args.modulation)
    bits, period = air.MODCODS[modcod]
    index = air.size_index(args.k)
    _, f1, f2 = air.block_sizes()[index]
    if args.k % args.engines:
        parser.error("engines must divide K")
    if not 0 <= args.iter_cap <= 31 or not 0 <= args.ext_scale <= 16:
        parser.error("the 5-bit CAP input runs 0 to 31 and EXT_SCALE 0 to 16")
    thresholds = value_list(args.thresholds, decoder.MODCOD_COUNT, "--thresholds", parser)
    table = value_list(args.margin_table, decoder.MARGIN_ENTRIES, "--margin-table", parser)
    if any(not -0x8000 <= v <= 0x7FFF for v in thresholds):
        parser.error("MODCOD_THRESH words are signed 16-bit values")
    if any(not 1 <= v <= decoder.CAP_MAX for v in table):
        parser.error("MARGIN_TABLE entries are driven clamped, 1 to 16")
    esn0_field = args.esn0_field
    if esn0_field is None:
        esn0_field = int(np.clip(np.floor(args.esn0 * 256 + 0.5), -0x8000, 0x7FFF))
    if not -0x8000 <= esn0_field <= 0x7FFF:
        parser.error("the descriptor ESN0 is a signed 16-bit value")
    cap = decoder.block_cap(args.iter_cap, esn0_field, modcod, thresholds, table)

    u, coded, stream = channel_llrs(args.k, modcod, args.esn0, args.llr_width, args.seed,
                                    crc_error=args.crc_error)
    sys_q, par1_q, par2_q, tail_q = air.depuncture(stream, args.k, period)
    result = decoder.decode_fixed(sys_q, par1_q, par2_q, tail_q, f1, f2, args.engines,
                                  args.llr_width, args.ext_scale, cap,
                                  keep_lanes=not args.no_siso, stop=args.stop)

    if args.expect_iterations is not None and result.iterations != args.expect_iterations:
        sys.exit(f"{args.out}: the model ran {result.iterations} half-iterations, "
                 f"{args.expect_iterations} expected")
    if args.expect_unstable_crc and not any(crc and not same for _, crc, same in result.checks):
        sys.exit(f"{args.out}: no stopping check passed the CRC on changed decisions")

    os.makedirs(args.out, exist_ok=True)

    def out(name):
        return os.path.join(args.out, name)

    meta = {
        "k": args.k, "size_index": index, "f1": f1, "f2": f2, "engines": args.engines,
        "llr_width": args.llr_width, "modcod": modcod, "bits_per_symbol": bits,
        "period": period, "symbols": len(stream) // bits, "ext_scale": args.ext_scale,
        "iter_cap": args.iter_cap, "stop_enable": int(args.stop), "esn0_field": esn0_field,
        "block_cap": cap, "half_iterations": result.iterations,
        "esn0_db": args.esn0, "seed": args.seed,
    }
    with open(out("meta.txt"), "w") as handle:
        handle.writelines(f"{name} {value}\n" for name, value in meta.items())
    write_values(out("thresholds.txt"), thresholds)
    write_values(out("margin_table.txt"), table)
    write_values(out("llr_stream.txt"), stream)
    write_values(out("sys.txt"), sys_q)
    write_values(out("par1.txt"), par1_q)
    write_values(out("par2.txt"), par2_q)
    write_values(out("tail.txt"), tail_q)
    if not args.no_halves:
        for half, record in enumerate(result.halves):
            write_rows(out(f"half_{half:02d}.txt"), zip(record.extrinsic, record.hard))
            edges = np.concatenate([decoder.normalized(record.alpha_end),
                                    decoder.normalized(record.beta_start)], axis=1)
            write_rows(out(f"edges_{half:02d}.txt"), edges)
    write_rows(out("stop_checks.txt"), result.checks)
    write_values(out("final_hd.txt"), result.hard)
    write_values(out("iterations.txt"), [result.iterations])
    write_values(out("info_bits.txt"), u)
    if not args.no_siso:
        write_siso_cases(out("siso_cases.txt"), result, tail_q, args.ext_scale)

    errors = int(np.count_nonzero(result.hard != u))
    print(f"K={args.k} modcod {modcod} Es/N0 {args.esn0} dB, N = {cap}: {errors} bit errors after "
          f"{result.iterations} half-iterations, vectors in {args.out}")


def mix_lines(count, seed):
    """Options of count random blocks: every size, MODCOD and a spread of Es/N0."""
    rng = np.random.default_rng(seed)
    sizes = [k for k, _, _ in air.block_sizes()]
    lines = []
    for n in range(count):
        k = sizes[rng.integers(len(sizes))]
        modcod = int(rng.integers(len(air.MODCODS)))
        bits, period = air.MODCODS[modcod]
        esn0 = round(MIX_ESN0_DB[modcod] + rng.uniform(*MIX_SPREAD_DB), 2)
        estimate = int(np.floor((esn0 + rng.normal(scale=0.2)) * 256 + 0.5))
        lines.append(f"--k {k} --rate {RATE_NAMES[period]} --modulation {MODULATION_NAMES[bits]} "
                     f"--esn0 {esn0} --esn0-field {estimate} --seed {seed * 1000 + n}")
    return lines


def main():
    parser = build_parser()
    argv = sys.argv[1:]
    args = parser.parse_args(argv)
    if args.sets is None and args.mix is None:
        write_block(args, parser)
        return

    if args.sets is not None:
        with open(args.sets) as handle:
            lines = [line.split("#", 1)[0].strip() for line in handle]
        lines = [line for line in lines if line]
    else:
        lines = mix_lines(args.mix, args.seed)
    common = []
    skip = False
    for word in argv:
        if skip:
            skip = False
        elif word in ("--sets", "--mix", "--out"):
            skip = True
        elif not word.startswith(("--sets=", "--mix=", "--out=")):
            common.append(word)
    if args.mix is not None:
        thresholds = ",".join(str(int(np.floor(v * 256 + 0.5))) for v in MIX_ESN0_DB)
        common = [f"--thresholds={thresholds}", "--margin-table=" + ",".join(map(str, MIX_MARGIN_TABLE)),
                  "--iter-cap", "16", "--stop"] + common

    if not 1 <= len(lines) <= 256:
        parser.error("a set holds 1 to 256 blocks")
    os.makedirs(args.out, exist_ok=True)
    for n, line in enumerate(lines):
        folder = os.path.join(args.out, f"set_{n:03d}")
        block = parser.parse_args(common + shlex.split(line) + ["--out", folder])
        block.no_halves = True
        block.no_siso = True
        write_block(block, parser)
    write_values(os.path.join(args.out, "sets.txt"), [len(lines)])


if __name__ == "__main__":
    main()
