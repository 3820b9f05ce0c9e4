#!/usr/bin/env python3
"""Build matched-filter sample streams and expected symbols for tb_sync.

Bursts come from the model transmitter CLI. They are placed back to back with an
8-symbol guard, passed through the quantized matched filter and written with a
descriptor per burst. Expected symbols are derived from the transmitted coded
bits only.

Files written into --out:
  stim_mf.txt      one sample per line: i q last pause (last marks the input sample that ends a
                   capture, pause is the number of clocks without input after it)
  stim_bursts.txt  one burst per line: release slot uw_time phase modcod size len
                   bank_ok truncated offset freq symbols points ser_limit mer_limit
                   phase_limit fade (ser_limit in tenths of a percent, mer_limit in
                   hundredths of a dB, phase_limit in milliradians over 32 symbols,
                   fade 1 when a pilot block is faded, offset at 4096 per sample)
  stim_syms.txt    every burst's symbols in stream order: kind re im, scaled by 2^14
  stim_points.txt  every burst's constellation: count, then re im pairs scaled by 2^14
"""

import argparse
import json
import pathlib
import re
import subprocess
import sys
import tempfile

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
UW_BITS = 0xA93989C97B04922E7AC70BA00CBE0214
PILOT_BITS = 0x59BF
UW_SYMBOLS = 64
PILOT_SYMBOLS = 8
PILOT_PERIOD = 256
GUARD_SAMPLES = 16
FILTER_TAIL = 16
MF_SHIFT = 9
DETECT_LATENCY = 300
TIMING_SCALE = 4096
TAIL_PAUSE = 50000
FADE_GAIN = 0.1
SCALE = 1 << 14
KIND_UW, KIND_PILOT, KIND_PAYLOAD = 0, 1, 2


def read_rrc():
    text = (ROOT / "rtl" / "include" / "erh_rrc.vh").read_text()
    words = re.findall(r"10'h([0-9a-f]{3})", text)
    taps = [int(w, 16) - (1024 if int(w, 16) >= 512 else 0) for w in words]
    # the concatenation lists tap 24 first
    return np.array(taps[::-1], dtype=np.int64)


def qpsk(value, count):
    return np.array([((1 - 2 * ((value >> (2 * n)) & 1)) + 1j * (1 - 2 * ((value >> (2 * n + 1)) & 1))) / np.sqrt(2)
                     for n in range(count)])


def bits_per_symbol(modcod):
    return 2 if modcod <= 4 else 3 if modcod <= 8 else 4


def constellation(modcod, ratio):
    m = bits_per_symbol(modcod)
    points = {}
    for value in range(1 << m):
        bits = [(value >> (m - 1 - b)) & 1 for b in range(m)]
        points[tuple(bits)] = map_symbol(bits, ratio)
    return points


def map_symbol(bits, ratio):
    m = len(bits)
    if m == 2:
        return ((1 - 2 * bits[0]) + 1j * (1 - 2 * bits[1])) / np.sqrt(2)
    if m == 3:
        gray = [(0, 0, 0), (0, 0, 1), (0, 1, 1), (0, 1, 0), (1, 1, 0), (1, 1, 1), (1, 0, 1), (1, 0, 0)]
        return np.exp(1j * np.pi / 4 * gray.index(tuple(bits)))
    r1 = np.sqrt(16 / (4 + 12 * ratio ** 2))
    r2 = ratio * r1
    quadrant = [(0, 0), (1, 0), (1, 1), (0, 1)].index((bits[2], bits[3]))
    if (bits[0], bits[1]) == (1, 1):
        return r1 * np.exp(1j * (np.pi / 4 + quadrant * np.pi / 2))
    order = [(1, 0), (0, 0), (0, 1)] if quadrant % 2 == 0 else [(0, 1), (0, 0), (1, 0)]
    k = 3 * quadrant + order.index((bits[0], bits[1]))
    return r2 * np.exp(1j * (np.pi / 12 + k * np.pi / 6))


def stream_order(coded_bits, modcod, ratio):
    m = bits_per_symbol(modcod)
    bits = list(coded_bits)
    bits += [0] * (-len(bits) % m)
    payload = [map_symbol(bits[k:k + m], ratio) for k in range(0, len(bits), m)]
    order = [(KIND_UW, s) for s in qpsk(UW_BITS, UW_SYMBOLS)]
    pilot = qpsk(PILOT_BITS, PILOT_SYMBOLS)
    for start in range(0, len(payload), PILOT_PERIOD):
        segment = payload[start:start + PILOT_PERIOD]
        if len(segment) == PILOT_PERIOD:
            order += [(KIND_PILOT, s) for s in pilot]
        order += [(KIND_PAYLOAD, s) for s in segment]
    return order


