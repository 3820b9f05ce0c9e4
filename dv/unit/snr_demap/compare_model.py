#!/usr/bin/env python3
"""Compare the SNR unit and demapper dump with the model, or the model's integer path with its float path."""

import argparse
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
# keep the test folder free of bytecode
sys.dont_write_bytecode = True
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from model.erh_model import snr_demap as model  # noqa: E402
import make_symbols  # noqa: E402

# integer path against float path
AMP_TOLERANCE = 1.0
AMP_RELATIVE = 0.002
SCALE_LOW = 1 - 1 / 128 - 0.001
SCALE_HIGH = 1.001
ESN0_TOLERANCE_DB = 0.1
# above this the tap's rounding is comparable with the residual itself
ESN0_CHECKED_DB = 20.0
LLR_TOLERANCE = 1.0
ERASE_UNITS = 128
ERASE_RELATIVE = 3e-4
SNR_DELAY = 240


def signed16(value):
    return value - (1 << 16) if value >= 1 << 15 else value


def esn0_of(desc):
    return signed16((desc >> model.DESC_ESN0_LSB) & 0xFFFF) / 256


def burst_events(bursts):
    """Per snr event and per llr event: the burst index, or None for an abort."""
    sym_bursts = []
    llr_bursts = []
    for index, burst in enumerate(bursts):
        for kind in burst["kinds"]:
            sym_bursts.append(index)
            if kind == model.SYM_PAYLOAD:
                llr_bursts.append(index)
        if burst["aborted"]:
            sym_bursts.append(index)
            llr_bursts.append(index)
    return sym_bursts, llr_bursts


def check_float(stim, llr_width, limit):
    bursts = make_symbols.read_stimulus(stim / "stimulus.txt")
    failures = []
    worst = dict(amp=0.0, scale=0.0, esn0=0.0, llr=0.0)
    erasures = 0
    for index, burst in enumerate(bursts):
        result = make_symbols.run_model(burst, llr_width)
        constellation = model.constellation_of(model.desc_modcod(burst["desc"]))
        margins = []
        details = {}
        amps, scales, esn0_db, erased = model.run_burst_float(burst["kinds"], burst["xi"], burst["xq"], constellation,
                                                              burst["fade_level"] & 0xFF, burst["ring_ratio"],
                                                              burst["aborted"], burst.get("reference"),
                                                              model.desc_gain_index(burst["desc"]), margins, details)
        # A window whose float sum lies within the integer threshold's rounding of it may go either way.
        # The rounding is under one unit a term, 33288 / 2^24 differs from 1/504 by 4.2e-6 and 627 / 128 from
        # the root of 24 by 1.1e-4.
        for position, (exact, fixed) in enumerate(zip(erased, result.erased)):
            window_sum, size = margins[position]
            if exact != fixed and abs(window_sum) > ERASE_UNITS + ERASE_RELATIVE * size:
                failures.append(f"burst {index} payload {position}: erased {fixed}, float {exact}, "
                                f"window sum {window_sum:.1f} of {size:.0f}")
        erasures += sum(result.erased)
        payload = [n for n, kind in enumerate(burst["kinds"]) if kind == model.SYM_PAYLOAD]
        limit_llr = 2 ** (llr_width - 1) - 1
        for position, n in enumerate(payload):
            amp_error = abs(result.amp[position] - amps[position])
            worst["amp"] = max(worst["amp"], amp_error / max(amps[position], 1))
            if result.amp[position] < 4095 and amp_error > AMP_TOLERANCE + AMP_RELATIVE * amps[position]:
                failures.append(f"burst {index} payload {position}: amp_ref {result.amp[position]}, "
                                f"float {amps[position]:.2f}")
            ratio = model.scale_value(result.scale[position]) / scales[position]
            if result.scale[position] not in (127, 31 << 7):
                worst["scale"] = max(worst["scale"], abs(1 - ratio))
                if not SCALE_LOW <= ratio <= SCALE_HIGH:
                    failures.append(f"burst {index} payload {position}: llr scale ratio {ratio:.4f} to float")
            if result.erased[position]:
                if any(result.llr[position]):
                    failures.append(f"burst {index} payload {position}: erased with llrs {result.llr[position]}")
                continue
            floats = model.demap_float(burst["xi"][n], burst["xq"][n], result.amp[position],
                                       result.scale[position], constellation, burst["ring_ratio"], llr_width)
            for bit, (value, exact) in enumerate(zip(result.llr[position], floats)):
                error = abs(value - min(max(exact, -limit_llr), limit_llr))
                worst["llr"] = max(worst["llr"], error)
                if error > LLR_TOLERANCE:
                    failures.append(f"burst {index} payload {position} bit {bit}: llr {value}, float {exact:.3f}")
        if not burst["aborted"]:
            error = abs(esn0_of(result.desc) - esn0_db)
            if esn0_db > ESN0_CHECKED_DB:
                print(f"  burst {index}: Es/N0 {esn0_of(result.desc):.3f} dB, float {esn0_db:.3f} dB, not checked")
                continue
            worst["esn0"] = max(worst["esn0"], error)
            if error > ESN0_TOLERANCE_DB:
                failures.append(f"burst {index}: Es/N0 {esn0_of(result.desc):.3f} dB, float {esn0_db:.3f} dB")
    print(f"integer against float over {len(bursts)} bursts: amp_ref {100 * worst['amp']:.3f} %, "
          f"llr scale {100 * worst['scale']:.3f} %, llr {worst['llr']:.3f} lsb, Es/N0 {worst['esn0']:.3f} dB, "
          f"{erasures} payload symbols erased")
    for line in failures[:limit]:
        print("  " + line)
    return not failures


