#!/usr/bin/env python3
"""Sample stream, plan and expectations for tb_detect.

Bursts come from the reference transmitter (model.erh_model.tx.make_burst),
each at a level that puts its noise at NOISE_RMS per component, the level an
AGC locked on the noise would give. Gaps between bursts are filled with noise
of the same power. Every expectation is taken from the transmitter's truth.

Files written to --out:
  samples.txt  one sample a line: I Q LAST
  plan.txt     'config' floor_init k shift gate energy allowed_missed allowed_false
               'entry' slot start length modcod size burst_len kind uw tolerance phase phase_tolerance
               'occupy' start length burst_len, a committed entry that is never armed
               'floor' reference_time check_time percent
               'gain' step value, the AGC gain from the floor step of that sample on
"""

import argparse
import math
import pathlib
import re
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from model.erh_model import air, detect, tx  # noqa: E402

NOISE_RMS = 128.0
APERTURE = 128
LONGEST_APERTURE = 2048
GUARD = 28
KIND_MISS, KIND_HIT, KIND_HIT_COUNTED, KIND_MISS_COUNTED, KIND_UNCHECKED = 0, 1, 2, 3, 4

# register settings, chosen from a noise-only run of the statistic at one
# false alarm per 4,000 apertures
DET_K = 8064
DET_ENERGY = 12
FLOOR_SHIFT = 11
FLOOR_GATE = 32


def rrc_gain():
    text = (ROOT / "rtl" / "include" / "erh_rrc.vh").read_text()
    taps = [int(v) for v in re.search(r"taps 0 to 24: ([-\d ]+)", text).group(1).split()]
    return sum(t * t for t in taps) / 2 ** 18


class Stream:
    def __init__(self, length, rng):
        self.rng = rng
        noise = rng.normal(scale=NOISE_RMS, size=(length, 2))
        self.i = np.clip(np.floor(noise[:, 0] + 0.5), -2048, 2047).astype(np.int64)
        self.q = np.clip(np.floor(noise[:, 1] + 0.5), -2048, 2047).astype(np.int64)
        self.last = np.zeros(length, np.int64)
        self.entries = []
        self.spares = []
        self.floors = []
        self.gains = []
        self.slot = 0

    def burst(self, uw, modcod, k, esn0, freq, timing, seed, cut=None):
        level = NOISE_RMS / math.sqrt(2 * 10 ** (-esn0 / 10))
        lead = (air.RRC_TAPS - 1) // 2
        i, q, truth = tx.make_burst(modcod, k, esn0, seed, freq=freq, timing=timing,
                                    phase=self.rng.uniform(0, 2 * math.pi), lead=lead, trail=0,
                                    level=level)
        # place the burst so that its UW start lies in [uw, uw + 1)
        begin = uw - int(math.floor(truth["uw_start_sample"]))
        end = begin + len(i) if cut is None else min(begin + len(i), cut + 1)
        self.i[begin:end] = i[:end - begin]
        self.q[begin:end] = q[:end - begin]
        # the detector reports the first of the two samples around the UW start
        return int(math.floor(begin + truth["uw_start_sample"])), truth["burst_length"], truth["size_index"]

    def entry(self, start, modcod, size, burst_len, kind, uw=0, tolerance=0, phase=-1, phase_tolerance=0,
              length=APERTURE):
        self.entries.append((self.slot, start, length, modcod, size, burst_len, kind, uw, tolerance, phase,
                             phase_tolerance))
        self.slot = (self.slot + 1) % 64

    def write(self, folder, config):
        folder.mkdir(parents=True, exist_ok=True)
        with open(folder / "samples.txt", "w") as handle:
            handle.writelines(f"{a} {b} {c}\n" for a, b, c in zip(self.i, self.q, self.last))
        with open(folder / "plan.txt", "w") as handle:
            handle.write("config " + " ".join(str(v) for v in config) + "\n")
            for entry in self.entries:
                handle.write("entry " + " ".join(str(v) for v in entry) + "\n")
            for spare in self.spares:
                handle.write("occupy " + " ".join(str(v) for v in spare) + "\n")
            for check in self.floors:
                handle.write("floor " + " ".join(str(v) for v in check) + "\n")
            for step, value in self.gains:
                handle.write(f"gain {step} {value}\n")


