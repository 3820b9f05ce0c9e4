"""Detector reference model: matched filter, UW correlator, noise floor and aperture search.

The integer path is bit-exact to the detector as specified. The float path has
the same structure in floating point and is used to set the threshold factor.
"""

import argparse
import dataclasses
import math
import os
import pathlib
import re

import numpy as np

from . import air

TAPS = 25
CENTRE = 12
UW_SYMBOLS = 64
SEGMENTS = 16
SEGMENT_SYMBOLS = 4
SPAN = 2 * (UW_SYMBOLS - 1) + 1
ENERGY_TERMS = 64
WINDOW_BEFORE = 8
WINDOW_AFTER = 7
SEGMENT_STEPS = 32
BLOCK_SEGMENTS = 32
WINDOW_BLOCKS = 64
BLOCK_POWERS = SEGMENT_STEPS * BLOCK_SEGMENTS
WINDOW_POWERS = BLOCK_POWERS * WINDOW_BLOCKS
RELOAD_FACTOR = 71
REF_FILL_FULL = 8
REF_REJECT_LIMIT = 20
# blocks completed after a gain move that may still hold powers at the old gain
REF_SKIP_BLOCKS = 2
# reset value of the AGC gain, and of the gain that the noise reference holds
RESET_GAIN = 256
# a noise change is followed by a reload within two windows of block powers
ESCAPE_STEPS = 2 * WINDOW_POWERS
APERTURE = 128
# strong window and spread margin of the signal test
STRONG_WINDOW = 112
SPREAD_MARGIN = 192
QUIET_RUN = 128
OCCUPANCY_TAIL = 41
TIME_MASK = (1 << 32) - 1

CORDIC_ANGLES = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1)

# The search is modelled per candidate, so two clock effects are approximated
# at one sample per four clocks. A capture-end sample at T is seen after
# candidate T - 145 (x(t + 139) plus 21 clocks of filter, correlator and
# threshold), and an entry is taken one candidate after a resolution without a
# detection or five after a declaration (17 clocks for the phase).
ARRIVAL_LAG = 145
ARM_LAG_DETECTED = 5
ARM_LAG_IMMEDIATE = 1


def rrc_taps():
    path = os.path.join(air.INCLUDE_DIR, "erh_rrc.vh")
    with open(path) as handle:
        text = handle.read()
    taps = [int(v) for v in re.search(r"taps 0 to 24: ([-\d ]+)", text).group(1).split()]
    if len(taps) != TAPS:
        raise ValueError(f"cannot parse {path}")
    return np.array(taps, dtype=np.int64)


def longest_burst():
    path = os.path.join(air.INCLUDE_DIR, "erh_burstlen.vh")
    with open(path) as handle:
        lengths = [int(v) for v in re.findall(r"erh_burst_len = 16'd(\d+);", handle.read())]
    return max(lengths)


def uw_signs():
    bits = [(air.UW_BITS >> n) & 1 for n in range(2 * UW_SYMBOLS)]
    real = np.array([1 - 2 * bits[2 * n] for n in range(UW_SYMBOLS)], dtype=np.int64)
    imag = np.array([1 - 2 * bits[2 * n + 1] for n in range(UW_SYMBOLS)], dtype=np.int64)
    return real, imag


@dataclasses.dataclass
class Config:
    floor_init: int
    det_k: int
    floor_shift: int
    floor_gate: int
    det_energy: int
    # floor after the step of sample tau - gate_lag sets the gate
    gate_lag: int = 1
    occupancy_tail: int = OCCUPANCY_TAIL


@dataclasses.dataclass
class Entry:
    slot: int
    start: int
    length: int
    modcod: int
    size: int
    burst_len: int
    kind: int = 0
    uw: int = 0
    tolerance: int = 0
    # a committed entry that is never armed still holds its planned occupancy
    armed: bool = True


@dataclasses.dataclass
class Result:
    slot: int
    detected: int = 0
    uw_time: int = 0
    metric: int = 0
    early: int = 0
    peak: int = 0
    late: int = 0
    phase: int = 0
    modcod: int = 0
    size: int = 0
    burst_len: int = 0
    # model bookkeeping, not on the ports
    taken: int = 0
    resolved: int = 0
    reason: str = ""

    def line(self):
        fields = (self.slot, self.detected, self.uw_time, self.metric, self.early, self.peak, self.late,
                  self.phase, self.modcod, self.size, self.burst_len)
        return "result " + " ".join(str(v) for v in fields)


# stimulus files

def read_stimulus(folder):
    folder = pathlib.Path(folder)
    data = np.loadtxt(folder / "samples.txt", dtype=np.int64, ndmin=2)
    config = None
    entries = []
    checks = []
    for line in (folder / "plan.txt").read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "config":
            values = [int(v) for v in words[1:6]]
            config = Config(*values)
        elif words[0] == "entry":
            values = [int(v) for v in words[1:]]
            entries.append(Entry(*values[:9]))
        elif words[0] == "occupy":
            start, length, burst_len = (int(v) for v in words[1:4])
            entries.append(Entry(-1, start, length, 0, 0, burst_len, armed=False))
        elif words[0] == "floor":
            checks.append(tuple(int(v) for v in words[1:]))
        elif words[0] not in ("settle", "level", "factor", "gain"):
            raise ValueError(f"{folder}/plan.txt: unknown line {line!r}")
    if config is None:
        raise ValueError(f"{folder}/plan.txt has no config line")
    return data[:, 0], data[:, 1], data[:, 2], config, entries, checks


def read_gain(folder, count):
    """AGC gain in force at each floor step, from the stimulus's gain lines, or None without them."""
    moves = []
    for line in (pathlib.Path(folder) / "plan.txt").read_text().splitlines():
        words = line.split()
        if words and words[0] == "gain":
            moves.append((int(words[1]), int(words[2])))
    if not moves:
        return None
    gain = np.full(count, RESET_GAIN, dtype=np.int64)
    for step, value in sorted(moves):
        gain[max(0, step):] = value
    return gain


# matched filter, correlator and powers

def matched_filter(x):
    full = np.convolve(np.asarray(x, dtype=np.int64), rrc_taps())
    total = full[CENTRE:len(x)]
    return np.clip((total + 256) >> 9, -2047, 2047)


def matched_filter_float(x):
    return np.convolve(np.asarray(x, dtype=np.float64), rrc_taps().astype(np.float64))[CENTRE:len(x)] / 512.0


