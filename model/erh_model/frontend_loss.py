"""Loss of the front end against ideal symbols at FER 1e-2, for the 8PSK and 16APSK MODCODs.

Each burst comes from the model transmitter with a frequency offset of 3 % of the symbol rate
(random sign), random timing within one sample and random phase. It is decoded in the decoder
setting of the random traffic's thresholds, with early stop, either through the bit-exact model
chain or from ideal symbols, which are the transmitted payload symbols plus the channel's own noise
taken through the matched filter at the true symbol instants. A burst is the same payload and noise
on both paths. The ideal path runs on every burst of the ideal curve and on the chain's failures.

The ideal curve of every point comes first, then the chain's FER at the ideal crossing plus the
1 dB goal, then the chain's curve from the ideal crossing upwards in the same steps. Each crossing
of FER 1e-2 is fitted as for the traffic thresholds.

    python3 -m model.erh_model.frontend_loss --points 5:256,11:1024
"""

import argparse
import copy
import math
import multiprocessing
import os
import re
import sys

import numpy as np

from . import air, chain, sync
from .vectors import MODULATION_NAMES, RATE_NAMES

sys.path.insert(0, os.path.join(air.ROOT, "model"))
import traffic_thresholds  # noqa: E402

OFFSET = 0.03
MODCODS = range(5, 12)
SIZES = (256, 512, 1024)
FREQ_PILOTS = 0x44444
STEP_DB = 0.25
BURSTS = 1000
CHUNK = 100
# a grid point ends early once both paths have this many failures
STOP_FAILURES = 100
# the log-linear fit holds below the knee of the curve only
FIT_CEILING = 0.5
# a curve ends at its first point at or below this FER
QUIET_FER = 0.002
LOW_DB = 1.5
SPAN_DB = 5.0
GOAL_DB = traffic_thresholds.MAY_FAIL_MARGIN_DB
MAX_LOSS_DB = 3.0
# the chain's curve is left out where its FER at the goal exceeds this
CURVE_LIMIT = 0.1
WINDOW = 32
# early stop saves decoding time, and ends a block only once its CRC passes with unchanged decisions
SETTING = (traffic_thresholds.ENGINES, traffic_thresholds.LLR_WIDTH, traffic_thresholds.EXT_SCALE,
           traffic_thresholds.ITER_CAP, True)
END_WINDOWS = 4
OUT_DIR = os.path.join(air.ROOT, "build", "frontend_loss")


def name(modcod):
    bits, period = air.MODCODS[modcod]
    return f"{MODULATION_NAMES[bits]} {RATE_NAMES[period]}"


def payload_positions(frame_length):
    index = np.arange(frame_length)
    position = index - air.UW_SYMBOLS
    return (index >= air.UW_SYMBOLS) & (position % (air.PILOT_PERIOD + air.PILOT_SYMBOLS) < air.PILOT_PERIOD)


def draw(modcod, k, esn0_db, seed):
    """Samples of one burst, the ideal symbols seen through the same noise, and the truth."""
    rng = np.random.default_rng(seed)
    freq = OFFSET if rng.integers(0, 2) else -OFFSET
    timing = float(rng.uniform(0.0, 1.0))
    phase = float(rng.uniform(-math.pi, math.pi))
    payload_bits = rng.integers(0, 2, k - air.CRC_WIDTH).astype(np.int8)
    u, _, payload, frame = air.transmit(payload_bits, k, modcod)
    length = air.burst_length(k, modcod)
    clean = chain.place(frame, timing, length)

    # the channel draws its noise first, so a copy of the generator gives the same noise
    twin = copy.deepcopy(rng)
    i, q = air.channel(clean, esn0_db, rng, freq, phase)
    variance = 10 ** (-esn0_db / 10)
    noise = twin.normal(scale=np.sqrt(variance / 2), size=(len(clean), 2)) @ np.array([1, 1j])

    # filtered noise at the true symbol instants
    start = chain.LEAD + timing
    first = int(math.floor(start))
    filtered = np.convolve(noise, air.rrc_taps(first - start))
    centre = (air.RRC_TAPS - 1) // 2
    instants = first + centre + air.SAMPLES_PER_SYMBOL * np.arange(len(frame))
    ideal = payload + filtered[instants][payload_positions(len(frame))]
    truth = dict(freq=freq, timing=timing, phase=phase, start=start, frame=frame, u=u)
    return i, q, ideal, truth


