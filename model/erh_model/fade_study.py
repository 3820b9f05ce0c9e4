"""Decoding of bursts with a deep fade across one pilot block, through the bit-exact model chain.

Each burst comes from the model transmitter with a 30 dB fade of 56 symbols centred on its first, a middle
or its last pilot block, random timing and phase and an offset of up to 0.5 %, at the MODCOD's traffic
threshold (FER 1e-2 at K = 256 in the weakest decoder setting) plus 2 dB. It goes through the matched
filter, synchronizer, SNR and demapper models and the fixed-point decoder with the reset registers, and
counts as decoded when the decoded payload equals the transmitted one. Each burst is decoded a second time
with the LLRs of its faded payload symbols set to zero, which leaves the synchronizer's share of the losses.

    python3 -m model.erh_model.fade_study --bursts 100
"""

import argparse
import math
import multiprocessing
import os
import re

import numpy as np

from . import air, decoder, detect, sync
from . import snr_demap as snr
from .sync_study import arg_d

FADE_DB = 30.0
FADE_MARGIN = 24
MARGIN_DB = 2.0
OFFSET = 0.005
THRESHOLDS = os.path.join(air.ROOT, "dv", "top", "erh_traffic_thresholds.svh")
ENGINES = 8
LLR_WIDTH = 6
EXT_SCALE = 16
ITER_CAP = 8
FADE_LEVEL = 64
RING_RATIO = 91
FREQ_PILOTS = 0x44444
WINDOW = 32
CASES = "0:1024,7:2048,10:6144"
PLACES = "first,middle,last"


def thresholds():
    with open(THRESHOLDS) as handle:
        return {int(m): float(v) for m, v in re.findall(r"^\s*(\d+): return ([-\d.]+);", handle.read(), re.M)}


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
    shaped = air.shape(symbols, timing)
    lead = 100
    centre = (air.RRC_TAPS - 1) // 2
    length = air.burst_length(k, modcod)
    total = lead + length + air.FILTER_TAIL + 64
    clean = np.zeros(total, complex)
    clean[lead - centre:lead - centre + len(shaped)] = shaped[:total - lead + centre]
    first = air.UW_SYMBOLS + air.PILOT_PERIOD * (block + 1) + air.PILOT_SYMBOLS * block - FADE_MARGIN
    clean[lead + 2 * first - 1:lead + 2 * (first + air.PILOT_SYMBOLS + 2 * FADE_MARGIN) - 1] *= 10 ** (-FADE_DB / 20)
    i, q = air.channel(clean, esn0_db, rng, freq, phase)
    return i, q, lead + timing, length, u, symbols


def stream_order(frame):
    """Transmitted symbols in the order of release: the UW, then each pilot block before its payload."""
    out = list(frame[:air.UW_SYMBOLS])
    rest = list(frame[air.UW_SYMBOLS:])
    period = air.PILOT_PERIOD + air.PILOT_SYMBOLS
    while len(rest) >= period:
        out += rest[air.PILOT_PERIOD:period] + rest[:air.PILOT_PERIOD]
        rest = rest[period:]
    return np.array(out + rest)


def decode(llr, modcod, k):
    _, period = air.MODCODS[modcod]
    _, f1, f2 = air.block_sizes()[air.size_index(k)]
    llrs = np.array([v for values in llr for v in values], dtype=np.int64)[:air.coded_length(k, period)]
    return decoder.decode_fixed(*air.depuncture(llrs, k, period), f1, f2, ENGINES, LLR_WIDTH, EXT_SCALE, ITER_CAP,
                                stop=True).hard