def expected_phase(freq):
    # D compares segments four symbols apart
    return int(round(4 * freq * 4096)) % 4096


def phase_tolerance(esn0):
    # five standard deviations of arg D from 15 products of four-symbol segments
    spread = 4096 / (2 * math.pi) / math.sqrt(15 * 4 * 10 ** (esn0 / 10))
    return int(math.ceil(5 * spread)) + 8


def high_snr_sweep(stream, cursor, snr_list, offsets, seed):
    for snr in snr_list:
        for offset in offsets:
            freq = stream.rng.uniform(-0.03, 0.03)
            timing = stream.rng.uniform(0.25, 0.75)
            uw, length, size = stream.burst(cursor + offset, 10, 256, snr, freq, timing, seed)
            stream.entry(cursor, 10, size, length, KIND_HIT, uw, 0, expected_phase(freq), phase_tolerance(snr))
            cursor = uw + length + GUARD
            seed += 1
    return cursor, seed


def weak_bursts(stream, cursor, count, seed, kind=KIND_HIT_COUNTED):
    for _ in range(count):
        offset = int(stream.rng.integers(0, APERTURE))
        freq = 0.03 * (1 if stream.rng.integers(0, 2) else -1)
        timing = stream.rng.uniform(0.0, 1.0)
        uw, length, size = stream.burst(cursor + offset, 0, 256, -1.0, freq, timing, seed)
        stream.entry(cursor, 0, size, length, kind, uw, 1)
        cursor = uw + length + GUARD
        seed += 1
    return cursor, seed


def noise_apertures(stream, cursor, count, kind):
    size = air.size_index(256)
    length = air.burst_length(256, 0)
    for _ in range(count):
        stream.entry(cursor, 0, size, length, kind)
        cursor += APERTURE
    return cursor


def unit(rng):
    stream = Stream(170000, rng)
    seed = 1000
    cursor = 4096

    cursor, seed = high_snr_sweep(stream, cursor, (10.0, 16.0), range(APERTURE), seed)
    cursor = noise_apertures(stream, cursor + 256, 32, KIND_MISS)
    cursor, seed = weak_bursts(stream, cursor + 256, 24, seed)

    # unplanned strong burst, then a burst that its aperture misses
    reference = cursor
    uw, length, _ = stream.burst(cursor + 200, 10, 256, 16.0, 0.01, 0.0, seed)
    seed += 1
    cursor = uw + length + 512
    uw, length, size = stream.burst(cursor + 300, 0, 256, -1.0, 0.03, 0.5, seed)
    seed += 1
    stream.entry(cursor, 0, size, length, KIND_MISS)
    cursor = uw + length + GUARD
    cursor, seed = weak_bursts(stream, cursor, 8, seed)
    stream.floors.append((reference, cursor, 10))

    # capture ends inside an open aperture
    uw, length, size = stream.burst(cursor + 10, 10, 256, 10.0, 0.0, 0.5, seed)
    seed += 1
    end = uw + 100
    stream.last[end] = 1
    stream.entry(cursor, 10, size, length, KIND_MISS)
    fresh = np.floor(rng.normal(scale=NOISE_RMS, size=(length, 2)) + 0.5).astype(np.int64)
    stream.i[end + 1:end + 1 + length] = fresh[:, 0]
    stream.q[end + 1:end + 1 + length] = fresh[:, 1]
    cursor = end + 300
    uw, length, size = stream.burst(cursor + 20, 10, 256, 10.0, 0.0, 0.5, seed)
    seed += 1
    stream.entry(cursor, 10, size, length, KIND_HIT, uw, 0)
    cursor = uw + length + GUARD

    # capture ends after a detection, while the burst is still in the air
    end = cursor + 40 + 400
    uw, length, size = stream.burst(cursor + 40, 0, 256, 10.0, 0.0, 0.5, seed, cut=end)
    seed += 1
    stream.last[end] = 1
    stream.entry(cursor, 0, size, length, KIND_HIT, uw, 0)
    uw, length, size = stream.burst(end + 41, 10, 256, 10.0, 0.0, 0.5, seed)
    seed += 1
    stream.entry(end + 1, 10, size, length, KIND_HIT, uw, 0)
    cursor = uw + length + 1024
    return stream, cursor, 1, 0


