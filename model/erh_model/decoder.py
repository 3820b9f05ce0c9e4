"""Turbo decoder: the bit-exact fixed-point schedule and a floating-point log-MAP twin."""

from dataclasses import dataclass, field

import numpy as np

from . import air

WINDOW = 32
MAXSTAR_TABLE = np.array([5, 3, 2, 1, 1, 0, 0, 0], dtype=np.int64)
KNOWN_STATE_OTHERS = -512

# iteration cap registers
CAP_MAX = 16
MARGIN_ENTRIES = 16
MARGIN_ZERO_INDEX = 4
MARGIN_STEP_SHIFT = 7
CAP_WRITE_MASK = 0xFF
MODCOD_COUNT = 12


def build_trellis():
    next_state = np.zeros((8, 2), dtype=np.int64)
    parity = np.zeros((8, 2), dtype=np.int64)
    for s in range(8):
        r1, r2, r3 = (s >> 2) & 1, (s >> 1) & 1, s & 1
        for u in range(2):
            a = u ^ r2 ^ r3
            next_state[s, u] = 4 * a + 2 * r1 + r2
            parity[s, u] = a ^ r1 ^ r3
    previous = np.zeros((8, 2), dtype=np.int64)
    previous_input = np.zeros((8, 2), dtype=np.int64)
    fill = np.zeros(8, dtype=np.int64)
    for s in range(8):
        for u in range(2):
            target = next_state[s, u]
            previous[target, fill[target]] = s
            previous_input[target, fill[target]] = u
            fill[target] += 1
    return next_state, parity, previous, previous_input


NEXT, PARITY, PREVIOUS, PREVIOUS_INPUT = build_trellis()
INPUT = np.array([0, 1])


# iteration cap of a block

def stored_cap(value):
    """A cap as ITER_CAP and MARGIN_TABLE store it from bits 7:0 of the written data."""
    return min(max(int(value) & CAP_WRITE_MASK, 1), CAP_MAX)


def signed16(value):
    value = int(value) & 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def margin_index(esn0, threshold):
    """Entry of the margin table for two signed 16-bit values in 1/256 dB."""
    margin = signed16(esn0) - signed16(threshold)
    return min(max((margin >> MARGIN_STEP_SHIFT) + MARGIN_ZERO_INDEX, 0), MARGIN_ENTRIES - 1)


def block_cap(cap, esn0, modcod, thresholds, table):
    """Full iterations N of a block from ITER_CAP, its Es/N0 estimate and MODCOD."""
    entry = table[margin_index(esn0, thresholds[modcod])]
    return min(stored_cap(cap), stored_cap(entry))


def crc_passes(hard):
    return not np.any(air.crc24(hard))


class FixedArithmetic:
    """Eighth-nat integer metrics, channel LLRs in half nats."""

    def __init__(self, llr_width, ext_scale):
        self.llr_width = llr_width
        self.ext_scale = ext_scale
        self.ext_limit = 2 ** (llr_width + 1) - 1
        self.dtype = np.int64

    def maxstar(self, a, b):
        return np.maximum(a, b) + MAXSTAR_TABLE[np.minimum(np.abs(a - b) >> 2, 7)]

    def known_state(self):
        return np.array([0] + [KNOWN_STATE_OTHERS] * 7, dtype=np.int64)

    def channel(self, y):
        return 4 * y

    def extrinsic(self, llr, ys, la):
        e = llr - 4 * ys - la
        x = (self.ext_scale * e + 8) >> 4
        return np.clip(x, -self.ext_limit, self.ext_limit)


class FloatArithmetic:
    """Nat metrics with the exact max-star."""

    dtype = np.float64

    def maxstar(self, a, b):
        return np.logaddexp(a, b)

    def known_state(self):
        return np.array([0.0] + [-1e6] * 7)

    def channel(self, y):
        return y

    def extrinsic(self, llr, ys, la):
        return llr - ys - la


