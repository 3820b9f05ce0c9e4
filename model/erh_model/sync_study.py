"""Float study of carrier phase recovery for QPSK 1/3 bursts at low Es/N0.

Bursts come from the model transmitter. The receiver side is floating point:
matched filter, the detector's 12-bit arg D removed by an NCO, symbols taken at
the true timing by cubic interpolation, so that only the phase estimators
differ between schemes. Every scheme is scored against the true carrier phase.

    python3 -m model.erh_model.sync_study --bursts 1000 --esn0 -1

With --choice it counts whole-turn slips of the frequency choice over a hold of
pilot blocks instead, on symbols from the fixed-point front end of the model and
the fixed-point terms and scores of the synchronizer specification:

    python3 -m model.erh_model.sync_study --choice --modcods 0 --bursts 3000 --seed 11
"""

import argparse
import math
from dataclasses import dataclass

import numpy as np

from . import air, tx

UW_CENTRE = 31.5
PERIOD = air.PILOT_PERIOD + air.PILOT_SYMBOLS
FIRST_SPAN = air.UW_SYMBOLS + air.PILOT_PERIOD + air.PILOT_SYMBOLS / 2 - UW_CENTRE
BLOCK = 32
TWO_PI = 2 * math.pi


def wrap(x):
    return (x + math.pi) % TWO_PI - math.pi


def cubic(x, t):
    """Cubic Lagrange interpolation of x at fractional positions t."""
    m = np.floor(t).astype(int)
    mu = t - m
    xm1, x0, x1, x2 = x[m - 1], x[m], x[m + 1], x[m + 2]
    c1 = -xm1 / 3 - x0 / 2 + x1 - x2 / 6
    c2 = (xm1 + x1) / 2 - x0
    c3 = (-xm1 + 3 * x0 - 3 * x1 + x2) / 6
    return x0 + mu * (c1 + mu * (c2 + mu * c3))


def arg_d(mf, t0):
    uw = air.known_symbols(air.UW_BITS, air.UW_SYMBOLS) * math.sqrt(2)
    taken = mf[t0 + 2 * np.arange(air.UW_SYMBOLS)] * np.conj(uw)
    segments = taken.reshape(16, 4).sum(axis=1)
    d = np.sum(segments[1:] * np.conj(segments[:-1]))
    return int(round(np.angle(d) / TWO_PI * 4096)) % 4096


class Bursts:
    """Received symbols, their known values and the true carrier phase."""

    def __init__(self, count, esn0_db, k, seed):
        rng = np.random.default_rng(seed)
        taps = air.rrc_taps()
        centre = (air.RRC_TAPS - 1) // 2
        rows, truth, phases, kinds = [], [], [], None
        for index in range(count):
            freq = float(rng.uniform(-0.03, 0.03))
            timing = float(rng.uniform(0.0, 1.0))
            phase = float(rng.uniform(-math.pi, math.pi))
            i, q, info = tx.make_burst(0, k, esn0_db, seed * 100000 + index, freq, timing, phase)
            x = (i + 1j * q) / 512.0
            mf = np.convolve(x, taps)[centre:centre + len(x)]
            start = info["uw_start_sample"]
            t0 = int(math.floor(start))
            code = arg_d(mf, t0)
            step = (code - 4096 * (code >= 2048)) / 4096 / 8
            n = np.arange(len(mf))
            mf = mf * np.exp(-1j * TWO_PI * step * (n - t0))
            count_symbols = info["burst_length"] // 2
            instants = start + 2 * np.arange(count_symbols)
            rows.append(cubic(mf, instants))
            phases.append(wrap(TWO_PI * freq * instants / 2 + phase - TWO_PI * step * (instants - t0)))
            coded = np.array([int(c) for c in info["coded_bits"]], dtype=np.int8)
            payload = air.map_bits(coded, 2)
            kinds = self._kinds(len(payload))
            truth.append(air.frame(payload))
        self.y = np.array(rows)
        self.s = np.array(truth)
        self.phase = np.array(phases)
        self.unwrapped = np.unwrap(self.phase, axis=1)
        self.kind = kinds
        self.n0 = 10 ** (-esn0_db / 10)

    @staticmethod
    def _kinds(payload_count):
        kind = [0] * air.UW_SYMBOLS
        for start in range(0, payload_count, air.PILOT_PERIOD):
            run = min(air.PILOT_PERIOD, payload_count - start)
            kind += [2] * run
            if run == air.PILOT_PERIOD:
                kind += [1] * air.PILOT_SYMBOLS
        return np.array(kind)


def qpsk_ll(z, n0):
    a = math.sqrt(2) / n0
    return (np.logaddexp(a * z.real, -a * z.real) + np.logaddexp(a * z.imag, -a * z.imag))


