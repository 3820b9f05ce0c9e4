#!/usr/bin/env python3
"""Es/N0 points of the fade goals and decodability of the top-level deep-fade tests, written as a testbench include.

For each case (MODCOD and block size) the FER 1e-2 point of the fixed-point decoder
model is found with ideal symbols through AWGN at the decoder's reset setting (8
iterations, EXT_SCALE 16, early stop). This is done for the three deep-fade cases and
for every MODCOD at the sizes of the fade flag study. For the deep-fade cases the test
point lies 2 dB above it. There the FER is measured once more without a fade, and with
the LLRs of the payload symbols under a fade of 56 or of 12 symbols on the first, the
middle or the last pilot block set to zero, which is the best a receiver can make of a
30 dB fade. A faded burst must decode only where that FER is at most FADE_DECODE_FER.
"""

import argparse
import math
import multiprocessing
import pathlib
import re
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.dont_write_bytecode = True
sys.path.insert(0, str(ROOT))

from model.erh_model import air, decoder  # noqa: E402
from model.erh_model.fade_study import fade_points  # noqa: E402
from model.erh_model.snr_study import traffic_thresholds  # noqa: E402
from model.traffic_thresholds import crossing  # noqa: E402

CASES = ((0, 1024), (7, 2048), (10, 6144))
FLAG_SIZES = (1024, 6144)
START_DB = {0: -2.0, 7: 6.5, 10: 10.0}
# the other MODCODs start this far below their traffic threshold
START_BELOW_DB = 3.0
ENGINES = 8
LLR_WIDTH = 6
EXT_SCALE = 16
ITER_CAP = 8
MARGIN_DB = 2.0
DECODE_FER = 0.1
COARSE_DB = 0.5
STEP_DB = 0.1
FADE_SYMBOLS = (56, 12)
PILOT_SYMBOLS = 8
PILOT_PERIOD = 256
POSITIONS = ("first", "middle", "last")
# bursts between early-stop checks, and failures that end a step of the curve or a fade check early
CHUNK = 10
CURVE_STOP = 40


def pilot_blocks(modcod, k):
    return air.payload_symbols(k, modcod) // PILOT_PERIOD


