#!/usr/bin/env python3
"""Write symbol-stream stimulus for erh_snr and erh_demap and the model's expected outputs.

stimulus.txt, one operation a line:
  0 kind i q first last desc   one symbol (desc in hex)
  1                            abort pulse
  2 ring_ratio fade_level ref  new configuration (fade_level is FADE_LEVEL, ref is SNR_REF), written with idle
                               clocks around it
  3 clocks                     idle clocks between bursts
  4 racc age ready             noise reference of the detector from the next burst on
  5 fade_level                 FADE_LEVEL written in mid-burst, between two symbols and without idle clocks,
                               which the model takes from the next burst on
  6 tight                      with 1, every abort follows its symbol by four clocks and the next symbol
                               follows the abort directly, with no random gaps; 0 ends it
expect_sym.txt, one line per event leaving erh_snr:
  0 kind i q first last amp scale erase check desc   check 0 leaves desc out, 1 compares it less its fade bit,
                                                     2 all of it
  1                                                  abort pulse
expect_llr.txt, one line per event leaving erh_demap:
  0 count first last llr0 llr1 llr2 llr3 desc  desc is compared at last
  1                                            abort pulse
"""

import argparse
import json
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from model.erh_model import air  # noqa: E402
from model.erh_model import detect, sync, tx  # noqa: E402
from model.erh_model import snr_demap as model  # noqa: E402

SCENARIOS = {
    "qpsk": dict(modcods=(0, 1, 2, 3, 4), abort_kind=model.SYM_PAYLOAD),
    "8psk": dict(modcods=(5, 6, 7, 8), abort_kind=model.SYM_UW),
    "16apsk": dict(modcods=(9, 10, 11), abort_kind=model.SYM_PILOT),
    "fade": dict(modcods=(0, 6, 10), abort_kind=model.SYM_PAYLOAD),
}
DEEP_FADE = 10 ** (-30 / 20)
SIZES = (256, 320, 512, 768, 1024)
# symbols from the synchronizer model: (modcod, k, Es/N0 in dB), offsets and timing random
SYNC_PLAN = ((0, 1024, -1.0), (1, 1024, 3.0), (4, 512, 6.0), (6, 512, 6.0), (8, 256, 12.0), (10, 1024, 10.0),
             (11, 512, 14.0), (0, 2048, 2.0), (9, 320, 8.0), (5, 1024, 4.0))
DEFAULT_RING_RATIO = 91
DEFAULT_FADE_LEVEL = 64
# FADE_LEVEL at reset, with the flag fields above the level
DEFAULT_FADE_REGISTER = DEFAULT_FADE_LEVEL | model.FADE_FLAG_RESET.register_bits()
DEFAULT_SNR_REF = model.SNR_REF_RESET
# every field differs from the value it replaces in mid-burst
REWRITE_REGISTER = 96 | model.FadeFlag(pilot=160, level=96, window=24).register_bits()
# relative error of the detector's averaged block means
REFERENCE_SPREAD = 0.011
BANKS = 3
BANK_MASK = 3
# clocks from a delay-line entry to its appearance on the SNR unit's output
OUT_CLOCKS = 241


def stream_order(payload):
    """UW, each pilot block followed by the segment before it, then the tail."""
    uw = air.known_symbols(air.UW_BITS, air.UW_SYMBOLS)
    pilot = air.known_symbols(air.PILOT_BITS, air.PILOT_SYMBOLS)
    kinds = [model.SYM_UW] * air.UW_SYMBOLS
    symbols = [uw]
    blocks = len(payload) // air.PILOT_PERIOD
    for block in range(blocks):
        kinds += [model.SYM_PILOT] * air.PILOT_SYMBOLS + [model.SYM_PAYLOAD] * air.PILOT_PERIOD
        symbols += [pilot, payload[block * air.PILOT_PERIOD:(block + 1) * air.PILOT_PERIOD]]
    tail = payload[blocks * air.PILOT_PERIOD:]
    kinds += [model.SYM_PAYLOAD] * len(tail)
    symbols.append(tail)
    return np.array(kinds), np.concatenate(symbols)