def metric(z, kind, n0):
    """Per-symbol turn metric of derotated payload symbols."""
    if kind == "ll":
        return qpsk_ll(z, n0)
    angle = np.angle(z) - math.pi / 4
    if kind == "cos4":
        return np.cos(4 * angle)
    if kind == "table":
        # 16-entry table over the quarter turn, 3-bit values, as built
        cell = np.floor((np.angle(z) % (math.pi / 2)) / (math.pi / 2) * 16).astype(int)
        return TURN_TABLE[cell]
    raise ValueError(kind)


# cos(4 delta) sampled at the cell centres of a quarter turn, rounded to 3 bits signed
TURN_TABLE = np.round(3.5 * np.cos(4 * ((np.arange(16) + 0.5) / 16 * math.pi / 2 - math.pi / 4)) - 0.5).astype(int)


def uw_estimate(b, kind="halves"):
    """Phase at the UW centre and frequency step per symbol."""
    g = b.y[:, :air.UW_SYMBOLS] * np.conj(b.s[:, :air.UW_SYMBOLS])
    mid = np.angle(g.sum(axis=1))
    if kind == "halves":
        step = np.angle(g[:, 32:].sum(axis=1) * np.conj(g[:, :32].sum(axis=1))) / 32
        return mid, step
    # eight 8-symbol segment angles, unwrapped along the uw, then a line fit
    angles = np.unwrap(np.angle(g.reshape(len(g), 8, 8).sum(axis=2)), axis=1)
    weights = 2 * np.arange(8) - 7
    step = (angles * weights).sum(axis=1) / 672
    return mid, step


def run(b, scheme):
    """Estimated carrier phase of every symbol for one scheme, vectorized over bursts."""
    count, length = b.y.shape
    mid, step = uw_estimate(b, scheme.get("uw", "halves"))
    estimate = np.zeros((count, length))
    estimate[:, :air.UW_SYMBOLS] = mid[:, None] + step[:, None] * (np.arange(air.UW_SYMBOLS) - UW_CENTRE)

    kp = 2.0 ** -scheme.get("kp", 6)
    ki = 2.0 ** -scheme.get("ki", 12)
    gear = scheme.get("gear", True)
    freeze = scheme.get("freeze", False)
    turn = scheme.get("turn", "wrap")
    geometry = scheme.get("geometry", False)
    pilot_freq = scheme.get("pilot_freq", False)
    delay = 3
    phi = mid + step * (air.UW_SYMBOLS - UW_CENTRE)
    nu = step.copy()
    errors = [np.zeros(count)] * delay
    error_count = 0
    held = []
    pilot_index = 0
    pilot_sum = np.zeros(count, complex)
    pilots = air.known_symbols(air.PILOT_BITS, air.PILOT_SYMBOLS)
    loop_phase = np.zeros((count, length))
    resolved = not freeze
    wrong_turn = np.zeros(count, bool)
    first_done = False
    for k in range(air.UW_SYMBOLS, length):
        loop_phase[:, k] = phi
        z = b.y[:, k] * np.exp(-1j * phi)
        if b.kind[k] == 1:
            e = wrap(np.angle(z * np.conj(pilots[pilot_index])))
            pilot_sum += z * np.conj(pilots[pilot_index])
            pilot_index += 1
        else:
            e = wrap(4 * np.angle(z) - math.pi) / 4
            held.append(k)
        errors.append(e)
        applied = errors.pop(0)
        if not resolved:
            applied = np.zeros(count)
        shift = kp * (4 if gear and error_count < 64 else 1)
        if resolved:
            error_count += 1
        phi = phi + nu + shift * applied
        nu = nu + ki * applied

        if pilot_index == air.PILOT_SYMBOLS:
            r = np.angle(pilot_sum)
            span = FIRST_SPAN if (geometry and not first_done) else PERIOD
            start = span - (air.PILOT_PERIOD + air.PILOT_SYMBOLS / 2 - 0.5)
            if not first_done:
                candidates = r[:, None] + TWO_PI * np.arange(-1, 2)[None, :]
                choice = choose_turn(b, held, loop_phase, candidates, span, start, scheme)
                r_full = np.take_along_axis(candidates, choice[:, None], 1)[:, 0]
                target = unwrap_truth(b, loop_phase, mid, step, k)
                wrong_turn = np.round((target - r_full) / TWO_PI) != 0
            else:
                r_full = r
            slope = r_full / span
            for offset, index in enumerate(held):
                estimate[:, index] = loop_phase[:, index] + slope * (start + offset)
            for n in range(air.PILOT_SYMBOLS):
                index = k - air.PILOT_SYMBOLS + 1 + n
                estimate[:, index] = loop_phase[:, index] + r_full - slope * (3.5 - n)
            phi = phi + r_full + slope * 4.5
            if pilot_freq:
                nu = nu + slope
            resolved = True
            first_done = True
            held = []
            pilot_index = 0
            pilot_sum = np.zeros(count, complex)
    for index in held:
        estimate[:, index] = loop_phase[:, index]
    return estimate, wrong_turn


