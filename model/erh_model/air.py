"""Air interface: CRC, turbo encoder, puncturing, mapping, framing, shaping, channel."""

import math
import os
import re

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
INCLUDE_DIR = os.path.join(ROOT, "rtl", "include")

# modcod index -> (bits per symbol, puncturing period)
MODCODS = (
    (2, 1), (2, 2), (2, 4), (2, 6), (2, 8),
    (3, 2), (3, 4), (3, 6), (3, 8),
    (4, 4), (4, 6), (4, 8),
)
RATE_PERIODS = {"1/3": 1, "1/2": 2, "2/3": 4, "3/4": 6, "4/5": 8}

UW_BITS = 0xA93989C97B04922E7AC70BA00CBE0214
PILOT_BITS = 0x59BF
UW_SYMBOLS = 64
PILOT_SYMBOLS = 8
PILOT_PERIOD = 256
TAIL_BITS = 12
CRC_POLY = 0x864CFB
CRC_INIT = 0xFFFFFF
CRC_WIDTH = 24

RRC_TAPS = 25
RRC_ROLLOFF = 0.2
SAMPLES_PER_SYMBOL = 2
FILTER_TAIL = 16
SAMPLE_WIDTH = 12

# 91 / 32, the nearest RING_RATIO register value to 2.85
DEFAULT_RING_RATIO = 91 / 32


# block sizes, read back from the generated table

def block_sizes():
    """List of (K, f1, f2) in size-index order."""
    path = os.path.join(INCLUDE_DIR, "erh_blocksize.vh")
    with open(path) as handle:
        text = handle.read()
    sizes = [int(v) for v in re.findall(r"ERH_SIZE_K_\d+ = 16'd(\d+);", text)]
    f1 = [int(v) for v in re.findall(r"5'd\d+: erh_size_f1 = 16'd(\d+);", text)]
    f2 = [int(v) for v in re.findall(r"5'd\d+: erh_size_f2 = 16'd(\d+);", text)]
    if not (len(sizes) == len(f1) == len(f2) == 32):
        raise ValueError(f"cannot parse {path}")
    return list(zip(sizes, f1, f2))


def size_index(k):
    for index, (size, _, _) in enumerate(block_sizes()):
        if size == k:
            return index
    raise ValueError(f"K={k} is not a listed block size")


def qpp(k, f1, f2):
    x = np.arange(k, dtype=np.int64)
    return (f1 * x + f2 * x * x) % k


# crc and turbo code

def crc24(bits):
    register = CRC_INIT
    for bit in bits:
        feedback = int(bit) ^ (register >> 23)
        register = ((register << 1) & 0xFFFFFF) ^ (CRC_POLY if feedback else 0)
    return np.array([(register >> n) & 1 for n in range(23, -1, -1)], dtype=np.int8)


def add_crc(payload):
    return np.concatenate([np.asarray(payload, dtype=np.int8), crc24(payload)])


def rsc_encode(u):
    """Parity of one constituent encoder and its tail (x, z) for three steps."""
    r1 = r2 = r3 = 0
    parity = np.empty(len(u), dtype=np.int8)
    for n, bit in enumerate(u):
        a = int(bit) ^ r2 ^ r3
        parity[n] = a ^ r1 ^ r3
        r1, r2, r3 = a, r1, r2
    tail = []
    for _ in range(3):
        x = r2 ^ r3
        tail += [x, r1 ^ r3]
        r1, r2, r3 = 0, r1, r2
    return parity, np.array(tail, dtype=np.int8)


def turbo_encode(u, f1, f2):
    k = len(u)
    pi = qpp(k, f1, f2)
    z1, tail1 = rsc_encode(u)
    z2, tail2 = rsc_encode(u[pi])
    return z1, z2, np.concatenate([tail1, tail2])


def kept_parity(k, period):
    positions = np.arange(k)
    if period == 1:
        return np.ones(k, bool), np.ones(k, bool)
    return positions % period == 0, positions % period == period // 2


def coded_stream(u, z1, z2, tail, period):
    """Coded bits in transmission order, without padding."""
    keep1, keep2 = kept_parity(len(u), period)
    columns = np.stack([u, z1, z2], axis=1)
    mask = np.stack([np.ones(len(u), bool), keep1, keep2], axis=1)
    return np.concatenate([columns[mask], tail]).astype(np.int8)


