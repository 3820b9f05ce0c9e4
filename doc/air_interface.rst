Air interface
=============

A burst carries one information block of ``K`` bits, the last 24 of which are
a CRC, through a rate-1/3 turbo code punctured to the MODCOD's rate. The coded
bits are mapped to QPSK, 8PSK or 16APSK symbols, framed behind a 64-symbol
unique word with a pilot block after every 256 payload symbols, and shaped by
a root-raised-cosine filter at two samples per symbol.

Burst format
------------

================ ============================================================
part             content
================ ============================================================
unique word      64 QPSK symbols
payload          ``S`` symbols, a pilot block after every complete run of 256
pilot block      8 QPSK symbols
================ ============================================================

A pilot block follows every complete 256-symbol run of payload, including the
last one when ``S`` is a multiple of 256, so a burst has ``floor(S / 256)``
pilot blocks. Its length in symbols is ``64 + S + 8 floor(S / 256)`` and its
length in samples is twice that. The burst-length table holds the length in
samples for every pair of MODCOD and block size.

UW and pilot symbols use the QPSK map below. Their bits are the localparams
``ERH_UW_BITS`` and ``ERH_PILOT_BITS``, where bit ``2n`` is the first bit of
symbol ``n``:

=========== ==========================================
sequence    bits, as a hexadecimal number
=========== ==========================================
UW          ``a93989c97b04922e7ac70ba00cbe0214``
pilot       ``59bf``
=========== ==========================================

Pulse shaping and timing
------------------------

Symbols are shaped by a root-raised-cosine filter with roll-off 0.2, sampled at
two samples per symbol and truncated to 25 taps (12 symbols). The matched
filter uses the same taps, quantized as ``ERH_RRC_COEFF`` in
``rtl/include/erh_rrc.vh``. The UW start of a burst is the sample time of the
centre of its first UW symbol. A burst that starts at sample time ``t0`` and
is ``B`` samples long is complete when the capture holds every sample up to
``t0 + B + 15``, a filter tail of 16 samples. Integrators extend each capture
by this tail.

Constellations
--------------

Every constellation has unit average energy. Coded bits are taken in order,
``m`` for each symbol, as ``b0`` to ``b(m-1)``.

QPSK carries ``b0`` on I and ``b1`` on Q, each as ``(1 - 2b) / sqrt(2)``.

8PSK places the point at angle ``n pi / 4`` with this Gray map:

==== ===== ===== ===== ===== ===== ===== ===== =====
n    0     1     2     3     4     5     6     7
==== ===== ===== ===== ===== ===== ===== ===== =====
bits 000   001   011   010   110   111   101   100
==== ===== ===== ===== ===== ===== ===== ===== =====

16APSK has 4 points on an inner ring of radius ``R1`` at angles
``pi / 4 + k pi / 2`` and 12 points on an outer ring of radius ``R2`` at
angles ``pi / 12 + k pi / 6``. The ring ratio ``R2 / R1`` is the RING_RATIO
register, and unit average energy gives ``4 R1^2 + 12 R2^2 = 16``. Bits
``b2 b3`` name the quadrant and ``b0 b1`` the ring and position within it:

========== ============================ ==================================
``b2 b3``  inner point (``b0 b1 = 11``) outer points, in increasing angle
========== ============================ ==================================
00         ``k = 0``                    ``k = 0, 1, 2``: 10, 00, 01
10         ``k = 1``                    ``k = 3, 4, 5``: 01, 00, 10
11         ``k = 2``                    ``k = 6, 7, 8``: 10, 00, 01
01         ``k = 3``                    ``k = 9, 10, 11``: 01, 00, 10
========== ============================ ==================================

MODCOD table
------------

===== ============ ===== ===============
index modulation   rate  bits per symbol
===== ============ ===== ===============
0     QPSK         1/3   2
1     QPSK         1/2   2
2     QPSK         2/3   2
3     QPSK         3/4   2
4     QPSK         4/5   2
5     8PSK         1/2   3
6     8PSK         2/3   3
7     8PSK         3/4   3
8     8PSK         4/5   3
9     16APSK       2/3   4
10    16APSK       3/4   4
11    16APSK       4/5   4
===== ============ ===== ===============

Indices 12 to 15 are not in the table and are rejected.

CRC
---

The ``K - 24`` payload bits ``d`` are followed by a CRC-24 with polynomial
``0x864CFB`` (x^24 + x^23 + x^18 + x^17 + x^14 + x^11 + x^10 + x^7 + x^6 + x^5
+ x^4 + x^3 + x + 1). The register starts at all ones (``0xFFFFFF``) and takes
the payload first bit first. The non-zero start makes a block of all zeros fail
the check, so a receiver that delivers only zeros never reports a decode. For each bit ``b`` the feedback is ``b xor r[23]`` and the register
becomes ``(r << 1) xor (feedback ? poly : 0)``. The CRC is appended from
``r[23]`` down to ``r[0]``, so that the information block is
``u = d, r[23], ..., r[0]``.