def segments(yi, yq, count):
    """Coherent segment sums Y_j(t) for t in 0..count-1, as (real, imag) arrays of shape (16, count)."""
    real_sign, imag_sign = uw_signs()
    dtype = yi.dtype
    real = np.zeros((SEGMENTS, count), dtype=dtype)
    imag = np.zeros((SEGMENTS, count), dtype=dtype)
    for n in range(UW_SYMBOLS):
        a = real_sign[n]
        b = imag_sign[n]
        si = yi[2 * n:2 * n + count]
        sq = yq[2 * n:2 * n + count]
        j = n // SEGMENT_SYMBOLS
        # conj(a + jb) (yi + j yq)
        real[j] += a * si + b * sq
        imag[j] += a * sq - b * si
    return real, imag


def differential(real, imag):
    d_real = np.zeros(real.shape[1], dtype=real.dtype)
    d_imag = np.zeros(real.shape[1], dtype=real.dtype)
    for j in range(1, SEGMENTS):
        d_real += real[j] * real[j - 1] + imag[j] * imag[j - 1]
        d_imag += imag[j] * real[j - 1] - real[j] * imag[j - 1]
    return d_real, d_imag


def window_sum(values, offsets):
    total = np.zeros(len(values), dtype=values.dtype)
    for offset in offsets:
        if offset >= 0:
            total[:len(values) - offset] += values[offset:]
        else:
            total[-offset:] += values[:offset]
    return total


@dataclasses.dataclass
class Statistics:
    yi: np.ndarray
    yq: np.ndarray
    dq_real: np.ndarray
    dq_imag: np.ndarray
    m: np.ndarray
    s: np.ndarray
    eq: np.ndarray
    p: np.ndarray
    w: np.ndarray
    count: int
    # window energy E and its later half H, unscaled
    energy: np.ndarray = None
    half: np.ndarray = None


def statistics(xi, xq):
    yi = matched_filter(xi)
    yq = matched_filter(xq)
    # S(t) needs y up to t + 127
    count = len(yi) - SPAN
    if count <= 0:
        raise ValueError("stimulus too short for one candidate")
    real, imag = segments(yi, yq, count + 1)
    d_real, d_imag = differential(real, imag)
    dq_real = np.clip((d_real + (1 << 15)) >> 16, -32767, 32767)
    dq_imag = np.clip((d_imag + (1 << 15)) >> 16, -32767, 32767)
    m = dq_real * dq_real + dq_imag * dq_imag
    s = m[:count] + m[1:count + 1]
    p = yi * yi + yq * yq
    energy = window_sum(p, range(0, 2 * ENERGY_TERMS, 2))[:count + 1]
    half = window_sum(p, range(ENERGY_TERMS, 2 * ENERGY_TERMS, 2))[:count + 1]
    eq = np.minimum(65535, (energy + 4096) >> 13)
    w = window_sum(p, range(-WINDOW_BEFORE, WINDOW_AFTER + 1))[:count]
    return Statistics(yi, yq, dq_real, dq_imag, m, s, eq, p, w, count, energy, half)


def statistics_float(xi, xq):
    """Float path: the integer path's scaling without rounding or clamping."""
    yi = matched_filter_float(xi)
    yq = matched_filter_float(xq)
    count = len(yi) - SPAN
    if count <= 0:
        raise ValueError("stimulus too short for one candidate")
    real, imag = segments(yi, yq, count + 1)
    d_real, d_imag = differential(real, imag)
    dq_real = d_real / 2.0 ** 16
    dq_imag = d_imag / 2.0 ** 16
    m = dq_real * dq_real + dq_imag * dq_imag
    s = m[:count] + m[1:count + 1]
    p = yi * yi + yq * yq
    energy = window_sum(p, range(0, 2 * ENERGY_TERMS, 2))[:count + 1]
    half = window_sum(p, range(ENERGY_TERMS, 2 * ENERGY_TERMS, 2))[:count + 1]
    eq = energy / 2.0 ** 13
    w = window_sum(p, range(-WINDOW_BEFORE, WINDOW_AFTER + 1))[:count]
    return Statistics(yi, yq, dq_real, dq_imag, m, s, eq, p, w, count, energy, half)


def energy_pass(m, eq, det_energy):
    return 256 * m >= det_energy * eq * eq


def threshold(det_k, floor):
    q = floor >> 6
    return (det_k * q * q) >> 18


def signal_pass(s, energy, half, floor, exact=True):
    """Signal test of one candidate, with floor the threshold's floor."""
    if energy < STRONG_WINDOW * floor:
        return True
    if exact:
        excess = min(65535, max(0, energy - ENERGY_TERMS * floor) >> 13)
    else:
        excess = max(0.0, energy - ENERGY_TERMS * floor) / 2.0 ** 13
    return (4 * s >= excess * excess and 8 * half - energy >= SPREAD_MARGIN * floor
            and 7 * energy - 8 * half >= SPREAD_MARGIN * floor)


# floor and threshold crossings

def occupancy(entries, count, tail):
    edges = np.zeros(count + 1, dtype=np.int64)
    for entry in entries:
        begin = max(0, entry.start)
        end = min(count, entry.start + entry.length + entry.burst_len + tail)
        if begin < end:
            edges[begin] += 1
            edges[end] -= 1
    return np.cumsum(edges[:count]) > 0


@dataclasses.dataclass
class FloorTrace:
    passed: np.ndarray
    floor: np.ndarray
    update: np.ndarray
    escapes: list
    # floor that set the threshold of each candidate
    level: np.ndarray = None
    # threshold crossings, which load the freeze whether or not they pass
    crossed: np.ndarray = None
    # noise reference after each completed block: tau, block mean, Racc, ready
    references: list = None
    # steps at which a gain move cleared the count of taken blocks
    ref_clears: list = None


@dataclasses.dataclass
class FloorState:
    """Floor, freeze and escape registers, carried from one run of steps to the next."""

    facc: float
    history: list
    freeze: int = 0
    segment: float = 0
    segment_steps: int = 0
    held: float = None
    block: float = 0
    block_segments: int = 0
    window_blocks: int = 0
    block_low: float = 0
    block_high: float = 0
    reload: float = None
    racc: int = 0
    ref_fill: int = 0
    ref_rejects: int = 0
    # AGC gain at reset, at the last restart of the reference or at the last gain move
    ref_gain: int = RESET_GAIN
    ref_skip: int = 0

    @classmethod
    def reset(cls, floor_init, exact=True):
        facc = floor_init << 16 if exact else float(floor_init)
        return cls(facc, [floor_init, floor_init])