def air_positions(kinds):
    """Position on air after the UW of every symbol in stream order."""
    positions = np.zeros(len(kinds), dtype=np.int64)
    payload = pilot = 0
    for n, kind in enumerate(kinds):
        if kind == model.SYM_UW:
            positions[n] = n - air.UW_SYMBOLS
        elif kind == model.SYM_PILOT:
            block = pilot // air.PILOT_SYMBOLS
            positions[n] = (block + 1) * air.PILOT_PERIOD + block * air.PILOT_SYMBOLS + pilot % air.PILOT_SYMBOLS
            pilot += 1
        else:
            positions[n] = payload + (payload // air.PILOT_PERIOD) * air.PILOT_SYMBOLS
            payload += 1
    return positions


def fade_plan(rng):
    """Fades inside the payload, as (first, length, gain) with positions on air after the UW."""
    period = air.PILOT_PERIOD + air.PILOT_SYMBOLS
    plan = [
        # 56 symbols across the second pilot block, as in the top-level case
        dict(esn0_db=10, modcod=0, k=1024, fades=((2 * air.PILOT_PERIOD + air.PILOT_SYMBOLS - 24, 56, DEEP_FADE),)),
        dict(esn0_db=14, modcod=6, k=2048, fades=((3 * period - 8 - 24, 56, DEEP_FADE),)),
        dict(esn0_db=16, modcod=10, k=2048, fades=((period - 8 - 24, 56, DEEP_FADE),)),
        # burst edges: the first 6 and the last 7 payload symbols
        dict(esn0_db=12, modcod=0, k=1024, fades=((0, 6, DEEP_FADE),)),
        dict(esn0_db=12, modcod=0, k=1024, edge="end", fades=()),
        # the last 4 payload symbols of a segment, which the window does not see past the pilot block
        dict(esn0_db=20, modcod=0, k=1024, fades=((air.PILOT_PERIOD - 4, 4, DEEP_FADE),)),
        # long runs that leave 0.9 and 0.4 N0 of signal, either side of the noise margin of 0.61 N0
        dict(esn0_db=30, modcod=0, k=1024, fades=((300, 40, math.sqrt(0.9e-3)),)),
        dict(esn0_db=30, modcod=0, k=1024, fades=((300, 40, math.sqrt(0.4e-3)),)),
        # short fades that a window of 24 must not erase, and an abort inside a fade
        dict(esn0_db=8, modcod=6, k=1024, fades=((40, 3, DEEP_FADE), (600, 5, DEEP_FADE))),
        dict(esn0_db=10, modcod=0, k=1024, fades=((700, 64, DEEP_FADE),), abort_kind=model.SYM_PAYLOAD),
        # no fade at the bottom of the Es/N0 range
        dict(esn0_db=-2, modcod=0, k=1024, fades=()),
        dict(esn0_db=-2, modcod=10, k=2048, fades=()),
        # 56 symbols across a pilot block where noise fills the faded windows
        dict(esn0_db=-1, modcod=0, k=1024, fades=((period - 8 - 24, 56, DEEP_FADE),)),
        dict(esn0_db=3, modcod=0, k=1024, fades=((2 * period - 8 - 24, 56, DEEP_FADE),)),
        dict(esn0_db=8, modcod=0, k=1024, fades=((3 * period - 8 - 24, 56, DEEP_FADE),)),
        # the same low-end fades with the erasure off
        dict(esn0_db=-1, modcod=0, k=1024, fades=((period - 8 - 24, 56, DEEP_FADE),),
             snr_ref=DEFAULT_SNR_REF & ~(1 << 17)),
        dict(esn0_db=3, modcod=10, k=2048, fades=((2 * period - 8 - 24, 56, DEEP_FADE),),
             snr_ref=DEFAULT_SNR_REF & ~(1 << 17)),
        # unfaded inner-ring runs high up: mid-segment, at a segment's end and across a pilot block
        dict(esn0_db=16, modcod=10, k=2048, fades=(),
             inner_runs=((100, 12), (air.PILOT_PERIOD - 5, 5), (2 * air.PILOT_PERIOD - 6, 12))),
        # FADE_LEVEL rewritten at payload 240 of segment 2, after the window of 24 would have opened there and
        # before that of 8 opens, then a burst that runs on the new value
        dict(esn0_db=4, modcod=0, k=1024, fades=((3 * period - 8 - 24, 56, DEEP_FADE),),
             fade_level=64 | model.FadeFlag(pilot=128, level=112, window=8).register_bits(),
             rewrite=(2 * air.PILOT_PERIOD + 240, REWRITE_REGISTER)),
        dict(esn0_db=4, modcod=0, k=1024, fades=((3 * period - 8 - 24, 56, DEEP_FADE),),
             fade_level=REWRITE_REGISTER),
        # a fade that starts at pilot block 2 and one that ends at pilot block 1, each with 48 payload symbols
        dict(esn0_db=2, modcod=0, k=1024, fades=((3 * period - 8, 56, DEEP_FADE),)),
        dict(esn0_db=2, modcod=0, k=1024, fades=((2 * period - 56, 56, DEEP_FADE),)),
        dict(esn0_db=1, modcod=0, k=2048, fades=((4 * period - 8, 56, DEEP_FADE),)),
        dict(esn0_db=1, modcod=0, k=2048, fades=((3 * period - 56, 56, DEEP_FADE),)),
    ]
    for spec in plan:
        spec["amplitude"] = float(rng.uniform(300, 500))
        spec["phase"] = float(rng.uniform(-0.05, 0.05))
        spec["idle"] = int(rng.choice((0, 8, 60)))
    return plan


def quantize(values):
    return np.clip(np.floor(values + 0.5), -2047, 2047).astype(np.int64)


def make_burst(rng, spec, ring_ratio):
    """Received symbols of one burst: amplitude times the transmitted point, a small phase, noise."""
    bits, _ = air.MODCODS[spec["modcod"]]
    payload_bits = rng.integers(0, 2, spec["k"] - air.CRC_WIDTH).astype(np.int8)
    _, coded, payload, _ = air.transmit(payload_bits, spec["k"], spec["modcod"], ring_ratio / 32)
    if spec.get("payload_symbols"):
        payload = payload[:spec["payload_symbols"]]
        coded = coded[:spec["payload_symbols"] * bits]
    if spec.get("inner_runs"):
        points = air.constellation(bits, ring_ratio / 32)
        inner = np.flatnonzero(np.isclose(np.abs(points), np.abs(points).min()))
        payload = payload.copy()
        coded = coded.copy()
        for first, length in spec["inner_runs"]:
            for index in range(first, first + length):
                label = int(rng.choice(inner))
                payload[index] = points[label]
                coded[index * bits:(index + 1) * bits] = [(label >> (bits - 1 - j)) & 1 for j in range(bits)]
    kinds, clean = stream_order(payload)
    if spec.get("edge") == "end":
        spec["fades"] = ((int(air_positions(kinds)[-1]) - 6, 7, DEEP_FADE),)
    if spec.get("edge") == "last pilot":
        block = len(payload) // air.PILOT_PERIOD - 1
        spec["fades"] = (((block + 1) * air.PILOT_PERIOD + block * air.PILOT_SYMBOLS - 24, 56, DEEP_FADE),)
    amplitude = spec["amplitude"]
    sigma = amplitude * math.sqrt(0.5 * 10 ** (-spec["esn0_db"] / 10))
    received = amplitude * clean * np.exp(1j * spec["phase"])
    if spec.get("faded_pilot") is not None:
        start = air.UW_SYMBOLS + spec["faded_pilot"] * (air.PILOT_SYMBOLS + air.PILOT_PERIOD)
        received[start:start + air.PILOT_SYMBOLS] *= 0.05
    for first, length, gain in spec.get("fades", ()):
        received *= np.where((first <= air_positions(kinds)) & (air_positions(kinds) < first + length), gain, 1.0)
    received = received + sigma * (rng.normal(size=len(clean)) + 1j * rng.normal(size=len(clean)))
    return kinds, quantize(received.real), quantize(received.imag), coded


def reference_for(rng, mode, n0, desc):
    """(racc, age, ready) for a burst whose symbols carry noise of power n0 (LSB squared).

    fresh: the reference a detector gives for that noise at the burst's timing fraction, young;
    aged: the same past AGE_FULL, so that its weight is partial; stale: so old that its weight is zero;
    none: not ready; high: 25 % too high.
    """
    index = model.desc_gain_index(desc)
    racc = 8 * n0 * 32768 / model.GAIN_TABLE[index] * (1 + REFERENCE_SPREAD * rng.normal())
    if mode == "high":
        racc *= 1.25
    racc = int(min(max(round(racc), 1), (1 << 26) - 1))
    age = int(rng.integers(0, 200))
    if mode == "aged":
        age = 1024 + int(rng.integers(0, 16 * 64))
    if mode == "stale":
        age = 1024 + 16 * 64 + int(rng.integers(0, 1024))
    return racc, age, int(mode != "none")


def grant(candidate, busy):
    """The bank the LLR buffer gives: the drawn one when it is free, else the lowest free one.

    ``busy`` holds the banks of the bursts that may still be inside the SNR unit.
    """
    free = [bank for bank in range(BANKS) if bank not in busy]
    return candidate if candidate in free else free[0]


def desc_bank(desc):
    return (desc >> sync.DESC_BANK_LSB) & BANK_MASK


def recent_banks(bursts):
    return [desc_bank(burst["desc"]) for burst in bursts[-(BANKS - 1):]]


def descriptor(rng, modcod, sync_fade, busy=()):
    desc = int(rng.integers(0, 1 << 62)) | (int(rng.integers(0, 16)) << 62)
    bank = grant(desc_bank(desc), busy)
    desc &= ~(0xF << model.DESC_MODCOD_LSB) & ~(0xFFFF << model.DESC_ESN0_LSB) & ~(1 << model.DESC_FADE_BIT)
    desc &= ~(BANK_MASK << sync.DESC_BANK_LSB)
    return desc | (modcod << model.DESC_MODCOD_LSB) | (int(sync_fade) << model.DESC_FADE_BIT) \
        | (bank << sync.DESC_BANK_LSB)


def burst_plan(scenario, rng):
    if scenario == "fade":
        return fade_plan(rng)
    modcods = SCENARIOS[scenario]["modcods"]
    plan = []
    for n, esn0 in enumerate((-2, 0, 2, 4, 6, 8, 10, 12, 14, 16)):
        plan.append(dict(esn0_db=esn0, modcod=modcods[n % len(modcods)], k=SIZES[n % len(SIZES)],
                         amplitude=float(rng.uniform(300, 500)), idle=int(rng.choice((0, 0, 8, 60)))))
    plan += [
        # scale at its upper clamp, then small and large amplitudes
        dict(esn0_db=60, modcod=modcods[0], k=256, amplitude=420.0),
        dict(esn0_db=10, modcod=modcods[-1], k=320, amplitude=40.0),
        dict(esn0_db=12, modcod=modcods[0], k=512, amplitude=1000.0, idle=0),
        # faded second pilot block, then the synchronizer's fade bit from mid-burst
        dict(esn0_db=10, modcod=modcods[0], k=2048, amplitude=400.0, faded_pilot=1),
        dict(esn0_db=8, modcod=modcods[-1], k=512, amplitude=380.0, sync_fade=True),
        # payload a whole number of pilot periods, so that a pilot block precedes the last segment
        dict(esn0_db=9, modcod=modcods[0], k=2048, amplitude=350.0, payload_symbols=512, idle=0),
        dict(esn0_db=7, modcod=modcods[-1], k=1024, amplitude=450.0, abort_kind=SCENARIOS[scenario]["abort_kind"]),
        dict(esn0_db=11, modcod=modcods[0], k=768, amplitude=410.0, idle=0),
        dict(esn0_db=5, modcod=modcods[-1], k=512, amplitude=330.0, fade_level=DEFAULT_FADE_REGISTER & ~0xFF | 128),
        # the flag from the pilot test alone, and a fade across the last pilot block
        dict(esn0_db=6, modcod=modcods[0], k=1024, amplitude=360.0,
             fade_level=64 | model.FadeFlag(pilot=255, level=112, window=0).register_bits()),
        dict(esn0_db=4, modcod=modcods[0], k=1024, amplitude=420.0, edge="last pilot"),
        # a tail longer than 232 symbols after a low last pilot block: its last symbols precede no pilot block
        dict(esn0_db=12, modcod=modcods[0], k=2048, amplitude=400.0, payload_symbols=2 * air.PILOT_PERIOD + 250,
             faded_pilot=1, fades=((2 * air.PILOT_PERIOD + 2 * air.PILOT_SYMBOLS + 226, 24, DEEP_FADE),)),
    ]
    if scenario == "16apsk":
        plan.append(dict(esn0_db=13, modcod=modcods[1], k=512, amplitude=400.0, ring_ratio=80))
        plan.append(dict(esn0_db=13, modcod=modcods[1], k=512, amplitude=400.0))
        # the mean of the data-aided and corrected decision estimates under a partial floor-aided weight
        plan.append(dict(esn0_db=12, modcod=modcods[0], k=1024, amplitude=400.0, ref="none"))
        plan.append(dict(esn0_db=10, modcod=modcods[1], k=2048, amplitude=360.0, ref="aged"))
        # a payload stronger than the UW holds the correction at its first entry
        plan.append(dict(esn0_db=12, modcod=modcods[1], k=1024, amplitude=400.0, ref="none",
                         fades=((0, 1 << 20, 1.6),)))
        # a burst without a pilot block takes the data-aided estimate alone below the mean's range
        plan.append(dict(esn0_db=6, modcod=modcods[-1], k=256, amplitude=400.0, ref="none"))
        # with every payload symbol erased the data-aided estimate stands in for the decision estimate
        plan.append(dict(esn0_db=14, modcod=modcods[1], k=512, amplitude=400.0, ref="none",
                         fades=((0, 1 << 20, DEEP_FADE),)))
    # the floor-aided figure at the low end: aged and wrong references, not ready, and switched off
    plan += [
        dict(esn0_db=-1, modcod=modcods[0], k=1024, amplitude=380.0, ref="aged"),
        dict(esn0_db=1, modcod=modcods[-1], k=768, amplitude=420.0, ref="high", idle=0),
        dict(esn0_db=0, modcod=modcods[0], k=512, amplitude=350.0, ref="none"),
        dict(esn0_db=2, modcod=modcods[-1], k=512, amplitude=450.0, snr_ref=DEFAULT_SNR_REF & ~(1 << 16)),
        dict(esn0_db=-2, modcod=modcods[0], k=1024, amplitude=400.0, snr_ref=0x17200, ref="aged"),
        dict(esn0_db=3, modcod=modcods[-1], k=512, amplitude=380.0, ref="stale"),
    ]
    for spec in plan:
        spec["phase"] = float(rng.uniform(-0.05, 0.05))
    return plan


def abort_point(kinds, kind):
    """Stream index where the abort replaces a symbol: inside the first run of that kind after the UW."""
    positions = np.flatnonzero(kinds == kind)
    if kind == model.SYM_UW:
        return int(positions[40])
    if kind == model.SYM_PILOT:
        return int(positions[4])
    return int(positions[len(positions) // 2])


def sync_burst(rng, modcod, k, esn0_db, seed, busy):
    """One burst from the transmitter through the matched filter and the synchronizer model."""
    freq = float(rng.uniform(-0.03, 0.03))
    timing = float(rng.uniform(0.0, 1.0))
    phase = float(rng.uniform(-math.pi, math.pi))
    i, q, truth = tx.make_burst(modcod, k, esn0_db, seed, freq, timing, phase,
                                ring_ratio=DEFAULT_RING_RATIO / 32)
    xi = detect.matched_filter(i)
    xq = detect.matched_filter(q)
    t0 = int(np.floor(truth["uw_start_sample"]))
    # arg D from the UW segment products, rounded to 4,096 a turn
    uw = np.array([complex(a, b) for a, b in sync.UW])
    taken = (xi[t0 + 2 * np.arange(air.UW_SYMBOLS)] + 1j * xq[t0 + 2 * np.arange(air.UW_SYMBOLS)]) * np.conj(uw)
    segments = taken.reshape(16, 4).sum(axis=1)
    arg_d = int(round(np.angle(np.sum(segments[1:] * np.conj(segments[:-1]))) / (2 * np.pi) * 4096)) % 4096
    result = sync.run_burst(xi, xq, t0, arg_d, modcod, truth["burst_length"], sync.Config())
    kinds = np.array([s[0] for s in result.symbols])
    values_i = np.array([s[1] for s in result.symbols])
    values_q = np.array([s[2] for s in result.symbols])
    # the synchronizer leaves the descriptor's fade bit clear
    fade = np.zeros(len(kinds), dtype=np.int64)
    coded = np.array([int(c) for c in truth["coded_bits"]], dtype=np.int8)
    slot = int(rng.integers(0, 64))
    bank = grant(int(rng.integers(0, BANKS)), busy)
    desc = sync.descriptor(slot, modcod, truth["size_index"], bank, result.freq, result.offset, False)
    spec = dict(modcod=modcod, k=k, esn0_db=esn0_db, freq=freq, timing=timing, phase=phase)
    return spec, kinds, values_i, values_q, fade, desc, coded


def build_sync(seed):
    rng = np.random.default_rng(seed)
    operations = []
    bursts = []
    for index, (modcod, k, esn0_db) in enumerate(SYNC_PLAN):
        spec, kinds, xi, xq, fade, desc, coded = sync_burst(rng, modcod, k, esn0_db, seed * 100 + index,
                                                            recent_banks(bursts))
        payload = kinds == model.SYM_PAYLOAD
        power = float(np.mean(xi[payload].astype(float) ** 2 + xq[payload].astype(float) ** 2))
        n0 = power / (1 + 10 ** (esn0_db / 10))
        racc, age, ready = reference_for(rng, "fresh", n0, desc)
        operations.append((4, racc, age, ready))
        for n in range(len(kinds)):
            operations.append((0, int(kinds[n]), int(xi[n]), int(xq[n]), int(n == 0), int(n == len(kinds) - 1),
                               desc | (int(fade[n]) << model.DESC_FADE_BIT)))
        bursts.append(dict(spec=spec, kinds=kinds, xi=xi, xq=xq, desc=desc, sync_fade=fade,
                           ring_ratio=DEFAULT_RING_RATIO, fade_level=DEFAULT_FADE_REGISTER, aborted=False, coded=coded,
                           reference=model.Reference.from_register(DEFAULT_SNR_REF, racc, age, ready)))
    return operations, bursts


def cut_burst(rng, operations, bursts, modcod):
    """A burst truncated before its UW left the synchronizer: one zero payload symbol, then the abort."""
    desc = descriptor(rng, modcod, False, recent_banks(bursts))
    operations.append((0, model.SYM_PAYLOAD, 0, 0, 1, 0, desc))
    operations.append((1,))
    bursts.append(dict(spec=dict(modcod=modcod, cut=True), kinds=np.array([model.SYM_PAYLOAD]),
                       xi=np.zeros(1, dtype=np.int64), xq=np.zeros(1, dtype=np.int64), desc=desc,
                       sync_fade=np.zeros(1, dtype=np.int64), ring_ratio=DEFAULT_RING_RATIO,
                       fade_level=DEFAULT_FADE_REGISTER, aborted=True, coded=None,
                       reference=model.Reference.from_register(DEFAULT_SNR_REF)))


def full_burst(rng, operations, bursts, spec):
    kinds, xi, xq, coded = make_burst(rng, spec, DEFAULT_RING_RATIO)
    desc = descriptor(rng, spec["modcod"], False, recent_banks(bursts))
    n0 = spec["amplitude"] ** 2 * 10 ** (-spec["esn0_db"] / 10)
    racc, age, ready = reference_for(rng, "fresh", n0, desc)
    operations.append((4, racc, age, ready))
    count = abort_point(kinds, spec["abort_kind"]) if spec.get("abort_kind") is not None else len(kinds)
    for n in range(count):
        operations.append((0, int(kinds[n]), int(xi[n]), int(xq[n]), int(n == 0), int(n == len(kinds) - 1), desc))
    if count < len(kinds):
        operations.append((1,))
    bursts.append(dict(spec=spec, kinds=kinds[:count], xi=xi[:count], xq=xq[:count], desc=desc,
                       sync_fade=np.zeros(count, dtype=np.int64), ring_ratio=DEFAULT_RING_RATIO,
                       fade_level=DEFAULT_FADE_REGISTER, aborted=count < len(kinds), coded=coded,
                       reference=model.Reference.from_register(DEFAULT_SNR_REF, racc, age, ready)))


# clocks from a payload symbol's entry into the demapper to its LLRs
DEMAP_PIPE_CLOCKS = 14


class BankTrain:
    """A stream in tight mode that starts every burst as soon as the LLR buffer could have granted its bank.

    The clock of every symbol and abort is counted as the testbench drives them: a symbol every four clocks, an
    abort four clocks after its symbol and the next symbol one clock after the abort. A bank is granted again
    in the clock in which the last entry of its previous burst appears on the SNR unit's output.
    """

    # a cut burst stays this far behind a complete one, out of the demapper's 14 clocks
    DEMAP_CLEAR = 20

    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.operations = [(6, 1)]
        self.bursts = []
        self.next = 0
        self.after_abort = False
        self.free_at = [0] * BANKS
        self.complete_end = None
        self.complete_ends = []
        self.spans = []

    def spec(self, modcod, esn0_db, k, **extra):
        return dict(modcod=modcod, esn0_db=esn0_db, k=k, amplitude=float(self.rng.uniform(300, 500)),
                    phase=float(self.rng.uniform(-0.05, 0.05)), **extra)

    def cut(self, modcod=None):
        if modcod is None:
            modcod = int(self.rng.integers(0, 12))
        self.place(lambda operations: cut_burst(self.rng, operations, self.bursts, modcod), cut=True)

    def full(self, spec):
        self.place(lambda operations: full_burst(self.rng, operations, self.bursts, spec), cut=False)

    def place(self, make, cut):
        operations = []
        make(operations)
        burst = self.bursts[-1]
        bank = desc_bank(burst["desc"])
        start = self.free_at[bank]
        if cut and self.complete_end is not None:
            start = max(start, self.complete_end + self.DEMAP_CLEAR)
        self.wait_until(start)
        first = last = None
        for operation in operations:
            if operation[0] in (0, 1):
                last = self.next
                if first is None:
                    first = last
                self.after_abort = operation[0] == 1
                self.next += 1 if self.after_abort else 4
            self.operations.append(operation)
        self.free_at[bank] = last + OUT_CLOCKS
        self.spans.append((first, last + OUT_CLOCKS))
        if not burst["aborted"]:
            self.complete_end = last
            self.complete_ends.append(last)

    def wait_until(self, start):
        if start > self.next:
            self.operations.append((3, start - self.next - int(self.after_abort)))
            self.next = start
            self.after_abort = False

    def drain(self):
        self.wait_until(max(self.free_at))

    def most_inside(self):
        events = sorted([(start, 1) for start, _ in self.spans] + [(end, -1) for _, end in self.spans])
        inside = most = 0
        for _, step in events:
            inside += step
            most = max(most, inside)
        return most


def build_slots(seed):
    """Bursts truncated before their UW, which hold descriptor slots with almost no symbols, among complete
    bursts, with three bursts inside the unit wherever the banks allow it."""
    train = BankTrain(seed)
    # three cut bursts after reset, then a complete burst in the clock its bank comes free
    for modcod in (3, 10, 7):
        train.cut(modcod)
    train.full(train.spec(9, 14, 512))
    # two cut bursts behind a complete burst, then a complete burst that waits for its bank
    train.cut(0)
    train.cut(11)
    train.full(train.spec(0, 6, 256))
    # a burst cut inside its UW, then cut bursts whose MODCODs differ from the bursts around them
    train.full(train.spec(10, 12, 320, abort_kind=model.SYM_UW))
    for modcod in (6, 2, 9):
        train.cut(modcod)
    train.full(train.spec(5, 10, 512))
    # cut bursts three at a time from an empty unit, each bank taken again in the clock it comes free
    train.drain()
    for _ in range(24):
        train.cut()
    train.full(train.spec(11, 15, 256))
    for _ in range(2):
        train.cut()
    train.full(train.spec(1, 8, 256))
    train.full(train.spec(7, 11, 256))
    train.operations.append((6, 0))
    if train.most_inside() != BANKS:
        raise SystemExit(f"the slots stream holds at most {train.most_inside()} bursts inside the unit")
    return train.operations, train.bursts


def build_slots_close(seed):
    """Cut bursts as close behind a complete burst as their banks allow, inside the demapper's pipeline."""
    train = BankTrain(seed)
    train.DEMAP_CLEAR = 0
    for modcod in (3, 10):
        train.cut(modcod)
    train.full(train.spec(9, 14, 512))
    train.cut(0)
    train.cut(11)
    train.full(train.spec(0, 6, 256))
    train.full(train.spec(10, 12, 320, abort_kind=model.SYM_UW))
    for modcod in (6, 2, 9):
        train.cut(modcod)
    train.full(train.spec(5, 10, 512))
    train.drain()
    for _ in range(12):
        train.cut()
    train.full(train.spec(11, 15, 256))
    for _ in range(2):
        train.cut()
    train.full(train.spec(1, 8, 256))
    train.operations.append((6, 0))
    close = sum(1 for (start, _), burst in zip(train.spans, train.bursts) if burst["spec"].get("cut")
                and any(0 < start - end <= DEMAP_PIPE_CLOCKS for end in train.complete_ends))
    if close == 0:
        raise SystemExit("no cut burst enters the demapper behind a complete burst's last symbol")
    return train.operations, train.bursts


def build(scenario, seed):
    """The stimulus as a list of operations and the bursts behind it."""
    if scenario == "sync":
        return build_sync(seed)
    if scenario == "slots":
        return build_slots(seed)
    if scenario == "slots_close":
        return build_slots_close(seed)
    rng = np.random.default_rng(seed)
    operations = []
    bursts = []
    ring_ratio = DEFAULT_RING_RATIO
    fade_level = DEFAULT_FADE_REGISTER
    snr_ref = DEFAULT_SNR_REF
    for spec in burst_plan(scenario, rng):
        wanted = (spec.get("ring_ratio", DEFAULT_RING_RATIO), spec.get("fade_level", DEFAULT_FADE_REGISTER),
                  spec.get("snr_ref", DEFAULT_SNR_REF))
        if wanted != (ring_ratio, fade_level, snr_ref):
            ring_ratio, fade_level, snr_ref = wanted
            operations.append((2, ring_ratio, fade_level, snr_ref))
        elif spec.get("idle"):
            operations.append((3, spec["idle"]))
        kinds, xi, xq, coded = make_burst(rng, spec, ring_ratio)
        desc = descriptor(rng, spec["modcod"], False, recent_banks(bursts))
        n0 = spec["amplitude"] ** 2 * 10 ** (-spec["esn0_db"] / 10)
        racc, age, ready = reference_for(rng, spec.get("ref", "fresh"), n0, desc)
        operations.append((4, racc, age, ready))
        sync_fade = np.zeros(len(kinds), dtype=np.int64)
        if spec.get("sync_fade"):
            sync_fade[len(kinds) // 2:] = 1
        count = len(kinds)
        if spec.get("abort_kind") is not None:
            count = abort_point(kinds, spec["abort_kind"])
            if spec.get("fades") and spec["abort_kind"] == model.SYM_PAYLOAD:
                # the abort lands 30 symbols into the first fade
                count = int(np.flatnonzero(air_positions(kinds) == spec["fades"][0][0] + 30)[0])
        burst_fade_level = fade_level
        rewrite_at = None
        if spec.get("rewrite"):
            rewrite_at = int(np.flatnonzero(kinds == model.SYM_PAYLOAD)[spec["rewrite"][0]])
        for n in range(count):
            if n == rewrite_at:
                fade_level = spec["rewrite"][1]
                operations.append((5, fade_level))
            symbol_desc = desc | (int(sync_fade[n]) << model.DESC_FADE_BIT)
            operations.append((0, int(kinds[n]), int(xi[n]), int(xq[n]), int(n == 0), int(n == len(kinds) - 1),
                               symbol_desc))
        if count < len(kinds):
            operations.append((1,))
        bursts.append(dict(spec=spec, kinds=kinds[:count], xi=xi[:count], xq=xq[:count], desc=desc,
                           sync_fade=sync_fade[:count], ring_ratio=ring_ratio, fade_level=burst_fade_level,
                           aborted=count < len(kinds), coded=coded,
                           reference=model.Reference.from_register(snr_ref, racc, age, ready)))
    return operations, bursts


def read_stimulus(path):
    """Bursts of a stimulus file, with the configuration that held at each."""
    bursts = []
    ring_ratio = DEFAULT_RING_RATIO
    fade_level = DEFAULT_FADE_REGISTER
    snr_ref = DEFAULT_SNR_REF
    racc, age, ready = 0, 0, 0
    current = None
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        words = line.split()
        code = int(words[0])
        if code == 0:
            kind, x, y, first, last = (int(w) for w in words[1:6])
            desc = int(words[6], 16)
            if first:
                current = dict(kinds=[], xi=[], xq=[], desc=desc, sync_fade=[], ring_ratio=ring_ratio,
                               fade_level=fade_level, aborted=False,
                               reference=model.Reference.from_register(snr_ref, racc, age, ready))
                bursts.append(current)
            if current is None:
                raise ValueError(f"{path}:{number}: symbol outside a burst")
            current["kinds"].append(kind)
            current["xi"].append(x)
            current["xq"].append(y)
            current["sync_fade"].append((desc >> model.DESC_FADE_BIT) & 1)
            if last:
                current = None
        elif code == 1:
            if current is None:
                raise ValueError(f"{path}:{number}: abort outside a burst")
            current["aborted"] = True
            current = None
        elif code == 2:
            ring_ratio, fade_level = int(words[1]), int(words[2])
            snr_ref = int(words[3]) if len(words) > 3 else DEFAULT_SNR_REF
        elif code == 4:
            racc, age, ready = int(words[1]), int(words[2]), int(words[3])
        elif code == 5:
            fade_level = int(words[1])
        elif code not in (3, 6):
            raise ValueError(f"{path}:{number}: unknown operation {code}")
    return bursts


def run_model(burst, llr_width, held=(0, 0)):
    return model.run_burst(burst["kinds"], burst["xi"], burst["xq"], burst["desc"], burst["fade_level"] & 0xFF,
                           burst["ring_ratio"], llr_width, sync_fade=burst["sync_fade"], aborted=burst["aborted"],
                           reference=burst.get("reference"),
                           flag=model.FadeFlag.from_register(burst["fade_level"]), held=held)


def expected_lines(bursts, llr_width):
    """Lines of expect_sym.txt and expect_llr.txt, and one summary per burst."""
    sym_lines = []
    llr_lines = []
    summaries = []
    held = (0, 0)
    for burst in bursts:
        result = run_model(burst, llr_width, held)
        held = result.held
        kinds = burst["kinds"]
        payload = 0
        for n, kind in enumerate(kinds):
            first = int(n == 0)
            last = int(n == len(kinds) - 1 and not burst["aborted"])
            if last:
                check, desc = 2, result.desc
            else:
                check, desc = int(first), result.desc_first
            amp = scale = erase = 0
            if kind == model.SYM_PAYLOAD:
                amp, scale = result.amp[payload], result.scale[payload]
                erase = int(result.erased[payload])
            sym_lines.append(f"0 {kind} {burst['xi'][n]} {burst['xq'][n]} {first} {last} {amp} {scale} {erase} "
                             f"{check} {desc:017x}")
            if kind == model.SYM_PAYLOAD:
                llrs = list(result.llr[payload]) + [0] * (4 - len(result.llr[payload]))
                llr_first = int(payload == 0)
                llr_desc = result.desc if last else 0
                llr_lines.append(f"0 {len(result.llr[payload])} {llr_first} {last} "
                                 + " ".join(str(v) for v in llrs) + f" {llr_desc:017x}")
                payload += 1
        if burst["aborted"]:
            sym_lines.append("1")
            llr_lines.append("1")
        esn0 = result.esn0 - (1 << 16) if result.esn0 >= 1 << 15 else result.esn0
        summaries.append(dict(symbols=len(kinds), payload=payload, aborted=burst["aborted"],
                              erased=sum(result.erased),
                              esn0_db=esn0 / 256, fade=result.fade, esn0_ref=result.esn0_ref,
                              ring_ratio=burst["ring_ratio"],
                              fade_level=burst["fade_level"], estimates=result.estimates))
    return sym_lines, llr_lines, summaries


def write_stimulus(path, operations):
    with open(path, "w") as handle:
        for op in operations:
            if op[0] == 0:
                handle.write(" ".join(str(v) for v in op[:6]) + f" {op[6]:017x}\n")
            else:
                handle.write(" ".join(str(v) for v in op) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--scenario", choices=sorted(SCENARIOS) + ["slots", "slots_close", "sync"], required=True)
    parser.add_argument("--llr-width", type=int, choices=(5, 6, 7), default=6)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    operations, built = build(args.scenario, args.seed)
    write_stimulus(out / "stimulus.txt", operations)

    # expected values come from the file just written, the same input the testbench reads
    bursts = read_stimulus(out / "stimulus.txt")
    sym_lines, llr_lines, summaries = expected_lines(bursts, args.llr_width)
    (out / "expect_sym.txt").write_text("\n".join(sym_lines) + "\n")
    (out / "expect_llr.txt").write_text("\n".join(llr_lines) + "\n")
    for summary, burst in zip(summaries, built):
        spec = dict(burst["spec"])
        summary["spec"] = spec
    (out / "bursts.json").write_text(json.dumps(dict(scenario=args.scenario, seed=args.seed,
                                                     llr_width=args.llr_width, bursts=summaries), indent=1))
    erased = sum(summary["erased"] for summary in summaries)
    print(f"{len(bursts)} bursts, {len(sym_lines)} symbol events, {len(llr_lines)} llr events, {erased} erased "
          f"in {out}")
    # ESN0_REF of the complete bursts: ENABLE clear, reference not ready, ready with and without weight
    cases = dict(disabled=0, not_ready=0, weighted=0, aged_out=0)
    for summary, burst in zip(summaries, bursts):
        reference = burst["reference"]
        if summary["aborted"]:
            continue
        if not reference.enable:
            cases["disabled"] += 1
        elif not reference.ready:
            cases["not_ready"] += 1
        else:
            cases["weighted" if summary["esn0_ref"] else "aged_out"] += 1
    print("ESN0_REF cases: " + ", ".join(f"{name} {count}" for name, count in cases.items()))


if __name__ == "__main__":
    main()
