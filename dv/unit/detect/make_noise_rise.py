#!/usr/bin/env python3
"""Noise-floor recovery stimulus for tb_detect in its noise and model modes.

The files follow make_stimulus.py, with three more plan lines: 'settle T',
from which every check applies, 'level T F', the floor that the noise at
sample T should give, and 'factor P', the ratio in percent by which the floor
may differ from that level. Entry kind 4 marks an entry before settling,
which is not checked.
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
APERTURE = 128
GUARD = 28
BURST_ESN0 = 10.0
KIND_MISS, KIND_HIT, KIND_UNCHECKED = 0, 1, 4

DET_K = 8064
DET_ENERGY = 12
FLOOR_SHIFT = 11
FLOOR_GATE = 32

CHANGE_TIME = 40000
ACTIVITY_PERIOD = 16384
ACTIVITY_BURST_OFFSET = 2048
# A reload lands within 0.95 to 1.04 of the noise power. The factor is kept
# tight because without the escape the 3 dB rise leaves the floor near 0.84.
LEVEL_FACTOR_PERCENT = 115
LEVEL_SPACING = 2048

# initial floor in dB against the noise, noise change in dB, its time, and
# light traffic while the floor recovers
SCENARIOS = {
    "control": (0.0, None, 0, True),
    "init": (-10.0, None, 0, True),
    "deep": (-20.0, None, 0, True),
    "step": (0.0, 10.0, CHANGE_TIME, True),
    "fall": (0.0, -10.0, CHANGE_TIME, True),
    "small_rise": (0.0, 3.0, CHANGE_TIME, True),
    # a rise just above the noise reference's gate, whose blocks pass it now and then
    "gate_rise": (0.0, 1.5, CHANGE_TIME, True),
    # The rise follows the first reload with no occupancy in between, so the
    # second reload shows where the segments after the first one begin.
    "deep_step": (-20.0, 10.0, 100000, False),
}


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
        start = begin + truth["uw_start_sample"]
        return int(math.floor(start)), start % 1.0, truth["burst_length"], truth["size_index"]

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
        uw, fraction, length, size = stream.burst(cursor + int(stream.rng.integers(0, APERTURE)), seed)
        # near a sample the two statistics around the UW start differ by noise alone
        tolerance = 0 if 0.25 <= fraction <= 0.75 else 1
        stream.entry(cursor, size, length, kind, uw, tolerance)
        cursor = uw + length + GUARD
        seed += 1
    return cursor, seed


def activity_times(change, horizon):
    first = (change if change else 4096) + 4096
    return list(range(first, horizon - ACTIVITY_PERIOD, ACTIVITY_PERIOD))


def activity_occupancy(times, total):
    length = air.burst_length(256, 0)
    entries = []
    for time in times:
        for start in (time, time + ACTIVITY_BURST_OFFSET):
            entries.append(detect.Entry(0, start, APERTURE, 0, 0, length))
    return detect.occupancy(entries, total, detect.OCCUPANCY_TAIL)


def settle_time(change, occupied):
    """Step after the one that completes two windows of block powers taken after the change.

    Powers count from the first filter output that holds no sample from
    before the change, and a segment adds them to a block one segment late.
    """
    first = change + detect.CENTRE
    counted = 0
    segment_start = None
    segment_steps = 0
    held_start = None
    for tau, busy in enumerate(occupied.tolist()):
        if busy:
            segment_steps = 0
            held_start = None
            continue
        if segment_steps == 0:
            segment_start = tau
        segment_steps += 1
        if segment_steps < detect.SEGMENT_STEPS:
            continue
        if held_start is not None:
            counted += min(detect.SEGMENT_STEPS, max(0, held_start + detect.SEGMENT_STEPS - first))
        held_start = segment_start
        segment_steps = 0
        if counted >= detect.ESCAPE_STEPS:
            return tau + 1
    raise ValueError("occupancy leaves too few block powers to settle")


def build(scenario, seed):
    rng = np.random.default_rng(seed)
    init_db, change_db, change, activity = SCENARIOS[scenario]

    # settling from the activity that will be placed, up to a generous horizon
    horizon = change + 4 * detect.ESCAPE_STEPS
    times = activity_times(change, horizon) if activity else []
    settle = settle_time(change, activity_occupancy(times, horizon))
    total = settle + 40000

    rms = np.full(total, NOISE_RMS)
    if change_db is not None:
        rms[change:] = NOISE_RMS * 10 ** (change_db / 20)
    floor_init = int(round(mean_floor(NOISE_RMS) * 10 ** (init_db / 10)))
    stream = Stream(rms, rng)
    burst_seed = 7000 + 100 * seed

    # normal operation ahead of the change, checked while the floor is right
    if change > 0:
        checked = init_db == 0.0
        cursor = noise_apertures(stream, 4096, 8, KIND_MISS if checked else KIND_UNCHECKED)
        bursts(stream, cursor + 256, 4, KIND_HIT if checked else KIND_UNCHECKED, burst_seed)
        burst_seed += 4

    # light traffic while the floor recovers, not checked
    for time in [time for time in times if time + ACTIVITY_PERIOD < settle]:
        noise_apertures(stream, time, 1, KIND_UNCHECKED)
        bursts(stream, time + ACTIVITY_BURST_OFFSET, 1, KIND_UNCHECKED, burst_seed)
        burst_seed += 1

    # checked traffic after settling
    cursor = settle + 512
    cursor = noise_apertures(stream, cursor, 16, KIND_MISS)
    cursor, burst_seed = bursts(stream, cursor + 256, 24, KIND_HIT, burst_seed)
    cursor = noise_apertures(stream, cursor + 256, 16, KIND_MISS)
    cursor += 1024
    if cursor > total:
        raise ValueError("stimulus too short for the checked traffic")

    levels = [(t, int(round(mean_floor(rms[t])))) for t in range(settle, cursor - 512, LEVEL_SPACING)]
    return stream, cursor, floor_init, settle, levels


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--scenario", choices=tuple(SCENARIOS), default="init",
                        help="floor started 10 dB or 20 dB low, a 10 dB noise rise, a 10 dB fall, "
                             "a 3 dB or a 1.5 dB rise, a start 20 dB low with a later 10 dB rise, "
                             "or none of these")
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
        handle.write(f"factor {LEVEL_FACTOR_PERCENT}\n")
        for time, value in levels:
            handle.write(f"level {time} {value}\n")
    print(f"{args.scenario}: {total} samples, {len(stream.entries)} entries, floor init {floor_init}, "
          f"settled from {settle}")


if __name__ == "__main__":
    main()