def branch_metrics(arith, ys, yp, la):
    """g[..., s, u] for every position."""
    sys_term = arith.channel(ys) + la
    par_term = arith.channel(yp)
    zero = np.zeros((), dtype=arith.dtype)
    g = np.where(INPUT == 0, sys_term[..., None, None], zero)
    return g + np.where(PARITY == 0, par_term[..., None, None], zero)


def backward_step(arith, beta_next, g):
    t = beta_next[..., NEXT] + g
    return arith.maxstar(t[..., 0], t[..., 1])


def tail_metrics(arith, tail, encoder):
    """beta at position K of one encoder, from its known end state through three tail steps."""
    ys = np.asarray(tail[6 * encoder:6 * encoder + 6:2])
    yp = np.asarray(tail[6 * encoder + 1:6 * encoder + 6:2])
    g = branch_metrics(arith, ys, yp, np.zeros(3, dtype=arith.dtype))
    beta = arith.known_state()
    for step in (2, 1, 0):
        beta = backward_step(arith, beta, g[step])
    return beta


def maxstar_tree(arith, t):
    """The fixed pairing ((t0 t1)(t2 t3))((t4 t5)(t6 t7)) over the state axis."""
    pairs = arith.maxstar(t[..., 0::2], t[..., 1::2])
    quads = arith.maxstar(pairs[..., 0::2], pairs[..., 1::2])
    return arith.maxstar(quads[..., 0], quads[..., 1])


