#!/usr/bin/env python3
"""Run the model chain on the samples that erh_llr_probe saw enter the detector and require equal LLRs.

The samples go through the matched-filter, synchronizer, SNR and demapper models. The
detections, the bank answers, the plan's occupancy answers, the AGC gain and the two
clock-level freedoms of the synchronizer (the symbols released before an abort and the fade
bit before the last symbol) are taken from the unit, everything else from the model. The
detector's noise reference comes from the floor model and is compared with the one that the
SNR unit took. The ESN0_REF, ESN0 and FADE fields of every decoded or CRC-failed report must equal
those of the model chain's burst of the same slot.
"""

import argparse
import importlib.util
import pathlib
import subprocess
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.dont_write_bytecode = True
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(ROOT / "dv" / "unit" / "snr_demap"))
sys.path.insert(0, str(ROOT / "dv" / "common"))

from model.erh_model import detect, front, sync  # noqa: E402
from model.erh_model import snr_demap as snr_model  # noqa: E402
import erh_sync_dump  # noqa: E402
import make_symbols  # noqa: E402

# both unit folders hold a compare_model.py, so the synchronizer's is loaded by path
_spec = importlib.util.spec_from_file_location("sync_compare", ROOT / "dv" / "unit" / "sync" / "compare_model.py")
sync_compare = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(sync_compare)


def read_probe(path):
    probe = dict(width=None, ing={}, mf=[], detections=[], banks=[], config=None, configs=[], events=[], llr=[],
                 floor=[], floor_configs=[], ref_at=[], raw=[], fronts=[], overruns=[], agc_steps=[],
                 reset=False)
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        kind, values = words[0], words[1:]
        try:
            if kind == "width":
                probe["width"] = int(values[0])
            elif kind == "ing":
                t, i, q, last = (int(v) for v in values)
                probe["ing"][t] = (i, q, last)
            elif kind == "raw":
                probe["raw"].append((int(values[0]), int(values[1])))
            elif kind == "front":
                raw_count, ing_count, shift, gain, agc = (int(v) for v in values)
                probe["fronts"].append((raw_count, ing_count, shift, gain, agc, len(probe["overruns"])))
            elif kind == "overrun":
                probe["overruns"].append(int(values[0]))
            elif kind == "agc_step":
                probe["agc_steps"].append(int(values[0]))
            elif kind == "reset":
                probe["reset"] = True
            elif kind == "mf":
                probe["mf"].append(tuple(int(v) for v in values))
            elif kind == "cfg":
                # one line before each detection, with the registers that burst takes
                probe["config"] = tuple(int(v) for v in values)
                probe["configs"].append(probe["config"])
            elif kind == "det":
                slot, uw_time, phase, modcod, size, length = (int(v) for v in values)
                probe["detections"].append(sync.Detection(release=0, slot=slot, t0=uw_time, arg_d=phase,
                                                          modcod=modcod, size=size, burst_len=length,
                                                          bank_ok=True))
            elif kind == "bank":
                probe["banks"].append((int(values[0]), int(values[1])))
            elif kind in ("drop", "sym", "abort"):
                event = erh_sync_dump.sync_event(words)
                if event is None:
                    raise ValueError(kind)
                probe["events"].append(event)
            elif kind == "llr":
                probe["llr"].append(("0", [int(v) for v in values[:7]], int(values[7], 16)))
            elif kind == "floor":
                probe["floor"].append(tuple(int(v) for v in values[:3]))
            elif kind == "floor_cfg":
                probe["floor_configs"].append(tuple(int(v) for v in values[:6]))
            elif kind == "ref_at":
                probe["ref_at"].append((int(values[0]), int(values[1])))
            elif kind == "llr_abort":
                probe["llr"].append(("1", None, int(values[0], 16)))
            else:
                raise ValueError(kind)
        except (ValueError, IndexError):
            sys.exit(f"{path}:{number}: unparsed probe line: {line}")
    return probe


