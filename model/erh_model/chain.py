"""Bit-exact model chain of one burst alone, from transmitted symbols to decoded bits.

The samples go through the matched filter, synchronizer, SNR and demapper models with the reset
registers (FREQ_PILOTS aside), and the LLRs through the fixed-point decoder. The detection is taken
at the true UW sample with the 12-bit D of the filtered UW.
"""

import math

import numpy as np

from . import air, decoder, detect, sync
from . import snr_demap as snr
from .sync_study import arg_d

LEAD = 100
TRAIL = 64
FADE_LEVEL = 64
RING_RATIO = 91
LLR_WIDTH = 6


def place(symbols, timing, length, lead=LEAD, trail=TRAIL):
    """Shaped burst in a capture with lead samples ahead of the UW and trail after the filter tail."""
    shaped = air.shape(symbols, timing)
    centre = (air.RRC_TAPS - 1) // 2
    total = lead + length + air.FILTER_TAIL + trail
    clean = np.zeros(total, complex)
    clean[lead - centre:lead - centre + len(shaped)] = shaped[:total - lead + centre]
    return clean


def stream_order(frame):
    """Transmitted symbols in the order of release: the UW, then each pilot block before its payload."""
    out = list(frame[:air.UW_SYMBOLS])
    rest = list(frame[air.UW_SYMBOLS:])
    period = air.PILOT_PERIOD + air.PILOT_SYMBOLS
    while len(rest) >= period:
        out += rest[air.PILOT_PERIOD:period] + rest[:air.PILOT_PERIOD]
        rest = rest[period:]
    return np.array(out + rest)


def receive(i, q, start, modcod, k, config, llr_width=LLR_WIDTH):
    """Synchronizer result and SNR unit output for a burst whose first UW symbol lies at sample start."""
    mf_i = detect.matched_filter(i)
    mf_q = detect.matched_filter(q)
    t0 = int(math.floor(start))
    length = air.burst_length(k, modcod)
    result = sync.run_burst(mf_i, mf_q, t0, arg_d(mf_i + 1j * mf_q, t0), modcod, length, config)
    kinds = [s[0] for s in result.symbols]
    xi = [s[1] for s in result.symbols]
    xq = [s[2] for s in result.symbols]

    # noise reference from the filtered noise ahead of the burst
    n0 = float(np.mean(mf_i[20:t0 - 20] ** 2 + mf_q[20:t0 - 20] ** 2))
    desc = sync.descriptor(0, modcod, air.size_index(k), 0, result.freq, result.offset, False)
    racc = int(min(max(round(8 * n0 * 32768 / snr.GAIN_TABLE[snr.desc_gain_index(desc)]), 1), (1 << 26) - 1))
    reference = snr.Reference.from_register(snr.SNR_REF_RESET, racc, 0, 1)
    out = snr.run_burst(kinds, xi, xq, desc, FADE_LEVEL, RING_RATIO, llr_width, reference=reference)
    return result, out


def coded_llrs(llr, modcod, k):
    """LLRs of the SNR unit, one list a symbol, cut to the coded length."""
    _, period = air.MODCODS[modcod]
    return np.array([v for values in llr for v in values], dtype=np.int64)[:air.coded_length(k, period)]


def decode(llrs, modcod, k, engines, llr_width, ext_scale, iter_cap, stop=False):
    """Hard decisions of the fixed-point decoder on coded-order LLRs."""
    _, period = air.MODCODS[modcod]
    _, f1, f2 = air.block_sizes()[air.size_index(k)]
    return decoder.decode_fixed(*air.depuncture(llrs, k, period), f1, f2, engines, llr_width, ext_scale, iter_cap,
                                stop=stop).hard
