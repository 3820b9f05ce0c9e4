#!/usr/bin/env python3
"""Compare the report packets of a top-level run with the plan model's prediction.

The dump is written by the top-level testbench with +ERH_DUMP=FILE.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from erh_model import air, plan, report  # noqa: E402


def payload_from_hex(text, count):
    bits = []
    for digit in text:
        value = int(digit, 16)
        bits.extend((value >> n) & 1 for n in range(4))
    return np.array(bits[:count], dtype=np.int8)


def parse_beat(text):
    data, keep, user = text.split(":")
    return report.Beat(int(data, 16), int(keep, 16), int(user))


def run(lines, iter_cap):
    model = None
    bursts = []
    pending = []
    problems = []
    checked = 0
    symbols = {}

    for number, line in enumerate(lines, 1):
        words = line.split()
        if not words:
            continue
        kind = words[0]
        try:
            if kind == "build":
                model = plan.PlanModel(max_k=int(words[2]), iter_cap=iter_cap)
            elif kind == "burst":
                uw_time, modcod, k, length = (int(w) for w in words[1:5])
                payload = payload_from_hex(words[7], k - report.CRC_WIDTH)
                burst = plan.Burst(uw_time, modcod, k, length, float(words[5]), float(words[6]),
                                   payload)
                if len(words) > 8:
                    burst.delay = float(words[8])
                    burst.wrong_crc = bool(int(words[9]))
                    burst.esn0_known = bool(int(words[10]))
                if len(words) > 11:
                    burst.faded = bool(int(words[11]))
                bursts.append(burst)
            elif kind == "entry":
                entry = plan.Entry(*(int(w) for w in words[1:8]))
                pending.append(model.predict(entry, bursts))
            elif kind == "symbol":
                symbols.setdefault(len(bursts) - 1, []).append(complex(float(words[2]),
                                                                      float(words[3])))
            elif kind == "free":
                for prediction in pending:
                    if prediction.entry.slot == int(words[1]):
                        prediction.entry.free = True
            elif kind == "capture_end":
                model.capture_end = int(words[1])
            elif kind == "capture_done":
                model.end_capture(int(words[1]))
            elif kind == "outcome":
                slot, outcome = int(words[1]), int(words[2])
                for prediction in reversed(pending):
                    if prediction.entry.slot == slot:
                        prediction.outcome = outcome
                        if outcome not in (plan.DECODED, plan.CRC_FAILED):
                            prediction.iterations = 0
                        break
            elif kind == "iteration":
                values = [int(w) for w in words[1:]]
                model.iter_cap, model.iter_stop = values[0], bool(values[1])
                model.thresholds = values[2:2 + plan.MODCOD_COUNT]
                model.margins = values[2 + plan.MODCOD_COUNT:]
            elif kind in ("iterations", "may_fail"):
                for prediction in reversed(pending):
                    if prediction.entry.slot == int(words[1]):
                        if kind == "iterations":
                            prediction.iterations = int(words[2])
                        else:
                            prediction.decode_or_fail = True
                        break
            elif kind == "reset":
                model.reset()
                pending.clear()
                bursts.clear()
            elif kind == "packet":
                packet = report.parse_packet([parse_beat(w) for w in words[1:]])
                checked += 1
                if not pending:
                    problems.append(f"line {number}: packet for slot {packet.slot} "
                                    "without a committed entry")
                    continue
                problems.extend(f"line {number}: {message}"
                                for message in report.compare(packet, pending.pop(0)))
            else:
                problems.append(f"line {number}: unknown record {kind}")
        except (ValueError, IndexError, AttributeError) as error:
            problems.append(f"line {number}: cannot parse ({error})")

    # the testbench's transmitter against the model's, where symbols were dumped
    for index, values in symbols.items():
        burst = bursts[index]
        reference = air.transmit(burst.payload, burst.k, burst.modcod)[-1]
        values = np.array(values)
        if values.size != reference.size or np.max(np.abs(values - reference)) > 1e-4:
            problems.append(f"burst at {burst.uw_time}: symbols differ from the model's")

    if model is None:
        problems.append("no build record")
    else:
        problems.extend(model.problems)
    for prediction in pending:
        problems.append(f"slot {prediction.entry.slot}: no packet")
    return checked, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dump", help="dump written by the testbench")
    parser.add_argument("--iter-cap", type=int, default=8,
                        help="ITER_CAP in force during the run")
    args = parser.parse_args()

    with open(args.dump) as handle:
        lines = handle.read().splitlines()
    checked, problems = run(lines, args.iter_cap)
    for message in problems:
        print(message)
    print(f"{checked} packets checked, {len(problems)} problems")
    return 1 if problems or checked == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