def unwrap_truth(b, loop_phase, mid, step, k):
    """True carrier phase at the pilot centre relative to the loop, not wrapped."""
    centre = k - 3.5
    lo = int(math.floor(centre))
    last = air.UW_SYMBOLS - 1
    line = mid + step * (last - UW_CENTRE)
    offset = wrap(b.unwrapped[:, last] - line)
    true_at = 0.5 * (b.unwrapped[:, lo] + b.unwrapped[:, lo + 1])
    loop_at = 0.5 * (loop_phase[:, lo] + loop_phase[:, lo + 1])
    return offset + (true_at - b.unwrapped[:, last]) - (loop_at - line)


def choose_turn(b, held, loop_phase, candidates, span, start, scheme):
    kind = scheme["turn"]
    if kind == "wrap":
        return np.full(len(candidates), 1)
    if kind == "genie":
        k = held[-1] + air.PILOT_SYMBOLS
        mid, step = uw_estimate(b, scheme.get("uw", "halves"))
        target = unwrap_truth(b, loop_phase, mid, step, k)
        return np.argmin(np.abs(candidates - target[:, None]), axis=1)
    y = b.y[:, held]
    phase = loop_phase[:, held]
    u = start + np.arange(len(held))
    scores = np.empty(candidates.shape)
    grid = scheme.get("grid")
    for c in range(candidates.shape[1]):
        end = candidates[:, c]
        if grid:
            end = np.round(end / TWO_PI * grid) * TWO_PI / grid
        z = y * np.exp(-1j * (phase + end[:, None] / span * u[None, :]))
        scores[:, c] = metric(z, scheme.get("metric", "ll"), b.n0).sum(axis=1)
        scores[:, c] -= scheme.get("weight", 0.0) * end ** 2
    return np.argmax(scores, axis=1)


def score(b, estimate, wrong_turn):
    error = wrap(estimate - b.phase)
    payload = b.kind == 2
    blocks = []
    columns = np.flatnonzero(payload)
    for start in range(0, len(columns) - BLOCK + 1, BLOCK):
        block = columns[start:start + BLOCK]
        blocks.append(np.angle(np.exp(1j * error[:, block]).mean(axis=1)))
    blocks = np.abs(np.array(blocks))
    slipped = blocks.max(axis=0) > math.pi / 4
    over_limit = blocks.max(axis=0) > 1.1
    good = ~slipped
    rms = math.sqrt(np.mean(error[:, payload] ** 2))
    rms_good = math.sqrt(np.mean(error[good][:, payload] ** 2)) if good.any() else float("nan")
    z = b.y * np.exp(-1j * estimate)
    mer = 10 * math.log10(np.mean(np.abs(b.s[:, payload]) ** 2) / np.mean(np.abs(z[:, payload] - b.s[:, payload]) ** 2))
    return dict(slipped=int(slipped.sum()), over_limit=int(over_limit.sum()), wrong_turn=int(wrong_turn.sum()), rms=rms, rms_good=rms_good, mer=mer)


BUILT = dict(uw="halves", turn="wrap", freeze=False, kp=6, ki=12, gear=True)
PROPOSED = dict(uw="segments", turn="wrap", freeze=True, geometry=True, kp=40, ki=40, gear=False, pilot_freq=True)

SCHEMES = {
    "two UW halves, loop from the UW (6/12)": BUILT,
    "UW segments, loop from the UW (6/12)": dict(BUILT, uw="segments"),
    "UW segments, pilots only": PROPOSED,
    "UW segments, loop after pilot 1 (8/16)": dict(PROPOSED, kp=8, ki=16),
    "UW segments, loop after pilot 1 (6/12)": dict(PROPOSED, kp=6, ki=12),
    "pilots only, turn by likelihood": dict(PROPOSED, turn="search", metric="ll", weight=0.2),
    "pilots only, true turn": dict(PROPOSED, turn="genie"),
}



# frequency choice from the UW, the first pilot blocks and the QPSK payload

ALIAS = TWO_PI / PERIOD
CORDIC_GAIN = 1.6468
GROUP = 8
LOOP_TURN = 1 << 24
COARSE_STEP = 1986
COARSE_HALF = 34
ALIAS_STEP = 63552
FINE_STEP = 993
FINE_HALF = 4

# Es/N0 in dB at or below the FER 1e-2 point of each MODCOD
OPERATING = {0: -1.0, 1: 1.0, 2: 3.0, 3: 4.0, 4: 4.6, 5: 4.3, 6: 6.6, 7: 7.9, 8: 8.9, 9: 9.0, 10: 10.2,
             11: 11.0}


