#!/usr/bin/env python3
"""Decode the LLRs that erh_llr_probe saw with the model decoder and require the reports of the random traffic test.

Every burst whose LLRs the probe recorded is decoded under each decoder setting that the
testbench lists as possibly in force when the block was taken. The report must then carry the
model's outcome, payload and half-iteration count under one of them.
"""

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.dont_write_bytecode = True
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(ROOT / "dv" / "top"))

from model.erh_model import air, decoder  # noqa: E402
import llr_chain  # noqa: E402

DESC_SLOT_LSB = 0
DESC_MODCOD_LSB = 6
DESC_SIZE_LSB = 10
DESC_ESN0_LSB = 49
OUTCOME_DECODED = 0
OUTCOME_CRC_FAILED = 1


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def probe_blocks(events):
    """LLRs in coded order per burst that reached its last symbol, with its descriptor."""
    blocks = []
    current = None
    for code, values, desc in events:
        if code == "1":
            current = None
            continue
        count, first, last = values[:3]
        if first:
            current = []
        if current is None:
            raise SystemExit("an LLR event without a first symbol")
        current.extend(values[3:3 + count])
        if last:
            blocks.append(dict(llrs=np.array(current, dtype=np.int64), slot=field(desc, DESC_SLOT_LSB, 6),
                               modcod=field(desc, DESC_MODCOD_LSB, 4), size=field(desc, DESC_SIZE_LSB, 5),
                               esn0=field(desc, DESC_ESN0_LSB, 16)))
            current = None
    return blocks


def read_reports(path):
    build = None
    reports = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        try:
            if words[0] == "build":
                build = tuple(int(v) for v in words[1:4])
            elif words[0] == "report":
                slot, outcome, iterations, esn0, modcod, kbits = (int(v) for v in words[1:7])
                bits = words[7] if len(words) > 7 else ""
                if len(bits) != kbits - air.CRC_WIDTH or set(bits) - set("01"):
                    raise ValueError("payload")
                reports.append(dict(slot=slot, outcome=outcome, iterations=iterations, esn0=esn0, modcod=modcod,
                                    kbits=kbits, payload=np.array([int(b) for b in bits], dtype=np.int8),
                                    settings=[]))
            elif words[0] == "setting":
                cap, stop, scale, threshold = (int(v) for v in words[1:5])
                margins = [int(v) for v in words[5:]]
                if len(margins) != decoder.MARGIN_ENTRIES or not reports:
                    raise ValueError("setting")
                reports[-1]["settings"].append((cap, stop, scale, threshold, tuple(margins)))
            else:
                raise ValueError(words[0])
        except (ValueError, IndexError):
            sys.exit(f"{path}:{number}: unparsed report line: {line[:80]}")
    if build is None:
        sys.exit(f"{path}: no build line")
    return build, reports


def model_outcome(block, setting, engines, width):
    cap, stop, scale, threshold, margins = setting
    k, f1, f2 = air.block_sizes()[block["size"]]
    _, period = air.MODCODS[block["modcod"]]
    thresholds = [0] * decoder.MODCOD_COUNT
    thresholds[block["modcod"]] = threshold
    blocks_cap = decoder.block_cap(cap, block["esn0"], block["modcod"], thresholds, list(margins))
    parts = air.depuncture(block["llrs"], k, period)
    result = decoder.decode_fixed(*parts, f1, f2, engines, width, min(scale, 16), blocks_cap, stop=bool(stop))
    outcome = OUTCOME_DECODED if decoder.crc_passes(result.hard) else OUTCOME_CRC_FAILED
    return outcome, result.iterations, result.hard[:k - air.CRC_WIDTH], blocks_cap


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--probe", required=True, help="probe.txt written by erh_llr_probe")
    parser.add_argument("--reports", required=True, help="reports.txt written by the random traffic test")
    args = parser.parse_args()

    probe = llr_chain.read_probe(pathlib.Path(args.probe))
    (engines, _, width), reports = read_reports(pathlib.Path(args.reports))
    if width != probe["width"]:
        sys.exit(f"LLR width {probe['width']} in the probe, {width} in the reports")
    blocks = probe_blocks(probe["llr"])
    cases = []
    if len(blocks) != len(reports):
        cases.append(f"{len(blocks)} bursts with LLRs, {len(reports)} decoded or CRC-failed reports")

    equal = 0
    exact = 0
    failed = 0
    for block, report in zip(blocks, reports):
        tag = f"slot {report['slot']}"
        if (block["slot"], block["modcod"], block["esn0"]) != (report["slot"], report["modcod"],
                                                              report["esn0"] & 0xFFFF):
            cases.append(f"{tag}: report does not follow the LLRs of slot {block['slot']}")
            continue
        if not report["settings"]:
            cases.append(f"{tag}: no decoder setting listed")
            continue
        if len(set(report["settings"])) == 1:
            exact += 1
        tried = []
        matched = False
        for setting in dict.fromkeys(report["settings"]):
            outcome, iterations, payload, cap = model_outcome(block, setting, engines, width)
            errors = int(np.count_nonzero(payload != report["payload"]))
            tried.append(f"CAP {setting[0]} STOP {setting[1]} EXT_SCALE {setting[2]} (cap {cap}): outcome {outcome}, "
                         f"{iterations} half-iterations, {errors} payload bits differ")
            if outcome == report["outcome"] and iterations == report["iterations"] and errors == 0:
                matched = True
                failed += outcome == OUTCOME_CRC_FAILED
                break
        if matched:
            equal += 1
        else:
            cases.append(f"{tag}: outcome {report['outcome']} after {report['iterations']} half-iterations, model "
                         + "; ".join(tried))

    print(f"model decode: {equal} of {len(reports)} blocks equal to the model decoder, {exact} with one setting in "
          f"force and {len(reports) - exact} with several, {failed} CRC failed in both")
    for text in cases:
        print("  " + text)
    if not reports:
        print("model decode: nothing compared")
        return 1
    return 1 if cases else 0


if __name__ == "__main__":
    sys.exit(main())
