"""Decoding of bursts with a deep fade across one pilot block, through the bit-exact model chain.

Each burst comes from the model transmitter with a 30 dB fade of 56 symbols centred on its first, a middle
or its last pilot block, random timing and phase and an offset of up to 0.5 %, 2 dB above the FER 1e-2
point of its MODCOD and size at the reset decoder setting, as make fade-points writes it. It goes through
the matched filter, synchronizer, SNR and demapper models and the fixed-point decoder with the reset
registers, and counts as decoded when the decoded payload equals the transmitted one. Each burst is decoded
a second time with the LLRs of its faded payload symbols set to zero, which leaves the synchronizer's share
of the losses.

    python3 -m model.erh_model.fade_study --bursts 100
"""

import argparse
import math
import multiprocessing
import os
import re

import numpy as np

from . import air, chain, decoder, sync
from . import snr_demap as snr

FADE_DB = 30.0
FADE_MARGIN = 24
MARGIN_DB = 2.0
OFFSET = 0.005
POINTS = os.path.join(air.ROOT, "dv", "top", "erh_fade_points.svh")
THRESHOLDS = os.path.join(air.ROOT, "dv", "top", "erh_traffic_thresholds.svh")
ENGINES = 8
EXT_SCALE = 16
ITER_CAP = 8
FREQ_PILOTS = 0x44444
WINDOW = 32
CASES = "0:1024,7:2048,10:6144"
PLACES = "first,middle,last"


def thresholds():
    with open(THRESHOLDS) as handle:
        return {int(m): float(v) for m, v in re.findall(r"^\s*(\d+): return ([-\d.]+);", handle.read(), re.M)}


def fade_points(path=POINTS):
    """FER 1e-2 point of each (MODCOD, K) at the reset decoder setting, from the include of make fade-points."""
    with open(path) as handle:
        rows = re.findall(r"if \(modcod == (\d+) && kbits == (\d+)\) return ([-\d.]+);", handle.read())
    if not rows:
        raise ValueError(f"{path}: no FER 1e-2 point")
    return {(int(m), int(k)): float(v) for m, k, v in rows}


def fade_point(points, modcod, k):
    if (modcod, k) not in points:
        raise KeyError(f"no FER 1e-2 point of MODCOD {modcod} K {k} in {POINTS}, run make fade-points")
    return points[(modcod, k)]