# UW centres around the boundary e of two abutting apertures, in samples after e
ABUT_OFFSETS = (-0.3, -0.25, -0.2, -0.1, -0.05, 0.0, 0.05, 0.1, 0.15, 0.18, 0.2, 0.22, 0.25, 0.3)
# Es/N0, MODCOD choices
ABUT_LEVELS = ((16.0, (10, 7, 11)), (10.0, (1, 5, 6)), (4.0, (0,)), (2.0, (0,)))


# UW centres near the end e of an aperture whose next entry starts later, so that no offered entry covers e
LONE_OFFSETS = (-0.1, -0.05, -0.02, 0.0, 0.1, 0.2)
LONE_GAP = 20


def abutting(stream, cursor, seed, offset, esn0, modcod, first_length, second_length, kinds=None, gap=0):
    """Two entries, the second gap samples after the end e of the first, and a burst whose first UW
    symbol is centred offset samples after e."""
    e = cursor + first_length
    freq = stream.rng.uniform(-0.03, 0.03)
    # a centre before e lies in [e - 1, e)
    uw, length, size = stream.burst(e if offset >= 0 else e - 1, modcod, 256, esn0, freq, offset % 1.0, seed)
    first_kind, second_kind = kinds or (KIND_UNCHECKED, KIND_UNCHECKED)
    stream.entry(cursor, modcod, size, length, first_kind, uw if first_kind == KIND_HIT else 0, 0,
                 length=first_length)
    stream.entry(e + gap, modcod, size, length, second_kind, uw if second_kind == KIND_HIT else 0, 0,
                 length=second_length)
    return e + gap + second_length + length + GUARD


def abut(rng):
    """Abutting apertures with the UW near their boundary, for the model comparison."""
    stream = Stream(700000, rng)
    cursor = 4096
    seed = 3000
    for esn0, modcods in ABUT_LEVELS:
        offsets = list(ABUT_OFFSETS) + [float(v) for v in rng.uniform(-0.3, 0.3, 6)]
        for offset in offsets:
            modcod = int(rng.choice(modcods))
            cursor = abutting(stream, cursor, seed, offset, esn0, modcod, int(rng.integers(8, 400)),
                              int(rng.integers(8, 400)))
            seed += 1
        for offset in LONE_OFFSETS:
            cursor = abutting(stream, cursor, seed, offset, esn0, int(rng.choice(modcods)), int(rng.integers(8, 400)),
                              int(rng.integers(8, 400)), gap=LONE_GAP)
            seed += 1
    # an aperture of one candidate at e, and one of a few candidates after it
    for offset in (0.15, 0.2, 0.25, -0.1):
        e = cursor + 100
        uw, length, size = stream.burst(e if offset >= 0 else e - 1, 10, 256, 16.0, 0.01, offset % 1.0, seed)
        seed += 1
        stream.entry(cursor, 10, size, length, KIND_UNCHECKED, length=100)
        stream.entry(e, 10, size, length, KIND_UNCHECKED, length=1)
        stream.entry(e + 1, 10, size, length, KIND_UNCHECKED, length=5)
        cursor = e + 6 + length + GUARD
    cursor = last_alone(stream, cursor, seed, KIND_UNCHECKED)
    return stream, cursor + 1024, 0, 0


def last_alone(stream, cursor, seed, kind):
    """The last entry of the stream, with a UW centred 0.02 sample before its end."""
    e = cursor + 150
    uw, length, size = stream.burst(e - 1, 1, 256, 10.0, 0.01, 0.98, seed)
    stream.entry(cursor, 1, size, length, kind, uw if kind == KIND_HIT else 0, 0, length=150)
    return e + length + GUARD