def compare_dump(stim, dump, llr_width, limit):
    bursts = make_symbols.read_stimulus(stim / "stimulus.txt")
    sym_bursts, llr_bursts = burst_events(bursts)
    expect_sym = [line.split() for line in (stim / "expect_sym.txt").read_text().splitlines()]
    expect_llr = [line.split() for line in (stim / "expect_llr.txt").read_text().splitlines()]
    seen_sym = [line.split() for line in (dump / "dump_sym.txt").read_text().splitlines()]
    seen_llr = [line.split() for line in (dump / "dump_llr.txt").read_text().splitlines()]
    cases = dict(stream=[], amp=[], erase=[], desc=[], delay=[], llr=[], demapper=[])

    # snr unit events, one dump line per expected line
    payload_inputs = []
    for n, (expected, seen) in enumerate(zip(expect_sym, seen_sym)):
        burst = sym_bursts[n]
        if expected[0] == "1":
            if seen[0] != "1":
                cases["stream"].append(f"burst {burst} event {n}: abort expected, symbol seen")
            continue
        kind, value_i, value_q, first, last, amp, scale, erase, check = (int(v) for v in expected[1:10])
        desc = int(expected[10], 16)
        if seen[0] != "0":
            cases["stream"].append(f"burst {burst} event {n}: symbol expected, abort seen")
            continue
        got = [int(v) for v in seen[1:10]]
        got_desc = int(seen[10], 16)
        want = [kind, value_i, value_q, first, last]
        if got[:5] != want:
            cases["stream"].append(f"burst {burst} event {n}: {got[:5]}, expected {want}")
        if kind == model.SYM_PAYLOAD:
            payload_inputs.append((burst, got[1], got[2], got[5], got[6], got[7]))
            if (got[5], got[6]) != (amp, scale):
                cases["amp"].append(f"burst {burst} event {n}: amp_ref {got[5]} llr_scale {got[6]}, "
                                    f"expected {amp} {scale}")
            if got[7] != erase:
                cases["erase"].append(f"burst {burst} event {n}: symbol ({got[1]}, {got[2]}) erase {got[7]}, "
                                      f"expected {erase}")
        mask = (1 << model.DESC_WIDTH) - 1
        if check == 1:
            mask &= ~(1 << model.DESC_FADE_BIT)
        if check and (got_desc & mask) != (desc & mask):
            cases["desc"].append(f"burst {burst} event {n}: Es/N0 {esn0_of(got_desc):.3f} dB fade "
                                 f"{got_desc >> model.DESC_FADE_BIT}, expected {esn0_of(desc):.3f} dB fade "
                                 f"{desc >> model.DESC_FADE_BIT} (desc {got_desc:017x}, expected {desc:017x})")
        if got[8] != SNR_DELAY:
            cases["delay"].append(f"burst {burst} event {n}: snr delay {got[8]}")
    if len(seen_sym) != len(expect_sym):
        cases["stream"].append(f"{len(seen_sym)} snr events seen, {len(expect_sym)} expected")

    # demapper events, against the model file and against the model on the demapper's own inputs
    payload = 0
    for n, (expected, seen) in enumerate(zip(expect_llr, seen_llr)):
        burst = llr_bursts[n]
        if expected[0] == "1" or seen[0] == "1":
            if expected[0] != seen[0]:
                cases["llr"].append(f"burst {burst} event {n}: abort {expected[0]} expected, {seen[0]} seen")
            continue
        want = [int(v) for v in expected[1:8]]
        got = [int(v) for v in seen[1:8]]
        if got != want:
            cases["llr"].append(f"burst {burst} event {n}: count first last llrs {got}, expected {want}")
        if int(seen[8]) != 14:
            cases["delay"].append(f"burst {burst} event {n}: demapper delay {seen[8]}")
        if payload < len(payload_inputs):
            index, value_i, value_q, amp, scale, erase = payload_inputs[payload]
            info = bursts[index]
            constellation = model.constellation_of(model.desc_modcod(info["desc"]))
            geometry = model.ring_geometry(info["ring_ratio"], constellation)
            table = model.point_table(constellation, info["ring_ratio"])
            own = model.demap_symbol(value_i, value_q, amp, scale, constellation, geometry, table, llr_width)
            if erase:
                own = [0] * len(own)
            own += [0] * (4 - len(own))
            if got[3:7] != own:
                cases["demapper"].append(f"burst {index} payload event {n}: symbol ({value_i}, {value_q}) amp_ref "
                                         f"{amp} llr_scale {scale} erase {erase}: llrs {got[3:7]}, model {own}")
        payload += 1
    if len(seen_llr) != len(expect_llr):
        cases["llr"].append(f"{len(seen_llr)} llr events seen, {len(expect_llr)} expected")

    titles = dict(stream="snr pass-through", amp="amp_ref and llr_scale", erase="snr_sym_erase",
                  desc="descriptor (Es/N0, fade)",
                  delay="fixed delays", llr="llrs against the model file",
                  demapper="llrs against the model on the demapper's inputs")
    for key, title in titles.items():
        print(f"{title}: {len(cases[key])} mismatches")
        for line in cases[key][:limit]:
            print("  " + line)
    return not any(cases.values())


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--stim", required=True, help="folder written by make_symbols.py")
    parser.add_argument("--dump", help="folder with the testbench's dump_sym.txt and dump_llr.txt")
    parser.add_argument("--llr-width", type=int, choices=(5, 6, 7), default=6)
    parser.add_argument("--float", action="store_true", help="check the integer model against its float path")
    parser.add_argument("--limit", type=int, default=5)
    args = parser.parse_args()

    stim = pathlib.Path(args.stim)
    passed = True
    if args.float:
        passed &= check_float(stim, args.llr_width, args.limit)
    if args.dump:
        passed &= compare_dump(stim, pathlib.Path(args.dump), args.llr_width, args.limit)
    if not args.float and not args.dump:
        parser.error("give --float, --dump or both")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