def fade_block(position, blocks):
    return {"first": 0, "middle": blocks // 2, "last": blocks - 1}[position]


def faded_payload(symbols, block, length):
    """Payload symbol indices under a fade of `length` symbols centred on pilot block `block`."""
    side = (length - PILOT_SYMBOLS) // 2
    centre = PILOT_PERIOD * (block + 1)
    return np.arange(max(0, centre - side), min(symbols, centre + side))


def run_burst(job):
    modcod, k, esn0_db, seed, block, length = job
    _, f1, f2 = air.block_sizes()[air.size_index(k)]
    bits, period = air.MODCODS[modcod]
    rng = np.random.default_rng(seed)
    payload = rng.integers(0, 2, k - air.CRC_WIDTH).astype(np.int8)
    u, _, symbols, _ = air.transmit(payload, k, modcod)
    esn0 = 10 ** (esn0_db / 10)
    noise = rng.normal(scale=np.sqrt(0.5 / esn0), size=(len(symbols), 2)) @ np.array([1, 1j])
    llr = air.demap_maxlog(symbols + noise, bits, esn0).reshape(len(symbols), bits)
    if block is not None:
        llr[faded_payload(len(symbols), block, length)] = 0.0
    quantized = air.quantize_llr(llr.ravel(), LLR_WIDTH)
    result = decoder.decode_fixed(*air.depuncture(quantized, k, period), f1, f2, ENGINES, LLR_WIDTH,
                                  EXT_SCALE, ITER_CAP, stop=True)
    return bool(np.any(result.hard != u))


def fer(pool, modcod, k, esn0_db, bursts, salt, block=None, stop_failures=None, length=FADE_SYMBOLS[0]):
    """Share of failed bursts, over fewer bursts once stop_failures of them have failed."""
    jobs = [(modcod, k, esn0_db, 7919 * salt + 104729 * modcod + 31 * k + n, block, length)
            for n in range(bursts)]
    failures = 0
    done = 0
    for start in range(0, bursts, CHUNK):
        failures += sum(pool.map(run_burst, jobs[start:start + CHUNK], chunksize=1))
        done = min(bursts, start + CHUNK)
        if stop_failures is not None and failures >= stop_failures:
            break
    return failures / done


def fer_point(pool, modcod, k, bursts):
    """FER 1e-2 point: coarse steps while most bursts fail, then fine steps up to two points without an error."""
    esn0 = START_DB.get(modcod)
    if esn0 is None:
        esn0 = round(traffic_thresholds()[modcod] - START_BELOW_DB, 1)
    while fer(pool, modcod, k, esn0, bursts // 5, 0, stop_failures=bursts // 10 + 1) > 0.5:
        esn0 = round(esn0 + COARSE_DB, 1)
    esn0 = round(esn0 - COARSE_DB, 1)
    grid, rates = [], []
    quiet = 0
    while quiet < 2:
        rate = fer(pool, modcod, k, esn0, bursts, len(grid) + 1, stop_failures=CURVE_STOP)
        grid.append(esn0)
        rates.append(rate)
        quiet = quiet + 1 if rate == 0 else 0
        esn0 = round(esn0 + STEP_DB, 1)
    curve = "  ".join(f"{p:.1f}:{r:.3f}" for p, r in zip(grid, rates))
    point = crossing(grid, rates, least=2)
    return (None if point is None else math.ceil(point * 10 - 1e-9) / 10), curve


def point_cases():
    cases = list(CASES)
    for k in FLAG_SIZES:
        cases += [(modcod, k) for modcod in range(len(air.MODCODS)) if (modcod, k) not in cases]
    return cases


def present_rates(path):
    """Fade FERs of the deep-fade cases in an include written before."""
    pattern = (r'if \(modcod == (\d+) && kbits == (\d+) && where == "(\w+)" && symbols == (\d+)\) '
               r'return ([-\d.]+);')
    rates = {}
    for modcod, k, where, length, rate in re.findall(pattern, pathlib.Path(path).read_text()):
        rates.setdefault((int(modcod), int(k)), {})[(where, int(length))] = float(rate)
    return rates


def write_include(path, points, rates):
    lines = [
        "// generated by dv/top/fade_points.py, do not edit",
        "",
        f"localparam real FADE_MARGIN_DB = {MARGIN_DB:.1f};",
        f"localparam real FADE_DECODE_FER = {DECODE_FER:.2f};",
        "",
        "// FER 1e-2 point at the reset decoder setting",
        "function real fade_point_db(int modcod, int kbits);",
    ]
    for modcod, k in point_cases():
        if (modcod, k) in points:
            lines.append(f"  if (modcod == {modcod} && kbits == {k}) return {points[(modcod, k)]:.1f};")
    lines += [
        "  return 99.0;",
        "endfunction",
        "",
        "// FER 2 dB above that point with the payload symbols of a fade of the given length erased",
        "function real fade_ideal_fer(int modcod, int kbits, string where, int symbols);",
    ]
    for modcod, k in CASES:
        for (where, length), rate in rates[(modcod, k)].items():
            lines.append(f"  if (modcod == {modcod} && kbits == {k} && where == \"{where}\" && symbols == {length}) "
                         f"return {rate:.3f};")
    lines += [
        "  return -1.0;",
        "endfunction",
        "",
    ]
    pathlib.Path(path).write_text("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--bursts", type=int, default=200, help="bursts per point of the curve")
    parser.add_argument("--check-bursts", type=int, default=200, help="bursts per fade position at the test point")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default=str(ROOT / "dv" / "top" / "erh_fade_points.svh"))
    parser.add_argument("--only", nargs="+", metavar="MODCOD:K",
                        help="measure these cases alone and keep the others as the include has them")
    parser.add_argument("--at", nargs=3, type=float, metavar=("MODCOD", "K", "ESN0"),
                        help="only the FER of one case at one Es/N0, unfaded and with each pilot block faded")
    parser.add_argument("--fade-symbols", type=int, default=FADE_SYMBOLS[0], help="fade length with --at")
    args = parser.parse_args()

    with multiprocessing.Pool(args.jobs) as pool:
        if args.at:
            modcod, k, esn0 = int(args.at[0]), int(args.at[1]), args.at[2]
            for block in [None] + list(range(pilot_blocks(modcod, k))):
                rate = fer(pool, modcod, k, esn0, args.check_bursts, 900, block, length=args.fade_symbols)
                name = "unfaded" if block is None else f"pilot block {block} faded"
                print(f"MODCOD {modcod} K {k} at {esn0:.1f} dB, {name}: FER {rate:.3f} over "
                      f"{args.check_bursts} bursts", flush=True)
            return 0

        cases = point_cases()
        points, rates = {}, {}
        if args.only:
            chosen = [tuple(int(v) for v in case.split(":")) for case in args.only]
            unknown = [case for case in chosen if case not in cases]
            if unknown:
                print(f"not a case of the include: {unknown}")
                return 1
            points = {case: value for case, value in fade_points(args.out).items()
                      if case in cases and case not in chosen}
            rates = {case: value for case, value in present_rates(args.out).items() if case not in chosen}
            cases = chosen

        for modcod, k in cases:
            point, curve = fer_point(pool, modcod, k, args.bursts)
            print(f"MODCOD {modcod:2d} K {k}: FER 1e-2 at {point} dB ({curve})", flush=True)
            if point is None:
                print("crossing not fitted")
                return 1
            points[(modcod, k)] = point
            if (modcod, k) not in CASES:
                continue
            test = point + MARGIN_DB
            blocks = pilot_blocks(modcod, k)
            case_rates = {("none", 0): fer(pool, modcod, k, test, args.check_bursts, 500)}
            for length in FADE_SYMBOLS:
                for n, where in enumerate(POSITIONS):
                    case_rates[(where, length)] = fer(pool, modcod, k, test, args.check_bursts, 501 + n,
                                                      fade_block(where, blocks),
                                                      int(DECODE_FER * args.check_bursts) + 1, length)
            print(f"           FER at {test:.1f} dB over {args.check_bursts} bursts: "
                  + "  ".join(f"{where} {length} {rate:.3f}" for (where, length), rate in case_rates.items()),
                  flush=True)
            rates[(modcod, k)] = case_rates

    missing = [case for case in CASES if case not in points or case not in rates]
    if missing:
        print(f"no figures for the deep-fade cases {missing}, run without --only")
        return 1
    unmeasured = [case for case in point_cases() if case not in points]
    if unmeasured:
        print("no FER 1e-2 point yet for " + ", ".join(f"{m}:{k}" for m, k in unmeasured))
    write_include(args.out, points, rates)
    print(f"wrote {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