def run_floor(stats, config, occupied, state=None, exact=True, gain=None):
    """Floor steps for every candidate of stats.

    With exact set, Facc carries 16 fraction bits and every shift rounds down
    as in the detector. Otherwise Facc is the floor itself in floating point,
    and stats holds the float statistic. gain, if given, is the AGC gain in
    force at each step. A move of more than a 32nd from the gain of the last
    restart or move, or from the reset gain before the first restart, empties
    the noise reference, and the next two completed blocks are skipped.
    """
    count = stats.count
    s = stats.s[:count].tolist()
    energy_ok = energy_pass(stats.m[:count], stats.eq[:count], config.det_energy).tolist()
    w = stats.w[:count].tolist()
    p = stats.p[:count].tolist()
    energy = stats.energy[:count].tolist()
    half = stats.half[:count].tolist()
    occupied = occupied[:count].tolist()
    freeze_load = longest_burst()
    gate = config.floor_gate
    shift = config.floor_shift
    det_k = config.det_k
    gate_lag = config.gate_lag
    scale = 2.0 ** -shift
    k_float = det_k / 256 / 2 ** 22

    if state is None:
        state = FloorState.reset(config.floor_init, exact)
    facc = state.facc
    history = list(state.history)
    freeze = state.freeze
    segment = state.segment
    segment_steps = state.segment_steps
    held = state.held
    block = state.block
    block_segments = state.block_segments
    window_blocks = state.window_blocks
    block_low = state.block_low
    block_high = state.block_high
    reload = state.reload
    racc = state.racc
    ref_fill = state.ref_fill
    ref_rejects = state.ref_rejects
    ref_gain = state.ref_gain
    ref_skip = state.ref_skip
    gain = None if gain is None else gain[:count].tolist()

    passed = [False] * count
    crossings = [False] * count
    floor = [0] * count
    level = [0] * count
    update = [False] * count
    escapes = []
    references = []
    ref_clears = []

    for tau in range(count):
        # gain move, also during the skip of an earlier one and before the first taken block
        if gain is not None and abs(gain[tau] - ref_gain) > ref_gain >> 5:
            ref_fill = 0
            ref_rejects = 0
            ref_gain = gain[tau]
            ref_skip = REF_SKIP_BLOCKS
            ref_clears.append(tau)

        # crossing and freeze, threshold from two steps back
        f_threshold = history[-2]
        level[tau] = f_threshold
        if exact:
            crossed = s[tau] > threshold(det_k, f_threshold) and energy_ok[tau]
        else:
            crossed = s[tau] > k_float * f_threshold * f_threshold and energy_ok[tau]
        # only a crossing that looks like a UW takes part in the search
        crossings[tau] = crossed
        passed[tau] = crossed and signal_pass(s[tau], energy[tau], half[tau], f_threshold, exact)
        if crossed:
            freeze = freeze_load
        elif freeze:
            freeze -= 1

        # gate, reload and average
        gate_open = w[tau] < gate * history[-gate_lag]
        if reload is not None:
            facc = reload
            reload = None
            freeze = 0
        elif not occupied[tau] and gate_open and freeze == 0:
            if exact:
                facc += ((p[tau] << 16) - facc) >> shift
            else:
                facc += (p[tau] - facc) * scale
            update[tau] = True
        current = facc >> 16 if exact else facc
        history = [history[-1], current]
        floor[tau] = current

        # escape segments, blocks and windows
        # A reload step still adds its power to the segment being formed.
        if occupied[tau]:
            segment = 0
            segment_steps = 0
            held = None
            continue
        segment += p[tau]
        segment_steps += 1
        if segment_steps < SEGMENT_STEPS:
            continue
        if held is not None:
            block += held
            block_segments += 1
        held = segment
        segment = 0
        segment_steps = 0
        if block_segments < BLOCK_SEGMENTS:
            continue
        mean = block >> 10 if exact else block / BLOCK_POWERS
        block = 0
        block_segments = 0

        # noise reference, gated at 1.25 times itself or the floor before this step
        # a run of refused blocks ends only at a block at or below that level
        # a move at this step is seen before the block, which is then the first one skipped
        if exact and ref_skip:
            ref_skip -= 1
            references.append((tau, mean, racc, False))
        elif exact:
            ready = ref_fill == REF_FILL_FULL
            ref_level = racc if ready else 8 * history[0]
            limit = ref_level + (ref_level >> 2) if ready else 10 * history[0]
            refused_run = ref_rejects == REF_REJECT_LIMIT
            if refused_run or 8 * mean <= limit:
                if ref_fill == 0 or refused_run:
                    racc = 8 * mean
                    ref_gain = gain[tau] if gain is not None else ref_gain
                else:
                    racc = racc - (racc >> 3) + mean
                ref_fill += not ready
                if refused_run or 8 * mean <= ref_level:
                    ref_rejects = 0
            else:
                ref_rejects += 1
            references.append((tau, mean, racc, ref_fill == REF_FILL_FULL))
        if window_blocks == 0:
            block_low = mean
            block_high = mean
        else:
            block_low = min(block_low, mean)
            block_high = max(block_high, mean)
        window_blocks += 1
        if window_blocks < WINDOW_BLOCKS:
            continue
        window_blocks = 0
        if block_low > current or block_high < current:
            reload = block_low * RELOAD_FACTOR << 10 if exact else block_low * RELOAD_FACTOR / 64
            escapes.append((tau, block_low, block_high, current))

    state.facc = facc
    state.history = history
    state.freeze = freeze
    state.segment = segment
    state.segment_steps = segment_steps
    state.held = held
    state.block = block
    state.block_segments = block_segments
    state.window_blocks = window_blocks
    state.block_low = block_low
    state.block_high = block_high
    state.reload = reload
    state.racc = racc
    state.ref_fill = ref_fill
    state.ref_rejects = ref_rejects
    state.ref_gain = ref_gain
    state.ref_skip = ref_skip
    dtype = np.int64 if exact else np.float64
    return FloorTrace(np.array(passed), np.array(floor, dtype=dtype), np.array(update), escapes,
                      np.array(level, dtype=dtype), np.array(crossings), references, ref_clears)


