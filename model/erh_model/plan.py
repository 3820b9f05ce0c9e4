"""Plan ring outcomes predicted from a scenario of entries, bursts and captures."""

from dataclasses import dataclass, field

import numpy as np

from . import air

DECODED = 0
CRC_FAILED = 1
NOT_DETECTED = 2
TRUNCATED = 3
DROPPED = 4
REJECTED = 5

REASON_NONE = 0
REASON_MODCOD = 1
REASON_SIZE_UNLISTED = 2
REASON_SIZE_ABOVE_MAX = 3
REASON_APLEN_ZERO = 4
REASON_APLEN_LONG = 5
REASON_ORDER = 6
REASON_LATE = 7

MODCOD_COUNT = 12
APERTURE_MAX = 2048
TIME_MASK = (1 << 32) - 1
MARGIN_ENTRIES = 16
ITER_CAP_RESET = 8
MARGIN_RESET = 8


def later(a, b):
    """True when sample time a is later than b, modulo 2^32."""
    difference = (a - b) & TIME_MASK
    return 1 <= difference < (1 << 31)


def clamp_cap(value):
    """Stored form of an ITER_CAP or MARGIN_TABLE cap."""
    return min(max(value & 255, 1), 16)


def iteration_cap(esn0, threshold, cap, margins):
    """Full iterations N of a block from its Es/N0 estimate, both in 1/256 dB."""
    index = min(max((esn0 - threshold) // 128 + 4, 0), MARGIN_ENTRIES - 1)
    return min(cap, margins[index])


def allowed_iterations(count, outcome, cap, stop):
    """True when a report's half-iteration count fits the stopping rule."""
    if outcome == CRC_FAILED or not stop:
        return count == 2 * cap
    return count == 2 * cap or (count % 2 == 1 and 3 <= count <= 2 * cap - 1)


def signed_time(value):
    value &= TIME_MASK
    return value - (1 << 32) if value >= (1 << 31) else value


@dataclass
class Entry:
    slot: int
    start: int
    aplen: int
    modcod: int
    kbits: int
    terminal: int
    commit_time: int
    free: bool = False


@dataclass
class Burst:
    uw_time: int
    modcod: int
    k: int
    length: int
    esn0_db: float
    freq: float
    payload: np.ndarray
    delay: float = 0.0
    wrong_crc: bool = False
    esn0_known: bool = True
    faded: bool = False


@dataclass
class Prediction:
    entry: Entry
    outcome: int
    reason: int = REASON_NONE
    burst: Burst = None
    iterations: int = 0
    iter_cap: int = ITER_CAP_RESET
    iter_stop: bool = True
    threshold: int = 0
    margins: tuple = (MARGIN_RESET,) * MARGIN_ENTRIES
    decode_or_fail: bool = False

    def cap_for(self, esn0):
        return iteration_cap(esn0, self.threshold, self.iter_cap, self.margins)


@dataclass
class PlanModel:
    """Validation, detection window and capture rules of the plan ring.

    An entry committed more than late_margin samples after its effective start
    is late, one committed at or before it is in time, and anything between is
    left undecided. A bound beyond the last sample of a capture moves back to
    the first sample of the next one. The iteration registers are taken into
    each prediction as they stand when its entry is committed.
    """

    max_k: int = 6144
    iter_cap: int = ITER_CAP_RESET
    iter_stop: bool = True
    thresholds: list = field(default_factory=lambda: [0] * MODCOD_COUNT)
    margins: list = field(default_factory=lambda: [MARGIN_RESET] * MARGIN_ENTRIES)
    late_margin: int = 1024
    sizes: list = field(default_factory=lambda: [k for k, _, _ in air.block_sizes()])
    reference: int = None
    bound: int = None
    capture_end: int = None
    problems: list = field(default_factory=list)

    def reset(self):
        self.iter_cap = ITER_CAP_RESET
        self.iter_stop = True
        self.thresholds = [0] * MODCOD_COUNT
        self.margins = [MARGIN_RESET] * MARGIN_ENTRIES
        self.reference = None
        self.bound = None
        self.capture_end = None

    def end_capture(self, last_time):
        next_first = (last_time + 1) & TIME_MASK
        if self.bound is not None and later(self.bound, next_first):
            self.bound = next_first

    def raise_bound(self, value):
        value &= TIME_MASK
        if self.bound is None or later(value, self.bound):
            self.bound = value

    def check(self, entry):
        if entry.modcod >= MODCOD_COUNT:
            return REASON_MODCOD
        if entry.kbits not in self.sizes:
            return REASON_SIZE_UNLISTED
        if entry.kbits > self.max_k:
            return REASON_SIZE_ABOVE_MAX
        if entry.aplen == 0:
            return REASON_APLEN_ZERO
        if entry.aplen > APERTURE_MAX:
            return REASON_APLEN_LONG
        if self.reference is not None and not later(entry.start, self.reference):
            return REASON_ORDER
        return REASON_NONE

    def predict(self, entry, bursts):
        reason = self.check(entry)
        if reason != REASON_NONE:
            return Prediction(entry, REJECTED, reason)

        self.reference = entry.start & TIME_MASK
        effective = entry.start & TIME_MASK
        if self.bound is not None and later(self.bound, effective):
            effective = self.bound
        age = signed_time(entry.commit_time - effective)
        if age > self.late_margin:
            return Prediction(entry, REJECTED, REASON_LATE)
        if age > 0:
            self.problems.append(f"slot {entry.slot}: neither clearly late nor in time")

        aperture_end = (entry.start + entry.aplen) & TIME_MASK
        found = None
        for burst in bursts:
            uw = burst.uw_time & TIME_MASK
            if later(entry.start, uw) or not later(aperture_end, uw):
                continue
            if self.bound is not None and later(self.bound, uw):
                continue
            found = burst
            break

        if found is None:
            self.raise_bound(aperture_end)
            return Prediction(entry, NOT_DETECTED)

        self.raise_bound(found.uw_time + found.length)
        if found.modcod != entry.modcod or found.k != entry.kbits:
            self.problems.append(f"slot {entry.slot}: burst format differs from its entry")
        tail_end = found.uw_time + found.length + air.FILTER_TAIL - 1
        if self.capture_end is not None and self.capture_end < tail_end:
            return Prediction(entry, TRUNCATED, burst=found)
        outcome = CRC_FAILED if found.wrong_crc else DECODED
        return Prediction(entry, outcome, burst=found, iter_cap=self.iter_cap,
                          iter_stop=self.iter_stop, threshold=self.thresholds[entry.modcod],
                          margins=tuple(self.margins))