def abut_truth(rng):
    """Abutting apertures against the transmitted truth: a UW centred 0.15 to 0.25 after e goes to the
    later entry at e, and one centred 0.3 before e to the earlier entry at e - 1, as does one centred
    just before e when the next entry starts later."""
    stream = Stream(400000, rng)
    cursor = 4096
    seed = 4000
    for esn0, modcods in ABUT_LEVELS[:2]:
        for trial in range(20):
            offset = -0.3 if trial % 5 == 4 else float(rng.uniform(0.15, 0.25))
            kinds = (KIND_HIT, KIND_MISS) if offset < 0 else (KIND_MISS, KIND_HIT)
            cursor = abutting(stream, cursor, seed, offset, esn0, int(rng.choice(modcods)),
                              int(rng.integers(8, 400)), int(rng.integers(8, 400)), kinds)
            seed += 1
        # without an entry at e a UW centred just before e stays with the entry that ends there
        for offset in (-0.05, -0.02):
            cursor = abutting(stream, cursor, seed, offset, esn0, int(rng.choice(modcods)),
                              int(rng.integers(8, 400)), int(rng.integers(8, 400)), (KIND_HIT, KIND_MISS),
                              gap=LONE_GAP)
            seed += 1
    cursor = last_alone(stream, cursor, seed, KIND_HIT)
    return stream, cursor + 1024, 0, 0


# Gain moves as the block after which they fall, the step offset into the next block and the new
# gain. The third falls into the skip of the second, the fourth is a 32nd of the gain and no move,
# and the last clears a run of blocks refused after a rise that the floor cannot follow.
GAIN_MOVES = ((9, 500, 128), (21, 300, 112), (22, 600, 96), (34, 200, 99), (36, 700, 100), (48, 100, 256),
              (55, 300, 240), (66, 0, 216))
# the floor step of a sample follows its entry into the detector by about this many samples
GAIN_LAG = 140


def block_done(block):
    """Floor step that completes a block when nothing is occupied."""
    return detect.SEGMENT_STEPS - 1 + detect.BLOCK_POWERS * (block + 1)


def gain_stream(rng, blocks, moves):
    """Noise whose level follows the AGC gain, changed at the given floor steps, with entries only at the end."""
    count = detect.SEGMENT_STEPS + blocks * detect.BLOCK_POWERS + 8192
    stream = Stream(count, rng)
    noise_i = stream.i.copy()
    noise_q = stream.q.copy()
    gain = np.full(count, detect.RESET_GAIN, dtype=np.int64)
    for step, value in moves:
        stream.gains.append((step, value))
        gain[step + GAIN_LAG:] = value
    stream.i = np.clip((noise_i * gain + 128) >> 8, -2048, 2047)
    stream.q = np.clip((noise_q * gain + 128) >> 8, -2048, 2047)
    cursor = block_done(blocks - 1) + 2000
    cursor = noise_apertures(stream, cursor, 8, KIND_MISS)
    uw, length, size = stream.burst(cursor + 40, 10, 256, 16.0, 0.01, 0.5, 5000)
    stream.entry(cursor, 10, size, length, KIND_HIT, uw, 0)
    return stream, uw + length + 1024, 0, 0


def gain_move(rng):
    return gain_stream(rng, 84, [(block_done(block) + offset, value) for block, offset, value in GAIN_MOVES])


# Gain changes ahead of the first block, as floor steps and gains. The reference holds the reset
# gain until then, so the first stream moves 6 dB down. In the second, 264 is exactly a 32nd above
# the reset gain and no move, and 265 is a move up. The block taken after its skip holds 265, so
# 273 is again no move, and 512 is a move that the floor cannot follow at once.
GAIN_RESET_DOWN = ((400, 128),)
GAIN_RESET_UP = ((300, 264), (700, 265), (block_done(4) + 300, 273), (block_done(12) + 300, 512))


def gain_reset(rng):
    return gain_stream(rng, 20, GAIN_RESET_DOWN)


def gain_reset_up(rng):
    return gain_stream(rng, 28, GAIN_RESET_UP)


def long(rng):
    stream = Stream(2800000, rng)
    cursor, seed = weak_bursts(stream, 4096, 2000, 5000)
    cursor = noise_apertures(stream, cursor + 256, 5000, KIND_MISS_COUNTED)
    return stream, cursor + 1024, 20, 5