def transmit(module, args, work):
    out = work / f"burst_{args['seed']}.txt"
    # option=value, so that a small negative value such as -4e-05 is not taken for an option
    command = [sys.executable, "-m", module, f"--modcod={args['modcod']}", f"--k={args['k']}",
               f"--esn0={args['esn0']}", f"--freq={args['freq']}", f"--timing={args['timing']}",
               f"--phase={args['phase']}", f"--seed={args['seed']}", f"--out={out}"]
    subprocess.run(command, check=True, cwd=ROOT)
    samples = np.loadtxt(out, dtype=np.int64).reshape(-1, 2)
    truth = json.loads(out.with_name(out.name + ".json").read_text())
    return samples[:, 0] + 1j * samples[:, 1], truth


def matched_filter(x, taps):
    centre = (len(taps) - 1) // 2
    out_i = np.convolve(x.real.astype(np.int64), taps)[centre:centre + len(x)]
    out_q = np.convolve(x.imag.astype(np.int64), taps)[centre:centre + len(x)]
    rounding = 1 << (MF_SHIFT - 1)
    out_i = np.clip((out_i + rounding) >> MF_SHIFT, -2047, 2047)
    out_q = np.clip((out_q + rounding) >> MF_SHIFT, -2047, 2047)
    return out_i + 1j * out_q


def arg_d(mf, t0):
    uw = qpsk(UW_BITS, UW_SYMBOLS) * np.sqrt(2)
    segments = []
    for j in range(16):
        segments.append(sum(mf[t0 + 2 * n] * np.conj(uw[n]) for n in range(4 * j, 4 * j + 4)))
    d = sum(segments[j] * np.conj(segments[j - 1]) for j in range(1, 16))
    return int(round(np.angle(d) / (2 * np.pi) * 4096)) % 4096


def ser_limit(modcod, esn0):
    """Allowed payload symbol errors in tenths of a percent.

    At 20 dB every QPSK and 8PSK decision must match. 16APSK keeps 0.5 percent
    there, because the synchronizer's own loss leaves its outer ring about
    three noise deviations from the decision line. At 10 dB the limits sit well
    above the symbol error rate of an ideal receiver (about 0.2, 9 and 23
    percent), so that only a synchronization fault fails them.
    """
    if esn0 >= 20.0:
        return 5 if modcod >= 9 else 0
    if esn0 < 5.0:
        return 1000
    return [20, 150, 350][0 if modcod <= 4 else 1 if modcod <= 8 else 2]


def phase_limit(modcod, esn0):
    """Largest phase error allowed over 32 symbols, in milliradians.

    Each pilot block's residual is an 8-symbol estimate, about 0.08 rad rms at
    10 dB, and the interpolation carries it into the payload next to the pilot,
    so the limit at 10 dB is near four of those. 16APSK adds the wander of a
    decision-directed loop that sees about a quarter of its decisions wrong.
    """
    if esn0 >= 20.0:
        return 150
    if esn0 < 5.0:
        # below a quarter turn, so that a QPSK slip of a whole point still fails
        return 1100
    return 300 if modcod <= 8 else 500


MODEL_SCENARIOS = {
    # QPSK 1/3 and 1/2 at K = 1,024 and 6,144, Es/N0 3 and -1 dB, offsets at the +-3 % ends and random
    "model_qpsk13": [(0, 1024, 3.0, 0.03), (0, 6144, 3.0, None), (0, 1024, -1.0, -0.03), (0, 6144, -1.0, None)],
    "model_qpsk12": [(1, 1024, 3.0, -0.03), (1, 6144, 3.0, 0.03), (1, 1024, -1.0, None), (1, 6144, -1.0, None)],
    "model_8psk": [(5, 1024, 10.0, 0.03), (6, 2048, 3.0, None), (7, 512, 10.0, -0.03), (8, 1024, 3.0, None)],
    "model_16apsk": [(9, 1024, 10.0, -0.03), (10, 6144, 10.0, None), (11, 512, 3.0, 0.03), (10, 1024, 3.0, None)],
}

# detections one to three samples off the UW start, with the UW timing fraction and the sample shift
CLAMP_BURSTS = [(1, 256, 20.0, 0.25, 2), (1, 256, 20.0, 0.5, -2), (0, 256, 10.0, 0.0, 1), (6, 512, 10.0, 0.75, 3),
                (10, 1024, 10.0, None, 0)]