Turbo code
----------

Two identical 8-state recursive systematic encoders with feedback polynomial
13 and feedforward polynomial 15 (octal) are joined by a quadratic permutation
polynomial interleaver ``pi(x) = (f1 x + f2 x^2) mod K``. Encoder 1 codes
``u[k]``, encoder 2 codes ``u[pi(k)]``, and each gives parity ``z1[k]`` and
``z2[k]``. Each encoder is terminated by three tail steps whose input drives
its state to zero. The register arithmetic is defined in the turbo decoder
arithmetic specification.

The 12 tail bits are ``x1, z1`` for the three tail steps of encoder 1 followed
by ``x2, z2`` for the three of encoder 2. They are never punctured.

Puncturing and coded-bit order
------------------------------

Only parity bits are punctured, with a period of ``P`` trellis positions.
Parity 1 is kept at positions with ``k mod P = 0`` and parity 2 at positions
with ``k mod P = P / 2``. Rate 1/3 keeps both at every position.

===== ===
rate  P
===== ===
1/3   1
1/2   2
2/3   4
3/4   6
4/5   8
===== ===

Coded bits are sent position by position: ``u[k]``, then ``z1[k]`` if kept,
then ``z2[k]`` if kept. The 12 tail bits follow position ``K - 1``. Zero bits
pad the stream to a whole number of symbols, and the receiver discards them.
The count of coded bits is ``N = K + n1 + n2 + 12``, where ``n1`` and ``n2``
are the kept parity bits, and ``S = ceil(N / m)``.

Block sizes
-----------

The 32 block sizes and their interleaver coefficients are generated into
``rtl/include/erh_blocksize.vh`` by ``model/gen_tables.py``, which also checks
each pair. A plan entry gives ``K`` in bits, which must be one of the sizes in
the table below. A build with ``MAX_K`` of 2048 accepts the first 16.

===== ==== === === ======
index K    f1  f2  spread
===== ==== === === ======
0     256  15  32  16
1     320  19  40  20
2     384  23  48  24
3     448  27  56  28
4     512  31  64  32
5     576  35  72  32
6     640  39  80  32
7     768  47  96  32
8     896  55  112 32
9     1024 31  64  32
10    1152 35  72  36
11    1280 39  80  40
12    1408 43  88  44
13    1536 47  96  48
14    1792 55  112 56
15    2048 63  128 64
16    2304 71  144 64
17    2560 79  160 64
18    2816 87  176 64
19    3072 95  192 64
20    3328 103 208 64
21    3584 111 224 64
22    3840 79  480 80
23    4096 63  128 64
24    4352 67  136 68
25    4608 95  576 96
26    4864 75  152 76
27    5120 79  160 80
28    5376 113 672 96
29    5632 87  176 88
30    5888 91  184 92
31    6144 95  192 96
===== ==== === === ======

The spread of an interleaver is the smallest value of
``d + |pi(i + d) - pi(i)|`` over every position ``i`` and every ``d`` from 1
to 128, where both ``i + d`` and the difference are taken modulo ``K`` and
``|x|`` is the cyclic distance ``min(x mod K, K - x mod K)``. Pairs more than
128 apart cannot lower a spread below 129, so for every size in the table this
is the full cyclic spread. The nonlinearity of a pair is
``K / gcd(2 f2, K)``, the number of distinct values that
``pi(i + 1) - pi(i)`` takes.

Every pair in the table passes three checks:

* ``pi`` is a permutation of ``0`` to ``K - 1``.
* For 8, 4 and 2 engines and every lane address ``t``, the positions
  ``pi(iL + t)`` for ``i = 0`` to ``E - 1`` fall in ``E`` distinct lanes.
* The spread is at least ``floor(sqrt(K))`` and the nonlinearity is at
  least 4.

The coefficients are found by an exhaustive search over ``f1`` coprime to
``K`` and ``f2`` in ``(0, K / 2]`` divisible by every prime factor of ``K``.
The pair with the largest spread is chosen, then the largest nonlinearity,
then the smallest ``f2`` and ``f1``. The upper half of ``f2`` is left out
because ``(K - f1, K - f2)`` mirrors ``(f1, f2)`` with the same spread. The
nonlinearity floor is imposed because the highest spreads belong to nearly
linear interleavers, whose distance spectrum is poor.