def held_timing(sample, t0, offset, count):
    """Symbol instants at the pre-pass timing, the interpolator of the unit without its loop."""
    from . import sync

    m = t0 + (offset >> 12)
    u = offset & 4095
    out = []
    for n in range(count):
        window = [sample(m + 2 * n + d) for d in (-1, 0, 1, 2)]
        out.append((sync.farrow([v[0] for v in window], u), sync.farrow([v[1] for v in window], u)))
    return out


def front_end(job):
    """One burst through the fixed-point front end of the model: stored symbols and the true phase."""
    from . import detect, sync

    modcod, k, esn0_db, seed, drift_limit, timing_register = job
    rng = np.random.default_rng(seed)
    freq = float(rng.uniform(-0.03, 0.03))
    timing = float(rng.uniform(0.0, 1.0))
    phase = float(rng.uniform(-math.pi, math.pi))
    drift = float(rng.uniform(-drift_limit, drift_limit))
    i, q, info = tx.make_burst(modcod, k, esn0_db, seed, freq, timing, phase)
    start = info["uw_start_sample"]
    if drift:
        # the frequency ramps from the UW start, drift in cycles per symbol squared
        t = np.arange(len(i))
        x = (i + 1j * q) * np.exp(1j * TWO_PI * 0.5 * drift * ((t - start) / 2) ** 2)
        i = np.clip(np.floor(x.real + 0.5), -2048, 2047).astype(np.int64)
        q = np.clip(np.floor(x.imag + 0.5), -2048, 2047).astype(np.int64)
    taps = detect.rrc_taps()
    centre = (len(taps) - 1) // 2
    mf_i = np.clip((np.convolve(i, taps)[centre:centre + len(i)] + 256) >> 9, -2047, 2047)
    mf_q = np.clip((np.convolve(q, taps)[centre:centre + len(q)] + 256) >> 9, -2047, 2047)
    t0 = int(math.floor(start))
    code = arg_d(mf_i + 1j * mf_q, t0)
    xi = [int(v) for v in mf_i]
    xq = [int(v) for v in mf_q]
    pre = sync.prepass(xi, xq, t0)
    sample = sync.derotated(xi, xq, t0, code, len(xi) - 1)
    count = info["burst_length"] // 2
    if timing_register is None:
        y = held_timing(sample, t0, pre.offset, count)
    else:
        y = sync.main_pass(sample, t0, pre.offset, pre.lead, count, sync.Config.from_registers(timing_register))
    uw = sync.uw_estimate(y[:air.UW_SYMBOLS], 64)

    # every symbol turned back by the UW line, as the hold stores it
    z = []
    for n, (yr, yi) in enumerate(y):
        line = sync.wrap(uw.mid + (((2 * n - 63) * uw.slope) >> 1), 24)
        z.append(sync.turn_back(yr, yi, (line >> 8) & 0xFFFF, 12))

    instants = start + 2 * np.arange(count)
    step = sync.wrap(code, 12) / 4096 / 8
    truth = (TWO_PI * freq * instants / 2 + phase + TWO_PI * 0.5 * drift * ((instants - start) / 2) ** 2
             - TWO_PI * step * (instants - t0))
    residual = truth - TWO_PI * (uw.mid + uw.slope * (np.arange(count) - UW_CENTRE)) / LOOP_TURN
    # the truth in the UW-line frame takes the turn nearest zero at the UW centre
    residual -= TWO_PI * np.round(0.5 * (residual[31] + residual[32]) / TWO_PI)
    return np.array(z, dtype=np.int64), residual, uw.level


class ChoiceBursts:
    """Stored symbols of many bursts of one MODCOD and size, with the truth in the UW-line frame."""

    def __init__(self, modcod, k, esn0_db, count, seed, drift_limit=0.0, timing_register=None, processes=3):
        import multiprocessing

        jobs = [(modcod, k, esn0_db, seed * 1000003 + n, drift_limit, timing_register) for n in range(count)]
        if processes > 1:
            with multiprocessing.Pool(processes) as pool:
                results = pool.map(front_end, jobs, chunksize=8)
        else:
            results = [front_end(job) for job in jobs]
        z = np.array([r[0] for r in results])
        self.z = z[:, :, 0] + 1j * z[:, :, 1]
        self.truth = np.array([r[1] for r in results])
        self.level = np.array([r[2] for r in results], dtype=float)
        self.modcod, self.k, self.esn0 = modcod, k, esn0_db
        payload = air.payload_symbols(k, modcod)
        self.kind = Bursts._kinds(payload)
        self.pilots = payload // air.PILOT_PERIOD
        self.qpsk = modcod <= 4

    def pilot_columns(self, p):
        first = air.UW_SYMBOLS + air.PILOT_PERIOD + p * PERIOD
        return np.arange(first, first + air.PILOT_SYMBOLS)


