#!/usr/bin/env python3
"""Noise-floor recovery stimulus for tb_detect_noise_rise.

The files follow make_stimulus.py, with two more plan lines: 'settle T', from
which every check applies, and 'level T F', the floor that the noise at sample
T should give. Entry kind 4 marks an entry before settling, which is not checked.
"""

import argparse
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from model.erh_model import air, detect, tx  # noqa: E402

NOISE_RMS = 128.0
RISE_DB = 10.0
APERTURE = 128
GUARD = 28
BURST_ESN0 = 10.0
KIND_MISS, KIND_HIT, KIND_UNCHECKED = 0, 1, 4

DET_K = 7680
DET_ENERGY = 12
FLOOR_SHIFT = 11
FLOOR_GATE = 32

# an escape block is 131,072 floor steps, one per sample; after the block that
# reloads the floor, the average and a second reload get one more block
ESCAPE_BLOCK = detect.ESCAPE_STEPS
SETTLE_BLOCKS_AFTER_RELOAD = 1
ACTIVITY_PERIOD = 16384


def mean_floor(rms):
    taps = detect.rrc_taps()
    return 2 * rms ** 2 * float(np.sum(taps * taps)) / 2 ** 18


class Stream:
    def __init__(self, rms, rng):
        self.rng = rng
        self.rms = np.asarray(rms, dtype=np.float64)
        noise = rng.normal(size=(len(rms), 2)) * self.rms[:, None]
        self.i = np.clip(np.floor(noise[:, 0] + 0.5), -2048, 2047).astype(np.int64)
        self.q = np.clip(np.floor(noise[:, 1] + 0.5), -2048, 2047).astype(np.int64)
        self.last = np.zeros(len(rms), np.int64)
        self.entries = []
        self.slot = 0

    def burst(self, uw, seed):
        rms = float(self.rms[uw])
        level = rms / math.sqrt(2 * 10 ** (-BURST_ESN0 / 10))
        lead = (air.RRC_TAPS - 1) // 2
        i, q, truth = tx.make_burst(0, 256, BURST_ESN0, seed, freq=self.rng.uniform(-0.03, 0.03),
                                    timing=self.rng.uniform(0.0, 1.0), phase=self.rng.uniform(0, 2 * math.pi),
                                    lead=lead, trail=0, level=level)
        begin = uw - int(math.floor(truth["uw_start_sample"]))
        self.i[begin:begin + len(i)] = i
        self.q[begin:begin + len(q)] = q
        return int(math.floor(begin + truth["uw_start_sample"])), truth["burst_length"], truth["size_index"]

    def entry(self, start, size, burst_len, kind, uw=0, tolerance=0):
        self.entries.append((self.slot, start, APERTURE, 0, size, burst_len, kind, uw, tolerance, -1, 0))
        self.slot = (self.slot + 1) % 64


def noise_apertures(stream, cursor, count, kind):
    size = air.size_index(256)
    length = air.burst_length(256, 0)
    for _ in range(count):
        stream.entry(cursor, size, length, kind)
        cursor += APERTURE
    return cursor


def bursts(stream, cursor, count, kind, seed):
    for _ in range(count):
        uw, length, size = stream.burst(cursor + int(stream.rng.integers(0, APERTURE)), seed)
        stream.entry(cursor, size, length, kind, uw, 0)
        cursor = uw + length + GUARD
        seed += 1
    return cursor, seed


def settle_time(change):
    # the block holding the change still holds quiet windows, so the first
    # reload comes at the end of the next full block
    first_full = -(-change // ESCAPE_BLOCK) * ESCAPE_BLOCK if change > 0 else 0
    return first_full + ESCAPE_BLOCK + SETTLE_BLOCKS_AFTER_RELOAD * ESCAPE_BLOCK


def build(scenario, seed):
    rng = np.random.default_rng(seed)
    change = 40000 if scenario == "step" else 0
    settle = settle_time(change)
    total = settle + 40000
    rms = np.full(total, NOISE_RMS)
    if scenario == "step":
        rms[change:] = NOISE_RMS * 10 ** (RISE_DB / 20)
    if scenario == "init":
        floor_init = int(round(mean_floor(NOISE_RMS) / 10 ** (RISE_DB / 10)))
    elif scenario == "deep":
        floor_init = int(round(mean_floor(NOISE_RMS) / 10 ** (2 * RISE_DB / 10)))
    else:
        floor_init = int(round(mean_floor(NOISE_RMS)))
    stream = Stream(rms, rng)
    burst_seed = 7000 + 100 * seed

    # normal operation ahead of the step
    cursor = 4096
    if change > 0:
        cursor = noise_apertures(stream, cursor, 8, KIND_MISS)
        cursor, burst_seed = bursts(stream, cursor + 256, 4, KIND_HIT, burst_seed)

    # light traffic while the floor recovers, not checked
    cursor = max(cursor, change) + 4096
    while cursor + ACTIVITY_PERIOD < settle:
        noise_apertures(stream, cursor, 1, KIND_UNCHECKED)
        bursts(stream, cursor + 2048, 1, KIND_UNCHECKED, burst_seed)
        burst_seed += 1
        cursor += ACTIVITY_PERIOD

    # checked traffic after settling
    cursor = settle + 512
    cursor = noise_apertures(stream, cursor, 16, KIND_MISS)
    cursor, burst_seed = bursts(stream, cursor + 256, 24, KIND_HIT, burst_seed)
    cursor = noise_apertures(stream, cursor + 256, 16, KIND_MISS)
    cursor += 1024
    if cursor > total:
        raise ValueError("stimulus too short for the checked traffic")

    levels = [(t, int(round(mean_floor(rms[t])))) for t in range(settle, cursor - 512, 2048)]
    return stream, cursor, floor_init, settle, levels


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--scenario", choices=("init", "deep", "step", "control"), default="init",
                        help="floor started 10 dB low, 20 dB low, a 10 dB noise step, or neither")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    stream, total, floor_init, settle, levels = build(args.scenario, args.seed)
    folder = pathlib.Path(args.out)
    folder.mkdir(parents=True, exist_ok=True)
    with open(folder / "samples.txt", "w") as handle:
        handle.writelines(f"{a} {b} {c}\n" for a, b, c in zip(stream.i[:total], stream.q[:total],
                                                              stream.last[:total]))
    with open(folder / "plan.txt", "w") as handle:
        handle.write(f"config {floor_init} {DET_K} {FLOOR_SHIFT} {FLOOR_GATE} {DET_ENERGY} 0 0\n")
        for entry in stream.entries:
            handle.write("entry " + " ".join(str(v) for v in entry) + "\n")
        handle.write(f"settle {settle}\n")
        for time, value in levels:
            handle.write(f"level {time} {value}\n")
    print(f"{args.scenario}: {total} samples, {len(stream.entries)} entries, floor init {floor_init}, "
          f"settled from {settle}")


if __name__ == "__main__":
    main()
