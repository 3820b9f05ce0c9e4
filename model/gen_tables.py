#!/usr/bin/env python3
"""Generate and check the constant tables in rtl/include."""

import argparse
import filecmp
import math
import os
import sys
import tempfile

import numpy as np

from erh_model import air
from erh_model import snr_demap

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
INCLUDE_DIR = os.path.join(ROOT, "rtl", "include")
DOC_PATH = os.path.join(ROOT, "doc", "air_interface.rst")
GENERATOR = "model/gen_tables.py"

BLOCK_SIZES = (
    256, 320, 384, 448, 512, 576, 640, 768,
    896, 1024, 1152, 1280, 1408, 1536, 1792, 2048,
    2304, 2560, 2816, 3072, 3328, 3584, 3840, 4096,
    4352, 4608, 4864, 5120, 5376, 5632, 5888, 6144,
)
ENGINE_COUNTS = (8, 4, 2)

# pairs up to this cyclic index distance enter the spread
SPREAD_SPAN = 128

# nonlinearity k / gcd(2 f2, k) floor, which keeps the search off the
# near-linear interleavers that maximize spread but have poor distance
MIN_NONLINEARITY = 4

# modcod index -> (bits per symbol, puncturing period)
MODCODS = (
    (2, 1), (2, 2), (2, 4), (2, 6), (2, 8),
    (3, 2), (3, 4), (3, 6), (3, 8),
    (4, 4), (4, 6), (4, 8),
)
UW_SYMBOLS = 64
PILOT_SYMBOLS = 8
PILOT_PERIOD = 256
TAIL_BITS = 12

RRC_TAPS = air.RRC_TAPS
RRC_ROLLOFF = air.RRC_ROLLOFF
RRC_SAMPLES_PER_SYMBOL = air.SAMPLES_PER_SYMBOL
RRC_COEFF_WIDTH = 10
SNR_GAIN_ENTRIES = 64

CRC_POLY = 0x864CFB
CRC_INIT = 0xFFFFFF
CRC_WIDTH = 24
CRC_MASK = (1 << CRC_WIDTH) - 1
CRC_FOLD_BITS = 32
CRC_ENGINE_LOG2 = (0, 1, 2, 3, 4)
CRC_SPLITS = (2, 4, 8, 16)


def min_spread(k):
    return math.isqrt(k)


# interleaver

def qpp(k, f1, f2):
    x = np.arange(k, dtype=np.int64)
    return (f1 * x + f2 * x * x) % k


def spread(k, f1, f2):
    """min of d + |pi(i + d) - pi(i)| over i and 1 <= d <= SPREAD_SPAN, both cyclic.

    pi(i + d) - pi(i) = f1 d + f2 d^2 + 2 f2 d i (mod k), and as i runs over Z_k
    the last term takes every multiple of g = gcd(2 f2 d, k), so the closest
    approach for one d is the cyclic distance of f1 d + f2 d^2 to that lattice.
    """
    return int(spread_vector(k, np.array([f1]), np.array([f2]))[0])