def burst(job):
    """Decoded as is, decoded with the fade erased, faded pilot judged faded, worst phase error in degrees."""
    modcod, k, esn0_db, seed, block = job
    i, q, start, length, u, sent = faded_burst(modcod, k, esn0_db, seed, block)
    mf_i = detect.matched_filter(i)
    mf_q = detect.matched_filter(q)
    t0 = int(math.floor(start))
    config = sync.Config.from_registers(freq_pilots=FREQ_PILOTS)
    result = sync.run_burst(mf_i, mf_q, t0, arg_d(mf_i + 1j * mf_q, t0), modcod, length, config)
    kinds = [s[0] for s in result.symbols]
    xi = [s[1] for s in result.symbols]
    xq = [s[2] for s in result.symbols]

    # the detector's noise reference, from the filtered noise ahead of the burst
    n0 = float(np.mean(mf_i[20:t0 - 20] ** 2 + mf_q[20:t0 - 20] ** 2))
    desc = sync.descriptor(0, modcod, air.size_index(k), 0, result.freq, result.offset, False)
    racc = int(min(max(round(8 * n0 * 32768 / snr.GAIN_TABLE[snr.desc_gain_index(desc)]), 1), (1 << 26) - 1))
    reference = snr.Reference.from_register(snr.SNR_REF_RESET, racc, 0, 1)
    out = snr.run_burst(kinds, xi, xq, desc, FADE_LEVEL, RING_RATIO, LLR_WIDTH, reference=reference)
    low = air.PILOT_PERIOD * (block + 1) - FADE_MARGIN
    erased = [[0] * len(v) if low <= n < low + 2 * FADE_MARGIN else v for n, v in enumerate(out.llr)]

    # phase error over windows of released symbols that lie clear of the fade
    received = np.array([complex(a, b) for a, b in zip(xi, xq)])
    truth = stream_order(sent)[:len(received)]
    first_faded = air.UW_SYMBOLS + air.PILOT_PERIOD * (block + 1) + air.PILOT_SYMBOLS * block - FADE_MARGIN
    position = stream_order(np.arange(len(sent)))[:len(received)]
    faded = (position >= first_faded) & (position < first_faded + air.PILOT_SYMBOLS + 2 * FADE_MARGIN)
    worst = 0.0
    for first in range(0, len(received) - WINDOW + 1, WINDOW):
        if faded[first:first + WINDOW].any():
            continue
        error = np.angle(np.sum(received[first:first + WINDOW] * np.conj(truth[first:first + WINDOW])))
        worst = max(worst, abs(math.degrees(error)))
    judged = result.residuals[block][2] if block < len(result.residuals) else None
    return (bool(np.array_equal(decode(out.llr, modcod, k), u)), bool(np.array_equal(decode(erased, modcod, k), u)),
            judged, worst)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--bursts", type=int, default=100)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--cases", default=CASES, help="MODCOD:K pairs")
    parser.add_argument("--places", default=PLACES)
    args = parser.parse_args()

    points = thresholds()
    print(f"{args.bursts} bursts a case, {FADE_DB:.0f} dB fade of {air.PILOT_SYMBOLS + 2 * FADE_MARGIN} symbols "
          f"centred on a pilot block, offsets up to {100 * OFFSET:g} %, traffic threshold plus {MARGIN_DB:g} dB")
    print(f"{'MODCOD':>6} {'K':>5} {'Es/N0':>6} {'block':>9} {'decoded':>8} {'erased':>7} {'faded':>6} "
          f"{'median':>7} {'> 45 deg':>8}")
    with multiprocessing.Pool(args.processes) as pool:
        for case in args.cases.split(","):
            modcod, k = (int(v) for v in case.split(":"))
            esn0_db = points[modcod] + MARGIN_DB
            for place in args.places.split(","):
                block = faded_block(modcod, k, place)
                jobs = [(modcod, k, esn0_db, 1000003 * args.seed + 7919 * modcod + n, block)
                        for n in range(args.bursts)]
                rows = pool.map(burst, jobs, chunksize=2)
                decoded = sum(r[0] for r in rows)
                erased = sum(r[1] for r in rows)
                faded = sum(bool(r[2]) for r in rows)
                worst = [r[3] for r in rows]
                print(f"{modcod:6d} {k:5d} {esn0_db:6.1f} {place + ' ' + str(block):>9} {decoded:8d} {erased:7d} "
                      f"{faded:6d} {float(np.median(worst)):7.1f} {sum(w > 45 for w in worst):8d}", flush=True)


if __name__ == "__main__":
    main()