def depuncture(stream, k, period):
    """Split a coded-order stream (pads may follow) into sys, par1, par2, tail.

    Punctured parity positions read 0.
    """
    keep1, keep2 = kept_parity(k, period)
    mask = np.stack([np.ones(k, bool), keep1, keep2], axis=1)
    count = int(mask.sum())
    columns = np.zeros((k, 3), dtype=np.asarray(stream).dtype)
    columns[mask] = stream[:count]
    return columns[:, 0], columns[:, 1], columns[:, 2], np.asarray(stream[count:count + TAIL_BITS])


def coded_length(k, period):
    keep1, keep2 = kept_parity(k, period)
    return k + int(keep1.sum()) + int(keep2.sum()) + TAIL_BITS


def payload_symbols(k, modcod):
    bits, period = MODCODS[modcod]
    return -(-coded_length(k, period) // bits)


def burst_length(k, modcod):
    symbols = payload_symbols(k, modcod)
    return SAMPLES_PER_SYMBOL * (UW_SYMBOLS + symbols + PILOT_SYMBOLS * (symbols // PILOT_PERIOD))


# constellations, label b0 is the most significant bit

def constellation(bits, ring_ratio=DEFAULT_RING_RATIO):
    if bits == 2:
        points = [complex(1 - 2 * (v >> 1), 1 - 2 * (v & 1)) / math.sqrt(2) for v in range(4)]
        return np.array(points)
    if bits == 3:
        gray = [0b000, 0b001, 0b011, 0b010, 0b110, 0b111, 0b101, 0b100]
        points = np.empty(8, complex)
        for n, label in enumerate(gray):
            points[label] = np.exp(1j * n * np.pi / 4)
        return points
    inner = math.sqrt(16 / (4 + 12 * ring_ratio ** 2))
    outer = ring_ratio * inner
    points = np.empty(16, complex)
    # quadrant k and the b0 b1 labels of its outer points in increasing angle
    quadrants = ((0b00, ("10", "00", "01")), (0b10, ("01", "00", "10")),
                 (0b11, ("10", "00", "01")), (0b01, ("01", "00", "10")))
    for k, (b2b3, outer_labels) in enumerate(quadrants):
        points[(0b11 << 2) | b2b3] = inner * np.exp(1j * (np.pi / 4 + k * np.pi / 2))
        for n, label in enumerate(outer_labels):
            angle = np.pi / 12 + (3 * k + n) * np.pi / 6
            points[(int(label, 2) << 2) | b2b3] = outer * np.exp(1j * angle)
    return points


def map_bits(bits, bits_per_symbol, ring_ratio=DEFAULT_RING_RATIO):
    groups = np.asarray(bits, dtype=np.int64).reshape(-1, bits_per_symbol)
    labels = groups @ (1 << np.arange(bits_per_symbol - 1, -1, -1))
    return constellation(bits_per_symbol, ring_ratio)[labels]


def demap_maxlog(received, bits_per_symbol, esn0, ring_ratio=DEFAULT_RING_RATIO):
    """Max-log LLRs in nats, positive for a zero bit, in coded-bit order."""
    points = constellation(bits_per_symbol, ring_ratio)
    metric = -np.abs(received[:, None] - points[None, :]) ** 2 * esn0
    llrs = np.empty((len(received), bits_per_symbol))
    labels = np.arange(len(points))
    for j in range(bits_per_symbol):
        one = (labels >> (bits_per_symbol - 1 - j)) & 1 == 1
        llrs[:, j] = metric[:, ~one].max(axis=1) - metric[:, one].max(axis=1)
    return llrs.ravel()


def quantize_llr(llr_nats, width):
    """Half-nat LSB, rounded to nearest, saturated to +-(2^(width-1) - 1)."""
    limit = 2 ** (width - 1) - 1
    return np.clip(np.floor(2 * np.asarray(llr_nats) + 0.5), -limit, limit).astype(np.int64)


# framing

def known_symbols(value, count):
    bits = [(value >> n) & 1 for n in range(2 * count)]
    return np.array([complex(1 - 2 * bits[2 * n], 1 - 2 * bits[2 * n + 1]) for n in range(count)]) / math.sqrt(2)


def frame(payload):
    """UW, then payload with a pilot block after every complete 256-symbol run."""
    uw = known_symbols(UW_BITS, UW_SYMBOLS)
    pilot = known_symbols(PILOT_BITS, PILOT_SYMBOLS)
    parts = [uw]
    for start in range(0, len(payload), PILOT_PERIOD):
        segment = payload[start:start + PILOT_PERIOD]
        parts.append(segment)
        if len(segment) == PILOT_PERIOD:
            parts.append(pilot)
    return np.concatenate(parts)


# shaping

def rrc_pulse(t, rolloff=RRC_ROLLOFF):
    """RRC response at t symbols, peak 1 - rolloff + 4 rolloff / pi."""
    t = np.atleast_1d(np.asarray(t, dtype=float))
    h = np.empty_like(t)
    for n, tn in enumerate(t):
        if abs(tn) < 1e-12:
            h[n] = 1 - rolloff + 4 * rolloff / np.pi
        elif abs(abs(4 * rolloff * tn) - 1) < 1e-9:
            h[n] = rolloff / np.sqrt(2) * (
                (1 + 2 / np.pi) * np.sin(np.pi / (4 * rolloff))
                + (1 - 2 / np.pi) * np.cos(np.pi / (4 * rolloff)))
        else:
            h[n] = (np.sin(np.pi * tn * (1 - rolloff))
                    + 4 * rolloff * tn * np.cos(np.pi * tn * (1 + rolloff))) / (
                        np.pi * tn * (1 - (4 * rolloff * tn) ** 2))
    return h


def rrc_taps(offset=0.0):
    """25 taps at 2 samples per symbol with unit energy, delayed by offset samples."""
    centre = (RRC_TAPS - 1) // 2
    n = np.arange(RRC_TAPS) - centre
    reference = rrc_pulse(n / SAMPLES_PER_SYMBOL)
    h = rrc_pulse((n - offset) / SAMPLES_PER_SYMBOL)
    return h / np.sqrt(np.sum(reference ** 2))


def shape(symbols, offset=0.0):
    """Samples of the shaped burst; sample 12 holds the centre of the first symbol."""
    upsampled = np.zeros(len(symbols) * SAMPLES_PER_SYMBOL, complex)
    upsampled[::SAMPLES_PER_SYMBOL] = symbols
    return np.convolve(upsampled, rrc_taps(offset))


def transmit(payload_bits, k, modcod, ring_ratio=DEFAULT_RING_RATIO):
    """Information block, coded bits (with pads) and burst symbols."""
    index = size_index(k)
    _, f1, f2 = block_sizes()[index]
    bits, period = MODCODS[modcod]
    u = add_crc(payload_bits)
    z1, z2, tail = turbo_encode(u, f1, f2)
    coded = coded_stream(u, z1, z2, tail, period)
    padded = np.concatenate([coded, np.zeros(-len(coded) % bits, np.int8)])
    payload = map_bits(padded, bits, ring_ratio)
    return u, padded, payload, frame(payload)


# channel

def channel(samples, esn0_db, rng, freq=0.0, phase=0.0, level=256.0):
    """AWGN, frequency offset (cycles per symbol) and phase, then 12-bit samples.

    With unit-energy taps the matched-filter output carries Es = 1 and a
    noise variance equal to the per-sample variance, so that sets Es/N0.
    """
    variance = 10 ** (-esn0_db / 10)
    noise = rng.normal(scale=np.sqrt(variance / 2), size=(len(samples), 2)) @ np.array([1, 1j])
    n = np.arange(len(samples))
    rotated = (samples + noise) * np.exp(1j * (2 * np.pi * freq * n / SAMPLES_PER_SYMBOL + phase))
    # signal power per sample is 1/2, so 2 * level puts its per-component rms at level
    scaled = rotated * 2 * level
    limit = 2 ** (SAMPLE_WIDTH - 1)
    i = np.clip(np.floor(scaled.real + 0.5), -limit, limit - 1).astype(np.int64)
    q = np.clip(np.floor(scaled.imag + 0.5), -limit, limit - 1).astype(np.int64)
    return i, q