@dataclass
class Choice:
    hold: int = 4
    weight: int = 51            # fourth-power weight of the fine stage, 256 to one
    coherent: bool = False      # fourth power projected on four times the known-term phase
    fine_known: bool = False    # alias and fine stages also without fourth powers
    square_shift: int = 7
    fourth_shift: int = 16
    known_shift: int = 6
    power_shift: int = 5
    faded: tuple = ()           # held blocks, counted from 0, that add no term


def known_terms(b, choice):
    """UW segment and pilot correlations with their distances from the UW centre."""
    uw = air.known_symbols(air.UW_BITS, air.UW_SYMBOLS) * math.sqrt(2)
    pilot = air.known_symbols(air.PILOT_BITS, air.PILOT_SYMBOLS) * math.sqrt(2)
    terms, distances = [], []
    for j in range(8):
        columns = np.arange(8 * j, 8 * j + 8)
        terms.append((b.z[:, columns] * np.conj(uw[columns])).sum(axis=1))
        distances.append(8 * j - 28)
    for p in range(min(choice.hold, b.pilots)):
        if p not in choice.faded:
            terms.append((b.z[:, b.pilot_columns(p)] * np.conj(pilot)).sum(axis=1))
            distances.append(28 + (p + 1) * PERIOD)
    return np.array(terms).T, np.array(distances, dtype=np.int64)


def fourth_terms(b, choice):
    """Fourth powers of the payload before each held block, in groups of 8 symbols, as the hold forms them."""
    columns = []
    for p in range(min(choice.hold, b.pilots)):
        first = air.UW_SYMBOLS + p * PERIOD
        columns.append(np.arange(first, first + air.PILOT_PERIOD))
    if not columns:
        return np.zeros((len(b.z), 0), complex), np.zeros(0, dtype=np.int64)
    columns = np.concatenate(columns)
    re = b.z[:, columns].real.astype(np.int64)
    im = b.z[:, columns].imag.astype(np.int64)
    u = np.clip(((re + im) * (re - im)) >> choice.square_shift, -(1 << 15), (1 << 15) - 1)
    v = np.clip((2 * re * im) >> choice.square_shift, -(1 << 15), (1 << 15) - 1)
    x4 = ((u + v) * (u - v)).reshape(len(b.z), -1, GROUP).sum(axis=2)
    y4 = (2 * u * v).reshape(len(b.z), -1, GROUP).sum(axis=2)
    limit = 1 << 15
    groups = (np.clip(x4 >> choice.fourth_shift, -limit, limit - 1)
              + 1j * np.clip(y4 >> choice.fourth_shift, -limit, limit - 1))
    distances = columns.reshape(-1, GROUP)[:, 0] + 4 - 32
    return groups, distances.astype(np.int64)


def turn_angle(steps, distances):
    """Angle in radians of a 2^-24-turn frequency over integer distances, cut to the CORDIC's 16 bits."""
    word = (np.asarray(steps, dtype=np.int64)[..., None] * distances) % LOOP_TURN
    return (word >> 8) * TWO_PI / 65536


def amag(x):
    re, im = np.abs(x.real), np.abs(x.imag)
    return np.maximum(re, im) + np.floor_divide(np.minimum(re, im), 2)


def vector_magnitude(c, shift):
    limit = 1 << 17
    re = np.clip(np.floor_divide(c.real, 1 << shift), -limit, limit - 1)
    im = np.clip(np.floor_divide(c.imag, 1 << shift), -limit, limit - 1)
    return np.floor(CORDIC_GAIN * np.hypot(re, im))