def plan(scenario, rng):
    """Burst list: (modcod, k, esn0, bank_ok, truncate, capture_gap, fade, tail_end[, freq[, timing, shift]]).

    tail_end, when not None, is (offset, pause): the capture ends at the rounded UW start plus
    B + 15 + offset and the input stays silent for pause clocks after it, or (offset, pause, "uw")
    for a capture end at the rounded UW start plus offset. freq, when given and not None, replaces
    the random offset in cycles per symbol. timing, when not None, replaces the random UW fraction, and
    shift moves the detection by whole samples from the sample at or just before the UW start. fade is
    False, True for the first pilot block, or the index of the block to fade.
    """
    if scenario == "cut":
        # captures that end inside the pre-pass span, inside the UW and after it
        return [(1, 256, 10.0, True, False, 16, False, None),
                (0, 256, 10.0, True, False, 16, False, (100, 2000, "uw")),
                (1, 256, 10.0, True, False, 16, False, (139, 0, "uw")),
                (1, 256, 10.0, True, False, 16, False, (140, 2000, "uw")),
                (1, 256, 10.0, True, False, 16, False, (500, 0, "uw")),
                (1, 256, 10.0, True, False, 16, False, (600, 2000, "uw")),
                (6, 512, 10.0, True, False, 16, False, None)]
    if scenario == "prepass_clamp":
        return [(modcod, k, esn0, True, False, 16, False, None, None, timing, shift)
                for modcod, k, esn0, timing, shift in CLAMP_BURSTS]
    if scenario in MODEL_SCENARIOS:
        return [(modcod, k, esn0, True, False, 0, False, None, freq)
                for modcod, k, esn0, freq in MODEL_SCENARIOS[scenario]]
    if scenario == "tail":
        return [(1, 256, 10.0, True, False, 16, False, (-1, TAIL_PAUSE)),
                (1, 256, 10.0, True, False, 16, False, (0, TAIL_PAUSE)),
                (1, 256, 10.0, True, False, 16, False, (1, TAIL_PAUSE)),
                (1, 256, 10.0, True, False, 16, False, (0, 0)),
                (6, 512, 10.0, True, False, 16, False, None)]
    if scenario == "unit":
        bursts = [(1, 256, 10.0, True, False, 0, False), (6, 512, 10.0, True, False, 0, False),
                  (10, 1024, 10.0, True, False, 0, False), (2, 512, 10.0, False, False, 0, False),
                  (0, 256, 10.0, True, False, 0, False), (8, 512, 20.0, True, False, 0, False),
                  (11, 1024, 20.0, True, False, 0, False), (7, 256, 10.0, True, True, 0, False),
                  (3, 1024, 10.0, True, False, 200, False), (1, 1024, 10.0, True, False, 0, True)]
        return [burst + (None,) for burst in bursts]
    if scenario == "fade_hold":
        # a pilot block among the first ones and a symbol either side 20 dB down, at -1 and 8 dB
        return [(0, 1024, -1.0, True, False, 0, 0, None), (0, 1024, -1.0, True, False, 0, 1, None),
                (0, 1024, -1.0, True, False, 0, 3, None), (1, 2048, 8.0, True, False, 0, 0, None),
                (1, 2048, 8.0, True, False, 0, 1, None), (1, 2048, 8.0, True, False, 0, False, None)]
    if scenario == "fade_track":
        # a pilot block after the hold, or in a burst without one, faded while the loop tracks
        return [(0, 2048, 2.0, True, False, 0, 5, None), (1, 2048, 8.0, True, False, 0, 4, None),
                (6, 2048, 12.0, True, False, 0, 2, None), (10, 2048, 14.0, True, False, 0, 1, None),
                (10, 6144, 14.0, True, False, 0, 0, None), (0, 1024, 2.0, True, False, 0, 4, None)]
    if scenario == "hold_max":
        # the longest QPSK bursts back to back, every one with the longest hold
        return [(0, 6144, 10.0, True, False, 0, False, None) for _ in range(3)] + [
            (0, 6144, 3.0, True, False, 0, False, None), (1, 256, 10.0, True, False, 0, False, None)]
    if scenario == "hold_events":
        # a drop decided while the burst before it chooses, captures ending inside holds
        return [(0, 256, 10.0, True, False, 0, False, None),
                (1, 512, 10.0, False, False, 0, False, None),
                (1, 512, 10.0, True, False, 0, False, None),
                (1, 1024, 10.0, True, False, 16, False, (856, TAIL_PAUSE, "uw")),
                (0, 1024, 10.0, True, False, 16, False, (1284, 0, "uw")),
                (5, 1024, 10.0, True, False, 16, False, (856, TAIL_PAUSE, "uw")),
                (0, 1024, 10.0, True, False, 16, False, None)]
    if scenario == "hold_short":
        # no, one and two pilot blocks, where the hold ends with the burst
        return [(2, 256, 10.0, True, False, 0, False, None), (1, 256, 10.0, True, False, 0, False, None),
                (0, 256, 10.0, True, False, 0, False, None), (1, 512, 10.0, True, False, 0, False, None),
                (0, 384, 10.0, True, False, 0, False, None), (5, 256, 10.0, True, False, 0, False, None),
                (5, 512, 10.0, True, False, 0, False, None), (9, 1024, 10.0, True, False, 0, False, None)]
    if scenario == "lowsnr":
        return [(0, int(rng.choice([256, 512, 1024])), -1.0, True, False, 0, False, None) for _ in range(40)]
    bursts = []
    for n in range(24):
        modcod = int(rng.integers(0, 12))
        k = int(rng.choice([256, 512, 1024, 2048]))
        bursts.append((modcod, k, 10.0, bool(n % 11 != 5), n == 17, 200 if n == 18 else 0, n == 20, None))
    bursts.append((10, 6144, 10.0, True, False, 0, False, None))
    bursts.append((10, 6144, 10.0, True, False, 0, False, None))
    return bursts


