import json
import os
import subprocess
import sys
import tempfile
import unittest

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model.erh_model import air, decoder, tx, vectors  # noqa: E402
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


if __name__ == "__main__":
    unittest.main()
