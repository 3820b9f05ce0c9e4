#!/usr/bin/env python3
"""Compare the detector's results with the reference model on one stimulus folder."""

import argparse
import os
import pathlib
import shlex
import subprocess
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from model.erh_model import detect  # noqa: E402

FIELDS = ("slot", "detected", "uw_time", "metric", "stat_early", "stat_peak", "stat_late", "phase", "modcod",
          "size", "burst_len")
FLOOR_WINDOW = 6


def ready_after_steps(trace, count):
    """det_ref_ready after every floor step, from the completed blocks and the gain moves."""
    events = sorted([(tau, 0, False) for tau in trace.ref_clears] +
                    [(tau, 1, ready) for tau, _, _, ready in trace.references])
    ready = np.zeros(count, dtype=bool)
    for (tau, _, value), following in zip(events, events[1:] + [(count, 0, False)]):
        ready[tau:following[0]] = value
    return ready


def run(stim):
    xi, xq, last, config, entries, _ = detect.read_stimulus(stim)
    gain = detect.read_gain(stim, len(xi))
    stats, trace, results = detect.run_model(xi, xq, last, config, entries, gain=gain)
    return config, entries, stats, trace, results


def write_expected(stim, path, floor_every):
    config, entries, stats, trace, results = run(stim)
    entries = [entry for entry in entries if entry.armed]
    with open(path, "w") as handle:
        for result in results:
            handle.write(result.line() + "\n")
        # the floor seen at query tau is one of the floors after steps tau - 5 .. tau
        if floor_every:
            for tau in range(0, stats.count, floor_every):
                window = [int(trace.floor[tau - lag]) if tau - lag >= 0 else config.floor_init
                          for lag in range(FLOOR_WINDOW)]
                handle.write("floorwin " + " ".join(str(v) for v in [tau] + window) + "\n")
            ready = ready_after_steps(trace, stats.count)
            for tau in range(FLOOR_WINDOW, stats.count, floor_every):
                window = set(ready[tau - FLOOR_WINDOW + 1:tau + 1].tolist())
                handle.write(f"readywin {tau} {int(window.pop()) if len(window) == 1 else 2}\n")
        for _, _, racc, ready in trace.references:
            handle.write(f"refblock {racc} {int(ready)}\n")
    return entries, trace, results


def read_results(path):
    rows = []
    for line in pathlib.Path(path).read_text().splitlines():
        words = line.split()
        if words and words[0] == "result":
            rows.append(tuple(int(v) for v in words[1:]))
    return rows


def read_trace(path):
    queries = {}
    steps = []
    holds = set()
    for line in pathlib.Path(path).read_text().splitlines():
        words = line.split()
        if words[0] == "query":
            queries[int(words[1])] = int(words[2])
        elif words[0] == "step":
            steps.append(int(words[1]) if words[1] != "none" else -1)
        elif words[0] == "hold":
            holds.add(int(words[1]))
    return queries, steps, holds


def compare(entries, results, seen, trace=None, queries=None, steps=None, holds=frozenset(), limit=5):
    expected = [(r.slot, r.detected, r.uw_time, r.metric, r.early, r.peak, r.late, r.phase, r.modcod, r.size,
                 r.burst_len) for r in results]
    cases = []
    for index, (model_row, design_row) in enumerate(zip(expected, seen)):
        if model_row != design_row:
            entry = entries[index]
            differing = [FIELDS[n] for n in range(len(FIELDS)) if model_row[n] != design_row[n]]
            cases.append(
                f"entry {index} (slot {entry.slot}, start {entry.start}, length {entry.length}, "
                f"truth uw {entry.uw}): fields {', '.join(differing)}\n"
                f"  model  {model_row} ({results[index].reason}, taken at candidate {results[index].taken})\n"
                f"  design {design_row}")
    print(f"results: model {len(expected)}, design {len(seen)}, differing {len(cases)}")
    for case in cases[:limit]:
        print(case)
    agree = not cases and len(expected) == len(seen)

    if trace is not None and steps is not None:
        # an update ahead of the armed START makes no AGC step
        model_steps = set(np.nonzero(trace.update)[0].tolist()) - set(holds)
        design_steps = set(steps)
        only_model = sorted(model_steps - design_steps)
        only_design = sorted(design_steps - model_steps)
        print(f"floor updates: model {len(model_steps)} with {len(holds)} queries held, design {len(design_steps)}, only in model "
              f"{only_model[:limit]}, only in design {only_design[:limit]}")
        agree = agree and not only_model and not only_design
    if trace is not None and queries:
        off = [tau for tau, value in queries.items() if 2 <= tau < len(trace.floor) and
               value not in [int(trace.floor[tau - lag]) for lag in range(FLOOR_WINDOW) if tau - lag >= 0]]
        print(f"floor at {len(queries)} queries: {len(off)} outside the model's last {FLOOR_WINDOW} steps"
              + (f", first at {off[:limit]}" if off else ""))
        agree = agree and not off
    return agree


def simulate(stim, expected, dump, trace, jitter, build, seed):
    template = os.environ.get("ERH_SIM_CMD")
    if not template:
        sys.exit("ERH_SIM_CMD is not set: run through make, which takes it from the tool include")
    args = f"+mode=model +stim={stim} +expect={expected} +dump={dump} +trace={trace}" + (" +jitter=1" if jitter else "")
    command = template.format(filelist="dv/unit/detect/tb_detect.f", top="tb_detect", seed=seed,
                              build=build, args=args)
    log = pathlib.Path(build) / "sim.log"
    with open(log, "w") as out:
        result = subprocess.run(shlex.split(command), cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    text = log.read_text(errors="replace")
    print(f"simulation exit {result.returncode}, log {log}")
    return result.returncode == 0 and "TEST PASSED" in text


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--stim", required=True, help="folder made by make_stimulus.py")
    parser.add_argument("--expect", help="write the model's results to this file and stop")
    parser.add_argument("--floor-every", type=int, default=16, help="floor check spacing in samples")
    parser.add_argument("--dump", help="design results written by tb_detect in model mode")
    parser.add_argument("--trace", help="floor trace written by tb_detect in model mode")
    parser.add_argument("--run", metavar="BUILD", help="run tb_detect in model mode in this folder, then compare")
    parser.add_argument("--jitter", action="store_true")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    if args.expect:
        entries, trace, results = write_expected(args.stim, args.expect, args.floor_every)
        print(f"model: {len(results)} results, {sum(r.detected for r in results)} detected, "
              f"{int(trace.update.sum())} floor updates, {len(trace.escapes)} escapes")
        return

    simulated = True
    if args.run:
        build = pathlib.Path(args.run)
        build.mkdir(parents=True, exist_ok=True)
        expected = build / "expected.txt"
        write_expected(args.stim, expected, args.floor_every)
        args.dump = str(build / "dump.txt")
        args.trace = str(build / "trace.txt")
        simulated = simulate(args.stim, expected, args.dump, args.trace, args.jitter, build, args.seed)
    if not args.dump:
        sys.exit("give --dump or --run")

    _, entries, _, trace, results = run(args.stim)
    entries = [entry for entry in entries if entry.armed]
    seen = read_results(args.dump)
    queries, steps, holds = read_trace(args.trace) if args.trace else (None, None, set())
    agree = compare(entries, results, seen, trace, queries, steps, holds)
    print("AGREE" if agree and simulated else "DIFFER")
    sys.exit(0 if agree and simulated else 1)


if __name__ == "__main__":
    main()