def check_clamp(mf, rows):
    """Refuse a stimulus unless the normalized pre-pass numerator leaves 18 bits at both signs."""
    sys.path.insert(0, str(ROOT))
    from model.erh_model import sync as model

    xi = [int(v) for v in mf.real]
    xq = [int(v) for v in mf.imag]
    signs = set()
    for row in rows:
        energies = dict(zip((-1, 0, 1, 2), model.prepass(xi, xq, row["t0"]).energies))
        centre = 0 if max(energies[-1], energies[0]) >= max(energies[1], energies[2]) else 1
        num = energies[centre + 1] - energies[centre - 1]
        den = energies[centre] - min(energies[centre - 1], energies[centre + 1])
        if den <= 0:
            continue
        shift = den.bit_length() - 16
        normalized = num >> shift if shift >= 0 else num << -shift
        if normalized != model.clamp(normalized, 18):
            signs.add(1 if normalized > 0 else -1)
            print(f"burst at {row['t0']}: numerator {normalized} clamped, den {den}")
    if signs != {1, -1}:
        sys.exit("the pre-pass numerator is not clamped at both signs")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scenario", default="unit",
                        choices=["unit", "long", "lowsnr", "tail", "cut", "prepass_clamp", "fade_hold", "fade_track",
                                 "hold_max", "hold_events", "hold_short"] + list(MODEL_SCENARIOS))
    parser.add_argument("--tx-module", default="model.erh_model.tx")
    options = parser.parse_args()

    rng = np.random.default_rng(options.seed)
    out = pathlib.Path(options.out)
    out.mkdir(parents=True, exist_ok=True)
    taps = read_rrc()

    stream = [np.zeros(600, complex)]
    position = 600
    rows = []
    syms = []
    points_rows = []
    last_flags = {}
    pauses = {}
    with tempfile.TemporaryDirectory() as scratch:
        work = pathlib.Path(scratch)
        for index, burst in enumerate(plan(options.scenario, rng)):
            modcod, k, esn0, bank_ok, truncate, gap, fade, tail_end = burst[:8]
            freq = float(rng.uniform(-0.03, 0.03))
            if len(burst) > 8 and burst[8] is not None:
                freq = burst[8]
            timing = float(rng.uniform(0.0, 1.0))
            if tail_end is not None:
                # well away from half a sample, so that the rounded start is not in doubt
                timing = float(rng.uniform(0.1, 0.3))
            if len(burst) > 9 and burst[9] is not None:
                timing = burst[9]
            shift = burst[10] if len(burst) > 10 else 0
            args = dict(modcod=modcod, k=k, esn0=esn0, freq=round(freq, 5), timing=round(timing, 4),
                        phase=round(float(rng.uniform(-np.pi, np.pi)), 4), seed=options.seed * 1000 + index)
            samples, truth = transmit(options.tx_module, args, work)
            uw_start = float(truth["uw_start_sample"])
            burst_len = int(truth["burst_length"])
            ratio = float(truth["ring_ratio"])
            base = int(np.floor(uw_start))
            cut = samples[base - GUARD_SAMPLES // 2:base + burst_len + GUARD_SAMPLES // 2].copy()
            if fade is not False:
                # the pilot block (the first for True) and a symbol either side drop by 20 dB
                block = 0 if fade is True else fade
                first = GUARD_SAMPLES // 2 + 2 * (UW_SYMBOLS + PILOT_PERIOD + block * (PILOT_PERIOD + PILOT_SYMBOLS) - 1)
                cut[first:first + 2 * (PILOT_SYMBOLS + 2)] *= FADE_GAIN
            if gap:
                stream.append(np.zeros(gap, complex))
                position += gap
            true_start = position + GUARD_SAMPLES // 2 + (uw_start - base)
            stream.append(cut)
            # the detector's peak candidate is the sample at or just before the true UW start
            t0 = int(np.floor(true_start)) + shift
            if truncate:
                last_flags[position + GUARD_SAMPLES // 2 + burst_len // 2] = True
            if tail_end is not None:
                end_offset, pause_clocks = tail_end[:2]
                capture_end = int(np.floor(true_start + 0.5)) + end_offset
                if len(tail_end) < 3:
                    capture_end += burst_len + FILTER_TAIL - 1
                truncate = capture_end < int(np.floor(true_start + 0.5)) + burst_len + FILTER_TAIL - 1
                last_flags[capture_end] = True
                if pause_clocks:
                    pauses[capture_end] = pause_clocks
            order = stream_order([int(c) for c in truth["coded_bits"]], modcod, ratio)
            if 2 * len(order) != burst_len:
                sys.exit(f"burst {index}: framing gives {2 * len(order)} samples, truth says {burst_len}")
            rows.append(dict(slot=index % 64, t0=t0, modcod=modcod, size=int(truth["size_index"]), len=burst_len,
                             bank_ok=int(bank_ok), truncated=int(truncate),
                             offset=int(round((true_start - t0) * TIMING_SCALE)), freq=int(round(freq * 65536)),
                             symbols=len(order), ser=ser_limit(modcod, esn0), mer=int(round((esn0 - 2.0) * 100)),
                             phase_limit=phase_limit(modcod, esn0), fade=int(fade is not False)))
            syms.append(order)
            points = list(constellation(modcod, ratio).values())
            points_rows.append(points)
            position += len(cut)
            if tail_end is not None and capture_end >= position:
                stream.append(np.zeros(capture_end + 1 - position, complex))
                position = capture_end + 1
    stream.append(np.zeros(400, complex))
    x = np.concatenate(stream)
    mf = matched_filter(np.round(x), taps)
    last = np.zeros(len(mf), dtype=int)
    pause = np.zeros(len(mf), dtype=int)
    for t in last_flags:
        last[t] = 1
    for t, clocks in pauses.items():
        pause[t] = clocks
    last[-1] = 1

    for row in rows:
        row["phase"] = arg_d(mf, row["t0"])
        row["release"] = row["t0"] + DETECT_LATENCY
    if options.scenario == "prepass_clamp":
        check_clamp(mf, rows)

    with open(out / "stim_mf.txt", "w") as f:
        for value, flag, clocks in zip(mf, last, pause):
            f.write(f"{int(value.real)} {int(value.imag)} {flag} {clocks}\n")
    with open(out / "stim_bursts.txt", "w") as f:
        for row, points in zip(rows, points_rows):
            f.write(f"{row['release']} {row['slot']} {row['t0']} {row['phase']} {row['modcod']} {row['size']} "
                    f"{row['len']} {row['bank_ok']} {row['truncated']} {row['offset']} {row['freq']} "
                    f"{row['symbols']} {len(points)} {row['ser']} {row['mer']} {row['phase_limit']} {row['fade']}\n")
    with open(out / "stim_syms.txt", "w") as f:
        for order in syms:
            for kind, value in order:
                f.write(f"{kind} {int(round(value.real * SCALE))} {int(round(value.imag * SCALE))}\n")
    with open(out / "stim_points.txt", "w") as f:
        for points in points_rows:
            f.write(" ".join(f"{int(round(p.real * SCALE))} {int(round(p.imag * SCALE))}" for p in points) + "\n")
    print(f"{len(rows)} bursts, {len(mf)} samples written to {out}")


if __name__ == "__main__":
    main()