AGE_PRESCALE = 1024
AGE_MAX = 4095


def reference_at(trace, tau):
    """det_ref, det_ref_age and det_ref_ready after the floor step of tau."""
    racc, ready, done = 0, False, -1
    for step, _, value, full in trace.references:
        if step > tau:
            break
        racc, ready, done = value, full, step
    if any(done < step <= tau for step in trace.ref_clears or []):
        ready = False
    # the age counts from reset until the first completed block
    steps = tau - done if done >= 0 else tau + 1
    return racc, min(AGE_MAX, steps // AGE_PRESCALE), ready


# phase of Dq at the peak

def cordic_phase(real, imag):
    x = int(real)
    y = int(imag)
    z = 0
    if x < 0:
        x, y, z = -x, -y, 32768
    for i, angle in enumerate(CORDIC_ANGLES):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + angle
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - angle
        z &= 0xFFFF
    return ((z >> 4) + ((z >> 3) & 1)) & 4095


# aperture search

class Search:
    """Aperture search over the armed entries, in order, as the plan presents them.

    An entry whose aperture has passed at the search time is resolved as not detected when it is
    reached. For the candidate e after the held aperture, the plan offers the first later entry
    whose aperture has not passed at e, and it counts as offered when it starts at e. An entry that
    starts earlier is held back by the plan as late. The unit testbench offers every entry in turn,
    so it presents entries as the plan does only while no aperture lies inside an earlier one.
    """

    def __init__(self, stats, trace, entries, last, arrival_lag=ARRIVAL_LAG):
        self.s = stats.s
        self.dq_real = stats.dq_real
        self.dq_imag = stats.dq_imag
        self.passed = trace.passed
        self.count = stats.count
        self.entries = entries
        self.capture_ends = [int(t) for t in np.nonzero(last)[0]]
        self.arrival_lag = arrival_lag
        self.results = []

    def run(self):
        pending = list(range(len(self.entries)))
        pending.reverse()
        ends = list(self.capture_ends)
        self.held = None
        self.peak = None
        self.bound = None
        self.last_burst = None
        self.arm_at = 0
        self.held_from = 0
        stored_end = None
        # candidate e after a peak on e - 1 that it beat, kept for the next entry
        kept = None

        for cand in range(self.count + 1):
            # capture ends whose sample arrives before this candidate is evaluated
            while ends and ends[0] - self.arrival_lag < cand:
                end = ends.pop(0)
                if self.last_burst is not None and end < self.last_burst[0] + self.last_burst[1] + 15:
                    self.bound = end + 1
                    if self.peak is not None and self.peak.get("declared"):
                        self.peak["cut"] = True
                if self.held is not None and self.held.start <= end and not (
                        self.peak and self.peak.get("declared")):
                    self.finish(cand, False, "capture end")
                    self.arm_at = cand
                stored_end = end

            if cand == self.count:
                break

            # take the next entry, resolving those that cannot be searched
            # While a candidate is kept the search time stays on it, so it is not yet produced.
            offer = kept
            kept = None
            while self.held is None and pending and self.arm_at <= cand:
                entry = self.entries[pending.pop()]
                self.held_from = cand
                search_time = cand if offer is None else offer
                # the plan resolves a passed entry without offering it, and a kept candidate goes on
                if entry.start + entry.length <= search_time:
                    self.results.append(self.result(entry, cand, False, "aperture passed"))
                    self.raise_bound(entry.start + entry.length)
                    continue
                if stored_end is not None and entry.start <= stored_end:
                    self.results.append(self.result(entry, cand, False, "after capture end"))
                    self.raise_bound(entry.start + entry.length)
                    offer = None
                    continue
                self.held = entry
                self.peak = None
                if offer is not None:
                    self.step(offer, cand)
                offer = None

            if self.held is not None:
                peak = self.peak
                if peak is not None and peak.get("wait_late") and cand == peak["t"] + 1:
                    # The plan offers the first entry whose aperture has not passed at e, and entries
                    # inside the held aperture have all passed by then. A peak that candidate e beats
                    # is left to that entry when it starts at e, and declared otherwise.
                    following = next((self.entries[index] for index in reversed(pending)
                                      if self.entries[index].start + self.entries[index].length > cand), None)
                    offered = following is not None and following.start == cand
                    if offered and self.passed[cand] and int(self.s[cand]) > peak["s"]:
                        self.finish(cand, False, "beaten after the aperture")
                        kept = cand
                        self.arm_at = cand + ARM_LAG_IMMEDIATE
                    else:
                        self.declare(cand, "late statistic")
                else:
                    self.step(cand, cand)

            # search time and the stored capture end
            search_time = cand if kept is not None else cand + 1
            if stored_end is not None and search_time > stored_end:
                stored_end = None
            if self.bound is not None and search_time > self.bound:
                self.bound = None

        return self.results

    def step(self, cand, now):
        """Rules 1 to 3 and 5 for candidate cand of the held entry, in the iteration of candidate now."""
        entry = self.held
        covered = entry.start <= cand < entry.start + entry.length
        if covered and not (self.bound is not None and cand < self.bound):
            value = int(self.s[cand])
            if self.passed[cand] and (self.peak is None or value > self.peak["s"]):
                self.peak = {"t": cand, "s": value, "quiet": 0}
            elif self.peak is not None:
                self.peak["quiet"] += 1
        last = cand == entry.start + entry.length - 1
        if self.peak is not None and (self.peak["quiet"] >= QUIET_RUN or last):
            if self.peak["t"] == cand:
                self.peak["wait_late"] = True
            else:
                self.declare(now, "quiet run" if not last else "aperture end")
        elif self.peak is None and last:
            self.finish(now, False, "no crossing")
            self.arm_at = now + ARM_LAG_IMMEDIATE

    def declare(self, cand, reason):
        self.peak["declared"] = True
        self.last_burst = (self.peak["t"], self.held.burst_len)
        self.finish(cand, True, reason)
        self.arm_at = cand + ARM_LAG_DETECTED

    def raise_bound(self, value):
        if self.bound is None or value > self.bound:
            self.bound = value

    def result(self, entry, cand, detected, reason, peak=None):
        result = Result(entry.slot, modcod=entry.modcod, size=entry.size, burst_len=entry.burst_len,
                        taken=self.held_from, resolved=cand, reason=reason)
        if detected:
            t = peak["t"]
            result.detected = 1
            result.uw_time = t & TIME_MASK
            result.metric = int(self.s[t])
            result.early = int(self.s[t - 1]) if t > 0 else 0
            result.peak = int(self.s[t])
            result.late = int(self.s[t + 1])
            result.phase = cordic_phase(self.dq_real[t], self.dq_imag[t])
        return result

    def finish(self, cand, detected, reason):
        """Resolve the held entry and move the bound."""
        entry = self.held
        peak = self.peak
        self.results.append(self.result(entry, cand, detected, reason, peak))
        if not detected:
            self.raise_bound(entry.start + entry.length)
        elif not peak.get("cut"):
            self.raise_bound(peak["t"] + entry.burst_len)
        self.held = None
        self.peak = None


def run_model(xi, xq, last, config, entries, arrival_lag=ARRIVAL_LAG, gain=None):
    stats = statistics(xi, xq)
    occupied = occupancy(entries, stats.count, config.occupancy_tail)
    trace = run_floor(stats, config, occupied, gain=None if gain is None else gain[:stats.count])
    armed = [entry for entry in entries if entry.armed]
    results = Search(stats, trace, armed, last, arrival_lag).run()
    return stats, trace, results


# threshold factor from the true tail of the noise-only statistic

def noise_tail(apertures, noise_rms=128.0, seed=1, chunk_apertures=8192, det_energy=12, integer=False):
    """Per-aperture maxima of S / (F^2 / 2^22) for noise only, F the mean filter output power.

    Returns the maxima over every candidate and over the candidates that pass the energy test,
    and the per-candidate values for the tail comparison. The integer path rounds the input to
    12 bits and runs the bit-exact statistic.
    """
    rng = np.random.default_rng(seed)
    taps = rrc_taps()
    floor = 2 * noise_rms ** 2 * float(np.sum(taps * taps)) / 2 ** 18
    unit = floor * floor / 2 ** 22
    plain = []
    gated = []
    sample_values = []
    done = 0
    while done < apertures:
        block = min(chunk_apertures, apertures - done)
        length = block * APERTURE + 2 * SPAN + 2 * TAPS
        xi = rng.normal(scale=noise_rms, size=length)
        xq = rng.normal(scale=noise_rms, size=length)
        if integer:
            xi = np.clip(np.floor(xi + 0.5), -2048, 2047).astype(np.int64)
            xq = np.clip(np.floor(xq + 0.5), -2048, 2047).astype(np.int64)
            stats = statistics(xi, xq)
            s, m, eq = stats.s, stats.m, stats.eq
        else:
            stats = statistics_float(xi, xq)
            s, m, eq = stats.s, stats.m, stats.eq
        window = slice(TAPS, TAPS + block * APERTURE)
        ok = energy_pass(m[window], eq[window], det_energy)
        s = s[window] / unit
        plain.append(s.reshape(block, APERTURE).max(axis=1))
        gated.append(np.where(ok, s, 0.0).reshape(block, APERTURE).max(axis=1))
        if len(sample_values) < 8:
            sample_values.append(s)
        done += block
    return np.concatenate(plain), np.concatenate(gated), np.concatenate(sample_values), floor


def k_for_rate(maxima, apertures_per_alarm):
    ranked = np.sort(maxima)[::-1]
    allowed = len(ranked) // apertures_per_alarm
    if allowed < 1:
        raise ValueError("too few apertures for the false-alarm rate")
    return float(ranked[allowed])


def normal_quantile(tail):
    low, high = 0.0, 40.0
    for _ in range(100):
        middle = (low + high) / 2
        if 0.5 * math.erfc(middle / math.sqrt(2)) > tail:
            low = middle
        else:
            high = middle
    return high


def threshold_report(apertures, seed, det_k_doc, apertures_per_alarm=4000, integer=False, floor_ratio=1.0):
    plain, gated, values, floor = noise_tail(apertures, seed=seed, integer=integer)
    mean_s = float(np.mean(values))
    k_plain = k_for_rate(plain, apertures_per_alarm)
    k_gated = k_for_rate(gated, apertures_per_alarm)

    # tail a Gaussian D would give: M exponential, S the sum of two such terms
    mean_m = mean_s / 2
    gaussian_tail = lambda x: math.exp(-x / mean_m) * (1 + x / mean_m)  # noqa: E731
    measured = lambda x: float(np.mean(values > x))  # noqa: E731
    per_candidate = 1.0 / (apertures_per_alarm * APERTURE)
    low, high = mean_s, 1000 * mean_s
    for _ in range(100):
        middle = math.sqrt(low * high)
        if gaussian_tail(middle) > per_candidate:
            low = middle
        else:
            high = middle
    k_gaussian = high
    spread = float(np.std(values))
    k_normal = mean_s + spread * normal_quantile(per_candidate)
    # a floor that settles below the mean power lowers the threshold with its square
    k_doc = det_k_doc / 256 * floor_ratio ** 2
    alarms_doc = float(np.mean(plain > k_doc))
    alarms_doc_gated = float(np.mean(gated > k_doc))
    return {
        "apertures": apertures,
        "path": "integer" if integer else "float",
        "floor_ratio": floor_ratio,
        "floor": floor,
        "mean_s": mean_s,
        "k_plain": k_plain,
        "k_gated": k_gated,
        "k_gaussian": k_gaussian,
        "k_normal_s": k_normal,
        "measured_tail_at_gaussian_k": measured(k_gaussian),
        "gaussian_tail_at_gaussian_k": gaussian_tail(k_gaussian),
        "alarms_per_aperture_gaussian_k": float(np.mean(plain > k_gaussian)),
        "alarms_per_aperture_normal_k": float(np.mean(plain > k_normal)),
        "alarms_per_aperture_doc_k": alarms_doc,
        "alarms_per_aperture_doc_k_gated": alarms_doc_gated,
        "det_k_plain": int(math.ceil(k_plain * 256)),
        "det_k_gated": int(math.ceil(k_gated * 256)),
    }


# false alarms with the running floor

def poisson_bounds(events, confidence=0.95):
    """Two-sided exact bounds on the mean of a Poisson count."""
    tail = (1 - confidence) / 2

    def cdf(k, mean):
        term = math.exp(-mean)
        total = term
        for n in range(1, k + 1):
            term *= mean / n
            total += term
        return total

    def solve(target, k):
        low, high = 0.0, 10.0 * (k + 10)
        for _ in range(200):
            middle = (low + high) / 2
            if cdf(k, middle) > target:
                low = middle
            else:
                high = middle
        return (low + high) / 2

    lower = 0.0 if events == 0 else solve(1 - tail, events - 1)
    return lower, solve(tail, events)


def slice_statistics(stats, begin, end):
    return Statistics(None, None, None, None, stats.m[begin:end], stats.s[begin:end], stats.eq[begin:end],
                      stats.p[begin:end], stats.w[begin:end], end - begin, stats.energy[begin:end],
                      stats.half[begin:end])


def false_alarms(apertures, config, seed=1, noise_rms=128.0, integer=True, aperture=APERTURE,
                 chunk_candidates=8192 * APERTURE, settle_candidates=256 * APERTURE):
    """Noise-only false alarms per aperture with the floor running as in the detector.

    Every candidate is a floor step outside the occupancy. An aperture is a run
    of aperture candidates and counts as a false alarm when any of them passes.
    The apertures that hold the first settle_candidates candidates let the floor
    settle and are not counted. Also returns, per aperture, the smallest DET_K
    that would have kept it quiet on the same floor trajectory.
    """
    chunk_apertures = max(1, chunk_candidates // aperture)
    settle_apertures = -(-settle_candidates // aperture)
    rng = np.random.default_rng(seed)
    state = FloorState.reset(config.floor_init, integer)
    alarms = []
    needed = []
    floors = []
    escapes = 0
    done = 0
    total = apertures + settle_apertures
    while done < total:
        block = min(chunk_apertures, total - done)
        length = block * aperture + SPAN + 2 * TAPS
        xi = rng.normal(scale=noise_rms, size=length)
        xq = rng.normal(scale=noise_rms, size=length)
        if integer:
            xi = np.clip(np.floor(xi + 0.5), -2048, 2047).astype(np.int64)
            xq = np.clip(np.floor(xq + 0.5), -2048, 2047).astype(np.int64)
            stats = statistics(xi, xq)
        else:
            stats = statistics_float(xi, xq)
        # candidates clear of the filter start
        stats = slice_statistics(stats, TAPS, TAPS + block * aperture)
        trace = run_floor(stats, config, np.zeros(stats.count, dtype=bool), state, exact=integer)
        escapes += len(trace.escapes)

        ok = energy_pass(stats.m, stats.eq, config.det_energy)
        if integer:
            q = np.maximum(trace.level >> 6, 1)
            k_min = -((-stats.s << 18) // (q * q))
        else:
            k_min = stats.s * 2.0 ** 30 / (trace.level * trace.level)
        k_min = np.where(ok, k_min, 0)
        alarms.append(trace.passed.reshape(block, aperture).any(axis=1))
        needed.append(k_min.reshape(block, aperture).max(axis=1))
        floors.append(trace.floor[::aperture])
        done += block

    alarms = np.concatenate(alarms)[settle_apertures:]
    needed = np.concatenate(needed)[settle_apertures:]
    floors = np.concatenate(floors)[settle_apertures:]
    return alarms, needed, floors, escapes


def alarm_report(apertures, config, seed=1, integer=True, apertures_per_alarm=4000, aperture=APERTURE,
                 noise_rms=128.0):
    alarms, needed, floors, escapes = false_alarms(apertures, config, seed=seed, noise_rms=noise_rms,
                                                   integer=integer, aperture=aperture)
    count = int(alarms.sum())
    low, high = poisson_bounds(count)
    taps = rrc_taps()
    noise_floor = 2 * noise_rms ** 2 * float(np.sum(taps * taps)) / 2 ** 18
    ranked = np.sort(needed)[::-1]
    allowed = len(ranked) // apertures_per_alarm
    return {
        "path": "integer" if integer else "float",
        "seed": seed,
        "aperture": aperture,
        "noise_rms": noise_rms,
        "apertures": len(alarms),
        "det_k": config.det_k,
        "false_alarms": count,
        "rate": count / len(alarms),
        "rate_low_95": low / len(alarms),
        "rate_high_95": high / len(alarms),
        "apertures_per_alarm": len(alarms) / count if count else float("inf"),
        "det_k_for_rate": int(math.ceil(ranked[allowed])) if allowed >= 1 else -1,
        "floor_mean_ratio": float(np.mean(floors)) / noise_floor,
        "floor_min_ratio": float(np.min(floors)) / noise_floor,
        "floor_max_ratio": float(np.max(floors)) / noise_floor,
        "escapes": escapes,
    }


# strong payload ahead of a UW

# fronts of about 3,300 samples, so that their payload fills a 2,000-candidate aperture
STUDY_FRONTS = ((0, 1024), (6, 3072), (10, 4608))
STUDY_TARGET = (0, 256)
STUDY_GUARD = 28
STUDY_AFTER = 200
STUDY_GAP = 512
STUDY_TOLERANCE = 1
STUDY_SCENARIOS = ("next", "payload", "lost", "weak")


def unit_config(noise_rms=128.0):
    taps = rrc_taps()
    floor_init = int(round(2 * noise_rms ** 2 * float(np.sum(taps * taps)) / 2 ** 18))
    return Config(floor_init, 8064, 11, 32, 12)


class StudyStream:
    def __init__(self, length, rng, noise_rms):
        self.rng = rng
        self.noise_rms = noise_rms
        noise = np.floor(rng.normal(scale=noise_rms, size=(length, 2)) + 0.5)
        self.i = np.clip(noise[:, 0], -2048, 2047).astype(np.int64)
        self.q = np.clip(noise[:, 1], -2048, 2047).astype(np.int64)

    def burst(self, uw, modcod, k, esn0, freq, blank_uw=False):
        """Place a burst whose UW starts in [uw, uw + 1) and return its length."""
        bits = self.rng.integers(0, 2, k - air.CRC_WIDTH).astype(np.int8)
        _, _, _, symbols = air.transmit(bits, k, modcod)
        if blank_uw:
            symbols = symbols.copy()
            symbols[:UW_SYMBOLS] = 0
        shaped = air.shape(symbols, self.rng.uniform(0.0, 1.0))
        level = self.noise_rms / math.sqrt(2 * 10 ** (-esn0 / 10))
        i, q = air.channel(shaped, esn0, self.rng, freq, self.rng.uniform(0, 2 * math.pi), level)
        begin = uw - CENTRE
        self.i[begin:begin + len(i)] = i
        self.q[begin:begin + len(q)] = q
        return air.burst_length(k, modcod)


def study_entry(slot, start, length, modcod, k):
    return Entry(slot % 64, start, length, modcod, air.size_index(k), air.burst_length(k, modcod))


def payload_stream(scenario, trials, seed=1, front_esn0=10.0, target_esn0=10.0, lead=(1000, 2000),
                   aperture=APERTURE, noise_rms=128.0):
    """Samples, committed entries and UW truth of one scenario, an entry and a truth per trial.

    next     strong front burst of a rejected entry, then an aperture that opens
             lead candidates before the UW of the next burst and closes 200 after it
    payload  the same aperture over the front payload, with no burst after it
    lost     the front burst with its UW blanked, in its own aperture
    weak     a burst alone at target_esn0 with a 3% carrier offset, anywhere in
             an aperture of the given length

    The front's entry is committed in every scenario, so its planned occupancy
    keeps the floor off the front burst.
    """
    if scenario not in STUDY_SCENARIOS:
        raise ValueError(f"unknown scenario {scenario}")
    rng = np.random.default_rng(seed)
    target_modcod, target_k = STUDY_TARGET
    longest = max(air.burst_length(k, m) for m, k in STUDY_FRONTS) + TAPS
    trial_length = APERTURE + longest + STUDY_GUARD + max(lead[1], aperture) + air.burst_length(
        target_k, target_modcod) + STUDY_AFTER + OCCUPANCY_TAIL + STUDY_GAP
    stream = StudyStream(4096 + trials * trial_length + 2 * SPAN, rng, noise_rms)

    committed = []
    truth = []
    cursor = 4096
    for trial in range(trials):
        modcod, k = STUDY_FRONTS[trial % len(STUDY_FRONTS)]
        if scenario == "weak":
            offset = int(rng.integers(0, aperture))
            freq = 0.03 * (1 if rng.integers(0, 2) else -1)
            length = stream.burst(cursor + offset, target_modcod, target_k, target_esn0, freq)
            entry = study_entry(trial, cursor, aperture, target_modcod, target_k)
            committed.append(entry)
            truth.append(cursor + offset)
            cursor += aperture + length + OCCUPANCY_TAIL + STUDY_GAP
            continue

        offset = int(rng.integers(0, APERTURE))
        front_uw = cursor + offset
        freq = 0.01 * rng.uniform(-1, 1)
        front_length = stream.burst(front_uw, modcod, k, front_esn0, freq, blank_uw=scenario == "lost")
        front = study_entry(trial, cursor, APERTURE, modcod, k)
        front.armed = scenario == "lost"
        committed.append(front)
        if scenario == "lost":
            truth.append(None)
            cursor += APERTURE + front_length + OCCUPANCY_TAIL + STUDY_GAP
            continue

        uw = front_uw + front_length + STUDY_GUARD
        opening = int(rng.integers(lead[0], lead[1] + 1))
        entry = study_entry(trial, uw - opening, opening + STUDY_AFTER, target_modcod, target_k)
        committed.append(entry)
        if scenario == "next":
            stream.burst(uw, target_modcod, target_k, target_esn0, 0.01 * rng.uniform(-1, 1))
            truth.append(uw)
        else:
            truth.append(None)
        cursor = uw + STUDY_AFTER + entry.burst_len + OCCUPANCY_TAIL + STUDY_GAP

    total = cursor + SPAN + TAPS
    return stream.i[:total], stream.q[:total], committed, truth


def payload_trials(scenario, trials, seed=1, front_esn0=10.0, target_esn0=10.0, lead=(1000, 2000),
                   aperture=APERTURE, config=None, noise_rms=128.0):
    """Outcome of every aperture of one scenario, judged against the transmitted UW start."""
    config = config or unit_config(noise_rms)
    xi, xq, committed, truth = payload_stream(scenario, trials, seed, front_esn0, target_esn0, lead, aperture,
                                              noise_rms)
    searched = [entry for entry in committed if entry.armed]
    stats, trace, results = run_model(xi, xq, np.zeros(len(xi), dtype=np.int64), config, committed)
    if len(results) != len(searched):
        raise RuntimeError(f"{len(searched)} entries but {len(results)} results")

    outcomes = []
    for entry, result, uw in zip(searched, results, truth):
        peak_ratio = energy_ratio = signal_ratio = 0.0
        strong = False
        if result.detected:
            t = result.uw_time
            level = int(trace.level[t])
            peak_ratio = result.peak / max(threshold(config.det_k, level), 1)
            energy_ratio = 256 * int(stats.m[t]) / max(config.det_energy * int(stats.eq[t]) ** 2, 1)
            excess = min(65535, max(0, int(stats.energy[t]) - ENERGY_TERMS * level) >> 13)
            strong = int(stats.energy[t]) >= STRONG_WINDOW * level
            signal_ratio = 256 * result.peak / max(excess * excess, 1)
        if uw is not None and result.detected and abs(result.uw_time - uw) <= STUDY_TOLERANCE:
            outcome = "hit"
        elif result.detected:
            outcome = "false"
        else:
            outcome = "miss" if uw is not None else "quiet"
        outcomes.append({"outcome": outcome, "start": entry.start, "length": entry.length, "uw": uw,
                         "declared": result.uw_time if result.detected else None, "peak_ratio": peak_ratio,
                         "energy_ratio": energy_ratio, "signal_ratio": signal_ratio, "strong": strong,
                         "reason": result.reason})
    return outcomes


# name, scenario, front Es/N0, target Es/N0, aperture of a lone burst
PAYLOAD_CASES = (
    ("10 dB payload, 10 dB UW", "next", 10.0, 10.0, APERTURE),
    ("16 dB payload, 16 dB UW", "next", 16.0, 16.0, APERTURE),
    ("16 dB payload, -1 dB UW", "next", 16.0, -1.0, APERTURE),
    ("6 dB payload, no UW", "payload", 6.0, 0.0, APERTURE),
    ("10 dB payload, no UW", "payload", 10.0, 0.0, APERTURE),
    ("16 dB payload, no UW", "payload", 16.0, 0.0, APERTURE),
    ("6 dB burst, UW lost", "lost", 6.0, 0.0, APERTURE),
    ("10 dB burst, UW lost", "lost", 10.0, 0.0, APERTURE),
    ("16 dB burst, UW lost", "lost", 16.0, 0.0, APERTURE),
    ("-1 dB UW alone, 128 candidates", "weak", 0.0, -1.0, APERTURE),
    ("-1 dB UW alone, 2,000 candidates", "weak", 0.0, -1.0, 2000),
)


def payload_summary(outcomes):
    counts = {name: sum(o["outcome"] == name for o in outcomes) for name in ("hit", "miss", "false", "quiet")}
    apertures = len(outcomes)
    _, high = poisson_bounds(counts["false"])
    with_uw = sum(o["uw"] is not None for o in outcomes)
    summary = {
        "apertures": apertures,
        "false_declarations": counts["false"],
        "false_rate": counts["false"] / apertures,
        "false_rate_high_95": high / apertures,
        "missed_uw": counts["miss"] + sum(o["outcome"] == "false" and o["uw"] is not None for o in outcomes),
        "with_uw": with_uw,
    }
    before = [o for o in outcomes if o["outcome"] == "false" and o["uw"] is not None and o["declared"] < o["uw"]]
    summary["false_before_uw"] = len(before)
    ratios = [o["energy_ratio"] for o in outcomes if o["outcome"] == "false"]
    summary["false_energy_ratio_max"] = max(ratios) if ratios else 0.0
    ratios = [o["energy_ratio"] for o in outcomes if o["outcome"] == "hit"]
    summary["hit_energy_ratio_min"] = min(ratios) if ratios else 0.0
    ratios = [o["signal_ratio"] for o in outcomes if o["outcome"] == "hit" and o["strong"]]
    summary["hit_signal_ratio_min"] = min(ratios) if ratios else 0.0
    summary["hit_strong"] = len(ratios)
    return summary


# command line

def write_results(path, results, trace=None, stride=0):
    with open(path, "w") as handle:
        for result in results:
            handle.write(result.line() + "\n")
        if trace is not None and stride:
            for tau in range(0, len(trace.floor), stride):
                handle.write(f"floor {tau} {trace.floor[tau]}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    commands = parser.add_subparsers(dest="command", required=True)
    run = commands.add_parser("run", help="descriptors for a stimulus folder")
    run.add_argument("--stim", required=True)
    run.add_argument("--out", required=True)
    run.add_argument("--floor-stride", type=int, default=0)
    tail = commands.add_parser("threshold", help="threshold factor from a noise-only run")
    tail.add_argument("--apertures", type=int, default=400000)
    tail.add_argument("--seed", type=int, default=1)
    tail.add_argument("--det-k", type=int, default=8064)
    tail.add_argument("--integer", action="store_true", help="bit-exact statistic on 12-bit noise")
    tail.add_argument("--floor-ratio", type=float, default=1.0, help="settled floor over the mean power")
    alarm = commands.add_parser("alarms", help="noise-only false alarms with the running floor")
    alarm.add_argument("--apertures", type=int, default=400000)
    alarm.add_argument("--aperture", type=int, default=APERTURE, help="aperture length in samples, 1 to 2,048")
    alarm.add_argument("--seed", type=int, default=1)
    alarm.add_argument("--det-k", type=int, default=8064)
    alarm.add_argument("--per-alarm", type=int, default=4000, help="apertures per false alarm for det_k_for_rate")
    alarm.add_argument("--floor-gate", type=int, default=32)
    alarm.add_argument("--det-energy", type=int, default=12)
    alarm.add_argument("--floor-shift", type=int, default=11)
    alarm.add_argument("--float", action="store_true", help="float statistic and floor")
    alarm.add_argument("--noise-rms", type=float, default=128.0, help="noise per component at the detector input")
    study = commands.add_parser("payload", help="strong payload ahead of a UW, counted against the truth")
    study.add_argument("--trials", type=int, default=300)
    study.add_argument("--seed", type=int, default=1)
    study.add_argument("--det-energy", type=int, default=12)
    args = parser.parse_args()

    if args.command == "payload":
        print(f"{'case':34} {'apertures':>9} {'false':>6} {'rate':>7} {'high95':>7} {'missed':>7} "
              f"{'early':>6} {'false e':>8} {'hit e':>7} {'hit 256S/Es2':>12}")
        config = unit_config()
        config.det_energy = args.det_energy
        for name, scenario, front, target, aperture in PAYLOAD_CASES:
            outcomes = payload_trials(scenario, args.trials, seed=args.seed, front_esn0=front,
                                      target_esn0=target, aperture=aperture, config=config)
            row = payload_summary(outcomes)
            missed = f"{row['missed_uw']}/{row['with_uw']}" if row["with_uw"] else "-"
            print(f"{name:34} {row['apertures']:9} {row['false_declarations']:6} {row['false_rate']:7.3f} "
                  f"{row['false_rate_high_95']:7.3f} {missed:>7} {row['false_before_uw']:6} "
                  f"{row['false_energy_ratio_max']:8.2f} {row['hit_energy_ratio_min']:7.2f} "
                  f"{row['hit_signal_ratio_min']:12.1f}")
    elif args.command == "alarms":
        taps = rrc_taps()
        floor_init = int(round(2 * args.noise_rms ** 2 * float(np.sum(taps * taps)) / 2 ** 18))
        config = Config(floor_init, args.det_k, args.floor_shift, args.floor_gate, args.det_energy)
        if not 1 <= args.aperture <= 2048:
            parser.error("--aperture must be 1 to 2,048")
        report = alarm_report(args.apertures, config, seed=args.seed, integer=not args.float,
                              apertures_per_alarm=args.per_alarm, aperture=args.aperture,
                              noise_rms=args.noise_rms)
        for key, value in report.items():
            print(f"{key:24} {value:.6g}" if isinstance(value, float) else f"{key:24} {value}")
    elif args.command == "run":
        xi, xq, last, config, entries, _ = read_stimulus(args.stim)
        _, trace, results = run_model(xi, xq, last, config, entries)
        write_results(args.out, results, trace, args.floor_stride)
        detected = sum(r.detected for r in results)
        print(f"{len(results)} entries, {detected} detected, {int(trace.update.sum())} floor updates, "
              f"{len(trace.escapes)} escapes")
    else:
        report = threshold_report(args.apertures, args.seed, args.det_k, integer=args.integer,
                                  floor_ratio=args.floor_ratio)
        for key, value in report.items():
            print(f"{key:36} {value:.6g}" if isinstance(value, float) else f"{key:36} {value}")


if __name__ == "__main__":
    main()