def window_phase(received, truth):
    return math.degrees(np.angle(np.sum(received * np.conj(truth))))


def traces(result, out, truth, esn0_db):
    """Residuals of a burst against the truth, from the descriptor and the released symbols."""
    t0 = int(math.floor(truth["start"]))
    timing_error = t0 + result.offset / sync.TIMING_SCALE - truth["start"]
    estimate = sync.wrap(result.freq, 16) / 65536
    uw_freq = estimate - truth["freq"]

    received = np.array([complex(s[1], s[2]) for s in result.symbols])
    sent = chain.stream_order(truth["frame"])[:len(received)]
    position = chain.stream_order(np.arange(len(truth["frame"])))[:len(received)]
    by_time = np.argsort(position, kind="stable")
    received, sent = received[by_time], sent[by_time]
    uw_phase = window_phase(received[air.UW_SYMBOLS - WINDOW:air.UW_SYMBOLS],
                            sent[air.UW_SYMBOLS - WINDOW:air.UW_SYMBOLS])
    end_phase = window_phase(received[-WINDOW:], sent[-WINDOW:])
    tail = [window_phase(received[len(received) - (n + 1) * WINDOW:len(received) - n * WINDOW],
                         sent[len(received) - (n + 1) * WINDOW:len(received) - n * WINDOW])
            for n in range(END_WINDOWS - 1, -1, -1)]
    end_freq = np.polyfit(WINDOW * np.arange(END_WINDOWS), np.degrees(np.unwrap(np.radians(tail))), 1)[0] / 360
    worst = max(abs(window_phase(received[n:n + WINDOW], sent[n:n + WINDOW]))
                for n in range(0, len(received) - WINDOW + 1, WINDOW))
    faded = sum(bool(r[2]) for r in result.residuals)
    esn0_error = sync.wrap(out.esn0, 16) / 256 - esn0_db
    return dict(timing=timing_error, uw_freq=uw_freq, uw_phase=uw_phase, end_freq=end_freq, end_phase=end_phase,
                worst=worst, faded=faded, esn0=esn0_error, released=len(received))


def burst(job):
    """Ideal path failed, chain failed, and the traces of a chain failure.

    With the chain, the ideal path runs only on the chain's failures, for their traces. Without it
    the chain's outcome is None.
    """
    modcod, k, esn0_db, seed, with_chain = job
    bits, _ = air.MODCODS[modcod]
    i, q, ideal, truth = draw(modcod, k, esn0_db, seed)

    def ideal_failed():
        llr = air.demap_maxlog(ideal, bits, 10 ** (esn0_db / 10))
        decoded = chain.decode(air.quantize_llr(llr, traffic_thresholds.LLR_WIDTH), modcod, k, *SETTING)
        return not np.array_equal(decoded, truth["u"])

    if not with_chain:
        return ideal_failed(), None, None
    config = sync.Config.from_registers(freq_pilots=FREQ_PILOTS)
    result, out = chain.receive(i, q, truth["start"], modcod, k, config, traffic_thresholds.LLR_WIDTH)
    decoded = chain.decode(chain.coded_llrs(out.llr, modcod, k), modcod, k, *SETTING)
    if np.array_equal(decoded, truth["u"]):
        return False, False, None
    missed = ideal_failed()
    trace = dict(seed=seed, sign=int(np.sign(truth["freq"])), ideal_failed=missed,
                 **traces(result, out, truth, esn0_db))
    return missed, True, trace


def seed_of(modcod, k, esn0_db, n, salt):
    return int(np.random.SeedSequence([salt, modcod, k, int(round(100 * esn0_db)), n]).generate_state(1)[0])


def measure(pool, modcod, k, esn0_db, bursts, salt, with_chain, enough=None):
    """Failures of the ideal path and of the chain, bursts run, and the chain's failure traces at one Es/N0.

    The measurement ends at a whole chunk once enough(ideal, chain) holds.
    """
    ideal = failed = done = 0
    failures = []
    for begin in range(0, bursts, CHUNK):
        jobs = [(modcod, k, esn0_db, seed_of(modcod, k, esn0_db, n, salt), with_chain)
                for n in range(begin, min(bursts, begin + CHUNK))]
        for ideal_failed, chain_failed, trace in pool.map(burst, jobs, chunksize=1):
            ideal += ideal_failed
            failed += bool(chain_failed)
            if trace is not None:
                failures.append(trace)
        done += len(jobs)
        if enough is not None and enough(ideal, failed):
            break
    return ideal, failed, done, failures