def choose(b, choice):
    """Chosen frequency and the phase at the UW centre, both in rad in the UW-line frame.

    Coarse grid on the known terms, then the alias pair either side of its winner, then a fine grid
    over both that adds one coherent sum of the fourth powers. Each stage keeps its first best.
    """
    count = len(b.z)
    if choice.hold == 0:
        return np.zeros(count), np.zeros(count)
    known, d_known = known_terms(b, choice)
    four, d_four = fourth_terms(b, choice) if b.qpsk else (np.zeros((count, 0)), np.zeros(0, dtype=np.int64))
    use_fourth = four.shape[1] > 0 and choice.weight > 0

    def known_score(steps):
        c = (CORDIC_GAIN * known * np.exp(-1j * turn_angle(steps, d_known))).sum(axis=1)
        return c, vector_magnitude(c, choice.known_shift)

    def first_best(candidates, score_of):
        best = np.full(count, -np.inf)
        chosen = np.zeros(count, dtype=np.int64)
        theta = np.zeros(count)
        for steps in candidates:
            c, score = score_of(steps)
            better = score > best
            best = np.where(better, score, best)
            chosen = np.where(better, steps, chosen)
            theta = np.where(better, np.angle(c), theta)
        return chosen, theta

    order = sorted(range(-COARSE_HALF, COARSE_HALF + 1), key=lambda k: (abs(k), k > 0))
    coarse, theta = first_best([np.full(count, k * COARSE_STEP) for k in order], known_score)
    if not (use_fourth or choice.fine_known):
        return coarse * TWO_PI / LOOP_TURN, theta
    alias, _ = first_best([coarse - ALIAS_STEP, coarse + ALIAS_STEP], known_score)
    alias -= coarse

    n_known = amag(known).sum(axis=1)
    n_four = amag(four).sum(axis=1) if use_fourth else np.ones(count)

    def fine_score(steps):
        c, m_known = known_score(steps)
        m_four = np.zeros(count)
        if use_fourth:
            c4 = (CORDIC_GAIN * four * np.exp(-1j * turn_angle(4 * steps, d_four))).sum(axis=1)
            if choice.coherent:
                projected = np.maximum(np.real(-c4 * np.exp(-4j * np.angle(c))), 0)
                m_four = np.floor(projected / (1 << choice.power_shift))
            else:
                m_four = vector_magnitude(c4, choice.power_shift)
        return c, m_known * n_four + np.floor_divide(choice.weight * m_four, 256) * n_known

    fine = [coarse + h * alias + j * FINE_STEP for h in (0, 1) for j in range(-FINE_HALF, FINE_HALF + 1)]
    chosen, theta = first_best(fine, fine_score)
    return chosen * TWO_PI / LOOP_TURN, theta