def longest_apertures(rng, count=5000):
    # entries of QPSK 1/3 K = 1,024 whose occupancy runs into the next aperture, so
    # the floor learns from the noise ahead of the first one and is held from there on
    stream = Stream(16384 + count * (LONGEST_APERTURE + 64) + 4096, rng)
    size = air.size_index(1024)
    burst_len = air.burst_length(1024, 0)
    cursor = 16384
    for _ in range(count):
        stream.entry(cursor, 0, size, burst_len, KIND_MISS_COUNTED, length=LONGEST_APERTURE)
        cursor += LONGEST_APERTURE + int(rng.integers(16, 65))
    stream.floors.append((16384 + 64, cursor - 64, 0))
    return stream, cursor + 1024, 0, count // 1000


# scenario, front Es/N0, target Es/N0, trials
PAYLOAD_CASES = (
    ("next", 10.0, 10.0, 24),
    ("next", 16.0, 16.0, 24),
    ("next", 16.0, -1.0, 24),
    ("payload", 10.0, 0.0, 24),
    ("payload", 16.0, 0.0, 24),
    ("lost", 10.0, 0.0, 24),
    ("lost", 16.0, 0.0, 24),
    ("weak", 0.0, -1.0, 48),
)

# many edges of 10 dB bursts, the level of the top-level payload cases
EDGE_CASES = (
    ("lost", 10.0, 0.0, 400),
    ("payload", 10.0, 0.0, 200),
)


def payload(rng, cases=PAYLOAD_CASES, repeat=1):
    """Strong payload ahead of an aperture, from the model's scenario generator."""
    parts_i = []
    parts_q = []
    entries = []
    base = 0
    for scenario, front, target, trials in cases:
        seed = int(rng.integers(1, 2 ** 31))
        xi, xq, committed, truth = detect.payload_stream(scenario, trials * repeat, seed, front, target)
        parts_i.append(xi)
        parts_q.append(xq)
        uws = iter(truth)
        for entry in committed:
            entries.append((entry, base, next(uws) if entry.armed else None, target))
        base += len(xi)

    stream = Stream(base, rng)
    stream.i = np.concatenate(parts_i)
    stream.q = np.concatenate(parts_q)
    stream.last = np.zeros(base, np.int64)
    for entry, offset, uw, target in entries:
        start = entry.start + offset
        if not entry.armed:
            stream.spares.append((start, entry.length, entry.burst_len))
        elif uw is None:
            stream.entry(start, entry.modcod, entry.size, entry.burst_len, KIND_MISS, length=entry.length)
        else:
            kind = KIND_HIT_COUNTED if target < 0 else KIND_HIT
            stream.entry(start, entry.modcod, entry.size, entry.burst_len, kind, uw + offset, 1,
                         length=entry.length)
    weak = repeat * sum(trials for scenario, front, target, trials in cases if target < 0)
    return stream, base, weak // 100 + 1, 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--scenario", default="unit",
                        choices=("unit", "long", "payload", "payload_long", "payload_edge",
                                 "longest_apertures", "abut", "abut_truth", "gain_move", "gain_reset",
                                 "gain_reset_up"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    build = {"unit": unit, "long": long, "payload": payload,
             "payload_long": lambda generator: payload(generator, repeat=4),
             "payload_edge": lambda generator: payload(generator, EDGE_CASES),
             "longest_apertures": longest_apertures, "abut": abut, "abut_truth": abut_truth,
             "gain_move": gain_move, "gain_reset": gain_reset, "gain_reset_up": gain_reset_up}[args.scenario]
    stream, total, allowed_missed, allowed_false = build(rng)
    stream.i = stream.i[:total]
    stream.q = stream.q[:total]
    stream.last = stream.last[:total]
    floor_init = int(round(2 * NOISE_RMS ** 2 * rrc_gain()))
    config = (floor_init, DET_K, FLOOR_SHIFT, FLOOR_GATE, DET_ENERGY, allowed_missed, allowed_false)
    stream.write(pathlib.Path(args.out), config)
    print(f"{args.scenario}: {total} samples, {len(stream.entries)} entries, floor init {floor_init}")


if __name__ == "__main__":
    main()