def fitted(grid, rates):
    """FER 1e-2 crossing over the grid points below the knee, or None unless a point lies at or below it."""
    below = [(p, r) for p, r in zip(grid, rates) if r <= FIT_CEILING]
    if not below or min(rates) > traffic_thresholds.TARGET_FER:
        return None
    return traffic_thresholds.crossing(*zip(*below))


def thresholds():
    path = os.path.join(air.ROOT, "dv", "top", "erh_traffic_thresholds.svh")
    with open(path) as handle:
        return {int(m): float(v) for m, v in re.findall(r"^\s*(\d+): return ([-\d.]+);", handle.read(), re.M)}


def trace_line(modcod, k, esn0_db, trace):
    return (f"{modcod:6d} {k:5d} {esn0_db:6.2f} {trace['seed']:20d} {trace['sign']:+d} "
            f"{'fail' if trace['ideal_failed'] else 'pass':>5} {trace['timing']:+7.3f} "
            f"{1e4 * trace['uw_freq']:+8.2f} {trace['uw_phase']:+7.1f} {1e4 * trace['end_freq']:+8.2f} "
            f"{trace['end_phase']:+7.1f} {trace['worst']:6.1f} {trace['faded']:5d} {trace['esn0']:+6.2f} "
            f"{trace['released']:6d}\n")


TRACE_HEADER = ("# chain failures; timing in samples, frequencies in 1e-4 cycles per symbol, phases in degrees\n"
                "# uw: estimate at the UW (descriptor frequency, phase over the last 32 UW symbols)\n"
                "# end: phase over the last 32 symbols, frequency fitted over the last 128\n"
                "# worst: largest phase error of a 32-symbol window, faded: pilot blocks judged faded\n"
                "# esn0: SNR estimate minus the truth in dB, ideal: the ideal path on the same burst\n"
                f"#{'MODCOD':>5} {'K':>5} {'Es/N0':>6} {'seed':>20} {'sign':>2} {'ideal':>5} {'timing':>7} "
                f"{'uw_freq':>8} {'uw_ph':>7} {'end_freq':>8} {'end_ph':>7} {'worst':>6} {'faded':>5} "
                f"{'esn0':>6} {'syms':>6}\n")