def likelihood_bound(b, choice):
    """Wrong choices between the best candidate of each alias cluster, judged by the exact likelihood.

    The known terms pick the best fine candidate of the coarse winner's cluster and of its alias,
    and the two are compared by the QPSK log-likelihood of every held payload symbol plus that of
    the known symbols. No hardware form of the choice can do much better on the same symbols.
    """
    count = len(b.z)
    known, d_known = known_terms(b, choice)
    amplitude = b.level / CORDIC_GAIN / (8 * math.sqrt(2))
    gain = 2 * 10 ** (b.esn0 / 10)

    def known_score(steps):
        a = (known * np.exp(-1j * turn_angle(steps, d_known))).sum(axis=1)
        return a, np.abs(a) / (math.sqrt(2) * amplitude)

    def best_of(candidates):
        best = np.full(count, -np.inf)
        chosen = np.zeros(count, dtype=np.int64)
        for steps in candidates:
            _, score = known_score(steps)
            best, chosen = np.maximum(best, score), np.where(score > best, steps, chosen)
        return chosen, best

    order = sorted(range(-COARSE_HALF, COARSE_HALF + 1), key=lambda k: (abs(k), k > 0))
    coarse, _ = best_of([np.full(count, k * COARSE_STEP) for k in order])
    alias, _ = best_of([coarse - ALIAS_STEP, coarse + ALIAS_STEP])
    finalists = [best_of([centre + j * FINE_STEP // 2 for j in range(-12, 13)]) for centre in (coarse, alias)]
    columns = np.concatenate([np.arange(air.UW_SYMBOLS + p * PERIOD, air.UW_SYMBOLS + p * PERIOD + air.PILOT_PERIOD)
                              for p in range(min(choice.hold, b.pilots))])
    likelihood = []
    for steps, known_part in finalists:
        a, _ = known_score(steps)
        line = np.angle(a)[:, None] + (steps * TWO_PI / LOOP_TURN)[:, None] * (columns - UW_CENTRE)[None, :]
        z = b.z[:, columns] * np.exp(-1j * line) / amplitude[:, None]
        payload = (np.logaddexp(gain * z.real / math.sqrt(2), -gain * z.real / math.sqrt(2))
                   + np.logaddexp(gain * z.imag / math.sqrt(2), -gain * z.imag / math.sqrt(2))).sum(axis=1)
        likelihood.append(gain * known_part + payload)
    chosen = np.where(likelihood[1] > likelihood[0], finalists[1][0], finalists[0][0])
    return chosen * TWO_PI / LOOP_TURN


def slips(b, choice, chosen=None):
    """Bursts with a held pilot block, or a later one, on the wrong turn."""
    if chosen is None:
        chosen, theta = choose(b, choice)
    else:
        chosen, theta = chosen
    pilot = air.known_symbols(air.PILOT_BITS, air.PILOT_SYMBOLS) * math.sqrt(2)
    held = min(choice.hold, b.pilots)
    wrong_held = np.zeros(len(b.z), bool)
    wrong_later = np.zeros(len(b.z), bool)
    anchor = theta.copy()
    anchor_at = 0.0
    nu = chosen.copy()
    for p in range(b.pilots):
        columns = b.pilot_columns(p)
        centre = columns.mean() - UW_CENTRE
        measured = np.angle((b.z[:, columns] * np.conj(pilot)).sum(axis=1))
        truth = 0.5 * (b.truth[:, columns[3]] + b.truth[:, columns[4]])
        if p in choice.faded and p < held:
            continue
        if p < held:
            line = theta + chosen * centre
            unwrapped = line + wrap(measured - line)
            wrong_held |= np.round((unwrapped - truth) / TWO_PI) != 0
        else:
            predicted = anchor + nu * (centre - anchor_at)
            r = wrap(measured - predicted)
            unwrapped = predicted + r
            nu = nu + r / (centre - anchor_at)
            wrong_later |= np.round((unwrapped - truth) / TWO_PI) != 0
        anchor, anchor_at = unwrapped, centre
    return wrong_held, wrong_later


def model_burst(job):
    """Whole-turn slip of one burst through the bit-exact synchronizer model, judged as the unit testbench does."""
    from . import detect, sync

    modcod, k, esn0_db, seed, freq_pilots, sync_timing = job
    rng = np.random.default_rng(seed)
    freq = float(rng.uniform(-0.03, 0.03))
    timing = float(rng.uniform(0.0, 1.0))
    phase = float(rng.uniform(-math.pi, math.pi))
    i, q, info = tx.make_burst(modcod, k, esn0_db, seed, freq, timing, phase)
    taps = detect.rrc_taps()
    centre = (len(taps) - 1) // 2
    mf_i = np.clip((np.convolve(i, taps)[centre:centre + len(i)] + 256) >> 9, -2047, 2047)
    mf_q = np.clip((np.convolve(q, taps)[centre:centre + len(q)] + 256) >> 9, -2047, 2047)
    t0 = int(math.floor(info["uw_start_sample"]))
    code = arg_d(mf_i + 1j * mf_q, t0)
    config = sync.Config.from_registers(sync_timing=sync_timing, freq_pilots=freq_pilots)
    result = sync.run_burst(mf_i, mf_q, t0, code, modcod, info["burst_length"], config)

    # transmitted symbols in stream order: UW, then each pilot block before the payload of its period
    coded = np.array([int(c) for c in info["coded_bits"]], dtype=np.int8)
    payload = air.map_bits(coded, air.MODCODS[modcod][0])
    sent = list(air.known_symbols(air.UW_BITS, air.UW_SYMBOLS))
    pilot = list(air.known_symbols(air.PILOT_BITS, air.PILOT_SYMBOLS))
    for start in range(0, len(payload), air.PILOT_PERIOD):
        segment = list(payload[start:start + air.PILOT_PERIOD])
        sent += (pilot if len(segment) == air.PILOT_PERIOD else []) + segment
    received = np.array([complex(v[1], v[2]) for v in result.symbols])
    sent = np.array(sent)
    turned = previous = 0.0
    slipped = False
    for start in range(0, len(sent) - BLOCK + 1, BLOCK):
        window = np.angle(np.sum(received[start:start + BLOCK] * np.conj(sent[start:start + BLOCK])))
        turned += wrap(window - previous)
        previous = window
        slipped |= abs(turned) > math.pi
    return slipped


def model_main(args):
    import multiprocessing

    freq_pilots = int(args.freq_pilots, 16)
    esn0_db = OPERATING[0] if args.esn0 is None else args.esn0
    sync_timing = int(args.timing_register or "120a", 16)
    jobs = [(args.modcod, args.k, esn0_db, args.seed * 1000003 + n, freq_pilots, sync_timing)
            for n in range(args.bursts)]
    with multiprocessing.Pool(args.processes) as pool:
        slipped = pool.map(model_burst, jobs, chunksize=4)
    print(f"bit-exact model, MODCOD {args.modcod}, K {args.k}, {esn0_db} dB, offsets up to 3 %, FREQ_PILOTS "
          f"{freq_pilots:012x}, SYNC_TIMING 0x{sync_timing:04X}: {sum(slipped)} of {len(slipped)} bursts with a "
          f"whole-turn slip")


def load_or_build(modcod, k, esn0_db, count, seed, drift, timing_register, cache, processes=3):
    """Front-end output of a burst set, kept in the cache folder because it is the slow part."""
    import os
    import pickle

    name = f"m{modcod}_k{k}_e{float(esn0_db)}_n{count}_s{seed}"
    if drift:
        name += f"_d{drift:g}"
    if timing_register is not None:
        name += f"_t{timing_register:04x}"
    name += ".pkl"
    path = os.path.join(cache, name) if cache else None
    if path and os.path.exists(path):
        with open(path, "rb") as handle:
            return pickle.load(handle)
    bursts = ChoiceBursts(modcod, k, esn0_db, count, seed, drift, timing_register, processes)
    if path:
        os.makedirs(cache, exist_ok=True)
        with open(path, "wb") as handle:
            pickle.dump(bursts, handle)
    return bursts


def choice_main(args):
    holds = [int(h) for h in args.holds.split(",")]
    timing = int(args.timing_register, 16) if args.timing_register else None
    print(f"{args.bursts} bursts a row, offsets up to 3 %, drift up to {args.drift:g} cycles per symbol squared, "
          f"timing {'loop ' + args.timing_register if timing is not None else 'held at the pre-pass estimate'}, "
          f"fine weight {args.weight}/256{', coherent' if args.coherent else ''}")
    print("bursts with a pilot block a whole turn off, by hold length (FREQ_PILOTS)")
    header = f"{'MODCOD':>6} {'K':>5} {'Es/N0':>6} " + " ".join(f"{'hold ' + str(h):>8}" for h in holds)
    print(header + (f" {'bound 4':>8}" if args.bound else ""))
    for modcod in [int(m) for m in args.modcods.split(",")]:
        esn0_db = OPERATING[modcod] if args.esn0 is None else args.esn0
        bursts = load_or_build(modcod, args.k, esn0_db, args.bursts, args.seed, args.drift, timing, args.cache,
                               args.processes)
        counts = []
        for hold in holds:
            choice = Choice(hold=hold, weight=args.weight, coherent=args.coherent, fine_known=args.fine_known)
            held, later = slips(bursts, choice)
            counts.append(int((held | later).sum()))
        line = f"{modcod:6d} {args.k:5d} {esn0_db:6.1f} " + " ".join(f"{c:8d}" for c in counts)
        if args.bound and bursts.qpsk:
            choice = Choice(hold=4)
            held, later = slips(bursts, choice, (likelihood_bound(bursts, choice), np.zeros(len(bursts.z))))
            line += f" {int((held | later).sum()):8d}"
        print(line, flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--bursts", type=int, default=1000)
    parser.add_argument("--esn0", type=float, help="dB, by default -1 or the MODCOD's operating point")
    parser.add_argument("--k", type=int, default=1024)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--sweep", action="store_true", help="sweep the prior weight of the table search")
    parser.add_argument("--choice", action="store_true", help="frequency choice over the first pilot blocks")
    parser.add_argument("--modcods", default="0")
    parser.add_argument("--holds", default="0,1,2,3,4")
    parser.add_argument("--weight", type=int, default=51, help="fourth-power weight of the fine stage, 256 to one")
    parser.add_argument("--coherent", action="store_true", help="project the fourth power on the known-term phase")
    parser.add_argument("--fine-known", action="store_true", help="alias and fine stages without fourth powers too")
    parser.add_argument("--bound", action="store_true", help="add the likelihood bound at a hold of 4")
    parser.add_argument("--drift", type=float, default=0.0, help="cycles per symbol squared")
    parser.add_argument("--timing-register", help="SYNC_TIMING in hex; without it the timing is held")
    parser.add_argument("--processes", type=int, default=3)
    parser.add_argument("--cache", default="build/study")
    parser.add_argument("--model", action="store_true", help="whole-turn slips of the bit-exact model")
    parser.add_argument("--modcod", type=int, default=0)
    parser.add_argument("--freq-pilots", default="44444", help="FREQ_PILOTS fields in hexadecimal, for --model")
    args = parser.parse_args()
    if args.choice:
        choice_main(args)
        return
    if args.model:
        model_main(args)
        return
    if args.esn0 is None:
        args.esn0 = -1.0

    bursts = Bursts(args.bursts, args.esn0, args.k, args.seed)
    if args.sweep:
        for metric_kind, grid in (("ll", None), ("table", 8), ("table", 16), ("cos4", None)):
            for weight in (0.0, 0.1, 0.2, 0.5, 1.0, 2.0, 4.0):
                scheme = dict(PROPOSED, turn="search", metric=metric_kind, grid=grid, weight=weight)
                result = score(bursts, *run(bursts, scheme))
                print(f"{metric_kind:6} grid {grid}  weight {weight:4}: {result['wrong_turn']} wrong turns, "
                      f"{result['slipped']} slipped")
        return
    print(f"{args.bursts} bursts, QPSK 1/3, K {args.k}, Es/N0 {args.esn0} dB, offsets up to 3%")
    print(f"{'scheme':40} {'over 45':>8} {'over 1.1':>8} {'wrong turn':>10} {'rms rad':>8} {'rms kept':>8} "
          f"{'MER dB':>7}")
    for name, scheme in SCHEMES.items():
        if args.only and name not in args.only:
            continue
        result = score(bursts, *run(bursts, scheme))
        print(f"{name:40} {result['slipped']:8d} {result['over_limit']:8d} {result['wrong_turn']:10d} {result['rms']:8.3f} "
              f"{result['rms_good']:8.3f} {result['mer']:7.2f}")


if __name__ == "__main__":
    main()