def capture(probe):
    """Input samples by time, with zeros where the probe saw none."""
    times = sorted(probe["ing"])
    if not times or times[0] != 0 or times[-1] != len(times) - 1:
        raise SystemExit("the probe's input samples do not run from time 0 without a gap")
    xi = np.array([probe["ing"][t][0] for t in times], dtype=np.int64)
    xq = np.array([probe["ing"][t][1] for t in times], dtype=np.int64)
    last = np.array([probe["ing"][t][2] for t in times], dtype=np.int64)
    return xi, xq, last


OVERRUN_REACH = 32
OVERRUN_UNCHECKED = 100
AGC_REACH = 256


def dc_step(removal, x, shift):
    """One sample through DC removal, as front.DcRemoval does for a whole array."""
    if shift == 0:
        removal.estimate = 0
        return x
    y = min(max(x - (removal.estimate >> front.DC_FRACTION), front.SAMPLE_MIN), front.SAMPLE_MAX)
    removal.estimate += ((x << front.DC_FRACTION) - removal.estimate) >> shift
    return y


def gain_step(y, gain):
    return min(max((y * gain + front.UNITY_GAIN // 2) >> 8, front.SAMPLE_MIN), front.SAMPLE_MAX)


def front_settings(probe, count, cases):
    """Front-end settings as [first accepted sample, last + 1, DC shift, gain, AGC enable, samples in flight].

    A setting that changed with samples in the front end applies from one of the next samples in flight, and
    the check places it there.
    """
    fronts = probe["fronts"]
    if not fronts or fronts[0][1] != 0:
        sys.exit("the probe recorded no front-end setting ahead of the first sample")
    if probe["reset"]:
        sys.exit("the probe saw a reset after samples; the front-end check does not follow one")
    spans = []
    for n, (raw_count, ing_count, shift, gain, agc, overruns) in enumerate(fronts):
        inflight = raw_count - overruns - ing_count
        if inflight < 0:
            cases.append(f"{ing_count} conditioned samples but only {raw_count - overruns} kept at the port")
        end = fronts[n + 1][1] if n + 1 < len(fronts) else count
        if end > ing_count:
            spans.append([ing_count, min(end, count), shift, gain, agc, max(inflight, 0)])
    return spans


PLACE_WINDOW = 512


def check_front(probe, xi, xq, cases):
    """The conditioned samples against the front-end model run on the port's samples.

    With the AGC disabled each sample must be equal. With it enabled the DC-removed samples come from the
    model and the gain is read back from them, so the check is that a gain held between steps explains every
    sample and that no more steps are seen than the detector asked for. Returns the gain bounds per sample.
    """
    raw = probe["raw"]
    count = len(xi)
    spans = front_settings(probe, count, cases)
    overruns = sorted(probe["overruns"])
    y_i = np.zeros(count, dtype=np.int64)
    y_q = np.zeros(count, dtype=np.int64)
    dc_i = front.DcRemoval()
    dc_q = front.DcRemoval()
    ing_i = xi.tolist()
    ing_q = xq.tolist()
    tally = dict(source=0, skipped=0, exact=0, mismatches=0)

    def run_exact(first, end, shift, gain):
        for t in range(first, end):
            while True:
                if tally["source"] >= len(raw):
                    sys.exit(f"{count} conditioned samples but only {len(raw)} port samples")
                value_i, value_q = raw[tally["source"]]
                saved = (dc_i.estimate, dc_q.estimate)
                out_i = dc_step(dc_i, value_i, shift)
                out_q = dc_step(dc_q, value_q, shift)
                z_i = gain_step(out_i, gain)
                z_q = gain_step(out_q, gain)
                if z_i == ing_i[t] and z_q == ing_q[t]:
                    tally["exact"] += 1
                    break
                if tally["skipped"] < len(overruns) and any(abs(r - tally["source"]) <= OVERRUN_REACH
                                                           for r in overruns):
                    # a sample discarded at the full FIFO: take the estimate back and try the next transfer
                    dc_i.estimate, dc_q.estimate = saved
                    tally["skipped"] += 1
                    tally["source"] += 1
                    continue
                tally["mismatches"] += 1
                if tally["mismatches"] <= 5:
                    cases.append(f"conditioned sample {t}: ({ing_i[t]}, {ing_q[t]}), model ({z_i}, {z_q}) from port "
                                 f"sample ({value_i}, {value_q}) with DC_CTRL.SHIFT {shift} and gain {gain}")
                break
            y_i[t], y_q[t] = out_i, out_q
            tally["source"] += 1

    def place_change(first, inflight, old, new, limit):
        """The first sample in flight from which the new setting explains every sample up to the window's end."""
        for change in range(first, min(first + inflight, limit) + 1):
            removal_i = front.DcRemoval()
            removal_q = front.DcRemoval()
            removal_i.estimate, removal_q.estimate = dc_i.estimate, dc_q.estimate
            source = tally["source"]
            for t in range(first, min(change + PLACE_WINDOW, limit)):
                shift, gain = old if t < change else new
                value_i, value_q = raw[source + t - first]
                if (gain_step(dc_step(removal_i, value_i, shift), gain) != ing_i[t]
                        or gain_step(dc_step(removal_q, value_q, shift), gain) != ing_q[t]):
                    break
            else:
                return change
        cases.append(f"no sample from {first} to {first + inflight} takes DC_CTRL.SHIFT {new[0]} and gain {new[1]} "
                     f"so that the next samples follow the model")
        return first

    held = None
    steps_seen = 0
    steps_asked = 0
    for index, (first, end, shift, gain, agc, inflight) in enumerate(spans):
        following = spans[index + 1] if index + 1 < len(spans) else None
        if agc or (following and following[4]):
            if following and following[5]:
                cases.append(f"the AGC enable or gain changed with {following[5]} samples in the front end at "
                             f"sample {end}, where an adapting gain leaves no exact sample to place it by")
        if agc:
            source = tally["source"]
            last_raw = source + (end - first)
            near = [r for r in overruns if source - OVERRUN_REACH <= r <= last_raw + OVERRUN_REACH]
            if near:
                # An adapting gain leaves no exact value to tell a discarded sample by, so the check ends
                # ahead of the first overrun, and it may leave only the run's own samples unchecked.
                stop = max(first, first + min(near) - OVERRUN_REACH - source)
                unchecked = count - stop
                probe["front_unchecked"] = unchecked
                if unchecked > OVERRUN_UNCHECKED:
                    cases.append(f"an overrun under the AGC leaves {unchecked} conditioned samples unchecked")
                end = stop
                last_raw = source + (end - first)
            if last_raw > len(raw):
                sys.exit(f"{count} conditioned samples but only {len(raw)} port samples")
            part = np.array(raw[source:last_raw], dtype=np.int64).reshape(-1, 2)
            y_i[first:end] = dc_i.run(part[:, 0], shift)
            y_q[first:end] = dc_q.run(part[:, 1], shift)
            tally["source"] = last_raw
            runs = front.gain_runs(y_i[first:end], y_q[first:end], xi[first:end], xq[first:end])
            if held is None:
                held = gain
                if not runs or not runs[0][2] <= gain <= runs[0][3]:
                    cases.append(f"the AGC was enabled at sample {first} with GAIN_INIT {gain}, but the samples "
                                 f"after it take a gain of {runs[0][2]} to {runs[0][3]}")
            for start, stop, run_low, run_high in runs:
                if run_low > run_high:
                    cases.append(f"conditioned sample {first + start} ({xi[first + start]}, {xq[first + start]}) "
                                 f"is no gain of the DC-removed sample ({y_i[first + start]}, {y_q[first + start]})")
            steps_seen += len(runs) - 1
            steps_asked += sum(first - AGC_REACH <= t < end for t in probe["agc_steps"])
            probe.setdefault("gain_steps", []).extend(first + r[0] for r in runs[1:])
            if near:
                break
            continue
        held = None
        run_exact(first, end, shift, gain)
        if following and following[5] and not following[4]:
            change = place_change(end, following[5], (shift, gain), (following[2], following[3]), following[1])
            run_exact(end, change, shift, gain)
            following[0] = change
            probe.setdefault("placed", []).append(change - end)
    exact, mismatches, skipped = tally["exact"], tally["mismatches"], tally["skipped"]
    if mismatches > 5:
        cases.append(f"{mismatches} conditioned samples differ from the front-end model in all")
    if skipped < sum(r < tally["source"] - OVERRUN_REACH for r in overruns):
        cases.append(f"{skipped} port samples taken as discarded against {len(overruns)} overruns")
    if steps_seen > steps_asked:
        cases.append(f"the gain changed {steps_seen} times while the detector asked for {steps_asked} AGC steps")
    unchecked = probe.get("front_unchecked", 0)
    probe["front_summary"] = (exact, count - exact - mismatches - unchecked, skipped, steps_seen)
    checked = count - unchecked
    low_i, high_i = front.gain_bounds(y_i[:checked], xi[:checked])
    low_q, high_q = front.gain_bounds(y_q[:checked], xq[:checked])
    return np.maximum(low_i, low_q), np.minimum(high_i, high_q)


def check_holds(path, low, high, cases):
    """Each listed span of samples must take one gain throughout."""
    if not path.exists():
        return 0
    spans = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 4 or words[0] != "hold":
            sys.exit(f"{path}:{number}: unparsed hold line: {line}")
        first, end = int(words[1]), int(words[2])
        if first < 0 or end > len(low) or first >= end:
            cases.append(f"{words[3]}: samples {first} to {end} are not all recorded and compared")
            continue
        spans += 1
        span_low = np.maximum.accumulate(low[first:end])
        span_high = np.minimum.accumulate(high[first:end])
        broken = np.nonzero(span_low > span_high)[0]
        if broken.size:
            cases.append(f"{words[3]}: no one gain explains samples {first} to {end - 1}; the gain seen from "
                         f"{first} changes by sample {first + int(broken[0])}")
        else:
            print(f"{words[3]}: samples {first} to {end - 1} take a gain of {span_low[-1]} to {span_high[-1]}")
    return spans


def check_filter(probe, mi, mq, cases):
    compared = 0
    for t, value_i, value_q in probe["mf"]:
        if t >= len(mi):
            continue
        compared += 1
        if (value_i, value_q) != (int(mi[t]), int(mq[t])):
            cases.append(f"matched filter at time {t}: ({value_i}, {value_q}), model ({mi[t]}, {mq[t]})")
    return compared


def read_references(path):
    """Per burst in order: the unit's noise reference taken with its first symbol, and SNR_REF after its last."""
    if not path.exists():
        sys.exit(f"{path} is missing")
    references = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 5 or words[0] != "ref":
            sys.exit(f"{path}:{number}: unparsed reference line: {line}")
        references.append(tuple(int(v) for v in words[1:]))
    return references


# a step is in the reference registers from the third clock after its occupancy answer
REFERENCE_STEP_LAG = 3


def run_floor_model(probe, xi, xq):
    """Floor model over every step the probe saw, with the plan's occupancy, the gain and the registers."""
    stats = detect.statistics(xi, xq)
    if not probe["floor"] or not probe["floor_configs"]:
        sys.exit("the probe recorded no floor steps")
    last = max(tau for tau, _ in probe["ref_at"]) if probe["ref_at"] else 0
    count = min(stats.count, max(last, probe["floor"][-1][0], probe["floor_configs"][-1][0]) + 1)
    if last >= stats.count:
        sys.exit(f"a reference was taken after floor step {last}, beyond the {stats.count} candidates of the samples")

    occupied = np.zeros(count, dtype=bool)
    gain = np.zeros(count, dtype=np.int64)
    changes = probe["floor"] + [(count, 0, 0)]
    if changes[0][0] != 0:
        sys.exit("the probe's floor record does not begin at step 0")
    for (tau, busy, value), (end, _, _) in zip(changes, changes[1:]):
        occupied[tau:end] = bool(busy)
        gain[tau:end] = value

    # the detector registers in force, run by run, with the floor state carried over
    state = None
    references, clears = [], []
    bounds = [tau for tau, *_ in probe["floor_configs"]][1:] + [count]
    begin = 0
    for (_, floor_init, det_k, shift, gate, energy), end in zip(probe["floor_configs"], bounds):
        if end <= begin:
            continue
        config = detect.Config(floor_init, det_k, shift, gate, energy)
        if state is None:
            state = detect.FloorState.reset(floor_init)
        trace = detect.run_floor(detect.slice_statistics(stats, begin, end), config, occupied[begin:end], state,
                                 gain=gain[begin:end])
        references += [(tau + begin, *rest) for tau, *rest in trace.references]
        clears += [tau + begin for tau in trace.ref_clears]
        begin = end
    return detect.FloorTrace(None, None, None, None, references=references, ref_clears=clears)


def model_references(probe, trace, unit_references, cases):
    """The model's reference per burst, with the unit's SNR_REF register, checked against the unit's reference."""
    if len(probe["ref_at"]) < len(unit_references):
        sys.exit(f"{len(unit_references)} noise references but {len(probe['ref_at'])} first symbols recorded")
    references = []
    differing = []
    # bursts whose reference changed in the step that the lag decides
    close = 0
    for index, (register, (tau, since)) in enumerate(zip(unit_references, probe["ref_at"])):
        racc, age, ready, snr_ref = register
        done = tau if since >= REFERENCE_STEP_LAG else tau - 1
        model = detect.reference_at(trace, done) if done >= 0 else (0, 0, False)
        if done >= 0 and detect.reference_at(trace, done - 1 if done == tau else tau) != model:
            close += 1
        if (racc, age, bool(ready)) != model:
            differing.append(f"noise reference of burst {index} after floor step {done}: unit Racc {racc} age {age} "
                             f"ready {ready}, model Racc {model[0]} age {model[1]} ready {int(model[2])}")
        references.append(snr_model.Reference.from_register(snr_ref, *model))
    print(f"model chain: {len(references) - len(differing)} of {len(references)} noise references equal, "
          f"{close} taken next to a step that changed the reference")
    cases += differing[:1]
    return references


def bursts_for_snr(outcomes, events, fade_level, ring_ratio, references):
    """The SNR unit's input per banked burst: model values, the unit's abort point, fade bits and reference."""
    bursts = []
    cursor = 0
    taken = 0
    events = [e for e in events if e[0] != "drop"]
    for outcome in outcomes:
        if outcome.dropped:
            continue
        seen, abort, cursor = erh_sync_dump.burst_events(events, cursor)
        aborted = abort is not None
        symbols = outcome.result.symbols if outcome.result else []
        model_part = list(symbols[:len(seen)])
        if aborted and seen and seen[-1][1][:3] == [sync.SYM_PAYLOAD, 0, 0]:
            # the zero payload symbol that leads an early abort
            model_part = list(symbols[:len(seen) - 1]) + [(sync.SYM_PAYLOAD, 0, 0)]
        fade = [(desc >> sync.DESC_FADE_BIT) & 1 for _, _, desc in seen]
        desc = outcome.desc & ~(1 << sync.DESC_FADE_BIT)
        reference = None
        complete = aborted or (seen and seen[-1][1][4])
        # a burst still open when the run ends never had its reference line written
        if seen and (complete or taken < len(references)):
            if taken >= len(references):
                sys.exit("more bursts reached the SNR unit than noise references were recorded")
            reference = references[taken]
            taken += 1
        bursts.append(dict(kinds=[s[0] for s in model_part], xi=[s[1] for s in model_part],
                           xq=[s[2] for s in model_part], desc=desc | (fade[0] << sync.DESC_FADE_BIT if fade else 0),
                           sync_fade=fade, ring_ratio=ring_ratio, fade_level=fade_level, aborted=aborted,
                           reference=reference))
    if taken != len(references):
        sys.exit(f"{len(references)} noise references recorded for {taken} bursts")
    return bursts


def check_llrs(probe, bursts, width, cases):
    _, expected, _ = make_symbols.expected_lines(bursts, width)
    seen = probe["llr"]
    if len(seen) != len(expected):
        cases.append(f"{len(seen)} LLR events seen, the model chain gives {len(expected)}")
    equal = 0
    for n, (line, (code, values, desc)) in enumerate(zip(expected, seen)):
        words = line.split()
        if words[0] != code:
            cases.append(f"LLR event {n}: {'abort' if code == '1' else 'symbol'} seen, model "
                         f"{'abort' if words[0] == '1' else 'symbol'}")
            continue
        if code == "1":
            equal += 1
            continue
        want = [int(v) for v in words[1:8]]
        if values != want:
            cases.append(f"LLR event {n}: count first last llrs {values}, model {want}")
            continue
        if want[2] and desc != int(words[8], 16):
            cases.append(f"LLR event {n}: demap_desc {desc:017x}, model {words[8]}")
            continue
        equal += 1
    return equal, len(expected)


def read_report_fields(path):
    """Slot, outcome, ESN0_REF, ESN0 and FADE of every report, in the order they left."""
    if not path.exists():
        sys.exit(f"{path} is missing")
    fields = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 6 or words[0] != "fields":
            sys.exit(f"{path}:{number}: unparsed report line: {line}")
        fields.append(tuple(int(v) for v in words[1:]))
    return fields


OUTCOMES_MEASURED = (0, 1)


def check_report_fields(fields, bursts, width, cases):
    """ESN0_REF, ESN0 and FADE of each decoded or CRC-failed report against the model chain's burst of its slot."""
    results = []
    for burst in bursts:
        if burst["aborted"] or burst["reference"] is None:
            continue
        results.append([burst["desc"] & 0x3F, make_symbols.run_model(burst, width), False])
    missing = any(not hasattr(entry[1], "esn0_ref") for entry in results)
    if missing:
        # fails the run, while ESN0 and FADE are still compared
        cases.append("the SNR model's burst result has no esn0_ref, so ESN0_REF was not compared")
    equal = 0
    compared = 0
    for slot, outcome, esn0_ref, esn0, fade in fields:
        if outcome not in OUTCOMES_MEASURED:
            continue
        match = next((entry for entry in results if entry[0] == slot and not entry[2]), None)
        if match is None:
            cases.append(f"report of slot {slot} with outcome {outcome} has no complete burst in the model chain")
            continue
        match[2] = True
        result = match[1]
        compared += 1
        model_esn0 = result.esn0 - (1 << 16) if result.esn0 >= 1 << 15 else result.esn0
        seen = (esn0_ref, esn0, fade)
        want = (esn0_ref if missing else int(result.esn0_ref), model_esn0, int(result.fade))
        if seen != want:
            cases.append(f"report of slot {slot}: ESN0_REF {esn0_ref} ESN0 {esn0} FADE {fade}, model chain "
                         f"ESN0_REF {want[0]} ESN0 {want[1]} FADE {want[2]}")
            continue
        equal += 1
    return equal, compared, "ESN0 and FADE" if missing else "ESN0_REF, ESN0 and FADE"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--probe", required=True, help="probe.txt written by erh_llr_probe")
    parser.add_argument("--limit", type=int, default=10)
    args = parser.parse_args()

    probe = read_probe(pathlib.Path(args.probe))
    if probe["width"] is None or probe["config"] is None:
        sys.exit("the probe file has no width or no configuration line")
    if len(probe["config"]) != 5:
        sys.exit("the probe's configuration line needs five fields")
    sync_timing, sync_phase, fade_level, ring_ratio, _ = probe["config"]
    config = [sync.Config.from_registers(*values[:3], values[4]) for values in probe["configs"]]
    xi, xq, last = capture(probe)
    mi = detect.matched_filter(xi)
    mq = detect.matched_filter(xq)

    cases = []
    low, high = check_front(probe, xi, xq, cases)
    holds = check_holds(pathlib.Path(args.probe).with_name("holds.txt"), low, high, cases)
    filtered = check_filter(probe, mi, mq, cases)

    # bank answers in request order; a detection dropped at the full queue asks for none
    detections = probe["detections"]
    if len(probe["banks"]) != len(detections):
        sys.exit(f"{len(detections)} detections but {len(probe['banks'])} bank answers")
    for detection, (ok, _) in zip(detections, probe["banks"]):
        detection.bank_ok = bool(ok)
    outcomes = sync.run_stimulus(mi, mq, last, detections, config, [bank for _, bank in probe["banks"]])
    events, drops = sync_compare.split_drops(probe["events"])
    report = sync_compare.Comparison(drops)
    cursor = 0
    for index, outcome in enumerate(outcomes):
        cursor = sync_compare.compare_burst(index, outcome, events, cursor, report)
    if cursor != len(events) or report.drops:
        report.case(f"{len(events) - cursor} synchronizer events and {len(report.drops)} drops after the last burst")
    cases += report.cases

    unit_references = read_references(pathlib.Path(args.probe).parent / "snr_ref.txt")
    floor = run_floor_model(probe, xi, xq)
    references = model_references(probe, floor, unit_references, cases)
    bursts = bursts_for_snr(outcomes, probe["events"], fade_level, ring_ratio, references)
    equal, total = check_llrs(probe, bursts, probe["width"], cases)
    fields = read_report_fields(pathlib.Path(args.probe).with_name("report_fields.txt"))
    fields_equal, fields_compared, fields_named = check_report_fields(fields, bursts, probe["width"], cases)

    exact, adapted, discarded, steps = probe["front_summary"]
    print(f"front end: {exact} conditioned samples compared exactly, {adapted} under the AGC with {steps} gain "
          f"steps, {discarded} port samples discarded, {holds} bursts held at one gain")
    if probe.get("placed"):
        print("front end: settings changed with samples in flight took effect "
              + ", ".join(f"{n}" for n in probe["placed"]) + " samples after the last one conditioned before")
    if probe.get("front_unchecked"):
        print(f"front end: the last {probe['front_unchecked']} conditioned samples, from an overrun under the AGC "
              "on, were not compared")
    if probe.get("gain_steps"):
        print("gain steps at samples " + " ".join(str(t) for t in probe["gain_steps"][:40]))
    print(f"model chain: {filtered} filtered samples, {report.equal} of {report.symbols} synchronizer symbols "
          f"and {equal} of {total} LLR events equal over {len(detections)} detections")
    print(f"model chain: {fields_named} of {fields_equal} of {fields_compared} decoded and CRC-failed reports equal")
    for text in cases[:args.limit]:
        print("  " + text)
    if total == 0 or report.symbols == 0:
        print("model chain: nothing compared")
        return 1

    # the random traffic test lists its decoded blocks beside the probe for the model decode
    reports = pathlib.Path(args.probe).with_name("reports.txt")
    decoded = 0
    if reports.exists():
        decoded = subprocess.call([sys.executable, str(ROOT / "dv" / "top" / "model_decode.py"), "--probe",
                                   args.probe, "--reports", str(reports)])
    return 1 if cases or decoded else 0


if __name__ == "__main__":
    sys.exit(main())