class Study:
    """Curves of every point, with the table rewritten whole as figures arrive."""

    def __init__(self, pool, args):
        self.pool = pool
        self.args = args
        self.rows = {}
        os.makedirs(args.out, exist_ok=True)
        self.traces = open(os.path.join(args.out, "failures.txt"), "w")
        self.traces.write(TRACE_HEADER)
        self.curves = open(os.path.join(args.out, "curves.txt"), "w")
        self.curves.write("# failures of each path; on chain rows the ideal column counts the ideal path's "
                          "failures among the chain's\n")
        self.curves.write(f"#{'MODCOD':>5} {'K':>5} {'Es/N0':>6} {'path':>5} {'runs':>5} {'ideal':>5} "
                          f"{'chain':>5}\n")

    def run(self, modcod, k, esn0_db, with_chain, enough=None, bursts=None):
        ideal, failed, done, failures = measure(self.pool, modcod, k, esn0_db, bursts or self.args.bursts,
                                                self.args.seed, with_chain, enough)
        for trace in failures:
            self.traces.write(trace_line(modcod, k, esn0_db, trace))
        self.traces.flush()
        self.curves.write(f"{modcod:6d} {k:5d} {esn0_db:6.2f} {'chain' if with_chain else 'ideal':>5} {done:5d} "
                          f"{ideal:5d} {failed if with_chain else '-':>5}\n")
        self.curves.flush()
        return ideal / done, failed / done, done

    def ideal_curve(self, modcod, k, start_db):
        grid, rates = [], []
        esn0 = start_db
        while esn0 < start_db + SPAN_DB:
            rate = self.run(modcod, k, esn0, False, lambda ideal, _: ideal >= STOP_FAILURES)[0]
            grid.append(esn0)
            rates.append(rate)
            if rate <= QUIET_FER:
                break
            esn0 = round(esn0 + STEP_DB, 2)
        return fitted(grid, rates)

    def check(self, modcod, k, ideal):
        esn0 = round(ideal + GOAL_DB, 2)
        return self.run(modcod, k, esn0, True)[1:]

    def chain_curve(self, modcod, k, ideal, known):
        """Chain crossing from a grid that starts at the ideal crossing; known holds the check at the goal."""
        grid, rates = [], []
        for n in range(int(round(MAX_LOSS_DB / STEP_DB)) + 1):
            esn0 = round(ideal + n * STEP_DB, 2)
            if n * STEP_DB == GOAL_DB:
                rate = known
            else:
                rate = self.run(modcod, k, esn0, True, lambda _, failed: failed >= STOP_FAILURES)[1]
            grid.append(esn0)
            rates.append(rate)
            if rate <= QUIET_FER:
                break
        return fitted(grid, rates), grid

    def write(self):
        path = os.path.join(self.args.out, "summary.txt")
        lines = [f"# offset {100 * OFFSET:g} % of the symbol rate (random sign), random timing and phase, decoder at "
                 f"{traffic_thresholds.ITER_CAP} iterations, EXT_SCALE {traffic_thresholds.EXT_SCALE}, "
                 f"{traffic_thresholds.ENGINES} engines, {traffic_thresholds.LLR_WIDTH}-bit LLRs, early stop",
                 f"# ideal and chain: FER 1e-2 crossings in dB Es/N0; goal: chain FER at the ideal crossing plus "
                 f"{GOAL_DB:g} dB over the bursts given",
                 f"#{'MODCOD':>13} {'K':>5} {'ideal':>6} {'goal':>7} {'bursts':>6} {'chain':>6} {'loss':>5}  note"]
        for (modcod, k), row in self.rows.items():
            def value(key, form):
                return format(row[key], form) if row.get(key) is not None else "-".rjust(len(format(0.0, form)))
            loss = row["chain"] - row["ideal"] if row.get("chain") is not None else None
            lines.append(f"{modcod:3d} {name(modcod):>10} {k:5d} {value('ideal', '6.2f')} {value('goal', '7.4f')} "
                         f"{row.get('bursts', 0):6d} {value('chain', '6.2f')} "
                         f"{format(loss, '5.2f') if loss is not None else '    -'}  {row.get('note', '')}")
        with open(path + ".new", "w") as handle:
            handle.write("\n".join(lines) + "\n")
        os.replace(path + ".new", path)
        with open(os.path.join(self.args.out, "digest.txt"), "w") as handle:
            handle.write("\n".join(digest(self.traces.name)) + "\n")


def digest(path):
    """Medians of the traces of each point's failures, read back from the trace file."""
    rows = {}
    with open(path) as handle:
        for line in handle:
            if line.startswith("#"):
                continue
            words = line.split()
            key = (int(words[0]), int(words[1]), float(words[2]))
            rows.setdefault(key, []).append([float(v) for v in words[6:14]] + [words[5] == "fail"])
    lines = ["# medians of the magnitudes over the chain's failures at each Es/N0; slipped: share with the end phase",
             "# beyond half the angle between neighbouring points (22.5 degrees for 8PSK, 15 for the outer 16APSK ring)",
             f"#{'MODCOD':>5} {'K':>5} {'Es/N0':>6} {'fails':>5} {'timing':>6} {'uw_freq':>7} {'uw_ph':>5} "
             f"{'end_freq':>8} {'end_ph':>6} {'slipped':>7} {'faded':>5} {'esn0':>5} {'ideal':>5}"]
    for (modcod, k, esn0_db), values in sorted(rows.items()):
        table = np.abs(np.array(values, dtype=float))
        half = 22.5 if sync.constellation_of(modcod) == 1 else 15.0
        lines.append(f"{modcod:6d} {k:5d} {esn0_db:6.2f} {len(values):5d} {np.median(table[:, 0]):6.3f} "
                     f"{np.median(table[:, 1]):7.2f} {np.median(table[:, 2]):5.1f} {np.median(table[:, 3]):8.2f} "
                     f"{np.median(table[:, 4]):6.1f} {np.mean(table[:, 4] > half):7.2f} "
                     f"{np.mean(table[:, 6] > 0):5.2f} {np.median(table[:, 7]):5.2f} {int(table[:, 8].sum()):5d}")
    return lines