def faded_block(modcod, k, place):
    last = air.payload_symbols(k, modcod) // air.PILOT_PERIOD - 1
    return {"first": 0, "middle": last // 2, "last": last}[place]


def faded_burst(modcod, k, esn0_db, seed, block):
    """Samples of one burst whose pilot block and FADE_MARGIN symbols either side are FADE_DB down."""
    rng = np.random.default_rng(seed)
    freq = float(rng.uniform(-OFFSET, OFFSET))
    timing = float(rng.uniform(0.0, 1.0))
    phase = float(rng.uniform(-math.pi, math.pi))
    payload_bits = rng.integers(0, 2, k - air.CRC_WIDTH).astype(np.int8)
    u, _, _, symbols = air.transmit(payload_bits, k, modcod)
    lead = chain.LEAD
    length = air.burst_length(k, modcod)
    clean = chain.place(symbols, timing, length)
    first = air.UW_SYMBOLS + air.PILOT_PERIOD * (block + 1) + air.PILOT_SYMBOLS * block - FADE_MARGIN
    clean[lead + 2 * first - 1:lead + 2 * (first + air.PILOT_SYMBOLS + 2 * FADE_MARGIN) - 1] *= 10 ** (-FADE_DB / 20)
    i, q = air.channel(clean, esn0_db, rng, freq, phase)
    return i, q, lead + timing, length, u, symbols


def decode(llr, modcod, k):
    return chain.decode(chain.coded_llrs(llr, modcod, k), modcod, k, ENGINES, chain.LLR_WIDTH, EXT_SCALE, ITER_CAP,
                        stop=True)


def burst(job):
    """Decoded as is, decoded with the fade erased, faded pilot judged faded, worst phase error in degrees, fade
    flag, CRC failed, faded payload symbols erased by the unit, faded payload symbols, other symbols erased."""
    modcod, k, esn0_db, seed, block = job
    i, q, start, length, u, sent = faded_burst(modcod, k, esn0_db, seed, block)
    config = sync.Config.from_registers(freq_pilots=FREQ_PILOTS)
    result, out = chain.receive(i, q, start, modcod, k, config)
    kinds = [s[0] for s in result.symbols]
    xi = [s[1] for s in result.symbols]
    xq = [s[2] for s in result.symbols]
    low = air.PILOT_PERIOD * (block + 1) - FADE_MARGIN

    # every payload symbol demapped and then the fade zeroed, so that erasures beside the fade stay out
    constellation = snr.constellation_of(modcod)
    geometry = snr.ring_geometry(chain.RING_RATIO, constellation)
    table = snr.point_table(constellation, chain.RING_RATIO)
    payload = [(x, y) for kind, x, y in zip(kinds, xi, xq) if kind == snr.SYM_PAYLOAD]
    erased = [[0] * snr.CONST_BITS[constellation] if low <= n < low + 2 * FADE_MARGIN else
              snr.demap_symbol(x, y, amp, scale, constellation, geometry, table, chain.LLR_WIDTH)
              for n, ((x, y), amp, scale) in enumerate(zip(payload, out.amp, out.scale))]

    # phase error over windows of released symbols that lie clear of the fade
    received = np.array([complex(a, b) for a, b in zip(xi, xq)])
    truth = chain.stream_order(sent)[:len(received)]
    first_faded = air.UW_SYMBOLS + air.PILOT_PERIOD * (block + 1) + air.PILOT_SYMBOLS * block - FADE_MARGIN
    position = chain.stream_order(np.arange(len(sent)))[:len(received)]
    faded = (position >= first_faded) & (position < first_faded + air.PILOT_SYMBOLS + 2 * FADE_MARGIN)
    worst = 0.0
    for first in range(0, len(received) - WINDOW + 1, WINDOW):
        if faded[first:first + WINDOW].any():
            continue
        error = np.angle(np.sum(received[first:first + WINDOW] * np.conj(truth[first:first + WINDOW])))
        worst = max(worst, abs(math.degrees(error)))
    judged = result.residuals[block][2] if block < len(result.residuals) else None
    hard = decode(out.llr, modcod, k)
    inside = [low <= n < low + 2 * FADE_MARGIN for n in range(len(payload))]
    return (bool(np.array_equal(hard, u)), bool(np.array_equal(decode(erased, modcod, k), u)), judged, worst,
            bool(out.fade), not decoder.crc_passes(hard), sum(e and f for e, f in zip(out.erased, inside)),
            sum(inside), sum(e and not f for e, f in zip(out.erased, inside)))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--bursts", type=int, default=100)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--cases", default=CASES, help="MODCOD:K pairs")
    parser.add_argument("--places", default=PLACES)
    parser.add_argument("--above", type=float, default=MARGIN_DB, help="Es/N0 above the FER 1e-2 point in dB")
    args = parser.parse_args()

    points = fade_points()
    print(f"{args.bursts} bursts a case, {FADE_DB:.0f} dB fade of {air.PILOT_SYMBOLS + 2 * FADE_MARGIN} symbols "
          f"centred on a pilot block, offsets up to {100 * OFFSET:g} %, FER 1e-2 point at the reset decoder "
          f"setting plus {args.above:g} dB")
    print(f"{'MODCOD':>6} {'K':>5} {'Es/N0':>6} {'block':>9} {'decoded':>8} {'erased':>7} {'faded':>6} "
          f"{'flagged':>7} {'CRC failed':>10} {'median':>7} {'> 45 deg':>8} {'fade erased':>11} {'others':>6}")
    with multiprocessing.Pool(args.processes) as pool:
        for case in args.cases.split(","):
            modcod, k = (int(v) for v in case.split(":"))
            esn0_db = round(fade_point(points, modcod, k) + args.above, 2)
            for place in args.places.split(","):
                block = faded_block(modcod, k, place)
                jobs = [(modcod, k, esn0_db, 1000003 * args.seed + 7919 * modcod + n, block)
                        for n in range(args.bursts)]
                rows = pool.map(burst, jobs, chunksize=2)
                decoded = sum(r[0] for r in rows)
                erased = sum(r[1] for r in rows)
                faded = sum(bool(r[2]) for r in rows)
                flagged = sum(r[4] for r in rows)
                failed = sum(r[5] for r in rows)
                failed_flagged = sum(r[4] and r[5] for r in rows)
                covered = sum(r[6] for r in rows) / max(sum(r[7] for r in rows), 1)
                beside = sum(r[8] for r in rows)
                worst = [r[3] for r in rows]
                print(f"{modcod:6d} {k:5d} {esn0_db:6.1f} {place + ' ' + str(block):>9} {decoded:8d} {erased:7d} "
                      f"{faded:6d} {flagged:7d} {f'{failed} ({failed_flagged})':>10} "
                      f"{float(np.median(worst)):7.1f} {sum(w > 45 for w in worst):8d} {100 * covered:10.1f}% "
                      f"{beside:6d}", flush=True)
    print("erased: decoded with every payload symbol demapped and the faded ones zeroed; CRC failed: in parentheses "
          "with the fade flag set; fade erased: faded payload symbols that the unit erased; others: payload symbols "
          "outside the fade that it erased")


if __name__ == "__main__":
    main()
