#!/usr/bin/env python3
"""Expected synchronizer output from the bit-exact model, and its comparison with a tb_sync dump.

--expect writes one block per detection for tb_sync +expect=:
  burst dropped truncated count desc   desc in hex, as on the last symbol
  kind i q                             count lines, the model's stream of that burst
"""

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.dont_write_bytecode = True
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(ROOT / "dv" / "common"))

from model.erh_model import sync as model  # noqa: E402
import erh_sync_dump  # noqa: E402

FIELDS = dict(slot=(model.DESC_SLOT_LSB, 6), modcod=(model.DESC_MODCOD_LSB, 4), size=(model.DESC_SIZE_LSB, 5),
              bank=(model.DESC_BANK_LSB, 2), freq=(model.DESC_FREQ_LSB, 16), timing=(model.DESC_TIMING_LSB, 16),
              esn0=(model.DESC_ESN0_LSB, 16), fade=(model.DESC_FADE_BIT, 1))
KIND_NAMES = {model.SYM_UW: "UW", model.SYM_PILOT: "pilot", model.SYM_PAYLOAD: "payload"}


def read_stimulus(folder):
    mf = np.loadtxt(folder / "stim_mf.txt", dtype=np.int64).reshape(-1, 4)
    detections = []
    for line in (folder / "stim_bursts.txt").read_text().splitlines():
        v = [int(w) for w in line.split()]
        detections.append(model.Detection(release=v[0], slot=v[1], t0=v[2], arg_d=v[3], modcod=v[4], size=v[5],
                                          burst_len=v[6], bank_ok=bool(v[7])))
    return mf[:, 0], mf[:, 1], mf[:, 2], detections


def read_config(text):
    words = dict(w.split("=", 1) for w in text.split(",")) if text else {}
    return model.Config.from_registers(int(words.get("timing", "120a"), 16), int(words.get("phase", "0c06"), 16),
                                       int(words.get("fade", "64")), int(words.get("pilots", "0"), 16))


def read_dump(path):
    events = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        event = erh_sync_dump.sync_event(words)
        if event is None:
            sys.exit(f"{path}:{number}: unreadable dump line: {line}")
        events.append(event)
    return events


def split_drops(events):
    """Events without the drops, and the dropped slots in order."""
    return [e for e in events if e[0] != "drop"], [e[1] for e in events if e[0] == "drop"]


def fields(desc):
    return {name: (desc >> lsb) & ((1 << width) - 1) for name, (lsb, width) in FIELDS.items()}


def desc_differences(seen, expected, skip=()):
    a, b = fields(seen), fields(expected)
    return [f"{name} {a[name]} (model {b[name]})" for name in FIELDS if name not in skip and a[name] != b[name]]


class Comparison:
    def __init__(self, drops=()):
        self.cases = []
        self.symbols = 0
        self.equal = 0
        # drops are matched in their own order, because one may overtake the symbols of the burst before it
        self.drops = list(drops)

    def case(self, text):
        self.cases.append(text)