def write_include(path, rows):
    lines = [
        "// generated by model/erh_model/frontend_loss.py, do not edit",
        "",
        f"localparam real FRONTEND_OFFSET = {OFFSET:.2f};",
        f"localparam int FRONTEND_ITER_CAP = {traffic_thresholds.ITER_CAP};",
        f"localparam int FRONTEND_EXT_SCALE = {traffic_thresholds.EXT_SCALE};",
        f"localparam real FRONTEND_GOAL_DB = {GOAL_DB:.1f};",
        f"localparam real FRONTEND_GOAL_FER = {traffic_thresholds.TARGET_FER:g};",
        "",
        "// ideal FER 1e-2 point of each MODCOD and block size",
        "function automatic real frontend_point_db(int modcod, int kbits);",
    ]
    for (modcod, k), ideal in sorted(rows.items()):
        if ideal is not None:
            lines.append(f"  if (modcod == {modcod} && kbits == {k}) return {ideal:.2f};")
    lines += ["  return 99.0;", "endfunction", ""]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--points", help="MODCOD:K pairs, by default every 8PSK and 16APSK MODCOD at each size")
    parser.add_argument("--bursts", type=int, default=BURSTS, help="bursts a grid point")
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--no-goal", action="store_true", help="stop after the ideal crossings")
    parser.add_argument("--no-curves", action="store_true",
                        help="stop after the chain's FER at the ideal crossing plus the goal")
    parser.add_argument("--all-curves", action="store_true",
                        help=f"run the chain's curve also where its FER at the goal exceeds {CURVE_LIMIT:g}")
    parser.add_argument("--include", help="testbench include written with the ideal crossings")
    parser.add_argument("--digest", action="store_true", help="print the digest of the trace file in --out and stop")
    parser.add_argument("--out", default=OUT_DIR)
    args = parser.parse_args()

    if args.points:
        points = [tuple(int(v) for v in p.split(":")) for p in args.points.split(",")]
    else:
        points = [(modcod, k) for k in SIZES for modcod in MODCODS]
    if args.digest:
        print("\n".join(digest(os.path.join(args.out, "failures.txt"))))
        return
    start = thresholds()
    with multiprocessing.Pool(args.processes) as pool:
        study = Study(pool, args)
        for point in points:
            study.rows[point] = {}
        study.write()

        # every ideal crossing, then the chain at the goal everywhere, then the chain's crossings
        for modcod, k in points:
            row = study.rows[(modcod, k)]
            row["ideal"] = study.ideal_curve(modcod, k, start[modcod] - LOW_DB)
            row["note"] = "ideal crossing" if row["ideal"] is not None else "ideal crossing not fitted"
            if row["ideal"] is not None:
                row["ideal"] = round(row["ideal"], 2)
            study.write()
        if args.include:
            write_include(args.include, {point: row["ideal"] for point, row in study.rows.items()})
        if args.no_goal:
            return
        for modcod, k in points:
            row = study.rows[(modcod, k)]
            if row["ideal"] is None:
                continue
            row["goal"], row["bursts"] = study.check(modcod, k, row["ideal"])
            row["note"] = "chain FER at the goal"
            study.write()
        if args.no_curves:
            return
        for modcod, k in sorted(points, key=lambda p: study.rows[p].get("goal") or 0):
            row = study.rows[(modcod, k)]
            if row["ideal"] is None:
                continue
            if row["goal"] > CURVE_LIMIT and not args.all_curves:
                row["note"] = f"chain FER at the goal only, no curve above FER {CURVE_LIMIT:g} there"
                study.write()
                continue
            row["note"] = "chain curve running"
            study.write()
            row["chain"], grid = study.chain_curve(modcod, k, row["ideal"], row["goal"])
            if row["chain"] is not None:
                row["note"] = f"both crossings, chain over {grid[0]:.2f} to {grid[-1]:.2f} dB"
            else:
                row["note"] = f"chain crossing not fitted over {grid[0]:.2f} to {grid[-1]:.2f} dB"
            study.write()


if __name__ == "__main__":
    main()
