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
ESCAPE_STEPS = 131072
APERTURE = 128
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
        elif words[0] == "floor":
            checks.append(tuple(int(v) for v in words[1:]))
        elif words[0] not in ("settle", "level"):
            raise ValueError(f"{folder}/plan.txt: unknown line {line!r}")
    if config is None:
        raise ValueError(f"{folder}/plan.txt has no config line")
    return data[:, 0], data[:, 1], data[:, 2], config, entries, checks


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
    eq = np.minimum(65535, (energy + 4096) >> 13)
    w = window_sum(p, range(-WINDOW_BEFORE, WINDOW_AFTER + 1))[:count]
    return Statistics(yi, yq, dq_real, dq_imag, m, s, eq, p, w, count)


def statistics_float(xi, xq):
    """Float path: returns S, M and Eq with the integer path's scaling but no rounding or clamping."""
    yi = matched_filter_float(xi)
    yq = matched_filter_float(xq)
    count = len(yi) - SPAN
    real, imag = segments(yi, yq, count + 1)
    d_real, d_imag = differential(real, imag)
    m = (d_real * d_real + d_imag * d_imag) / 2.0 ** 32
    s = m[:count] + m[1:count + 1]
    p = yi * yi + yq * yq
    eq = window_sum(p, range(0, 2 * ENERGY_TERMS, 2))[:count] / 2.0 ** 13
    return s, m[:count], eq


def energy_pass(m, eq, det_energy):
    return 256 * m >= det_energy * eq * eq


def threshold(det_k, floor):
    q = floor >> 6
    return (det_k * q * q) >> 18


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


def run_floor(stats, config, occupied):
    count = stats.count
    s = stats.s.tolist()
    energy_ok = energy_pass(stats.m[:count], stats.eq[:count], config.det_energy).tolist()
    w = stats.w.tolist()
    p = stats.p[:count].tolist()
    occupied = occupied.tolist()
    freeze_load = longest_burst()
    gate = config.floor_gate
    shift = config.floor_shift
    det_k = config.det_k

    facc = config.floor_init << 16
    history = [config.floor_init] * 2
    passed = [False] * count
    floor = [0] * count
    update = [False] * count
    escapes = []
    freeze = 0
    block_min = None

    for tau in range(count):
        # threshold from the floor two steps back
        crossed = s[tau] > threshold(det_k, history[-2]) and energy_ok[tau]
        passed[tau] = crossed

        if crossed:
            freeze = freeze_load
        elif freeze:
            freeze -= 1

        f_gate = history[-config.gate_lag]
        gate_open = w[tau] < gate * f_gate
        block_min = w[tau] if block_min is None else min(block_min, w[tau])

        if tau % ESCAPE_STEPS == ESCAPE_STEPS - 1:
            quiet = block_min
            block_min = None
            if quiet > gate * f_gate:
                facc = quiet << 12
                freeze = 0
                escapes.append((tau, quiet))
                current = facc >> 16
                history = [history[-1], current]
                floor[tau] = current
                continue

        if not occupied[tau] and gate_open and freeze == 0:
            facc += ((p[tau] << 16) - facc) >> shift
            update[tau] = True
        current = facc >> 16
        history = [history[-1], current]
        floor[tau] = current

    return FloorTrace(np.array(passed), np.array(floor, dtype=np.int64), np.array(update), escapes)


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
        held = None
        arm_at = 0
        bound = None
        stored_end = None
        last_burst = None
        peak = None

        def finish(entry, cand, detected, reason, peak_state=None):
            nonlocal bound
            result = Result(entry.slot, modcod=entry.modcod, size=entry.size, burst_len=entry.burst_len,
                            taken=held_from, resolved=cand, reason=reason)
            if detected:
                t = peak_state["t"]
                result.detected = 1
                result.uw_time = t & TIME_MASK
                result.metric = int(self.s[t])
                result.early = int(self.s[t - 1]) if t > 0 else 0
                result.peak = int(self.s[t])
                result.late = int(self.s[t + 1])
                result.phase = cordic_phase(self.dq_real[t], self.dq_imag[t])
                new_bound = t + entry.burst_len
            else:
                new_bound = entry.start + entry.length
            if not (detected and peak_state.get("cut")):
                if bound is None or new_bound > bound:
                    bound = new_bound
            self.results.append(result)

        held_from = 0
        for cand in range(self.count + 1):
            # capture ends whose sample arrives before this candidate is evaluated
            while ends and ends[0] - self.arrival_lag < cand:
                end = ends.pop(0)
                if last_burst is not None and end < last_burst[0] + last_burst[1] + 15:
                    bound = end + 1
                    if peak is not None and peak.get("declared"):
                        peak["cut"] = True
                if held is not None and held.start <= end and not (peak and peak.get("declared")):
                    finish(held, cand, False, "capture end")
                    held = None
                    peak = None
                    arm_at = cand
                stored_end = end

            if cand == self.count:
                break

            # take the next entry, resolving those that cannot be searched
            while held is None and pending and arm_at <= cand:
                entry = self.entries[pending.pop()]
                held_from = cand
                if stored_end is not None and entry.start <= stored_end:
                    finish(entry, cand, False, "after capture end")
                    continue
                if entry.start + entry.length - 1 < cand:
                    finish(entry, cand, False, "late")
                    continue
                held = entry
                peak = None

            if held is not None:
                entry = held
                if peak is not None and peak.get("wait_late") and cand == peak["t"] + 1:
                    peak["declared"] = True
                    last_burst = (peak["t"], entry.burst_len)
                    finish(entry, cand, True, "late statistic", peak)
                    held = None
                    peak = None
                    arm_at = cand + ARM_LAG_DETECTED
                else:
                    covered = entry.start <= cand < entry.start + entry.length
                    if covered and bound is not None and cand < bound:
                        covered = False
                    if covered:
                        value = int(self.s[cand])
                        if self.passed[cand] and (peak is None or value > peak["s"]):
                            peak = {"t": cand, "s": value, "quiet": 0}
                        elif peak is not None:
                            peak["quiet"] += 1
                    last = cand == entry.start + entry.length - 1
                    if peak is not None and (peak["quiet"] >= QUIET_RUN or last):
                        if peak["t"] == cand:
                            peak["wait_late"] = True
                        else:
                            peak["declared"] = True
                            last_burst = (peak["t"], entry.burst_len)
                            finish(entry, cand, True, "quiet run" if not last else "aperture end", peak)
                            held = None
                            peak = None
                            arm_at = cand + ARM_LAG_DETECTED
                    elif peak is None and last:
                        finish(entry, cand, False, "no crossing")
                        held = None
                        arm_at = cand + ARM_LAG_IMMEDIATE

            # search time and the stored capture end
            search_time = cand + 1
            if stored_end is not None and search_time > stored_end:
                stored_end = None
            if bound is not None and search_time > bound:
                bound = None

        return self.results


def run_model(xi, xq, last, config, entries, arrival_lag=ARRIVAL_LAG):
    stats = statistics(xi, xq)
    occupied = occupancy(entries, stats.count, config.occupancy_tail)
    trace = run_floor(stats, config, occupied)
    results = Search(stats, trace, entries, last, arrival_lag).run()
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
            s, m, eq = statistics_float(xi, xq)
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
    tail.add_argument("--det-k", type=int, default=7680)
    tail.add_argument("--integer", action="store_true", help="bit-exact statistic on 12-bit noise")
    tail.add_argument("--floor-ratio", type=float, default=1.0, help="settled floor over the mean power")
    args = parser.parse_args()

    if args.command == "run":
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