def compare_burst(index, outcome, events, cursor, report):
    det = outcome.detection
    if outcome.dropped:
        seen = report.drops.pop(0) if report.drops else None
        if seen != det.slot:
            report.case(f"burst {index}: drop of slot {det.slot} expected, seen {seen}")
        return cursor

    expected = outcome.result.symbols if outcome.result else []
    seen, abort, cursor = erh_sync_dump.burst_events(events, cursor)
    aborted = abort is not None
    abort_desc = abort[2] if aborted else None

    if outcome.truncated != aborted:
        report.case(f"burst {index} (slot {det.slot}): {'abort' if outcome.truncated else 'completion'} expected, "
                    f"{'abort' if aborted else 'completion'} seen after {len(seen)} symbols")
    if aborted and seen and seen[-1][1][:3] == [model.SYM_PAYLOAD, 0, 0]:
        # the zero payload symbol that leads an abort before any payload left
        if seen[-1][1][3] != int(len(seen) == 1):
            report.case(f"burst {index}: first flag {seen[-1][1][3]} on the zero payload before the abort")
        seen = seen[:-1]
    if len(seen) > len(expected) or (not aborted and len(seen) != len(expected)):
        report.case(f"burst {index}: {len(seen)} symbols seen, model {len(expected)}")

    first_bad = None
    bad = 0
    for n, (_, values, desc) in enumerate(seen):
        if n >= len(expected):
            break
        kind, value_i, value_q = expected[n]
        want = [kind, value_i, value_q, int(n == 0), int(n == len(expected) - 1 and not outcome.truncated)]
        report.symbols += 1
        if values == want:
            report.equal += 1
        else:
            bad += 1
            if first_bad is None:
                first_bad = (n, values, want)
        skip = ("esn0",)
        differences = desc_differences(desc, outcome.desc, skip)
        if differences and n in (0, len(seen) - 1):
            report.case(f"burst {index} symbol {n}: descriptor {', '.join(differences)}")
    if first_bad is not None:
        n, values, want = first_bad
        report.case(f"burst {index} (slot {det.slot}, modcod {det.modcod}, {len(expected)} symbols): {bad} symbols "
                    f"differ, first at {n} ({KIND_NAMES[want[0]]}): RTL kind/i/q/first/last {values}, model {want}")
    if aborted:
        differences = desc_differences(abort_desc, outcome.desc, ("esn0", "freq"))
        if differences:
            report.case(f"burst {index}: descriptor with the abort {', '.join(differences)}")
    return cursor


def write_expected(path, outcomes):
    with open(path, "w") as handle:
        for index, outcome in enumerate(outcomes):
            symbols = outcome.result.symbols if outcome.result else []
            handle.write(f"{index} {int(outcome.dropped)} {int(outcome.truncated)} {len(symbols)} "
                         f"{outcome.desc:017x}\n")
            for kind, value_i, value_q in symbols:
                handle.write(f"{kind} {value_i} {value_q}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--stim", required=True, help="folder written by sync_stim.py")
    parser.add_argument("--dump", help="dump file written by tb_sync +dump=")
    parser.add_argument("--expect", help="expected-output file for tb_sync +expect=")
    parser.add_argument("--config", default="", help="timing=120a,phase=0c06,fade=64,pilots=0 (FREQ_PILOTS, 48 bits)")
    parser.add_argument("--limit", type=int, default=20)
    args = parser.parse_args()

    xi, xq, last, detections = read_stimulus(pathlib.Path(args.stim))
    outcomes = model.run_stimulus(xi, xq, last, detections, read_config(args.config))
    for index, outcome in enumerate(outcomes):
        if outcome.result is not None:
            r = outcome.result
            faded = sum(faded for _, _, faded in r.residuals)
            print(f"burst {index}: model timing {r.offset}, frequency {model.wrap(r.freq, 16)}, "
                  f"{faded} faded pilots, {len(r.symbols)} symbols{', truncated' if outcome.truncated else ''}")
        else:
            print(f"burst {index}: model {'drop' if outcome.dropped else 'abort before the main pass'}")
    if args.expect:
        write_expected(args.expect, outcomes)
        print(f"{len(outcomes)} bursts written to {args.expect}")
    if not args.dump:
        if not args.expect:
            parser.error("give --expect, --dump or both")
        return 0
    events, drops = split_drops(read_dump(pathlib.Path(args.dump)))
    report = Comparison(drops)
    cursor = 0
    for index, outcome in enumerate(outcomes):
        cursor = compare_burst(index, outcome, events, cursor, report)
    if cursor != len(events) or report.drops:
        report.case(f"{len(events) - cursor} dump events and {len(report.drops)} drops after the last burst")
    print(f"{report.equal} of {report.symbols} symbols equal, {len(report.cases)} mismatches")
    for text in report.cases[:args.limit]:
        print("  " + text)
    if report.symbols == 0:
        print("no symbol compared")
        return 1
    return 1 if report.cases else 0


if __name__ == "__main__":
    sys.exit(main())
