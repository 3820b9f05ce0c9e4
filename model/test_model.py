import json
import math
import os
import subprocess
import sys
import tempfile
import unittest

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model.erh_model import air, decoder, detect, front, plan, snr_demap, sync, tx, vectors  # noqa: E402
import model.gen_tables as gen_tables  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


# plain per-position decoder written straight from the arithmetic rules,
# used to cross-check the vectorized one

def scalar_maxstar(a, b):
    return max(a, b) + [5, 3, 2, 1, 1, 0, 0, 0][min(abs(a - b) // 4, 7)]


def scalar_step(s, u):
    r1, r2, r3 = (s >> 2) & 1, (s >> 1) & 1, s & 1
    a = u ^ r2 ^ r3
    return 4 * a + 2 * r1 + r2, a ^ r1 ^ r3


def scalar_gamma(ys, yp, la, u, c):
    return (4 * ys + la if u == 0 else 0) + (4 * yp if c == 0 else 0)


def scalar_back(beta, ys, yp, la):
    out = []
    for s in range(8):
        terms = []
        for u in (0, 1):
            nxt, c = scalar_step(s, u)
            terms.append(beta[nxt] + scalar_gamma(ys, yp, la, u, c))
        out.append(scalar_maxstar(*terms))
    return out


def scalar_forward(alpha, ys, yp, la):
    incoming = [[] for _ in range(8)]
    for s in range(8):
        for u in (0, 1):
            nxt, c = scalar_step(s, u)
            incoming[nxt].append(alpha[s] + scalar_gamma(ys, yp, la, u, c))
    return [scalar_maxstar(*t) for t in incoming]


def scalar_decode(sys_q, par1_q, par2_q, tail_q, f1, f2, engines, width, scale, cap):
    k = len(sys_q)
    length = k // engines
    pi = [(f1 * x + f2 * x * x) % k for x in range(k)]
    known = [0] + [-512] * 7
    equal = [0] * 8
    limit = 2 ** (width + 1) - 1
    memory = [0] * k
    hard = [0] * k
    previous = {}
    for half in range(int(2 * cap)):
        kind = half % 2
        tail = tail_q[6 * kind:6 * kind + 6]
        beta_tail = known
        for step in (2, 1, 0):
            beta_tail = scalar_back(beta_tail, tail[2 * step], tail[2 * step + 1], 0)
        ends = {}
        for lane in range(engines):
            index = [lane * length + t for t in range(length)]
            where = [pi[p] if kind else p for p in index]
            ys = [sys_q[w] for w in where]
            yp = [(par2_q if kind else par1_q)[p] for p in index]
            la = [memory[w] for w in where]
            if lane == 0:
                alpha = known
            elif kind in previous:
                alpha = [v - previous[kind][lane - 1][0][0] for v in previous[kind][lane - 1][0]]
            else:
                alpha = equal
            if lane == engines - 1:
                end = beta_tail
            elif kind in previous:
                end = [v - previous[kind][lane + 1][1][0] for v in previous[kind][lane + 1][1]]
            else:
                end = equal
            alphas = [alpha]
            for t in range(length):
                alphas.append(scalar_forward(alphas[-1], ys[t], yp[t], la[t]))
            # beta_next[t] is the beta at t + 1 seen by the window holding t
            beta_next = [None] * length
            for start in range(0, length, 32):
                stop = min(start + 32, length)
                if stop == length:
                    beta = end
                else:
                    warm_end = min(stop + 32, length)
                    beta = end if warm_end == length else equal
                    for t in range(warm_end - 1, stop - 1, -1):
                        beta = scalar_back(beta, ys[t], yp[t], la[t])
                for t in range(stop - 1, start - 1, -1):
                    beta_next[t] = beta
                    beta = scalar_back(beta, ys[t], yp[t], la[t])
                if start == 0:
                    beta_start = beta
            for t in range(length):
                m = []
                for u in (0, 1):
                    terms = []
                    for s in range(8):
                        nxt, c = scalar_step(s, u)
                        terms.append(alphas[t][s] + scalar_gamma(ys[t], yp[t], la[t], u, c)
                                     + beta_next[t][nxt])
                    pairs = [scalar_maxstar(terms[2 * n], terms[2 * n + 1]) for n in range(4)]
                    m.append(scalar_maxstar(scalar_maxstar(pairs[0], pairs[1]),
                                            scalar_maxstar(pairs[2], pairs[3])))
                llr = m[0] - m[1]
                e = llr - 4 * ys[t] - la[t]
                memory[where[t]] = max(-limit, min(limit, (scale * e + 8) // 16))
                hard[where[t]] = int(llr < 0)
            ends[lane] = (alphas[length], beta_start)
        previous[kind] = ends
    return hard, memory


class TestAir(unittest.TestCase):

    def test_crc_detects_errors(self):
        rng = np.random.default_rng(3)
        block = air.add_crc(rng.integers(0, 2, 1000))
        self.assertTrue(np.all(air.crc24(block) == 0))
        block[17] ^= 1
        self.assertFalse(np.all(air.crc24(block) == 0))

    def test_encoder_terminates(self):
        rng = np.random.default_rng(4)
        u = rng.integers(0, 2, 256).astype(np.int8)
        _, tail = air.rsc_encode(u)
        r1 = r2 = r3 = 0
        for bit in list(u) + list(tail[0::2]):
            a = int(bit) ^ r2 ^ r3
            r1, r2, r3 = a, r1, r2
        self.assertEqual((r1, r2, r3), (0, 0, 0))

    def test_depuncture_round_trip(self):
        rng = np.random.default_rng(5)
        for bits, period in air.MODCODS:
            k = 320
            u = rng.integers(0, 2, k)
            z1 = rng.integers(0, 2, k)
            z2 = rng.integers(0, 2, k)
            tail = rng.integers(0, 2, 12)
            stream = air.coded_stream(u, z1, z2, tail, period)
            self.assertEqual(len(stream), air.coded_length(k, period))
            s, p1, p2, t = air.depuncture(np.concatenate([stream, [0, 0, 0]]), k, period)
            keep1, keep2 = air.kept_parity(k, period)
            self.assertTrue(np.array_equal(s, u))
            self.assertTrue(np.array_equal(p1[keep1], z1[keep1]))
            self.assertTrue(np.array_equal(p2[keep2], z2[keep2]))
            self.assertTrue(np.array_equal(t, tail))

    def test_constellations(self):
        for bits in (2, 3, 4):
            points = air.constellation(bits)
            self.assertAlmostEqual(np.mean(np.abs(points) ** 2), 1.0)
            self.assertEqual(len(set(np.round(points, 9))), 2 ** bits)
            llr = air.demap_maxlog(points, bits, 100.0)
            labels = np.arange(2 ** bits)
            expected = (labels[:, None] >> np.arange(bits - 1, -1, -1)) & 1
            self.assertTrue(np.array_equal(llr.reshape(-1, bits) < 0, expected == 1))

    def test_burst_length_matches_table(self):
        for modcod in range(12):
            for k, _, _ in air.block_sizes():
                self.assertEqual(air.burst_length(k, modcod), gen_tables.burst_length(modcod, k))

    def test_rrc_matches_table(self):
        taps = air.rrc_taps()
        expected = np.floor(taps / taps.max() * 511 + 0.5).astype(int)
        self.assertEqual(list(expected), gen_tables.rrc_quantized())

    def test_target_burst_budget(self):
        self.assertEqual(air.payload_symbols(6144, 10), 2051)
        self.assertEqual(air.burst_length(6144, 10) // 2, 2179)

    def test_tx_writes_truth(self):
        with tempfile.TemporaryDirectory() as scratch:
            path = os.path.join(scratch, "burst.txt")
            subprocess.run([sys.executable, "-m", "model.erh_model.tx", "--modcod", "9", "--k", "256",
                            "--esn0", "30", "--timing", "0.25", "--seed", "2", "--out", path],
                           check=True, cwd=ROOT)
            samples = np.loadtxt(path, dtype=int)
            with open(path + ".json") as handle:
                truth = json.load(handle)
        self.assertEqual(len(samples), truth["samples"])
        self.assertTrue(np.all(np.abs(samples) <= 2048))
        self.assertEqual(len(truth["info_bits"]), 256)
        # the matched filter at the UW start sees the first UW symbol
        taps = air.rrc_taps()
        start = truth["uw_start_index"]
        window = samples[start - 12:start + 13, 0] + 1j * samples[start - 12:start + 13, 1]
        first = np.dot(window, taps) / 512
        self.assertLess(abs(first - air.known_symbols(air.UW_BITS, 1)[0]), 0.15)


class TestDecoder(unittest.TestCase):

    def blocks(self, k, modcod, esn0_db, seed, width):
        _, coded, stream = vectors.channel_llrs(k, modcod, esn0_db, width, seed)
        return air.depuncture(stream, k, air.MODCODS[modcod][1])

    def test_matches_scalar_reference(self):
        # L = 72 and 40 leave a short last window
        for k, engines, modcod, width, scale in ((576, 8, 0, 6, 11), (320, 8, 3, 5, 16),
                                                 (256, 2, 1, 7, 8)):
            _, f1, f2 = air.block_sizes()[air.size_index(k)]
            parts = self.blocks(k, modcod, -0.5, 7, width)
            result = decoder.decode_fixed(*parts, f1, f2, engines, width, scale, 2)
            hard, memory = scalar_decode(*[list(map(int, p)) for p in parts], f1, f2, engines,
                                         width, scale, 2)
            self.assertEqual(list(result.hard), hard)
            self.assertEqual(list(result.halves[-1].extrinsic), memory)

    def test_decodes_clean_block(self):
        k = 1024
        _, f1, f2 = air.block_sizes()[air.size_index(k)]
        rng = np.random.default_rng(9)
        u = air.add_crc(rng.integers(0, 2, k - 24))
        z1, z2, tail = air.turbo_encode(u, f1, f2)
        sign = lambda bits: 8 * (1 - 2 * np.asarray(bits, dtype=np.int64))
        result = decoder.decode_fixed(sign(u), sign(z1), sign(z2), sign(tail), f1, f2, 8, 6, 11, 1)
        self.assertTrue(np.array_equal(result.hard, u))
        self.assertEqual(result.iterations, 2)

    def clean_block(self, k, seed, corrupt_crc=False):
        _, f1, f2 = air.block_sizes()[air.size_index(k)]
        rng = np.random.default_rng(seed)
        u = air.add_crc(rng.integers(0, 2, k - 24))
        if corrupt_crc:
            u[-1] ^= 1
        z1, z2, tail = air.turbo_encode(u, f1, f2)
        sign = lambda bits: 8 * (1 - 2 * np.asarray(bits, dtype=np.int64))
        return u, (sign(u), sign(z1), sign(z2), sign(tail), f1, f2)

    def test_clean_block_stops_at_three(self):
        u, parts = self.clean_block(1024, 9)
        result = decoder.decode_fixed(*parts, 8, 6, 11, 8, stop=True)
        self.assertTrue(np.array_equal(result.hard, u))
        self.assertEqual(result.iterations, 3)
        self.assertEqual(result.checks, [(2, True, True)])
        self.assertEqual(decoder.decode_fixed(*parts, 8, 6, 11, 8).iterations, 16)

    def test_wrong_crc_never_stops(self):
        u, parts = self.clean_block(512, 10, corrupt_crc=True)
        result = decoder.decode_fixed(*parts, 8, 6, 11, 6, stop=True)
        self.assertTrue(np.array_equal(result.hard, u))
        self.assertEqual(result.iterations, 12)
        self.assertEqual(result.checks, [(n, False, True) for n in (2, 4, 6, 8, 10)])

    def test_cap_of_one_takes_no_check(self):
        _, parts = self.clean_block(256, 11)
        result = decoder.decode_fixed(*parts, 8, 6, 11, 1, stop=True)
        self.assertEqual(result.iterations, 2)
        self.assertEqual(result.checks, [])

    def test_stopping_point_from_unstopped_run(self):
        # the first natural-order half-iteration from 2 on that passes both tests ends the block
        unstable = 0
        for k, modcod, esn0_db, seed in ((1024, 0, 1.0, 3), (320, 3, 3.0, 5), (2048, 0, -0.6, 8),
                                          (768, 10, 10.0, 2), (256, 0, 0.5, 4), (1024, 0, -2.0, 6)):
            _, f1, f2 = air.block_sizes()[air.size_index(k)]
            parts = self.blocks(k, modcod, esn0_db, seed, 6)
            full = decoder.decode_fixed(*parts, f1, f2, 8, 6, 11, 8)
            expected = 16
            for n in range(2, 16, 2):
                hard = full.halves[n].hard
                crc = not np.any(air.crc24(hard))
                same = np.array_equal(hard, full.halves[n - 1].hard)
                unstable += crc and not same
                if crc and same:
                    expected = n + 1
                    break
            result = decoder.decode_fixed(*parts, f1, f2, 8, 6, 11, 8, stop=True)
            self.assertEqual(result.iterations, expected, (k, modcod, esn0_db, seed))
            self.assertTrue(np.array_equal(result.hard, full.halves[expected - 1].hard))
        self.assertGreater(unstable, 0)

    def test_margin_index(self):
        cases = ((0, 0, 4), (127, 0, 4), (128, 0, 5), (-1, 0, 3), (-128, 0, 3), (-129, 0, 2),
                 (-384, 0, 1), (-385, 0, 0), (1407, 0, 14), (1408, 0, 15), (1000, 1000, 4),
                 (-32768, 32767, 0), (32767, -32768, 15), (0x8000, 0x7FFF, 0), (0xFFFF, 0, 3),
                 (-200, -700, 7))
        for esn0, threshold, index in cases:
            self.assertEqual(decoder.margin_index(esn0, threshold), index, (esn0, threshold))

    def test_block_cap(self):
        table = list(range(1, 17))
        thresholds = [0] * 12
        thresholds[5] = 512
        self.assertEqual(decoder.block_cap(16, 0, 0, thresholds, table), 5)
        self.assertEqual(decoder.block_cap(16, 0, 5, thresholds, table), 1)
        self.assertEqual(decoder.block_cap(3, 0, 0, thresholds, table), 3)
        self.assertEqual(decoder.block_cap(0, 0, 0, thresholds, table), 1)
        self.assertEqual(decoder.block_cap(31, 32767, 0, thresholds, table), 16)
        self.assertEqual(decoder.block_cap(40, 32767, 0, thresholds, table), 16)
        self.assertEqual(decoder.block_cap(0x103, 32767, 0, thresholds, table), 3)
        self.assertEqual(decoder.block_cap(16, 0, 0, thresholds, [0] * 16), 1)
        self.assertEqual(decoder.block_cap(16, 0, 0, thresholds, [20] * 16), 16)

    def test_crc_by_hand(self):
        # one zero bit: feedback 1, so the register becomes 0xFFFFFE xor 0x864CFB
        def bits(value):
            return [(value >> n) & 1 for n in range(23, -1, -1)]
        self.assertEqual(list(air.crc24([0])), bits(0x79B305))
        self.assertEqual(list(air.crc24([1])), bits(0xFFFFFE))
        self.assertEqual(list(air.crc24([])), bits(0xFFFFFF))
        self.assertTrue(decoder.crc_passes(np.array([0] + bits(0x79B305))))
        self.assertFalse(decoder.crc_passes(np.array([0] + bits(0x79B304))))
        self.assertFalse(decoder.crc_passes(np.zeros(256, dtype=np.int8)))

    def test_crc_against_polynomial_division(self):
        rng = np.random.default_rng(13)
        for n in (1, 23, 24, 25, 232, 1000):
            message = rng.integers(0, 2, n)
            value = int("".join(map(str, message)), 2)
            remainder = (value << 24) ^ (0xFFFFFF << n)
            for shift in range(n + 23, 23, -1):
                if remainder >> shift & 1:
                    remainder ^= (0x1000000 | air.CRC_POLY) << (shift - 24)
            self.assertEqual(int("".join(map(str, air.crc24(message))), 2), remainder)

    def test_float_path_stops_only_when_asked(self):
        u, parts = self.clean_block(512, 12)
        sys_q, par1_q, par2_q, tail_q, f1, f2 = parts
        llr = [np.asarray(p) / 2.0 for p in (sys_q, par1_q, par2_q, tail_q)]
        self.assertEqual(decoder.decode_float(*llr, f1, f2, 8, 4).iterations, 8)
        stopped = decoder.decode_float(*llr, f1, f2, 8, 4, stop=True)
        self.assertEqual(stopped.iterations, 3)
        self.assertTrue(np.array_equal(stopped.hard, u))

    def test_vector_sets(self):
        with tempfile.TemporaryDirectory() as scratch:
            cases = os.path.join(scratch, "cases.txt")
            with open(cases, "w") as handle:
                handle.write("# two blocks\n--expect-iterations 3\n--iter-cap 1 --esn0-field -700\n")
            out = os.path.join(scratch, "sets")
            command = [sys.executable, "-m", "model.erh_model.vectors", "--sets", cases, "--k", "256",
                       "--esn0", "4", "--stop", "--out", out]
            subprocess.run(command, check=True, cwd=ROOT, stdout=subprocess.DEVNULL)
            with open(os.path.join(out, "sets.txt")) as handle:
                self.assertEqual(handle.read().split(), ["2"])
            metas = []
            for name in ("set_000", "set_001"):
                with open(os.path.join(out, name, "meta.txt")) as handle:
                    metas.append(dict(line.split() for line in handle))
            self.assertEqual([m["half_iterations"] for m in metas], ["3", "2"])
            self.assertEqual([m["esn0_field"] for m in metas], ["1024", "-700"])
            self.assertEqual([m["stop_enable"] for m in metas], ["1", "1"])
            wrong = subprocess.run(command[:3] + [cases, "--k", "256", "--esn0", "4", "--out",
                                                  os.path.join(scratch, "wrong")],
                                   cwd=ROOT, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
            self.assertNotEqual(wrong.returncode, 0)

    def test_float_and_fixed_agree_at_high_snr(self):
        k = 512
        _, f1, f2 = air.block_sizes()[air.size_index(k)]
        rng = np.random.default_rng(11)
        u = air.add_crc(rng.integers(0, 2, k - 24))
        _, coded, symbols, _ = air.transmit(u[:-24], k, 0)
        esn0 = 10 ** 0.2
        noise = rng.normal(scale=np.sqrt(0.5 / esn0), size=(len(symbols), 2)) @ np.array([1, 1j])
        llr = air.demap_maxlog(symbols + noise, 2, esn0)
        fixed = decoder.decode_fixed(*air.depuncture(air.quantize_llr(llr, 6), k, 1), f1, f2, 8, 6, 11, 4)
        floating = decoder.decode_float(*air.depuncture(llr, k, 1), f1, f2, 8, 4)
        self.assertTrue(np.array_equal(fixed.hard, u))
        self.assertTrue(np.array_equal(floating.hard, u))


def sync_burst(modcod, k, esn0_db, seed, freq, timing, phase, fade_first_pilot=False):
    """Filtered samples of one burst, its detection and the stream the transmitter sent."""
    i, q, truth = tx.make_burst(modcod, k, esn0_db, seed, freq, timing, phase)
    if fade_first_pilot:
        first = int(np.floor(truth["uw_start_sample"])) + 2 * (air.UW_SYMBOLS + air.PILOT_PERIOD - 1)
        span = slice(first, first + 2 * (air.PILOT_SYMBOLS + 2))
        i[span] = np.floor(i[span] * 0.1 + 0.5)
        q[span] = np.floor(q[span] * 0.1 + 0.5)
    xi = detect.matched_filter(i)
    xq = detect.matched_filter(q)
    t0 = int(np.floor(truth["uw_start_sample"]))
    uw = np.array(sync.UW[:64]) @ np.array([1, 1j])
    taken = (xi[t0 + 2 * np.arange(64)] + 1j * xq[t0 + 2 * np.arange(64)]) * np.conj(uw)
    segments = taken.reshape(16, 4).sum(axis=1)
    arg_d = int(round(np.angle(np.sum(segments[1:] * np.conj(segments[:-1]))) / (2 * np.pi) * 4096)) % 4096
    bits = [int(c) for c in truth["coded_bits"]]
    m = air.MODCODS[modcod][0]
    bits += [0] * (-len(bits) % m)
    payload = air.map_bits(np.array(bits), m, truth["ring_ratio"])
    sent = [(sync.SYM_UW, s) for s in air.known_symbols(air.UW_BITS, air.UW_SYMBOLS)]
    pilot = air.known_symbols(air.PILOT_BITS, air.PILOT_SYMBOLS)
    for start in range(0, len(payload), air.PILOT_PERIOD):
        segment = payload[start:start + air.PILOT_PERIOD]
        if len(segment) == air.PILOT_PERIOD:
            sent += [(sync.SYM_PILOT, s) for s in pilot]
        sent += [(sync.SYM_PAYLOAD, s) for s in segment]
    return xi, xq, t0, arg_d, truth, sent


class TestSync(unittest.TestCase):

    def test_cordic_vector_angle_and_gain(self):
        for angle in np.linspace(-np.pi, np.pi, 37):
            x, y = int(round(3000 * np.cos(angle))), int(round(3000 * np.sin(angle)))
            z, magnitude = sync.cordic_vector(x, y)
            error = sync.wrap(z - int(round(angle / (2 * np.pi) * 65536)), 16)
            self.assertLessEqual(abs(error), 8)
            self.assertLessEqual(abs(magnitude - 1.64676 * 3000), 12)

    def test_turn_back_undoes_a_rotation(self):
        for angle in range(0, 65536, 4099):
            x, y = 1500, -700
            rad = angle / 65536 * 2 * np.pi
            rx = x * np.cos(rad) - y * np.sin(rad)
            ry = x * np.sin(rad) + y * np.cos(rad)
            back = sync.turn_back(int(round(rx)), int(round(ry)), angle, 13)
            self.assertLessEqual(abs(back[0] - x), 4)
            self.assertLessEqual(abs(back[1] - y), 4)

    def test_triangle_fit_matches_division(self):
        rng = np.random.default_rng(3)
        for _ in range(500):
            den = int(rng.integers(1, 1 << 34))
            num = int(rng.integers(-2 * den, 2 * den))
            exact = num / (2 * den) * 4096
            clamped = max(-4096, min(4096, exact))
            self.assertLessEqual(abs(sync.triangle_delta(num, den) - clamped), 2 + 0.02 * abs(clamped))
        self.assertEqual(sync.triangle_delta(5, 0), 0)
        self.assertEqual(sync.triangle_delta(10 ** 6, 10), 4096)

    def test_farrow_is_the_cubic_through_the_window(self):
        window = [-700, 300, 1100, -200]
        self.assertEqual(sync.farrow(window, 0), 300)
        for mu12 in (512, 1024, 2048, 3500):
            mu = mu12 / 4096
            lagrange = (window[0] * -mu * (mu - 1) * (mu - 2) / 6 + window[1] * (mu + 1) * (mu - 1) * (mu - 2) / 2
                        + window[2] * -(mu + 1) * mu * (mu - 2) / 2 + window[3] * (mu + 1) * mu * (mu - 1) / 6)
            self.assertLessEqual(abs(sync.farrow(window, mu12) - lagrange), 2)

    def check_clean_burst(self, modcod, k, freq, timing, seed):
        xi, xq, t0, arg_d, truth, sent = sync_burst(modcod, k, 60.0, seed, freq, timing, 1.0)
        result = sync.run_burst(xi, xq, t0, arg_d, modcod, truth["burst_length"], sync.Config())
        self.assertEqual([s[0] for s in result.symbols], [kind for kind, _ in sent])
        received = np.array([complex(s[1], s[2]) for s in result.symbols])
        ideal = np.array([value for _, value in sent])
        gain = np.vdot(ideal, received) / np.vdot(ideal, ideal)
        error = np.abs(received - gain * ideal)
        # the 2-sample cubic interpolation and the filter's own ISI leave about -28 dB at half-sample timing
        mer = 10 * np.log10(np.mean(np.abs(gain * ideal) ** 2) / np.mean(error ** 2))
        self.assertLess(abs(np.angle(gain)), 0.05)
        self.assertGreater(mer, 25.0)
        self.assertLessEqual(error.max(), 0.12 * abs(gain), f"worst {error.max():.1f} LSB on amplitude {abs(gain):.0f}")
        self.assertLessEqual(abs(result.offset - (truth["uw_start_sample"] - t0) * 4096), 410)
        self.assertLessEqual(abs(sync.wrap(result.freq, 16) - freq * 65536), 30)
        self.assertFalse(any(faded for _, _, faded in result.residuals))
        return abs(gain)

    def test_clean_qpsk_burst_lands_on_the_points(self):
        self.check_clean_burst(0, 1024, 0.021, 0.35, 5)
        self.check_clean_burst(1, 512, -0.03, 0.8, 6)

    def test_clean_8psk_and_16apsk_bursts_land_on_the_points(self):
        self.check_clean_burst(6, 512, -0.012, 0.6, 7)
        self.check_clean_burst(10, 1024, 0.03, 0.1, 8)

    def test_short_burst_without_pilots(self):
        self.check_clean_burst(8, 256, 0.015, 0.45, 9)

    def test_uw_noise_floor_is_the_power_of_a_noise_only_pilot(self):
        rng = np.random.default_rng(17)
        uw = np.array(sync.UW[:64]) @ np.array([1, 1j])
        gain = 1.646760258
        for amplitude, noise in ((1000.0, 400.0), (700.0, 900.0)):
            floors = []
            for _ in range(60):
                y = amplitude / np.sqrt(2) * uw * np.exp(0.7j) + noise / np.sqrt(2) * (
                    rng.normal(size=64) + 1j * rng.normal(size=64))
                symbols = [(int(round(v.real)), int(round(v.imag))) for v in y]
                floors.append(sync.uw_estimate(symbols, 64).floor)
            expected = gain ** 2 * 16 * noise ** 2 * 2 ** 8
            self.assertLess(abs(np.mean(floors) / expected - 1), 0.05)

    def test_faded_first_pilot_is_judged_faded(self):
        xi, xq, t0, arg_d, truth, _ = sync_burst(1, 1024, 20.0, 10, 0.01, 0.3, 0.0, fade_first_pilot=True)
        result = sync.run_burst(xi, xq, t0, arg_d, 1, truth["burst_length"], sync.Config())
        self.assertEqual(result.residuals[0][2], True)
        self.assertFalse(any(faded for _, _, faded in result.residuals[1:]))

    def test_chain_to_llrs(self):
        # synchronizer model symbols into the SNR and demapper model: a clean burst decodes by sign alone
        for modcod, k, freq, timing in ((1, 1024, -0.02, 0.7), (7, 512, 0.025, 0.2), (11, 1024, 0.01, 0.5)):
            xi, xq, t0, arg_d, truth, _ = sync_burst(modcod, k, 30.0, 11 + modcod, freq, timing, -2.0)
            result = sync.run_burst(xi, xq, t0, arg_d, modcod, truth["burst_length"], sync.Config())
            desc = sync.descriptor(3, modcod, truth["size_index"], 1, result.freq, result.offset, False)
            kinds = [s[0] for s in result.symbols]
            out = snr_demap.run_burst(kinds, [s[1] for s in result.symbols], [s[2] for s in result.symbols], desc,
                                      64, 91, 6)
            coded = np.array([int(c) for c in truth["coded_bits"]])
            hard = np.array([int(v < 0) for llrs in out.llr for v in llrs])[:len(coded)]
            self.assertEqual(len(out.llr), kinds.count(sync.SYM_PAYLOAD))
            self.assertTrue(np.array_equal(hard, coded), f"modcod {modcod}: {np.sum(hard != coded)} bits wrong")
            self.assertTrue(all(min(abs(v) for v in llrs) > 0 for llrs in out.llr))

    def test_uw_line_fit(self):
        uw = np.array(sync.UW) @ np.array([1, 1j])
        for freq, phase in ((0.003, 0.4), (-0.02, -2.5), (0.05, 3.0)):
            n = np.arange(64)
            y = 600 * uw / np.sqrt(2) * np.exp(1j * (2 * np.pi * freq * n + phase))
            estimate = sync.uw_estimate([(int(round(v.real)), int(round(v.imag))) for v in y], 64)
            self.assertAlmostEqual(estimate.slope / 2 ** 24, freq, delta=2e-4)
            centre = (phase / (2 * np.pi) + freq * 31.5) * 2 ** 24
            self.assertLessEqual(abs(sync.wrap(int(round(estimate.mid - centre)), 24)), 2 ** 24 * 2e-3)

    def test_pilot_residual_is_interpolated(self):
        # the carrier drifts away from the UW line after the UW; pilots and their payload must follow it
        bits = np.random.default_rng(4).integers(0, 2, 2 * 600)
        burst = [(sync.SYM_UW, complex(a, b)) for a, b in sync.UW]
        payload = [complex(1 - 2 * bits[2 * k], 1 - 2 * bits[2 * k + 1]) for k in range(600)]
        pilot = [complex(a, b) for a, b in sync.PILOT]
        for start in range(0, 600, 256):
            segment = payload[start:start + 256]
            burst += [(sync.SYM_PAYLOAD, v) for v in segment]
            if len(segment) == 256:
                burst += [(sync.SYM_PILOT, v) for v in pilot]
        drift = 0.3 / 292
        air_phase = [0.0] * 64 + [drift * (k - 31.5) for k in range(64, len(burst))]
        interpolants = [(int(round(v.real)), int(round(v.imag))) for v in
                        (420 * value * np.exp(1j * angle) for (_, value), angle in zip(burst, air_phase))]
        result = sync.BurstResult()
        estimate = sync.uw_estimate(interpolants[:64], 64)
        stream = sync.release(sync.track(interpolants, estimate, 0, sync.Config(), result))
        sent = [value for kind, value in burst if kind == sync.SYM_UW]
        for block in range(2):
            start = 64 + 264 * block
            sent += [value for kind, value in burst[start + 256:start + 264]]
            sent += [value for kind, value in burst[start:start + 256]]
        sent += [value for kind, value in burst[64 + 528:]]
        errors = [abs(np.angle(complex(s[1], s[2]) / value)) for s, value in zip(stream, sent)]
        self.assertEqual(len(stream), len(burst))
        self.assertLess(max(errors[:64 + 264]), 0.08)
        self.assertAlmostEqual(result.residuals[0][0] / 2 ** 24 * 2 * np.pi, 0.3, delta=0.03)

    def test_descriptor_fields(self):
        desc = sync.descriptor(9, 10, 17, 2, -5, 4100, True)
        self.assertEqual(desc & 63, 9)
        self.assertEqual((desc >> sync.DESC_MODCOD_LSB) & 15, 10)
        self.assertEqual((desc >> sync.DESC_SIZE_LSB) & 31, 17)
        self.assertEqual((desc >> sync.DESC_BANK_LSB) & 3, 2)
        self.assertEqual((desc >> sync.DESC_FREQ_LSB) & 0xFFFF, 0xFFFB)
        self.assertEqual((desc >> sync.DESC_TIMING_LSB) & 0xFFFF, 4100)
        self.assertEqual((desc >> sync.DESC_ESN0_LSB) & 0xFFFF, 0)
        self.assertEqual(desc >> sync.DESC_FADE_BIT, 1)


def held_burst(payload_count, slope, seed, faded=()):
    """Noise-free QPSK interpolants whose carrier leaves the UW line by slope rad a symbol after the UW."""
    bits = np.random.default_rng(seed).integers(0, 2, 2 * payload_count)
    burst = [(sync.SYM_UW, complex(a, b)) for a, b in sync.UW]
    payload = [complex(1 - 2 * bits[2 * k], 1 - 2 * bits[2 * k + 1]) for k in range(payload_count)]
    pilot = [complex(a, b) for a, b in sync.PILOT]
    for start in range(0, payload_count, 256):
        segment = payload[start:start + 256]
        burst += [(sync.SYM_PAYLOAD, v) for v in segment]
        if len(segment) == 256:
            burst += [(sync.SYM_PILOT, v) for v in pilot]
    angles = [0.0] * 64 + [slope * (k - 31.5) for k in range(64, len(burst))]
    gains = [1.0] * len(burst)
    for block in faded:
        first = 64 + 264 * block + 256
        gains[first:first + 8] = [0.02] * 8
    interpolants = [(int(round(v.real)), int(round(v.imag))) for v in
                    (420 * g * value * np.exp(1j * angle) for (_, value), angle, g in zip(burst, angles, gains))]
    # stream order: UW, then each pilot block before the payload of its period
    sent = [value for kind, value in burst if kind == sync.SYM_UW]
    start = 64
    while start + 264 <= len(burst):
        sent += [value for _, value in burst[start + 256:start + 264]] + [value for _, value in burst[start:start + 256]]
        start += 264
    sent += [value for _, value in burst[start:]]
    return interpolants, sent


class TestFrequencyChoice(unittest.TestCase):

    def run_hold(self, payload_count, slope, hold, seed, faded=()):
        interpolants, sent = held_burst(payload_count, slope, seed, faded)
        result = sync.BurstResult()
        estimate = sync.uw_estimate(interpolants[:64], 64)
        stream = sync.release(sync.track(interpolants, estimate, 0, sync.Config(), result, hold))
        self.assertEqual(len(stream), len(interpolants))
        # the faded pilots themselves are too weak to carry a phase
        errors = [abs(np.angle(complex(s[1], s[2]) / value)) for s, value in zip(stream, sent)
                  if abs(complex(s[1], s[2])) > 100]
        return result, errors

    def test_field_is_clamped_to_the_buffer(self):
        config = sync.Config(freq_pilots=0xF41 | 0x7 << 44)
        self.assertEqual([config.hold(m) for m in (0, 1, 2, 3, 11)], [1, 4, 4, 0, 4])

    def test_fourth_power_of_a_qpsk_point(self):
        for angle in (0.0, 0.3, -1.2):
            z = 600 * np.exp(1j * (np.pi / 4 + angle))
            terms = sync.fourth_power_terms([(int(round(z.real)), int(round(z.imag)))] * 256)
            self.assertEqual(len(terms), 32)
            q = complex(*terms[0])
            expected = -8 * 600 ** 4 * np.exp(4j * angle) / 2 ** (sync.SQUARE_SHIFT * 2 + sync.FOURTH_SHIFT)
            self.assertLess(abs(q - expected), 0.02 * abs(expected))

    def test_alias_is_rejected_by_the_payload(self):
        # one turn per pilot period and a little more after the UW: the pilots alone nearly fit the alias
        alias = 2 * np.pi / 264
        for slope, seed in ((alias + 0.0015, 3), (-alias + 0.0004, 4), (0.0012, 5)):
            result, errors = self.run_hold(1100, slope, 4, seed)
            self.assertLessEqual(abs(result.chosen - slope / (2 * np.pi) * 2 ** 24), sync.FINE_STEP, slope)
            self.assertEqual(len(result.residuals), 4)
            self.assertLess(max(errors), 0.1)

    def test_hold_ends_with_a_short_burst(self):
        result, errors = self.run_hold(600, 0.01, 4, 6)
        self.assertEqual(len(result.residuals), 2)
        self.assertLess(max(errors), 0.1)

    def test_faded_block_takes_no_part(self):
        result, errors = self.run_hold(1100, 0.006, 4, 7, faded=(0,))
        self.assertEqual([faded for _, _, faded in result.residuals], [True, False, False, False])
        self.assertLessEqual(abs(result.chosen - 0.006 / (2 * np.pi) * 2 ** 24), sync.FINE_STEP)
        self.assertLess(max(errors), 0.1)

    def test_no_hold_below_one_pilot_block(self):
        result, errors = self.run_hold(200, 0.0, 4, 8)
        self.assertIsNone(result.chosen)
        self.assertEqual(result.residuals, [])

class TestDecisionCorrection(unittest.TestCase):
    def test_table_ends_and_interpolation(self):
        table = snr_demap.DECISION_TABLE
        base = snr_demap.DECISION_BASE
        self.assertEqual(snr_demap.decision_correction(base - 1), table[0])
        self.assertEqual(snr_demap.decision_correction(base + (30 << 9)), table[30])
        self.assertEqual(snr_demap.decision_correction(base + (5 << 9)), table[5])
        self.assertEqual(snr_demap.decision_correction(base + (5 << 9) + 256), table[5] + ((table[6] - table[5]) >> 1))

    def test_corrects_nearest_point_residual(self):
        # ideal amplitude, AWGN: the corrected reading of 40,000 symbols lies within 0.1 dB of the truth
        rng = np.random.default_rng(3)
        points = air.constellation(4, 91 / 32)
        for esn0_db in (10.0, 13.0):
            sent = points[rng.integers(0, 16, 40000)]
            noise = rng.normal(size=(len(sent), 2)) @ np.array([1, 1j]) * math.sqrt(10 ** (-esn0_db / 10) / 2)
            nearest = np.min(np.abs((sent + noise)[:, None] - points) ** 2, axis=1)
            reading = 4096 * math.log2(1 / nearest.mean())
            corrected = reading - snr_demap.decision_correction(int(reading))
            self.assertGreater(reading / 4096 * 10 * math.log10(2) - esn0_db, 0.3)
            self.assertLess(abs(corrected / 4096 * 10 * math.log10(2) - esn0_db), 0.1)


class TestSnrErasure(unittest.TestCase):
    # QPSK at x = y = 400 after a UW whose symbols carry a fixed error of +-40 on each rail
    SIDE = 400
    UW_ERROR = 40
    DESC = snr_demap.CONST_QPSK << snr_demap.DESC_MODCOD_LSB

    def stream(self, sides, uw_error=UW_ERROR, uw_noise=0):
        """UW, then each pilot block and the segment before it on air, then the tail, at the given payload sides.

        ``uw_noise`` adds to every UW symbol a component of that size across its known symbol, alternating in
        sign, which leaves Q alone and gives E = 16,384 uw_noise^2.
        """
        kinds, xi, xq = [], [], []

        def known(kind, bits, count, error, across=0):
            for n in range(count):
                sign_i = 1 - 2 * ((bits >> (2 * n)) & 1)
                sign_q = 1 - 2 * ((bits >> (2 * n + 1)) & 1)
                turn = across * (1 - 2 * (n & 1))
                kinds.append(kind)
                sign = 1 if n % 2 else -1
                xi.append(self.SIDE * sign_i + sign * error - turn * sign_q)
                xq.append(self.SIDE * sign_q + sign * error + turn * sign_i)

        known(snr_demap.SYM_UW, air.UW_BITS, air.UW_SYMBOLS, uw_error, uw_noise)
        for k, side in enumerate(sides):
            if k % air.PILOT_PERIOD == 0 and len(sides) - k >= air.PILOT_PERIOD:
                known(snr_demap.SYM_PILOT, air.PILOT_BITS, air.PILOT_SYMBOLS, 0)
            kinds.append(snr_demap.SYM_PAYLOAD)
            xi.append(side[0])
            xq.append(-side[1])
        return kinds, xi, xq

    def outcome(self, sides, aborted=False, reference=None, uw_error=UW_ERROR):
        kinds, xi, xq = self.stream(sides, uw_error)
        out = snr_demap.run_burst(kinds, xi, xq, self.DESC, 64, 91, 6, aborted=aborted, reference=reference)
        self.assertEqual(len(out.erased), len(sides))
        for flag, llrs in zip(out.erased, out.llr):
            if flag:
                self.assertFalse(any(llrs))
        if not aborted:
            self.assertEqual(out.estimates["s"], len(sides))
            self.assertEqual(out.estimates["sk"], len(sides) - sum(out.erased))
        return out

    def erased(self, sides, aborted=False, reference=None, uw_error=UW_ERROR):
        return [k for k, flag in enumerate(self.outcome(sides, aborted, reference, uw_error).erased) if flag]

    def threshold(self):
        return self.outcome([(self.SIDE, self.SIDE)] * 30).estimates["threshold"]

    def test_threshold_of_the_uw(self):
        # the UW error gives E = 128 x 64 x 2 x 40^2 exactly, since its mean is zero on every rail
        limits = snr_demap.burst_thresholds(8192 * 320000, 128 * 64 * 3200, 64)
        self.assertEqual(limits.n0q, 128 * 64 * 3200 * 33288 >> 24)
        self.assertAlmostEqual(limits.n0q, 16 * 3200 * 64 / 63, delta=1)
        self.assertEqual(limits.es, 8192 * 320000 >> 9)
        n, e = limits.n0q, limits.es
        # at 20 dB the noise side is the smaller
        noise_side = n * (24 * 1024 + 24 * 627) >> 10
        self.assertEqual(snr_demap.erase_threshold(limits, None), noise_side)
        self.assertAlmostEqual(noise_side / n, 24 + 3 * np.sqrt(24), delta=0.01)
        # near 0 dB the signal side is
        low = snr_demap.Thresholds(n0q=16000, es=16000)
        root = int(np.sqrt(16000 * 48000))
        self.assertEqual(snr_demap.erase_threshold(low, None), 24 * 32000 - (root * 27 * 627 >> 10))
        wide = snr_demap.Reference(noise_margin=31, signal_margin=0)
        self.assertEqual(snr_demap.erase_threshold(low, wide), 16000 * (24 * 1024 + 31 * 627) >> 10)

    def test_clean_burst_is_kept(self):
        out = self.outcome([(self.SIDE, self.SIDE)] * 300)
        self.assertEqual(out.estimates["t"], 300 * 2 * self.SIDE ** 2)
        self.assertFalse(any(out.erased))

    def faded_windows(self, sides):
        """Erased symbols by the rule, from the threshold and the window sums."""
        threshold = self.threshold()
        powers = [x * x + y * y for x, y in sides]
        erased = set()
        for j in range(23, len(sides)):
            if 16 * sum(powers[j - 23:j + 1]) < threshold:
                erased |= {k for k in range(j - 23, j + 1) if k // 256 == j // 256}
        return sorted(erased)

    def test_faded_run(self):
        sides = [(self.SIDE, self.SIDE)] * 300
        sides[100:148] = [(30, 30)] * 48
        erased = self.erased(sides)
        self.assertEqual(erased, self.faded_windows(sides))
        self.assertTrue(set(range(100, 148)) <= set(erased))
        self.assertTrue(set(erased) <= set(range(77, 171)))

    def test_short_fade_is_kept(self):
        sides = [(self.SIDE, self.SIDE)] * 300
        sides[100:110] = [(0, 0)] * 10
        self.assertEqual(self.erased(sides), [])

    def test_window_at_the_threshold(self):
        # a run whose window sum of 16 p lies one step either side of the threshold
        threshold = self.threshold()
        level = threshold // (16 * 24)
        side = int(np.sqrt(level / 2))
        while 16 * 24 * 2 * side * side >= threshold:
            side -= 1
        sides = [(self.SIDE, self.SIDE)] * 200 + [(side, side)] * 24 + [(self.SIDE, self.SIDE)] * 50
        self.assertEqual(self.erased(sides), list(range(200, 224)))
        sides[223] = (side + 1, side + 1)
        if 16 * (23 * 2 * side * side + 2 * (side + 1) ** 2) >= threshold:
            self.assertEqual(self.erased(sides), [])

    def test_burst_edges(self):
        sides = [(self.SIDE, self.SIDE)] * 300
        sides[:30] = [(0, 0)] * 30
        sides[-30:] = [(0, 0)] * 30
        erased = self.erased(sides)
        self.assertEqual(erased, self.faded_windows(sides))
        self.assertTrue(set(range(30)) | set(range(270, 300)) <= set(erased))

    def test_window_stops_at_a_segment_end(self):
        period = air.PILOT_PERIOD
        # the window looks back across the pilot block, never forward, so the end of a segment is judged on
        # windows that end inside it
        sides = [(self.SIDE, self.SIDE)] * (2 * period + 40)
        sides[period - 24:period + 24] = [(0, 0)] * 48
        erased = self.erased(sides)
        self.assertEqual(erased, self.faded_windows(sides))
        self.assertTrue(set(range(period - 24, period + 24)) <= set(erased))
        # 12 faded at a segment end fill no window that ends in the segment
        sides = [(self.SIDE, self.SIDE)] * (2 * period + 40)
        sides[period - 12:period] = [(0, 0)] * 12
        self.assertEqual(self.erased(sides), [])
        # the tail follows the last segment in the stream with no known block between them, but is a segment of
        # its own
        sides = [(self.SIDE, self.SIDE)] * (2 * period + 40)
        sides[2 * period - 20:2 * period + 20] = [(0, 0)] * 40
        erased = self.erased(sides)
        self.assertEqual(erased, self.faded_windows(sides))
        self.assertTrue(set(range(2 * period, 2 * period + 20)) <= set(erased))
        self.assertTrue(set(range(2 * period - 20, 2 * period)).isdisjoint(erased))

    # UW noise across the known symbols that puts N0q (1,433,594) above the fade level H (1,280,000)
    UW_NOISE = 210

    def test_low_pilot_alone_is_no_fade(self):
        for uw_noise, flagged in ((self.UW_NOISE, False), (0, True)):
            kinds, xi, xq = self.stream([(self.SIDE, self.SIDE)] * 600, uw_error=0, uw_noise=uw_noise)
            first = kinds.index(snr_demap.SYM_PILOT, air.UW_SYMBOLS + air.PILOT_SYMBOLS)
            for n in range(first, first + air.PILOT_SYMBOLS):
                xi[n] //= 40
                xq[n] //= 40
            out = snr_demap.run_burst(kinds, xi, xq, self.DESC, 64, 91, 6)
            self.assertEqual(out.fade, flagged, uw_noise)
            self.assertFalse(any(out.erased))
            pilot_only = snr_demap.FadeFlag(window=0)
            self.assertTrue(snr_demap.run_burst(kinds, xi, xq, self.DESC, 64, 91, 6, flag=pilot_only).fade)

    def test_abort_keeps_the_undecided(self):
        sides = [(self.SIDE, self.SIDE)] * 100 + [(0, 0)] * 40
        whole = self.erased(sides)
        self.assertTrue(set(range(100, 140)) <= set(whole))
        # symbols 117 on wait for windows that the abort never brings
        self.assertEqual(self.erased(sides, aborted=True), [k for k in whole if k + 23 <= 139])

    def test_erase_bit_turns_erasure_off(self):
        sides = [(self.SIDE, self.SIDE)] * 300
        sides[100:148] = [(0, 0)] * 48
        off = snr_demap.Reference.from_register(snr_demap.SNR_REF_RESET & ~(1 << 17))
        self.assertEqual(self.erased(sides, reference=off), [])
        self.assertTrue(self.erased(sides, reference=snr_demap.Reference.from_register(snr_demap.SNR_REF_RESET)))

    def test_noise_free_uw_erases_nothing(self):
        kinds, xi, xq = self.stream([(self.SIDE, self.SIDE)] * 100 + [(0, 0)] * 48 + [(self.SIDE, self.SIDE)] * 100,
                                    uw_error=0)
        out = snr_demap.run_burst(kinds, xi, xq, self.DESC, 64, 91, 6)
        self.assertEqual(out.estimates["threshold"], 0)
        self.assertFalse(any(out.erased))

    def test_deep_fade_in_noise(self):
        rng = np.random.default_rng(5)
        count = 1542
        sides = [(int(round(self.SIDE + rng.normal(0, 80))), int(round(self.SIDE + rng.normal(0, 80))))
                 for _ in range(count)]
        # the UW's error matches the payload noise
        self.assertEqual(self.erased(sides, uw_error=80), [])
        for k in range(600, 648):
            sides[k] = (int(round(rng.normal(0, 80))), int(round(rng.normal(0, 80))))
        erased = self.erased(sides, uw_error=80)
        self.assertTrue(set(range(600, 648)) <= set(erased), erased)
        self.assertTrue(set(erased) <= set(range(577, 671)), erased)

    def test_pilot_tests_boundary(self):
        # a noise-free UW at 400 has Q = 51,200^2 and a pilot at +-a has Ci = 16 a; LEVEL 64 keeps the block
        # out of the data-aided sums below a = 200 and PILOT 128 takes it as low below a = 283
        pilot_only = snr_demap.FadeFlag(window=0)
        for side, accepted, low in ((199, False, True), (200, True, True), (282, True, True), (283, True, False)):
            kinds, xi, xq = self.stream([(self.SIDE, self.SIDE)] * 300, uw_error=0)
            first = kinds.index(snr_demap.SYM_PILOT)
            for n in range(first, first + air.PILOT_SYMBOLS):
                xi[n] = side if xi[n] > 0 else -side
                xq[n] = side if xq[n] > 0 else -side
            out = snr_demap.run_burst(kinds, xi, xq, self.DESC, 64, 91, 6, flag=pilot_only)
            self.assertEqual(out.estimates["n"], 72 if accepted else 64, side)
            self.assertEqual(out.fade, low, side)

    def test_inverted_pilot_is_low(self):
        # a pilot block against its known sequence has Ci <= 0 however strong it is
        for uw_noise, direct in ((self.UW_NOISE, False), (0, True)):
            kinds, xi, xq = self.stream([(self.SIDE, self.SIDE)] * 300, uw_error=0, uw_noise=uw_noise)
            first = kinds.index(snr_demap.SYM_PILOT)
            for n in range(first, first + air.PILOT_SYMBOLS):
                xi[n], xq[n] = -xi[n], -xq[n]
            pilot_only = snr_demap.FadeFlag(window=0)
            self.assertTrue(snr_demap.run_burst(kinds, xi, xq, self.DESC, 64, 91, 6, flag=pilot_only).fade)
            self.assertEqual(snr_demap.run_burst(kinds, xi, xq, self.DESC, 64, 91, 6).fade, direct)

    def test_flag_window_boundary(self):
        # with the UW noise, N0q + Hw = 1,433,594 + 2,240,000, so payload at +-s confirms a low pilot block
        # below s = 339 over the 24 symbols either side of it on air, and N0q + Hw - Hw / 8 = 3,393,594
        # below s = 326 over the 48 symbols wholly before or wholly after it, and nothing further away does
        limits = snr_demap.burst_thresholds(51200 ** 2, 16384 * self.UW_NOISE ** 2, 64)
        self.assertEqual((limits.n0q, limits.hw, limits.h), (1433594, 2240000, 1280000))
        period = air.PILOT_PERIOD
        spans = dict(near=((2 * period - 24, 2 * period + 24),), before=((2 * period - 48, 2 * period),),
                     after=((2 * period, 2 * period + 48),),
                     far=((2 * period - 96, 2 * period - 48), (2 * period + 48, 2 * period + 96)))
        for side, place, flagged in ((338, "near", True), (339, "near", False), (325, "before", True),
                                     (326, "before", False), (325, "after", True), (326, "after", False),
                                     (0, "far", False)):
            sides = [(self.SIDE, self.SIDE)] * (3 * period + 40)
            for low, high in spans[place]:
                sides[low:high] = [(side, side)] * (high - low)
            kinds, xi, xq = self.stream(sides, uw_error=0, uw_noise=self.UW_NOISE)
            first = kinds.index(snr_demap.SYM_PILOT, air.UW_SYMBOLS + air.PILOT_SYMBOLS)
            for n in range(first, first + air.PILOT_SYMBOLS):
                xi[n] = xq[n] = 0
            out = snr_demap.run_burst(kinds, xi, xq, self.DESC, 64, 91, 6)
            self.assertEqual(out.fade, flagged, (side, place))

    def test_flag_ignores_the_synchronizer(self):
        kinds, xi, xq = self.stream([(self.SIDE, self.SIDE)] * 300)
        desc = self.DESC | 1 << snr_demap.DESC_FADE_BIT
        out = snr_demap.run_burst(kinds, xi, xq, desc, 64, 91, 6, sync_fade=[1] * len(kinds))
        self.assertFalse(out.fade)
        self.assertEqual(out.desc >> snr_demap.DESC_FADE_BIT, 0)

class TestSnrRings(unittest.TestCase):
    # noise-free 16APSK at an amplitude of 400 LSBs
    DESC = 10 << snr_demap.DESC_MODCOD_LSB
    AMPLITUDE = 400

    def stream(self, labels):
        points = air.constellation(4, 91 / 32)
        kinds, xi, xq = [], [], []

        def known(kind, bits, count, error):
            for n in range(count):
                kinds.append(kind)
                sign = 1 if n % 2 else -1
                xi.append(round(self.AMPLITUDE / np.sqrt(2) * (1 - 2 * ((bits >> (2 * n)) & 1))) + sign * error)
                xq.append(round(self.AMPLITUDE / np.sqrt(2) * (1 - 2 * ((bits >> (2 * n + 1)) & 1))) + sign * error)

        # the UW carries a fixed error of +-20 on each rail, about 23 dB
        known(snr_demap.SYM_UW, air.UW_BITS, air.UW_SYMBOLS, 20)
        for k, label in enumerate(labels):
            if k % air.PILOT_PERIOD == 0 and len(labels) - k >= air.PILOT_PERIOD:
                known(snr_demap.SYM_PILOT, air.PILOT_BITS, air.PILOT_SYMBOLS, 0)
            kinds.append(snr_demap.SYM_PAYLOAD)
            value = 0 if label is None else self.AMPLITUDE * points[label]
            xi.append(int(round(value.real)))
            xq.append(int(round(value.imag)))
        return kinds, xi, xq

    def erased(self, labels):
        kinds, xi, xq = self.stream(labels)
        out = snr_demap.run_burst(kinds, xi, xq, self.DESC, 64, 91, 6)
        return [k for k, flag in enumerate(out.erased) if flag]

    def test_inner_runs_are_kept(self):
        points = air.constellation(4, 91 / 32)
        inner = [n for n in range(16) if abs(points[n]) < 1]
        outer = [n for n in range(16) if abs(points[n]) > 1]
        labels = [outer[k % len(outer)] for k in range(600)]
        for first, length in ((100, 30), (air.PILOT_PERIOD - 5, 5), (2 * air.PILOT_PERIOD - 20, 40)):
            labels[first:first + length] = [inner[k % 4] for k in range(length)]
        self.assertEqual(self.erased(labels), [])

    def test_faded_run_is_erased(self):
        points = air.constellation(4, 91 / 32)
        inner = [n for n in range(16) if abs(points[n]) < 1]
        labels = [inner[k % 4] for k in range(300)]
        labels[100:130] = [None] * 30
        erased = self.erased(labels)
        self.assertTrue(set(range(100, 130)) <= set(erased), erased)
        self.assertTrue(set(erased) <= set(range(77, 153)), erased)


class TestSnrFloorAided(unittest.TestCase):
    DESC = snr_demap.CONST_QPSK << snr_demap.DESC_MODCOD_LSB

    def test_gain_table(self):
        self.assertEqual(snr_demap.GAIN_TABLE[0], 32727)
        self.assertEqual(snr_demap.GAIN_TABLE[31], 31120)
        self.assertEqual(snr_demap.GAIN_TABLE, snr_demap.GAIN_TABLE[::-1])

    def test_weight_falls_with_age(self):
        ref = snr_demap.Reference.from_register(snr_demap.SNR_REF_RESET, racc=1000, age=1024, ready=True)
        self.assertEqual((ref.age_full, ref.age_shift, ref.enable, ref.erase, ref.noise_margin, ref.signal_margin),
                         (1024, 6, True, True, 24, 27))
        self.assertEqual(snr_demap.reference_weight(ref, 1), 16)
        for age, weight in ((1025, 16), (1024 + 63, 16), (1024 + 64, 15), (1024 + 15 * 64, 1), (1024 + 16 * 64, 0),
                            (4095, 0)):
            self.assertEqual(snr_demap.reference_weight(snr_demap.Reference(1000, age, True), 1), weight, age)
        self.assertEqual(snr_demap.reference_weight(snr_demap.Reference(1000, 0, False), 1), 0)
        self.assertEqual(snr_demap.reference_weight(snr_demap.Reference(1000, 0, True, enable=False), 1), 0)
        self.assertEqual(snr_demap.reference_weight(snr_demap.Reference(1000, 0, True), 0), 0)

    def burst(self, esn0_db, seed, timing=0):
        rng = np.random.default_rng(seed)
        amplitude = 400.0
        sigma = amplitude * np.sqrt(0.5 * 10 ** (-esn0_db / 10))
        kinds, values = [], []
        uw = air.known_symbols(air.UW_BITS, air.UW_SYMBOLS)
        pilot = air.known_symbols(air.PILOT_BITS, air.PILOT_SYMBOLS)
        payload = air.constellation(2)[rng.integers(0, 4, 1542)]
        kinds += [snr_demap.SYM_UW] * air.UW_SYMBOLS
        values += list(uw)
        for block in range(6):
            kinds += [snr_demap.SYM_PILOT] * air.PILOT_SYMBOLS + [snr_demap.SYM_PAYLOAD] * air.PILOT_PERIOD
            values += list(pilot) + list(payload[256 * block:256 * (block + 1)])
        kinds += [snr_demap.SYM_PAYLOAD] * 6
        values += list(payload[1536:])
        received = amplitude * np.array(values) + sigma * (rng.normal(size=len(values))
                                                           + 1j * rng.normal(size=len(values)))
        xi = np.clip(np.floor(received.real + 0.5), -2047, 2047).astype(int)
        xq = np.clip(np.floor(received.imag + 0.5), -2047, 2047).astype(int)
        desc = self.DESC | ((timing & 0xFFFF) << snr_demap.DESC_TIMING_LSB)
        return kinds, list(xi), list(xq), desc, 2 * sigma ** 2

    def test_full_weight_takes_the_floor_figure(self):
        for timing, index in ((0, 0), (2048 + 64, 33), (-4096 + 1000, 15)):
            kinds, xi, xq, desc, n0 = self.burst(-2.0, 7, timing)
            racc = int(round(8 * n0 * 32768 / snr_demap.GAIN_TABLE[index]))
            ref = snr_demap.Reference(racc, 10, True)
            out = snr_demap.run_burst(kinds, xi, xq, desc, 64, 91, 6, reference=ref)
            est = out.estimates
            self.assertEqual(est["weight"], 16)
            self.assertEqual(est["chosen"], est["lfa"])
            self.assertEqual(est["noise"], racc * snr_demap.GAIN_TABLE[index] >> 15)
            exact = np.log2((est["t"] / est["s"] - est["noise"] / 8) / (est["noise"] / 8)) * 4096
            self.assertLessEqual(abs(est["lfa"] - exact), 4)
            plain = snr_demap.run_burst(kinds, xi, xq, desc, 64, 91, 6)
            self.assertEqual(plain.estimates["weight"], 0)
            self.assertEqual(plain.estimates["chosen"], plain.estimates["lc"])

    def test_clean_low_end_burst_is_kept(self):
        for esn0_db, seed in ((-1.0, 10), (0.4, 12), (2.4, 13)):
            kinds, xi, xq, desc, n0 = self.burst(esn0_db, seed)
            out = snr_demap.run_burst(kinds, xi, xq, desc, 64, 91, 6, reference=snr_demap.Reference())
            self.assertEqual(sum(out.erased), 0, esn0_db)

    def test_deep_fade_is_erased_from_the_low_end(self):
        kinds, xi, xq, desc, n0 = self.burst(2.4, 11)
        for k in range(600, 648):
            xi[k + 64 + 16] //= 30
            xq[k + 64 + 16] //= 30
        out = snr_demap.run_burst(kinds, xi, xq, desc, 64, 91, 6, reference=snr_demap.Reference())
        self.assertGreater(sum(out.erased[600:648]), 43)

    def test_used_above_8_db(self):
        kinds, xi, xq, desc, n0 = self.burst(12.0, 8)
        ref = snr_demap.Reference(int(8 * n0 * 2), 10, True)
        out = snr_demap.run_burst(kinds, xi, xq, desc, 64, 91, 6, reference=ref)
        self.assertGreaterEqual(out.estimates["lda"], 10885)
        self.assertEqual(out.estimates["weight"], 16)
        self.assertEqual(out.estimates["chosen"], min(max(out.estimates["lfa"], snr_demap.LMIN), snr_demap.LMAX))

    def test_partial_weight_blends(self):
        kinds, xi, xq, desc, n0 = self.burst(0.0, 9)
        racc = int(round(8 * n0 * 32768 / snr_demap.GAIN_TABLE[0]))
        ref = snr_demap.Reference(racc, 1024 + 5 * 64, True)
        est = snr_demap.run_burst(kinds, xi, xq, desc, 64, 91, 6, reference=ref).estimates
        self.assertEqual(est["weight"], 11)
        self.assertEqual(est["chosen"], est["lc"] + (11 * (est["lfa"] - est["lc"]) >> 4))


class TestNoiseReference(unittest.TestCase):

    @classmethod
    def setUpClass(cls):
        rng = np.random.default_rng(3)
        samples = np.round(rng.normal(scale=128.0, size=(2, 15 * detect.BLOCK_POWERS + 2000))).astype(np.int64)
        cls.stats = detect.statistics(samples[0], samples[1])
        cls.config = detect.unit_config()
        cls.idle = np.zeros(cls.stats.count, dtype=bool)

    def run_gain(self, gain):
        return detect.run_floor(self.stats, self.config, self.idle, gain=np.asarray(gain, dtype=np.int64))

    def test_ready_from_the_eighth_block_and_age_in_thousands_of_steps(self):
        trace = self.run_gain(np.full(self.stats.count, 256))
        blocks = [tau for tau, *_ in trace.references]
        self.assertEqual(len(blocks), (self.stats.count - detect.SEGMENT_STEPS) // detect.BLOCK_POWERS)
        self.assertFalse(detect.reference_at(trace, blocks[6])[2])
        self.assertTrue(detect.reference_at(trace, blocks[7])[2])
        self.assertEqual(detect.reference_at(trace, blocks[0] - 1)[1], blocks[0] // detect.AGE_PRESCALE)
        self.assertEqual(trace.ref_clears, [])

        # occupied steps complete no block but age the reference
        busy = self.idle.copy()
        busy[blocks[9] + 1:blocks[9] + 3001] = True
        trace = detect.run_floor(self.stats, self.config, busy, gain=np.full(self.stats.count, 256))
        self.assertEqual(detect.reference_at(trace, blocks[9] + 2047)[1:], (1, True))
        self.assertEqual(detect.reference_at(trace, blocks[9] + 2048)[:2], (trace.references[9][2], 2))

    def test_gain_drift_beyond_a_32nd_restarts_the_average(self):
        blocks = [tau for tau, *_ in self.run_gain(np.full(self.stats.count, 256)).references]
        step = blocks[9] + 100
        small = np.full(self.stats.count, 256)
        small[step:] = 256 + 8
        self.assertEqual(self.run_gain(small).ref_clears, [])
        large = np.full(self.stats.count, 256)
        large[step:] = 256 + 9
        trace = self.run_gain(large)
        self.assertEqual(trace.ref_clears, [step])
        self.assertFalse(detect.reference_at(trace, step)[2])
        # two blocks are skipped, the third restarts from its own mean, and eight taken make it ready
        for block in (10, 11):
            self.assertEqual(trace.references[block][2], trace.references[9][2])
            self.assertFalse(trace.references[block][3])
        self.assertEqual(trace.references[12][2], 8 * trace.references[12][1])
        self.assertFalse(trace.references[14][3])

    def test_move_during_the_skip_skips_two_more(self):
        blocks = [tau for tau, *_ in self.run_gain(np.full(self.stats.count, 256)).references]
        gain = np.full(self.stats.count, 256)
        gain[blocks[5] + 100:] = 128
        gain[blocks[6] + 100:] = 256
        trace = self.run_gain(gain)
        self.assertEqual(trace.ref_clears, [blocks[5] + 100, blocks[6] + 100])
        for block in (6, 7, 8):
            self.assertEqual(trace.references[block][2], trace.references[5][2])
        self.assertEqual(trace.references[9][2], 8 * trace.references[9][1])

        # a return within a 32nd of the gain of the move is no second move
        gain[blocks[6] + 100:] = 128 + 4
        trace = self.run_gain(gain)
        self.assertEqual(trace.ref_clears, [blocks[5] + 100])
        self.assertEqual(trace.references[8][2], 8 * trace.references[8][1])

    def test_move_at_a_block_step_wins(self):
        # a move judged at the step that completes a block is seen before that block, the first one skipped
        blocks = [tau for tau, *_ in self.run_gain(np.full(self.stats.count, 256)).references]
        gain = np.full(self.stats.count, 256)
        gain[blocks[9]:] = 128
        trace = self.run_gain(gain)
        self.assertEqual(trace.ref_clears, [blocks[9]])
        for block in (9, 10):
            self.assertEqual(trace.references[block][2], trace.references[8][2])
        self.assertEqual(trace.references[11][2], 8 * trace.references[11][1])

    def test_move_before_the_first_taken_block(self):
        blocks = [tau for tau, *_ in self.run_gain(np.full(self.stats.count, 256)).references]
        gain = np.full(self.stats.count, 128)
        gain[:blocks[0] // 2] = 256
        trace = self.run_gain(gain)
        self.assertEqual(trace.ref_clears, [blocks[0] // 2])
        for block in (0, 1):
            self.assertEqual(trace.references[block][2:], (0, False))
        self.assertEqual(trace.references[2][2], 8 * trace.references[2][1])
        self.assertFalse(trace.references[8][3])
        self.assertTrue(trace.references[9][3])

        # a 32nd above the reset gain is no move, and the first taken block then holds that gain
        gain = np.full(self.stats.count, 256)
        gain[100:] = 264
        gain[blocks[3] + 100:] = 272
        trace = self.run_gain(gain)
        self.assertEqual(trace.ref_clears, [])
        self.assertEqual(trace.references[0][2], 8 * trace.references[0][1])
        self.assertTrue(trace.references[7][3])

        # one more is a move against the reset gain
        gain = np.full(self.stats.count, 256)
        gain[100:] = 264
        gain[200:] = 265
        trace = self.run_gain(gain)
        self.assertEqual(trace.ref_clears, [200])
        self.assertEqual(trace.references[2][2], 8 * trace.references[2][1])

    def test_move_clears_the_run_of_refused_blocks(self):
        # a floor a quarter of the noise refuses every block while the reference is not ready
        config = detect.unit_config()
        config.floor_init //= 4

        def run(gain):
            state = detect.FloorState.reset(config.floor_init)
            state.racc, state.ref_fill, state.ref_rejects, state.ref_gain = 1000, 3, detect.REF_REJECT_LIMIT, 256
            return detect.run_floor(self.stats, config, self.idle, state, gain=np.asarray(gain, dtype=np.int64))

        steady = run(np.full(self.stats.count, 256))
        self.assertEqual(steady.references[0][2], 8 * steady.references[0][1])
        gain = np.full(self.stats.count, 256)
        gain[100:] = 128
        moved = run(gain)
        self.assertEqual(moved.ref_clears, [100])
        self.assertEqual([racc for _, _, racc, _ in moved.references[:3]], [1000] * 3)


def search_results(values, passed, entries):
    """Aperture search alone over a made-up statistic, with every listed candidate passing."""
    count = len(values) - 1
    s = np.asarray(values, dtype=np.int64)
    stats = detect.Statistics(None, None, np.ones(count + 1, dtype=np.int64), np.zeros(count + 1, dtype=np.int64),
                              None, s, None, None, None, count)
    flags = np.zeros(count, dtype=bool)
    flags[list(passed)] = True
    trace = detect.FloorTrace(flags, None, None, None)
    armed = [detect.Entry(slot, start, length, 0, 4, 1000) for slot, (start, length) in enumerate(entries)]
    return detect.Search(stats, trace, armed, np.zeros(count + 200, dtype=np.int64)).run()


class TestApertureEdge(unittest.TestCase):

    def stat(self, peaks):
        values = [0] * 1200
        for t, value in peaks.items():
            values[t] = value
        return values

    def test_later_candidate_takes_the_peak_to_the_next_entry(self):
        values = self.stat({299: 900, 300: 1000, 301: 400})
        first, second = search_results(values, (299, 300, 301), [(200, 100), (300, 100)])
        self.assertEqual((first.detected, first.uw_time, first.resolved, first.reason),
                         (0, 0, 300, "beaten after the aperture"))
        self.assertEqual((second.detected, second.uw_time), (1, 300))
        self.assertEqual((second.early, second.peak, second.late), (900, 1000, 400))

    def test_later_candidate_below_the_peak_declares(self):
        values = self.stat({299: 1000, 300: 999})
        first, second = search_results(values, (299, 300), [(200, 100), (300, 100)])
        self.assertEqual((first.detected, first.uw_time, first.late), (1, 299, 999))
        # the bound of the detection covers the next aperture
        self.assertEqual(second.detected, 0)

    def test_later_candidate_that_fails_declares(self):
        values = self.stat({299: 1000, 300: 5000})
        first, second = search_results(values, (299,), [(200, 100), (300, 100)])
        self.assertEqual((first.detected, first.uw_time, first.late), (1, 299, 5000))
        self.assertEqual(second.detected, 0)

    def test_earlier_peak_in_the_aperture_is_no_wait(self):
        values = self.stat({250: 2000, 299: 1000, 300: 3000})
        first, second = search_results(values, (250, 299, 300), [(200, 100), (300, 100)])
        self.assertEqual((first.detected, first.uw_time, first.resolved), (1, 250, 299))
        self.assertEqual(second.detected, 0)

    def test_next_aperture_that_misses_e_declares(self):
        # without an offered entry that covers e the peak at e - 1 is declared whatever S(e) is
        values = self.stat({299: 900, 300: 1000, 310: 700})
        first, second = search_results(values, (299, 300, 310), [(200, 100), (305, 100)])
        self.assertEqual((first.detected, first.uw_time, first.late, first.resolved), (1, 299, 1000, 300))
        self.assertEqual(second.detected, 0)

    def test_nested_entries_are_skipped_for_the_offer(self):
        values = self.stat({299: 900, 300: 1000, 301: 400, 310: 700})
        passed = (299, 300, 301, 310)
        for nested in ([(250, 50)], [(220, 30), (250, 40)], [(201, 10), (230, 20), (260, 40)]):
            results = search_results(values, passed, [(200, 100)] + nested + [(300, 100)])
            first, last = results[0], results[-1]
            self.assertEqual((first.detected, first.resolved, first.reason), (0, 300, "beaten after the aperture"))
            for result in results[1:-1]:
                self.assertEqual((result.detected, result.reason), (0, "aperture passed"))
            self.assertEqual([result.slot for result in results], list(range(len(nested) + 2)))
            self.assertEqual((last.detected, last.uw_time), (1, 300))
            self.assertEqual((last.early, last.peak, last.late), (900, 1000, 400))

    def test_entry_after_nested_entries_that_misses_e(self):
        values = self.stat({299: 900, 300: 1000, 301: 400})
        # starts after e
        first, _, third = search_results(values, (299, 300, 301), [(200, 100), (250, 50), (305, 100)])
        self.assertEqual((first.detected, first.uw_time, first.late), (1, 299, 1000))
        self.assertEqual(third.detected, 0)
        # starts before e and overlaps the held aperture
        first, _, _ = search_results(values, (299, 300, 301), [(200, 100), (250, 50), (290, 100)])
        self.assertEqual((first.detected, first.uw_time, first.late), (1, 299, 1000))

    def test_next_aperture_that_starts_before_e(self):
        # an entry that overlaps the held one is late for the plan while e is searched, so it is not offered
        values = self.stat({299: 900, 300: 1000, 301: 400})
        first, second = search_results(values, (299, 300, 301), [(200, 100), (290, 100)])
        self.assertEqual((first.detected, first.uw_time, first.late), (1, 299, 1000))

    def test_kept_candidate_is_the_whole_next_aperture(self):
        # an aperture of one candidate at e is not late while e is kept, and waits for e + 1
        values = self.stat({299: 900, 300: 1000, 301: 400})
        first, second = search_results(values, (299, 300, 301), [(200, 100), (300, 1)])
        self.assertEqual(first.detected, 0)
        self.assertEqual((second.detected, second.uw_time, second.late, second.resolved), (1, 300, 400, 301))
        values = self.stat({299: 900, 300: 1000, 301: 1100})
        first, second, third = search_results(values, (299, 300, 301), [(200, 100), (300, 1), (301, 10)])
        self.assertEqual((first.detected, second.detected, second.resolved), (0, 0, 301))
        self.assertEqual((third.detected, third.uw_time, third.early), (1, 301, 1000))

    def test_no_next_entry(self):
        values = self.stat({299: 900, 300: 1000})
        (first,) = search_results(values, (299, 300), [(200, 100)])
        self.assertEqual((first.detected, first.uw_time, first.resolved), (1, 299, 300))


class TestDetector(unittest.TestCase):

    def test_payload_stream_layout(self):
        xi, xq, committed, truth = detect.payload_stream("next", 3, seed=5)
        self.assertEqual([entry.armed for entry in committed], [False, True] * 3)
        for front, target, uw in zip(committed[0::2], committed[1::2], truth):
            self.assertGreaterEqual(uw - target.start, 1000)
            self.assertLessEqual(uw - target.start, 2000)
            self.assertEqual(target.start + target.length, uw + detect.STUDY_AFTER)
            # the aperture opens inside the front payload
            self.assertLess(front.start + detect.APERTURE + 2 * detect.UW_SYMBOLS, target.start)
            self.assertGreater(front.start + front.length + front.burst_len, target.start + 1000)
        self.assertTrue(np.all(np.abs(xi) <= 2048) and np.all(np.abs(xq) <= 2048))

    def test_strong_payload_not_declared(self):
        # 10 dB is checked against the design in the unit-bench payload tests
        for scenario in ("payload", "lost"):
            summary = detect.payload_summary(detect.payload_trials(scenario, 30, seed=1, front_esn0=16.0))
            self.assertEqual(summary["false_declarations"], 0, f"{scenario} at 16 dB")

    def test_uw_after_strong_payload_found(self):
        for front, target, allowed in ((10.0, 10.0, 0), (16.0, 16.0, 0), (16.0, -1.0, 1)):
            outcomes = detect.payload_trials("next", 30, seed=1, front_esn0=front, target_esn0=target)
            summary = detect.payload_summary(outcomes)
            self.assertEqual(summary["false_before_uw"], 0, f"{front} dB payload, {target} dB UW")
            self.assertLessEqual(summary["missed_uw"], allowed, f"{front} dB payload, {target} dB UW")

    def test_strong_level(self):
        floor = 1000
        self.assertTrue(detect.signal_pass(0, 112 * floor - 1, 0, floor))
        self.assertFalse(detect.signal_pass(0, 112 * floor, 56 * floor, floor))
        # 48 F of signal gives Es = 5, so the ratio needs S >= 7
        self.assertFalse(detect.signal_pass(6, 112 * floor, 56 * floor, floor))
        self.assertTrue(detect.signal_pass(7, 112 * floor, 56 * floor, floor))
        self.assertFalse(detect.signal_pass(7, 112 * floor, 32 * floor, floor))
        self.assertFalse(detect.signal_pass(7, 112 * floor, 80 * floor, floor))

    def test_weak_uw_alone(self):
        summary = detect.payload_summary(detect.payload_trials("weak", 40, seed=2, target_esn0=-1.0))
        self.assertEqual(summary["apertures"], 40)
        self.assertLessEqual(summary["missed_uw"], 2)


def plan_entry(slot, start, aplen, commit_time, kbits=256, modcod=10):
    return plan.Entry(slot, start, aplen, modcod, kbits, 0, commit_time)


def plan_burst(uw_time, kbits=256, modcod=10):
    return plan.Burst(uw_time, modcod, kbits, air.burst_length(kbits, modcod), 10.0, 0.0,
                      np.zeros(kbits - air.CRC_WIDTH, dtype=np.int8))


class TestPlanNested(unittest.TestCase):
    NESTED = ([(11000, 100)], [(10500, 200), (11000, 100)], [(10001, 10), (11000, 100), (11900, 148)])

    def predict_chain(self, entries, bursts):
        model = plan.PlanModel()
        outcomes = []
        bounds = []
        for entry in entries:
            outcomes.append(model.predict(entry, bursts))
            bounds.append(model.bound)
        self.assertEqual(model.problems, [])
        return outcomes, bounds

    def test_chain_without_detection(self):
        # Z at 10,000 for 2,048 samples, B at its end with the UW on its first candidate
        burst = plan_burst(12048)
        for nested in self.NESTED:
            for length in (1, 200):
                entries = ([plan_entry(0, 10000, 2048, 9000)]
                           + [plan_entry(slot, start, aplen, 9000) for slot, (start, aplen) in enumerate(nested, 1)]
                           + [plan_entry(len(nested) + 1, 12048, length, 9000)])
                outcomes, bounds = self.predict_chain(entries, [burst])
                self.assertEqual([o.outcome for o in outcomes[:-1]], [plan.NOT_DETECTED] * (len(nested) + 1))
                self.assertEqual(bounds, [12048] * (len(nested) + 1) + [12048 + burst.length])
                self.assertEqual((outcomes[-1].outcome, outcomes[-1].burst), (plan.DECODED, burst))

    def test_chain_after_detection(self):
        # a detection early in Z sets the bound past the first nested aperture
        early = plan_burst(10050)
        burst = plan_burst(12048)
        entries = [plan_entry(0, 10000, 2048, 9000), plan_entry(1, 10100, 100, 9000),
                   plan_entry(2, 11000, 100, 9000), plan_entry(3, 12048, 50, 9000)]
        outcomes, bounds = self.predict_chain(entries, [early, burst])
        self.assertEqual((outcomes[0].outcome, outcomes[0].burst), (plan.DECODED, early))
        self.assertEqual([o.outcome for o in outcomes[1:3]], [plan.NOT_DETECTED] * 2)
        self.assertEqual(bounds, [10050 + early.length, 10050 + early.length, 11100, 12048 + burst.length])
        self.assertEqual((outcomes[3].outcome, outcomes[3].burst), (plan.DECODED, burst))

    def test_nested_entry_committed_late(self):
        model = plan.PlanModel()
        self.assertEqual(model.predict(plan_entry(0, 10000, 2048, 9000), []).outcome, plan.NOT_DETECTED)
        late = model.predict(plan_entry(1, 11000, 100, 12048 + model.late_margin + 1), [])
        self.assertEqual((late.outcome, late.reason), (plan.REJECTED, plan.REASON_LATE))


class TestFront(unittest.TestCase):

    def test_bypass(self):
        x = np.array([5, -2048, 2047, -7, 0])
        dc = front.DcRemoval()
        dc.estimate = 12345
        self.assertEqual(dc.run(x, 0).tolist(), x.tolist())
        self.assertEqual(dc.estimate, 0)
        z_i, z_q = front.Front().run(x, -x - 1, 0)
        self.assertEqual(z_i.tolist(), x.tolist())
        self.assertEqual(z_q.tolist(), (-x - 1).tolist())

    def test_estimate_steps(self):
        # D runs 0, 50, 75, 87.5 and 93.75 in LSB
        self.assertEqual(front.DcRemoval().run([100] * 5, 1).tolist(), [100, 50, 25, 13, 7])
        # the output and the update both round toward minus infinity
        dc = front.DcRemoval()
        self.assertEqual(dc.run([-1, -1], 2).tolist(), [-1, 0])
        self.assertEqual(dc.estimate, -16384 - 12288)
        dc = front.DcRemoval()
        self.assertEqual(dc.run([3], 4).tolist(), [3])
        self.assertEqual(dc.estimate, 3 << 12)

    def test_saturation(self):
        dc = front.DcRemoval()
        dc.estimate = -100 << 16
        self.assertEqual(dc.run([2000], 8).tolist(), [2047])
        dc.estimate = 100 << 16
        self.assertEqual(dc.run([-2000], 8).tolist(), [-2048])

    def test_offset_removed(self):
        rng = np.random.default_rng(3)
        for shift in (4, 8, 12):
            count = max(20 << shift, 20000)
            xi = np.rint(rng.normal(0.0, 128.0, count)).astype(np.int64) + 200
            xq = np.rint(rng.normal(0.0, 128.0, count)).astype(np.int64) - 80
            yi, yq = front.Front().remove_dc(xi, xq, shift)
            tail = slice(count // 2, None)
            self.assertLess(abs(float(np.mean(yi[tail]))), 3.0, f"SHIFT {shift}")
            self.assertLess(abs(float(np.mean(yq[tail]))), 3.0, f"SHIFT {shift}")

    def test_shift_per_sample(self):
        x = np.arange(-50, 50, dtype=np.int64) * 7
        shifts = np.array([3] * 40 + [0] * 10 + [5] * 50)
        dc = front.DcRemoval()
        out = dc.run(x, shifts)
        piecewise = front.DcRemoval()
        parts = [piecewise.run(x[:40], 3), piecewise.run(x[40:50], 0), piecewise.run(x[50:], 5)]
        self.assertEqual(out.tolist(), np.concatenate(parts).tolist())
        self.assertEqual(out[40:50].tolist(), x[40:50].tolist())
        # the estimate starts again from zero after the bypass
        self.assertEqual(out[50], x[50])

    def test_gain(self):
        self.assertEqual(front.apply_gain([100, -1, -3, 1, 2000, -2000], 128).tolist(), [50, 0, -1, 1, 1000, -1000])
        self.assertEqual(front.apply_gain([100, 2000, -2000], 384).tolist(), [150, 2047, -2048])
        self.assertEqual(front.apply_gain([1, 2047, -2048], 256).tolist(), [1, 2047, -2048])

    def test_gain_bounds(self):
        rng = np.random.default_rng(5)
        y = rng.integers(-2048, 2048, 4000)
        gain = rng.integers(1, 4096, 4000)
        z = front.apply_gain(y, gain)
        low, high = front.gain_bounds(y, z)
        self.assertTrue(np.all((low <= gain) & (gain <= high)))
        for edge in (low - 1, high + 1):
            inside = (edge >= 0) & (edge <= 4095)
            self.assertFalse(np.any(front.apply_gain(y, np.clip(edge, 0, 4095))[inside] == z[inside]))
        low, high = front.gain_bounds([0, 0], [0, 1])
        self.assertEqual((low.tolist(), high.tolist()), ([0, 1], [4095, 0]))

    def test_gain_runs(self):
        rng = np.random.default_rng(7)
        y_i = rng.integers(-1500, 1500, 600)
        y_q = rng.integers(-1500, 1500, 600)
        gain = np.where(np.arange(600) < 250, 300, 301)
        runs = front.gain_runs(y_i, y_q, front.apply_gain(y_i, gain), front.apply_gain(y_q, gain))
        self.assertEqual(len(runs), 2)
        self.assertEqual((runs[0][0], runs[1][1]), (0, 600))
        self.assertTrue(abs(runs[0][1] - 250) <= 2)
        self.assertTrue(runs[0][2] <= 300 <= runs[0][3] and runs[1][2] <= 301 <= runs[1][3])


if __name__ == "__main__":
    unittest.main()
