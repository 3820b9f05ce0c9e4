"""Report packets: field layout, parsing and comparison with a prediction."""

import math
from dataclasses import dataclass, field

import numpy as np

from . import plan

REPORT_BEATS = 4
CRC_WIDTH = 24

# Measurement tolerances against the transmitted truth. They stand in for a
# bit-exact front-end model, which does not exist yet.
UW_TIME_TOLERANCE = 1
ESN0_TOLERANCE_DB = 1.5
FREQ_TOLERANCE = 0.005
TIMING_TOLERANCE = 0.25


def bits(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


@dataclass
class Beat:
    data: int
    keep: int
    user: int


@dataclass
class Report:
    start: int
    aplen: int
    terminal: int
    kbits: int
    modcod: int
    slot: int
    outcome: int
    reason: int
    crc_ok: int
    fade: int
    esn0_ref: int
    iterations: int
    esn0: int
    uw_time: int
    metric: int
    freq: int
    timing: int
    payload: np.ndarray
    errors: list = field(default_factory=list)


def parse_packet(beats):
    """Report fields and payload bits of one packet, with any shape errors."""
    errors = []
    if len(beats) < REPORT_BEATS:
        raise ValueError(f"packet of {len(beats)} beats")
    for index, beat in enumerate(beats[:REPORT_BEATS]):
        if not beat.user:
            errors.append(f"report beat {index} without tuser")
        if beat.keep != 0xFF:
            errors.append(f"report beat {index} with tkeep {beat.keep:02x}")
    b0, b1, b2, b3 = (beat.data for beat in beats[:REPORT_BEATS])
    report = Report(
        start=bits(b0, 0, 32), aplen=bits(b0, 32, 16), terminal=bits(b0, 48, 16),
        kbits=bits(b1, 0, 16), modcod=bits(b1, 16, 4), slot=bits(b1, 20, 6),
        outcome=bits(b1, 26, 3), reason=bits(b1, 29, 4), crc_ok=bits(b1, 33, 1),
        fade=bits(b1, 34, 1), esn0_ref=bits(b1, 35, 1), iterations=bits(b1, 40, 8),
        esn0=signed(bits(b1, 48, 16), 16),
        uw_time=bits(b2, 0, 32), metric=bits(b2, 32, 32),
        freq=signed(bits(b3, 0, 16), 16), timing=signed(bits(b3, 16, 16), 16),
        payload=np.zeros(0, dtype=np.int8), errors=errors)
    if bits(b1, 36, 4) or bits(b3, 32, 32):
        errors.append("unused report bits set")

    payload_bits = 0
    if report.outcome in (plan.DECODED, plan.CRC_FAILED) and report.kbits > CRC_WIDTH:
        payload_bits = report.kbits - CRC_WIDTH
    payload_beats = beats[REPORT_BEATS:]
    if len(payload_beats) != -(-payload_bits // 64):
        errors.append(f"{len(payload_beats)} payload beats for {payload_bits} bits")
        return report
    collected = []
    for index, beat in enumerate(payload_beats):
        count = min(64, payload_bits - 64 * index)
        want_keep = (1 << (-(-count // 8))) - 1
        if beat.user:
            errors.append(f"payload beat {index} with tuser")
        if beat.keep != want_keep:
            errors.append(f"payload beat {index} tkeep {beat.keep:02x}, {want_keep:02x} expected")
        if beat.data >> count:
            errors.append(f"payload beat {index} has bits set above bit {count - 1}")
        collected.extend((beat.data >> n) & 1 for n in range(count))
    report.payload = np.array(collected, dtype=np.int8)
    return report


def compare(report, prediction):
    """List of differences between a report and its prediction."""
    entry = prediction.entry
    tag = f"slot {entry.slot}"
    found = [f"{tag}: {message}" for message in report.errors]
    if report.slot != entry.slot:
        found.append(f"{tag}: report carries slot {report.slot}")
    if (report.start, report.aplen, report.terminal, report.kbits, report.modcod) != (
            entry.start & plan.TIME_MASK, entry.aplen, entry.terminal, entry.kbits, entry.modcod):
        found.append(f"{tag}: entry fields differ")

    detected = report.outcome in (plan.DECODED, plan.CRC_FAILED, plan.TRUNCATED, plan.DROPPED)
    if report.outcome not in (plan.DECODED, plan.CRC_FAILED, plan.NOT_DETECTED, plan.TRUNCATED,
                              plan.DROPPED, plan.REJECTED):
        found.append(f"{tag}: outcome code {report.outcome} is not reportable")
    if report.crc_ok != (report.outcome == plan.DECODED):
        found.append(f"{tag}: CRC_OK {report.crc_ok} on outcome {report.outcome}")
    if report.outcome != plan.REJECTED and report.reason:
        found.append(f"{tag}: reason {report.reason} on outcome {report.outcome}")
    if not detected and (report.uw_time or report.metric):
        found.append(f"{tag}: UW time or metric set without a detection")
    if report.outcome not in (plan.DECODED, plan.CRC_FAILED) and (
            report.fade or report.esn0_ref or report.iterations or report.esn0 or report.freq
            or report.timing):
        found.append(f"{tag}: measurement fields set on outcome {report.outcome}")
    if entry.free:
        return found

    # a decode that the channel may defeat is held to the outcome it reports
    failed = (prediction.decode_or_fail and prediction.outcome in (plan.DECODED, plan.CRC_FAILED)
              and report.outcome == plan.CRC_FAILED)
    if report.outcome != prediction.outcome and not failed:
        found.append(f"{tag}: outcome {report.outcome}, {prediction.outcome} expected")
        return found
    if report.outcome == plan.REJECTED and report.reason != prediction.reason:
        found.append(f"{tag}: reason {report.reason}, {prediction.reason} expected")

    burst = prediction.burst
    if burst is None or not detected:
        return found
    uw_error = signed(report.uw_time - (burst.uw_time & plan.TIME_MASK), 32)
    if abs(uw_error - math.floor(burst.delay)) > UW_TIME_TOLERANCE:
        found.append(f"{tag}: UW time {report.uw_time}, centre {burst.uw_time + burst.delay:.3f}")
    if report.metric == 0:
        found.append(f"{tag}: zero metric on a detection")
    if report.outcome not in (plan.DECODED, plan.CRC_FAILED):
        return found

    # the cap follows the report's own ESN0, whose accuracy is checked below
    cap = prediction.cap_for(report.esn0)
    if not plan.allowed_iterations(report.iterations, report.outcome, cap, prediction.iter_stop):
        found.append(f"{tag}: {report.iterations} half-iterations on outcome {report.outcome}, "
                     f"cap {cap} from ESN0 {report.esn0}, stop {int(prediction.iter_stop)}")
    elif prediction.iterations and report.iterations != prediction.iterations:
        found.append(f"{tag}: {report.iterations} half-iterations, {prediction.iterations} expected")
    if report.payload.size != burst.payload.size:
        found.append(f"{tag}: payload of {report.payload.size} bits, {burst.payload.size} expected")
    elif not failed and np.any(report.payload != burst.payload):
        first = int(np.flatnonzero(report.payload != burst.payload)[0])
        found.append(f"{tag}: payload differs first at bit {first}")
    if burst.esn0_known and abs(report.esn0 / 256 - burst.esn0_db) > ESN0_TOLERANCE_DB:
        found.append(f"{tag}: Es/N0 {report.esn0 / 256:.2f} dB, truth {burst.esn0_db:.2f} dB")
    if abs(report.freq / 65536 - burst.freq) > FREQ_TOLERANCE:
        found.append(f"{tag}: frequency {report.freq / 65536:.4f}, truth {burst.freq:.4f}")
    # UW_TIME plus TIMING estimates the centre of the first UW symbol
    centre = uw_error + report.timing / 4096
    if abs(centre - burst.delay) > TIMING_TOLERANCE:
        found.append(f"{tag}: UW_TIME and TIMING put the centre at {burst.uw_time + centre:.3f}, "
                     f"truth {burst.uw_time + burst.delay:.3f}")
    if report.fade != burst.faded:
        found.append(f"{tag}: fade flag {report.fade} on a burst "
                     f"{'faded across a pilot block' if burst.faded else 'without fade'}")
    return found
