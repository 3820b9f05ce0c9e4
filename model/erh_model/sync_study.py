"""Float study of carrier phase recovery for QPSK 1/3 bursts at low Es/N0.

Bursts come from the model transmitter. The receiver side is floating point:
matched filter, the detector's 12-bit arg D removed by an NCO, symbols taken at
the true timing by cubic interpolation, so that only the phase estimators
differ between schemes. Every scheme is scored against the true carrier phase.

    python3 -m model.erh_model.sync_study --bursts 1000 --esn0 -1
"""

import argparse
import math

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


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--bursts", type=int, default=1000)
    parser.add_argument("--esn0", type=float, default=-1.0)
    parser.add_argument("--k", type=int, default=1024)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--sweep", action="store_true", help="sweep the prior weight of the table search")
    args = parser.parse_args()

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