def lanes_pass(arith, ys, yp, la, alpha_init, beta_end):
    """One half-iteration of every lane, inputs shaped (E, L).

    Returns the a-posteriori LLRs, the raw alpha at each lane end and the raw
    beta at each lane start.
    """
    lanes, length = ys.shape
    g = branch_metrics(arith, ys, yp, la)

    alpha = np.empty((lanes, length + 1, 8), dtype=arith.dtype)
    alpha[:, 0] = alpha_init
    for k in range(length):
        t = alpha[:, k, PREVIOUS] + g[:, k, PREVIOUS, PREVIOUS_INPUT]
        alpha[:, k + 1] = arith.maxstar(t[..., 0], t[..., 1])

    # every window runs its warm-up and backward pass side by side
    windows = -(-length // WINDOW)
    padded = np.zeros((lanes, (windows + 1) * WINDOW, 8, 2), dtype=arith.dtype)
    padded[:, :length] = g
    base = np.arange(windows) * WINDOW

    warm = np.zeros((lanes, windows, 8), dtype=arith.dtype)
    warm[:, -1] = beta_end
    if windows > 1:
        warm_start = np.zeros((lanes, windows - 1, 8), dtype=arith.dtype)
        ends = np.minimum(base[:-1] + 2 * WINDOW, length)
        warm_start[:, ends == length] = beta_end[:, None, :]
        for j in range(WINDOW - 1, -1, -1):
            positions = base[:-1] + WINDOW + j
            stepped = backward_step(arith, warm_start, padded[:, positions])
            valid = (positions < length)[None, :, None]
            warm_start = np.where(valid, stepped, warm_start)
        warm[:, :-1] = warm_start

    beta_next = np.zeros((lanes, windows * WINDOW, 8), dtype=arith.dtype)
    current = warm
    for j in range(WINDOW - 1, -1, -1):
        positions = base + j
        valid = (positions < length)[None, :, None]
        beta_next[:, positions] = current
        stepped = backward_step(arith, current, padded[:, positions])
        current = np.where(valid, stepped, current)
    beta_start = current[:, 0]
    beta_next = beta_next[:, :length]

    t = alpha[:, :length, :, None] + g + beta_next[:, :, NEXT]
    llr = maxstar_tree(arith, t[..., 0]) - maxstar_tree(arith, t[..., 1])
    return llr, alpha[:, length], beta_start


def normalized(metrics):
    return metrics - metrics[..., :1]


@dataclass
class HalfIteration:
    extrinsic: np.ndarray
    hard: np.ndarray
    alpha_end: np.ndarray
    beta_start: np.ndarray
    lane_inputs: dict = field(default_factory=dict)


@dataclass
class DecodeResult:
    hard: np.ndarray
    iterations: int
    halves: list
    checks: list = field(default_factory=list)


def decode(arith, sys_llr, par1_llr, par2_llr, tail_llr, f1, f2, engines, iter_cap, keep_lanes=False,
           stop=False):
    """Run up to 2 * iter_cap half-iterations; channel LLRs in the arithmetic's own unit.

    With stop set, the block ends after the first natural-order half-iteration
    n >= 2 whose hard decisions pass the CRC and equal those of half-iteration
    n - 1. Every check is recorded as (n, crc passed, decisions unchanged).
    """
    k = len(sys_llr)
    length = k // engines
    pi = air.qpp(k, f1, f2)
    natural = np.arange(k)
    extrinsic = np.zeros(k, dtype=arith.dtype)
    hard = np.zeros(k, dtype=np.int8)
    sys_llr = np.asarray(sys_llr, dtype=arith.dtype)
    equal = np.zeros((engines, 8), dtype=arith.dtype)
    edges = {0: None, 1: None}
    tails = [tail_metrics(arith, np.asarray(tail_llr, dtype=arith.dtype), e) for e in (0, 1)]
    halves = []
    checks = []

    for half in range(2 * iter_cap):
        kind = half % 2
        order = pi if kind else natural
        parity = np.asarray(par2_llr if kind else par1_llr, dtype=arith.dtype)
        ys = sys_llr[order].reshape(engines, length)
        yp = parity.reshape(engines, length)
        la = extrinsic[order].reshape(engines, length)

        alpha_init = equal.copy()
        beta_end = equal.copy()
        if edges[kind] is not None:
            alpha_end, beta_start = edges[kind]
            alpha_init[1:] = normalized(alpha_end[:-1])
            beta_end[:-1] = normalized(beta_start[1:])
        alpha_init[0] = arith.known_state()
        beta_end[-1] = tails[kind]

        llr, alpha_end, beta_start = lanes_pass(arith, ys, yp, la, alpha_init, beta_end)
        edges[kind] = (alpha_end, beta_start)
        lane_extrinsic = arith.extrinsic(llr, ys, la)
        extrinsic[order] = lane_extrinsic.ravel()
        hard[order] = (llr < 0).ravel()

        record = HalfIteration(extrinsic.copy(), hard.copy(), alpha_end, beta_start)
        if keep_lanes:
            record.lane_inputs = {"ys": ys, "yp": yp, "la": la, "alpha_init": alpha_init,
                                  "beta_end": beta_end, "llr": llr,
                                  "extrinsic": lane_extrinsic}
        halves.append(record)

        if stop and kind == 0 and half >= 2:
            crc = crc_passes(hard)
            unchanged = np.array_equal(hard, halves[half - 1].hard)
            checks.append((half, crc, unchanged))
            if crc and unchanged:
                return DecodeResult(hard.copy(), half + 1, halves, checks)

    return DecodeResult(hard.copy(), 2 * iter_cap, halves, checks)


def decode_fixed(sys_q, par1_q, par2_q, tail_q, f1, f2, engines, llr_width, ext_scale, iter_cap,
                 keep_lanes=False, stop=False):
    arith = FixedArithmetic(llr_width, ext_scale)
    return decode(arith, sys_q, par1_q, par2_q, tail_q, f1, f2, engines, iter_cap, keep_lanes, stop)


def decode_float(sys_llr, par1_llr, par2_llr, tail_llr, f1, f2, engines, iter_cap, stop=False):
    return decode(FloatArithmetic(), sys_llr, par1_llr, par2_llr, tail_llr, f1, f2, engines, iter_cap,
                  stop=stop)