def spread_vector(k, f1, f2, span=SPREAD_SPAN, floor=None):
    f1 = np.asarray(f1, dtype=np.int64)
    f2 = np.asarray(f2, dtype=np.int64)
    best = np.full(f1.shape, np.iinfo(np.int64).max, dtype=np.int64)
    alive = np.arange(f1.size)
    for d in range(1, min(span, k // 2) + 1):
        a1 = f1[alive]
        a2 = f2[alive]
        g = np.gcd(2 * a2 * d, k)
        r = (a1 * d + a2 * d * d) % g
        best[alive] = np.minimum(best[alive], d + np.minimum(r, g - r))
        if floor is not None:
            alive = alive[best[alive] >= floor]
            if alive.size == 0:
                break
    return best


def prime_factors(n):
    factors = []
    p = 2
    while p * p <= n:
        if n % p == 0:
            factors.append(p)
            while n % p == 0:
                n //= p
        p += 1
    if n > 1:
        factors.append(n)
    return factors


def nonlinearity(k, f2):
    return k // np.gcd(2 * np.asarray(f2, dtype=np.int64), k)


def search_coefficients(k):
    """Best (f1, f2) by spread, then nonlinearity, then the smallest f2 and f1.

    (f1, f2) and (k - f1, k - f2) give mirrored permutations of equal spread,
    so f2 is kept to the lower half.
    """
    radical = math.prod(prime_factors(k))
    f1_values = np.array([f for f in range(1, k) if math.gcd(f, k) == 1], dtype=np.int64)
    f2_values = np.arange(radical, k // 2 + 1, radical, dtype=np.int64)
    f2_values = f2_values[nonlinearity(k, f2_values) >= MIN_NONLINEARITY]
    f1_grid, f2_grid = np.meshgrid(f1_values, f2_values)
    f1_all = f1_grid.ravel()
    f2_all = f2_grid.ravel()

    # a strided sample sets the bar for the full pass
    sample = np.arange(0, f1_all.size, max(1, f1_all.size // 4000))
    floor = int(spread_vector(k, f1_all[sample], f2_all[sample]).max())

    result = spread_vector(k, f1_all, f2_all, floor=floor)
    top = result.max()
    winners = np.flatnonzero(result == top)
    order = np.lexsort((f1_all[winners], f2_all[winners],
                        -nonlinearity(k, f2_all[winners])))
    pick = winners[order[0]]
    return int(f1_all[pick]), int(f2_all[pick]), int(top)


def check_size(k, f1, f2):
    errors = []
    pi = qpp(k, f1, f2)
    if np.unique(pi).size != k:
        errors.append(f"K={k}: not a permutation")
    for engines in ENGINE_COUNTS:
        lane_length = k // engines
        if lane_length * engines != k:
            errors.append(f"K={k}: {engines} lanes do not divide the block")
            continue
        lanes = pi.reshape(engines, lane_length) // lane_length
        if not np.all(np.sort(lanes, axis=0) == np.arange(engines)[:, None]):
            errors.append(f"K={k}: lane conflict with {engines} engines")
    if spread(k, f1, f2) < min_spread(k):
        errors.append(f"K={k}: spread below {min_spread(k)}")
    if nonlinearity(k, f2) < MIN_NONLINEARITY:
        errors.append(f"K={k}: nonlinearity below {MIN_NONLINEARITY}")
    return errors


def block_table():
    return [(k,) + search_coefficients(k) for k in BLOCK_SIZES]


# burst length

def burst_length(modcod, k):
    bits, period = MODCODS[modcod]
    positions = np.arange(k)
    if period == 1:
        kept = 2 * k
    else:
        kept = np.count_nonzero(positions % period == 0)
        kept += np.count_nonzero(positions % period == period // 2)
    coded = k + int(kept) + TAIL_BITS
    symbols = -(-coded // bits)
    return 2 * (UW_SYMBOLS + symbols + PILOT_SYMBOLS * (symbols // PILOT_PERIOD))


# matched filter

def rrc_taps(taps=RRC_TAPS, rolloff=RRC_ROLLOFF, sps=RRC_SAMPLES_PER_SYMBOL):
    """RRC response at t = (n - centre) / sps symbols."""
    return air.rrc_pulse((np.arange(taps) - (taps - 1) / 2) / sps, rolloff)


def rrc_quantized():
    h = rrc_taps()
    peak = 2 ** (RRC_COEFF_WIDTH - 1) - 1
    return [int(v) for v in np.floor(h / h.max() * peak + 0.5)]


# crc-24 over gf(2), bit i of a register is the coefficient of x^i

def crc_times_x(register):
    carry = register >> (CRC_WIDTH - 1)
    return ((register << 1) & CRC_MASK) ^ (CRC_POLY if carry else 0)


def crc_power(n):
    register = 1
    for _ in range(n):
        register = crc_times_x(register)
    return register


def crc_serial(register, bits):
    for bit in bits:
        feedback = bit ^ (register >> (CRC_WIDTH - 1))
        register = ((register << 1) & CRC_MASK) ^ (CRC_POLY if feedback else 0)
    return register


def crc_multiply(a, b):
    product = 0
    for j in range(CRC_WIDTH):
        if (b >> j) & 1:
            product ^= a
        a = crc_times_x(a)
    return product


def crc_rows(columns):
    return [sum(((columns[j] >> b) & 1) << j for j in range(len(columns)))
            for b in range(CRC_WIDTH)]


def crc_shift_rows(n):
    # row b selects the state bits that reach bit b of x^n times the state
    column = crc_power(n)
    columns = []
    for _ in range(CRC_WIDTH):
        columns.append(column)
        column = crc_times_x(column)
    return crc_rows(columns)


def crc_fold_rows():
    state = crc_rows([crc_serial(1 << j, [0] * CRC_FOLD_BITS) for j in range(CRC_WIDTH)])
    word = []
    for j in range(CRC_FOLD_BITS):
        bits = [0] * CRC_FOLD_BITS
        bits[j] = 1
        word.append(crc_serial(0, bits))
    return state, crc_rows(word)


def crc_padding(lane):
    return -lane % CRC_FOLD_BITS


def crc_target(k, engines):
    lane = k // engines
    return crc_multiply(crc_power(k + crc_padding(lane)), CRC_INIT)


def crc_combine(bits, engines):
    """Lane-parallel CRC as the decoder forms it, for the check below."""
    k = len(bits)
    lane = k // engines
    width = lane + crc_padding(lane)
    fold_state, fold_word = crc_fold_rows()
    states = []
    for engine in range(engines):
        padded = list(bits[engine * lane:(engine + 1) * lane]) + [0] * crc_padding(lane)
        state = 0
        for start in range(0, width, CRC_FOLD_BITS):
            window = sum(b << j for j, b in enumerate(padded[start:start + CRC_FOLD_BITS]))
            state = sum((parity(state & fold_state[b]) ^ parity(window & fold_word[b])) << b
                        for b in range(CRC_WIDTH))
            state &= CRC_MASK
        states.append(state)
    group = 1
    while len(states) > 1:
        rows = crc_shift_rows(lane * group)
        states = [sum(parity(states[2 * i] & rows[b]) << b for b in range(CRC_WIDTH))
                  ^ states[2 * i + 1] for i in range(len(states) // 2)]
        group *= 2
    return states[0] == crc_target(k, engines)


def parity(value):
    return bin(value).count("1") & 1


# verilog writers

def header():
    return f"// generated by {GENERATOR}, do not edit\n"


def write_table(path, lines):
    # the pragmas go in the file because Verilator applies a control file to its first inclusion only
    fenced = lines[:2] + [
        "// constant table, left out of coverage because no test needs to read every entry\n",
        "/* verilator coverage_off */\n",
    ] + lines[2:] + ["/* verilator coverage_on */\n"]
    with open(path, "w") as handle:
        handle.writelines(fenced)


def write_blocksize(path, table):
    lines = [header(), "// include inside a module body\n\n"]
    lines.append("localparam ERH_SIZE_COEFF_WIDTH = 13;\n")
    lines.append(f"localparam ERH_SIZE_MIN_K = {table[0][0]};\n")
    lines.append(f"localparam ERH_SIZE_MAX_K = {table[-1][0]};\n")
    lines.append("\n// information block size in bits\n")
    for index, (k, _, _, _) in enumerate(table):
        lines.append(f"localparam [15:0] ERH_SIZE_K_{index:02d} = 16'd{k};\n")

    for name, column in (("k", 0), ("f1", 1), ("f2", 2)):
        lines.append(f"\nfunction [15:0] erh_size_{name};\n")
        lines.append("  input [4:0] index;\n")
        lines.append("  begin\n")
        lines.append("    case (index)\n")
        for index, row in enumerate(table):
            value = f"ERH_SIZE_K_{index:02d}" if column == 0 else f"16'd{row[column]}"
            lines.append(f"      5'd{index}: erh_size_{name} = {value};\n")
        lines.append(f"      default: erh_size_{name} = 16'd0;\n")
        lines.append("    endcase\n")
        lines.append("  end\n")
        lines.append("endfunction\n")

    lines.append("\n// {valid, index} of a block size in bits\n")
    lines.append("function [5:0] erh_size_lookup_valid_index;\n")
    lines.append("  input [15:0] kbits;\n")
    lines.append("  begin\n")
    lines.append("    case (kbits)\n")
    for index in range(len(table)):
        lines.append(f"      ERH_SIZE_K_{index:02d}: erh_size_lookup_valid_index = {{1'b1, 5'd{index}}};\n")
    lines.append("      default: erh_size_lookup_valid_index = 6'd0;\n")
    lines.append("    endcase\n")
    lines.append("  end\n")
    lines.append("endfunction\n")
    write_table(path, lines)


def write_burstlen(path, table):
    lines = [header(), "// include inside a module body\n\n"]
    lines.append("// burst length in samples, uw and pilots included\n")
    lines.append("function [15:0] erh_burst_len;\n")
    lines.append("  input [3:0] modcod;\n")
    lines.append("  input [4:0] size;\n")
    lines.append("  begin\n")
    lines.append("    case ({modcod, size})\n")
    for modcod in range(len(MODCODS)):
        for index, row in enumerate(table):
            length = burst_length(modcod, row[0])
            lines.append(f"      {{4'd{modcod}, 5'd{index}}}: erh_burst_len = 16'd{length};\n")
    lines.append("      default: erh_burst_len = 16'd0;\n")
    lines.append("    endcase\n")
    lines.append("  end\n")
    lines.append("endfunction\n")
    write_table(path, lines)


def write_rrc(path):
    taps = rrc_quantized()
    mask = (1 << RRC_COEFF_WIDTH) - 1
    lines = [header(), "// include inside a module body\n\n"]
    lines.append("// rrc roll-off 0.2 at 2 samples per symbol, scaled so that the centre tap\n")
    lines.append("// is 511 and rounded to nearest, tap n at [n*10 +: 10]\n")
    lines.append("// taps 0 to 24: " + " ".join(str(v) for v in taps) + "\n")
    lines.append(f"localparam ERH_RRC_COEFF_WIDTH = {RRC_COEFF_WIDTH};\n")
    lines.append(f"localparam [{RRC_TAPS}*{RRC_COEFF_WIDTH}-1:0] ERH_RRC_COEFF = {{\n")
    for n in reversed(range(RRC_TAPS)):
        tail = "," if n else ""
        lines.append(f"  {RRC_COEFF_WIDTH}'h{taps[n] & mask:03x}{tail}\n")
    lines.append("};\n")
    write_table(path, lines)


def interpolator_noise_gain(mu, taps):
    """Noise power of the cubic interpolant at mu over the filter output's."""
    total = sum(v * v for v in taps)
    rho = [sum(taps[n] * taps[n + k] for n in range(len(taps) - k)) / total for k in range(4)]
    weights = [-mu * (mu - 1) * (mu - 2) / 6, (mu + 1) * (mu - 1) * (mu - 2) / 2,
               -(mu + 1) * mu * (mu - 2) / 2, (mu + 1) * mu * (mu - 1) / 6]
    return sum(weights[i] * weights[j] * rho[abs(i - j)] for i in range(4) for j in range(4))


def snr_gain_table():
    taps = rrc_quantized()
    return [int(math.floor(32768 * interpolator_noise_gain((j + 0.5) / SNR_GAIN_ENTRIES, taps) + 0.5))
            for j in range(SNR_GAIN_ENTRIES)]


def write_snr_gain(path):
    table = snr_gain_table()
    lines = [header(), "// include inside a module body\n\n"]
    lines.append("// noise power gain of the cubic interpolator at mu = (j + 1/2) / 64 on the\n")
    lines.append("// matched-filter output, unsigned with 15 fraction bits\n")
    lines.append("function [15:0] erh_snr_gain;\n")
    lines.append("  input [5:0] index;\n")
    lines.append("  begin\n")
    lines.append("    case (index)\n")
    for j, value in enumerate(table):
        label = "default" if j == SNR_GAIN_ENTRIES - 1 else f"6'd{j}"
        lines.append(f"      {label}: erh_snr_gain = 16'd{value};\n")
    lines.append("    endcase\n")
    lines.append("  end\n")
    lines.append("endfunction\n")
    write_table(path, lines)


def write_stopcrc(path, table):
    digits = CRC_WIDTH * CRC_WIDTH // 4
    fold_state, fold_word = crc_fold_rows()
    lines = [header(), "// include inside a module body\n\n"]
    lines.append("// 32-bit fold of a window into a crc-24 state, bit b of the new state is the\n")
    lines.append("// parity of the state under word b of the first mask and the window under\n")
    lines.append("// word b of the second\n")
    lines.append(f"localparam ERH_CRC_FOLD_BITS = {CRC_FOLD_BITS};\n")
    value = sum(row << (CRC_WIDTH * b) for b, row in enumerate(fold_state))
    lines.append(f"localparam [{CRC_WIDTH}*{CRC_WIDTH}-1:0] ERH_CRC_FOLD_STATE = "
                 f"{CRC_WIDTH * CRC_WIDTH}'h{value:0{digits}x};\n")
    value = sum(row << (CRC_FOLD_BITS * b) for b, row in enumerate(fold_word))
    lines.append(f"localparam [{CRC_WIDTH}*{CRC_FOLD_BITS}-1:0] ERH_CRC_FOLD_WORD = "
                 f"{CRC_WIDTH * CRC_FOLD_BITS}'h{value:0{CRC_WIDTH * CRC_FOLD_BITS // 4}x};\n")

    lines.append("\n// rows of the product with x^(K / 2^(split + 1)), word b selects the state\n")
    lines.append("// bits that reach bit b\n")
    lines.append(f"function [{CRC_WIDTH}*{CRC_WIDTH}-1:0] erh_crc_shift;\n")
    lines.append("  input [1:0] split;\n")
    lines.append("  input [4:0] size;\n")
    lines.append("  begin\n")
    lines.append("    case ({split, size})\n")
    for split, divisor in enumerate(CRC_SPLITS):
        for index, row in enumerate(table):
            rows = crc_shift_rows(row[0] // divisor)
            value = sum(r << (CRC_WIDTH * b) for b, r in enumerate(rows))
            lines.append(f"      {{2'd{split}, 5'd{index}}}: erh_crc_shift = "
                         f"{CRC_WIDTH * CRC_WIDTH}'h{value:0{digits}x};\n")
    lines.append(f"      default: erh_crc_shift = {CRC_WIDTH * CRC_WIDTH}'d0;\n")
    lines.append("    endcase\n")
    lines.append("  end\n")
    lines.append("endfunction\n")

    lines.append("\n// root of the lane tree for a block that passes the crc, x^(K + P) times the\n")
    lines.append("// start value, P the padding of the lane's last window\n")
    lines.append("function [23:0] erh_crc_target;\n")
    lines.append("  input [2:0] engines_log2;\n")
    lines.append("  input [4:0] size;\n")
    lines.append("  begin\n")
    lines.append("    case ({engines_log2, size})\n")
    for engines_log2 in CRC_ENGINE_LOG2:
        for index, row in enumerate(table):
            target = crc_target(row[0], 1 << engines_log2)
            lines.append(f"      {{3'd{engines_log2}, 5'd{index}}}: erh_crc_target = 24'h{target:06x};\n")
    lines.append("      default: erh_crc_target = 24'd0;\n")
    lines.append("    endcase\n")
    lines.append("  end\n")
    lines.append("endfunction\n")
    write_table(path, lines)


def rst_table(table):
    rows = [("index", "K", "f1", "f2", "spread")]
    rows += [(str(index),) + tuple(str(v) for v in row) for index, row in enumerate(table)]
    widths = [max(len(r[c]) for r in rows) for c in range(5)]
    rule = " ".join("=" * w for w in widths)

    def line(row):
        return " ".join(row[c].ljust(widths[c]) for c in range(5)).rstrip()

    text = [rule, line(rows[0]), rule] + [line(row) for row in rows[1:]] + [rule]
    return "\n".join(text) + "\n"


def write_snr_decision(path, table):
    lines = [header(), "// include inside a module body\n\n"]
    lines.append("// wrong-decision bias of the 16APSK decision estimate in log2 units of 1/4096,\n")
    lines.append(f"// entry j at an estimate of {snr_demap.DECISION_BASE} + {1 << snr_demap.DECISION_SHIFT} j, "
                 f"RING_RATIO {snr_demap.DECISION_RING_RATIO}\n")
    lines.append("function [12:0] erh_snr_decision;\n")
    lines.append("  input [4:0] index;\n")
    lines.append("  begin\n")
    lines.append("    case (index)\n")
    for j, value in enumerate(table):
        label = "default" if j == len(table) - 1 else f"5'd{j}"
        lines.append(f"      {label}: erh_snr_decision = 13'd{value};\n")
    lines.append("    endcase\n")
    lines.append("  end\n")
    lines.append("endfunction\n")
    with open(path, "w") as handle:
        handle.writelines(lines)


def generate(out_dir):
    table = block_table()
    write_blocksize(os.path.join(out_dir, "erh_blocksize.vh"), table)
    write_burstlen(os.path.join(out_dir, "erh_burstlen.vh"), table)
    write_rrc(os.path.join(out_dir, "erh_rrc.vh"))
    write_stopcrc(os.path.join(out_dir, "erh_stopcrc.vh"), table)
    write_snr_gain(os.path.join(out_dir, "erh_snr_gain.vh"))
    write_snr_decision(os.path.join(out_dir, "erh_snr_decision.vh"), snr_demap.decision_table())
    return table


def check_table(table):
    errors = []
    sizes = [row[0] for row in table]
    if len(sizes) != 32 or len(set(sizes)) != 32 or sizes != sorted(sizes):
        errors.append("expected 32 distinct sizes in increasing order")
    for k in sizes:
        if k % 64 or not 256 <= k <= 6144:
            errors.append(f"K={k}: not a multiple of 64 in 256..6144")
    for k in (256, 1024, 2048, 6144):
        if k not in sizes:
            errors.append(f"K={k} missing")
    if sum(k <= 2048 for k in sizes) < 14:
        errors.append("fewer than 14 sizes up to 2048")
    for k, f1, f2, achieved in table:
        errors += check_size(k, f1, f2)
        if spread(k, f1, f2) != achieved:
            errors.append(f"K={k}: spread mismatch")
    taps = rrc_quantized()
    if taps != taps[::-1]:
        errors.append("rrc taps not symmetric")
    limit = 2 ** (RRC_COEFF_WIDTH - 1)
    if any(not -limit <= v < limit for v in taps):
        errors.append("rrc tap out of range")
    for modcod in range(len(MODCODS)):
        for k in sizes:
            if not 0 < burst_length(modcod, k) < 1 << 16:
                errors.append(f"burst length out of range, modcod {modcod} K={k}")
    errors += check_stopcrc(sizes)
    return errors


def check_stopcrc(sizes):
    # the lane-parallel form must agree with the serial crc on passing and failing blocks
    errors = []
    generator = np.random.default_rng(24)
    for k in sizes[::5] + [sizes[1], sizes[-1]]:
        for engines_log2 in CRC_ENGINE_LOG2:
            engines = 1 << engines_log2
            payload = [int(b) for b in generator.integers(0, 2, k - CRC_WIDTH)]
            register = crc_serial(CRC_INIT, payload)
            block = payload + [(register >> (CRC_WIDTH - 1 - j)) & 1 for j in range(CRC_WIDTH)]
            if crc_serial(CRC_INIT, block) != 0 or not crc_combine(block, engines):
                errors.append(f"K={k}, {engines} engines: crc pass not recognized")
            flipped = list(block)
            flipped[int(generator.integers(0, k))] ^= 1
            if crc_combine(flipped, engines):
                errors.append(f"K={k}, {engines} engines: crc failure not recognized")
    return errors


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true",
                        help="compare a fresh generation with the committed files")
    parser.add_argument("--out", default=INCLUDE_DIR, help="output folder")
    parser.add_argument("--rst", action="store_true", help="print the block-size table")
    args = parser.parse_args()

    # a fresh generation in a scratch folder must equal the committed files
    if args.check:
        with tempfile.TemporaryDirectory() as scratch:
            table = generate(scratch)
            errors = check_table(table)
            for name in ("erh_blocksize.vh", "erh_burstlen.vh", "erh_rrc.vh", "erh_stopcrc.vh",
                         "erh_snr_gain.vh", "erh_snr_decision.vh"):
                committed = os.path.join(INCLUDE_DIR, name)
                if not os.path.exists(committed):
                    errors.append(f"{name} missing")
                elif not filecmp.cmp(committed, os.path.join(scratch, name), shallow=False):
                    errors.append(f"{name} differs from a fresh generation")
        if snr_demap.decision_table() != snr_demap.DECISION_TABLE:
            errors.append("DECISION_TABLE of the SNR model differs from a fresh generation")
        with open(DOC_PATH) as handle:
            if rst_table(table) not in handle.read():
                errors.append("block-size table in the air interface document is stale")
        for message in errors:
            print("FAIL:", message)
        print("gen_tables check", "failed" if errors else "passed")
        return 1 if errors else 0

    table = generate(args.out)
    errors = check_table(table)
    for message in errors:
        print("FAIL:", message)
    if args.rst:
        sys.stdout.write(rst_table(table))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
