SNR estimator and demapper
==========================

``erh_snr`` measures every burst from the phase-corrected symbol stream and
passes the stream on to ``erh_demap`` with a fixed delay. On the way it
attaches an amplitude reference and an LLR scale to each payload segment and
writes Es/N0 and the fade flag into the descriptor before the last symbol
leaves. ``erh_demap`` turns each payload symbol into max-log LLRs. Both units
take one symbol every four clocks and never wait. Integer arithmetic is exact
unless a rounding is stated. A right shift of a signed value is arithmetic,
and "round" means add half an LSB and shift.

Ports
-----

Both units follow the symbol stream and demapper contracts of the architecture
specification. ``erh_snr`` also takes ``cfg_ring_ratio``, because the moment
estimator and the decision-directed residual depend on the ring radii, and
the noise reference of the detector with the SNR_REF register fields.

====================== ===== ===== =====================================================
signal                 width dir   meaning
====================== ===== ===== =====================================================
``cfg_fade_level``     8     in    FADE_LEVEL.LEVEL, unsigned with 8 fraction bits
``cfg_fade_flag``      22    in    FADE_LEVEL bits 29:8: PILOT in 7:0, WINDOW_LEVEL in 15:8,
                                   WINDOW in 21:16
``cfg_ring_ratio``     8     in    RING_RATIO, unsigned with 5 fraction bits, to both units
``cfg_snr_ref``        28    in    SNR_REF: AGE_FULL in 11:0, AGE_SHIFT in 15:12, ENABLE in 16,
                                   ERASE in 17, NOISE_MARGIN in 22:18, SIGNAL_MARGIN in 27:23
``det_ref``            26    in    noise reference ``Racc`` of the detector
``det_ref_age``        12    in    age of ``Racc`` in units of 1,024 floor steps
``det_ref_ready``      1     in    ``Racc`` holds at least eight block means
``snr_amp_ref``        12    out   ``2 A``, where ``A`` is the symbol amplitude in LSBs
``snr_llr_scale``      12    out   ``[11:7]`` exponent ``e``, ``[6:0]`` mantissa ``f``
``snr_sym_erase``      1     out   the payload symbol is erased, to ``erh_demap``
====================== ===== ===== =====================================================

The LLR scale is ``(128 + f) 2^-(e + 7)`` LLR LSBs per squared symbol LSB.

Ring geometry
-------------

Both units compute the 16APSK radii from ``rr = cfg_ring_ratio`` with a
bit-serial search that needs no divider. ``R1`` (unsigned, 14 fraction bits)
is the largest 16-bit value with ``R1^2 (1024 + 3 rr^2) <= 2^40``.
``R2 = floor(R1 rr / 32)``. For the moment estimator,
``s1 = floor(R1^2 / 2^14)``, ``s2 = floor(R2^2 / 2^14)``,
``k = floor((floor(s1^2 / 2^14) + 3 floor(s2^2 / 2^14)) / 4)`` is the kurtosis
with 14 fraction bits, and ``c`` is the largest value with
``c^2 <= (2^15 - k) 2^14``, which is ``sqrt(2 - k)``. Each search step keeps
``2^(b+1) R d`` and ``2^(2b) d`` in registers and moves them to the next bit
with a shift by one and two places, so the candidate sum has no variable
shifter. The products of the radii and the squares are formed in registered
parts and summed a clock later. The search takes about 80 clocks after a
register write. Each burst uses the geometry held at its first symbol, so
RING_RATIO must be written at least 100 clocks before the first symbol of a
burst that should use it. For QPSK and 8PSK the radius is ``2^14`` and
``c = 2^14``.

Delay line
----------

Every input symbol and every abort pulse is written into a 128-entry delay
line with the clock count. An entry leaves the delay line exactly 240 clocks
after it entered, and the decision-directed tap reads it 176 clocks after it
entered. The tap waits for the fade erasure, which decides a payload symbol
when up to 23 more payload symbols have entered (see Fade erasure), and the 64
clocks between the tap and the output leave the final Es/N0 program its time.
Symbols come at most one every four clocks and an abort pulse only after a
symbol of its burst, so 240 clocks hold at most 120 entries and the line never
overflows. A burst with its UW has at least 65 symbols and takes longer than
240 clocks to enter, so at most two such bursts are inside the unit at once.

The descriptor is kept per burst and driven on ``snr_desc`` from the first
symbol out. Its Es/N0 field, fade bit and ESN0_REF bit read zero until the
final estimate and the unit's fade flag (see Fade flag) are written, which
happens before the last symbol leaves. The estimate fields that arrive on
``sync_desc`` are not used.

Descriptor slots
^^^^^^^^^^^^^^^^

The unit has one descriptor slot per LLR bank, three in all. Each burst's
descriptor, less the fields from ESN0 up, is written at its first symbol into
the slot named by its bank field. Every delay-line entry carries the bank of
its burst, so the tap and the output read the slot of the entry they take, and
the Es/N0 result is matched to the burst on the output by its bank.

A slot is free whenever a first symbol writes it. The synchronizer requests a
bank at the start of every burst and sends nothing of a burst that is refused
one (synchronizer chapter, Burst start), so every burst in the symbol stream
holds a bank from its first symbol on. A bank leaves FILLING only when the
burst's last LLR or its abort has passed the demapper (LLR banks and QPP lanes
chapter, Bank states), which is after the burst's last entry has left this
unit. At most three bursts are therefore inside the unit at once, each with
its own bank, however short they are. The bound checker asserts that the bank
field of a first symbol names one of the three banks and that no burst of the
same bank is still inside the unit. The clock in which that burst's last entry
appears on the output counts as free.

Data-aided statistics
---------------------

Known symbols carry bits from ``ERH_UW_BITS`` and ``ERH_PILOT_BITS``. With
``s = 1 - 2b`` for the I and Q bits of the known symbol and ``r = (x, y)`` the
received symbol, every known symbol adds ``x s_i + y s_q`` to ``Ci``,
``y s_i - x s_q`` to ``Cq`` and ``p = x^2 + y^2`` to ``P``. A block is the UW
(``N = 64``) or one pilot block (``N = 8``). At the end of a block
``Q = Ci^2 + Cq^2`` and:

* the UW sets ``X = Ci``, ``E = 128 P - Q``, ``n = 64``, ``v = 63`` and the
  burst thresholds below;
* a pilot block with ``Ci <= 0`` or ``Ci^2 2^14 < F`` (``F`` from the burst
  thresholds) is faded and adds nothing;
* any other pilot block adds ``Ci`` to ``X``, ``128 P - 8 Q`` to ``E``, 8 to
  ``n`` and 7 to ``v``.

``E`` is the residual energy in units of 1/128 LSB squared. Because each
block's own mean is removed, ``E / (128 v)`` is an unbiased estimate of N0
that does not depend on the phase of the block.

The test compares the pilot's amplitude along its known sequence with
``sqrt(cfg_fade_level / 256)`` times the UW's amplitude. ``Ci / (8 sqrt(2))``
has no noise bias, because the noise enters it with zero mean, so nothing is
subtracted, and its noise is half that of the coherent power ``Q / 128`` and an
eighth of that of the mean power. At -2 dB and a LEVEL of 0.25 about 8% of
unfaded pilot blocks are still left out and 7% of pilot blocks in a 30 dB
fade are kept, against 11% and 11% for the coherent power less the noise and
19% and 30% for the mean power less the noise. A block left out only costs
the data-aided estimate its terms. It raises the fade flag only as described
in Fade flag.

Burst thresholds
^^^^^^^^^^^^^^^^

The fade tests of a burst use figures of its UW only, so they are known
before the first payload symbol arrives. With ``Q`` and ``E`` of the UW, in
units of 1/16 LSB squared for ``N0q`` and ``Es16``:

.. code-block:: text

   F    = Q cfg_fade_level                                 (49 bits)
   N0q  = min(2^30 - 1, floor(E 33288 / 2^24))             (30 bits)
   Es16 = floor(Q / 2^9)                                   (32 bits)
   Fp   = Q PILOT                                          (49 bits)
   Hw   = min(2^30 - 1, floor(Q WINDOW_LEVEL / 2^17))      (30 bits)

``N0q`` is ``16 E / (128 x 63)``, the UW's noise estimate, because
``33288 / 2^24`` is ``1/504`` to within 0.0004%. ``Es16`` is 16 times the
UW's symbol power ``Q / 8192``. ``Fp`` and ``Hw`` serve the fade flag. ``Hw``
is ``WINDOW_LEVEL / 256`` times the UW's mean symbol power, for every
constellation, in the units of ``N0q``.

Logarithm and power of two
--------------------------

``log2`` takes an unsigned value up to 64 bits and returns an unsigned value
with 12 fraction bits. With ``m`` the position of the leading one and
``z = x 2^(63 - m)``, ``i = z[62:57]`` and ``t = z[56:49]``::

   LT[i] = round(4096 log2(1 + i / 64)),  i = 0 .. 64
   log2(x) = 4096 m + LT[i] + floor(((LT[i+1] - LT[i]) t + 128) / 256)

An input of zero gives zero. ``exp2`` takes a signed value ``L`` with 12
fraction bits. With ``j = L[11:6]`` and ``u = L[5:0]`` it returns the integer
part ``floor(L / 4096)`` and a mantissa with 15 fraction bits::

   ET[j] = round(32768 2^(j / 64)),  j = 0 .. 64
   mant = ET[j] + floor(((ET[j+1] - ET[j]) u + 32) / 64)

Amplitude reference and LLR scale
---------------------------------

After every UW and every unfaded pilot block the unit computes, with
``X`` clamped to at least 1 and ``E`` to at least 1::

   la = log2(X) + 2048 - log2(n)
   ls = 32768 + log2(v) - log2(E)

``la`` is ``log2(2 A)`` with ``A = X / (sqrt(2) n)``, and ``ls`` is
``log2(2 / N0)``. With ``exp2(la) = (a, mant)`` the amplitude reference is
4095 for ``a > 11``, 0 for ``a < -1`` and otherwise
``min(4095, floor((mant + 2^(14 - a)) / 2^(15 - a)))``. With
``exp2(ls) = (a, mant)`` the LLR scale is ``e = 0, f = 127`` for ``a >= 0``,
``e = 31, f = 0`` for ``a < -31`` and otherwise ``e = -a`` and
``f = mant[14:8]``.

The result applies to the payload that follows the block in the stream. The
output and the decision-directed tap both take it at the first payload symbol
after a known symbol and hold it until the next such symbol, so every payload
segment uses the estimate of the UW and the pilots before it in the stream.
A payload symbol ahead of its burst's first known block, such as the zero
symbol of a truncated burst, keeps the values held from the bursts before.

Fade flag
---------

The unit alone sets the descriptor's fade bit. It is set when a pilot block
reads low and the payload beside it on air confirms the loss of signal, or,
in a burst whose UW shows little noise, when a pilot block is left out of the
data-aided statistics. Every test uses figures of the UW only.

A pilot block is low when ``Ci <= 0`` or ``Ci^2 2^14 < Fp``, the test of the
data-aided statistics at the level PILOT instead of LEVEL. Its neighbourhood
is the ``W = WINDOW`` payload symbols before it and the ``W`` after it on air,
that is payload symbols ``256 (b + 1) - W`` to ``256 (b + 1) + W - 1`` for
pilot block ``b``, cut at the end of the burst. Every payload symbol there
adds its excess power in 1/16 LSB squared (33 bits, signed)::

   w_k = 16 p_k - N0q - Hw

The burst is flagged when, for some pilot block, the block is low and the sum
of ``w_k`` over its neighbourhood (41 bits, signed) is negative. ``Hw`` does
not follow the decided ring, because a window of 48 symbols of random data
holds both rings of 16APSK. With ``WINDOW = 0`` a low pilot block alone sets
the flag.

A fade that starts or ends at the pilot block fills only half of that
neighbourhood. A low block is therefore also tested on each side alone, over
the ``2 W`` payload symbols wholly before it (``256 (b + 1) - 2 W`` to
``256 (b + 1) - 1``) and over the ``2 W`` wholly after it, with a level of
seven eighths of ``Hw``::

   v_k = 16 p_k - N0q - (Hw - floor(Hw / 8))

The burst is flagged when the sum of ``v_k`` over either side (41 bits,
signed) is negative. The side after the block is tested only when the burst
holds all of its ``2 W`` symbols. The sides are held to the lower level
because each low block now has three chances to be confirmed on an unfaded
burst.

The burst is also flagged when ``floor(F / 2^17) >= N0q``, that is when the
UW's noise estimate lies below LEVEL times its symbol power, and a pilot block
fails the test of the data-aided statistics. The flag is kept with the
burst's last symbol and written with its Es/N0.

The direct test keeps a short fade over a pilot block flagged where the
in-phase test is reliable. For QPSK at a LEVEL of 0.25 it is open from about
6 dB, where a clean pilot block falls below the level with a probability of
about 3e-5. Below that only a fade that also takes the payload around the
block raises the flag.

The confirmation exists because an 8-symbol pilot block alone cannot separate
a faded pilot from a clean one at low Es/N0. At QPSK 1/3's FER 1e-2 point
(0.4 dB) the in-phase test at PILOT 0.5 flags about half of the unfaded
bursts with 6 pilot blocks, while the 48 payload symbols around a block, less
the UW's noise estimate, bring that to about 2% (see Results). The window is matched to the shortest fade that
the flag must find, 56 symbols across a pilot block. A longer window dilutes
such a fade and a shorter one leaves more noise.

The unit counts payload symbols from the burst's first in stream order. The
last ``W`` symbols of a full segment open the window of the pilot block that
came before that segment in the stream, which follows it on air, and the
first ``W`` of the next segment close it, or the burst's last symbol does. The
side before the block is likewise the last ``2 W`` symbols of that segment and
is decided at its last symbol, and the side after it is the first ``2 W`` of
the next segment. The tail after the last pilot block opens no window of its
own. The flag of a
burst is cleared when the next burst's UW ends.

PILOT, WINDOW_LEVEL and WINDOW are taken with LEVEL, in one clock five clocks
after the last UW symbol enters, and held for the whole burst. A write in
mid-burst therefore applies from the next burst, also where it would move a
window that has already opened or not yet opened (interface specification,
section Concurrent events).

Fade erasure
------------

A payload symbol inside a deep fade is erased. Its LLRs are all zero and it
is left out of ``Tk``, ``Sk`` and ``D`` (see Payload statistics).

The payload symbols of a burst are numbered ``k = 0, 1, ...`` in stream order,
which is their order on air with the pilots left out, and ``p_k = x^2 + y^2``
(24 bits) is the power of each. Segment ``s`` holds the payload symbols
``256 s`` to ``256 s + 255``, which lie between the same two known blocks on
air, and the tail after the last pilot block is a segment of its own. For every
``j >= 23`` the window ending at ``j`` holds the payload symbols ``j - 23`` to
``j``, across pilot blocks, and its sum ``W_j`` of ``16 p`` has 33 bits. The
window is faded when ``W_j < T`` and SNR_REF.ERASE is 1. Symbol ``k`` is erased
when a faded window ends at some ``j`` with ``k <= j <= k + 23`` and ``j`` in
the segment of ``k``. A burst of fewer than 24 payload symbols is never erased.

With ``n = N0q`` and ``e = Es16`` of the UW (see Burst thresholds), ``zn`` equal
to SNR_REF.NOISE_MARGIN and ``zs`` to SNR_REF.SIGNAL_MARGIN, the threshold of
the burst is:

.. code-block:: text

   Tn = floor(n (24576 + 627 zn) / 2^10)                   (36 bits)
   r  = isqrt(n (n + 2 e))                                 (32 bits)
   Ts = 24 (e + n) - floor(r (627 zs) / 2^10)              (39 bits, signed)
   T  = min(Tn, Ts)

``627 / 128`` is the square root of 24 to within 0.011%. The power of a symbol
of noise alone has a mean and a standard deviation of ``N0``, so ``Tn`` lies
``zn / 8`` standard deviations above the mean power of a window of noise. A
constant-envelope symbol with noise has a mean power of ``Es + N0`` and a
variance of ``N0 (N0 + 2 Es)``, so ``Ts`` lies ``zs / 8`` standard deviations
below the mean power of a clean window. With the reset margins (3 and 3.375
standard deviations) ``Tn`` is the smaller from about 3.5 dB up, where a
window is faded when little more than noise is left in it. Below that ``Ts``
sets the threshold, which falls under the mean power of noise alone as the
Es/N0 drops (to about 0.7 of it at -1 dB), so that a clean window is rarely
taken as faded at the cost of missing faded ones. The rings of 16APSK add to the variance of its power, which is left
out because ``Tn`` is the smaller wherever 16APSK is decoded. ``T`` is zero
when the UW carries no noise, and then nothing is erased.

The window length fits a fade of 56 symbols centred on a pilot block. Each of
its two halves holds 24 payload symbols, so every faded symbol lies under a
window that is faded throughout and ends in the symbol's own segment. The
window looks back across pilot blocks but not forward, because the payload
after a pilot block usually reaches the unit one pilot period after the payload
before it. The tail is the exception, since it follows the last full segment
directly in the stream, but it is treated the same way.

The decision of symbol ``k`` is made when window ``k + 23`` of its segment is
judged, or when the last symbol of its segment arrives, 13 clocks after that
symbol enters, and the decisions leave in payload order at one a clock. At a
segment end up to 24 decisions are made at once and leave within 24 clocks. A
decision must land before ``k`` reaches the tap, so symbol ``k + 23`` of the
same segment must enter within 163 clocks after symbol ``k``, 7.1 clocks a
symbol on average, and the bound checker of the unit asserts that every
decision is in time. The symbol stream meets this because the payload of a
pilot period is released as one job at about one symbol every four clocks.
The last symbols of a burst that is aborted before their deciding window or
their segment end arrives are not erased, because the LLR buffer discards the
burst.

The unit keeps the last 32 payload symbols in a ring with their power, the
square of the power and their place in the delay line. ``N0q`` is registered
eight clocks after the last UW symbol enters, and ``T`` 62 clocks later,
from multipliers that take two bits a clock and a root that takes one bit a
clock. The first window of a burst is judged 9 clocks after payload symbol 23
enters, at least 105 clocks after the last UW symbol, so the payload may
follow the UW directly. ERASE and the two margins are taken eight clocks
after the last UW symbol enters and apply from ``T`` on.

The known-symbol statistics (``erh_snr_known``), the erasure stage
(``erh_snr_erase``) and the calculator of the amplitude reference, the LLR
scale and the final Es/N0 (``erh_snr_calc``) are laid out as hard blocks.
Every input of these blocks is registered as it arrives and every output
leaves a register. The 13 clocks of a decision therefore include one for the
input registers of the statistics and one for those of the erasure stage. The
counts from the last UW symbol above include the first of the two, and those
of ``T`` and of the first window, which the erasure stage forms, also the
second. Both programs of the calculator start a clock after their trigger.

Payload statistics
------------------

For every payload symbol the unit adds ``p`` to ``T`` (37 bits), ``p^2`` to
``M`` (60 bits) and 1 to ``S``. For every payload symbol that is not erased it
also adds ``p`` to ``Tk`` (37 bits) and 1 to ``Sk``, and the tap adds its
metric to ``D``.

The moments take every payload symbol, because the erasure takes clean
symbols of low power now and then and leaving those out would raise the
estimate at the low end. The decision-directed residual leaves erased symbols
out, so that a fade at high Es/N0 does not count as noise.

The decision-directed tap folds the symbol into the first quadrant
(``x = |r_i|``, ``y = |r_q|``) and forms projections in sixteenths of an LSB,
with ``K45 = 23170``, ``C15 = 31651`` and ``S15 = 8481``::

   u = floor(((x + y) K45 + 1024) / 2048)
   a = floor((x C15 + y S15 + 1024) / 2048)
   b = floor((x S15 + y C15 + 1024) / 2048)

The outer projection ``po`` is ``u`` for QPSK, ``max(16 x, 16 y, u)`` for 8PSK
and ``max(a, u, b)`` for 16APSK. The gains are
``g = floor((floor(amp R / 2^11) + 1) / 2)`` for the outer radius ``R``
(``2^14`` for QPSK and 8PSK, ``R2`` for 16APSK) and for ``R1``, in eighths of
an LSB. The metric of a ring is ``g^2 - g po`` (inner ring: ``g^2 - g u``), the
squared distance to the nearest point minus ``64 p``, in 1/64 LSB squared. The
tap takes the smaller ring metric (the outer one for QPSK and 8PSK).

Es/N0
-----

When the last symbol has passed the tap the unit normalizes the moments with
``h = max(0, msb(T) - 16)``, ``t = floor(T / 2^h)`` and
``w = floor(M / 4^h)``, and forms ``G = 2 t^2 - S w``. ``q`` is the integer
square root of ``G``, or 0 when ``G <= 0``, and ``d = floor(c t / 2^14) - q``.
Four estimates follow, in log2 units with 12 fraction bits, where ``X``,
``n``, ``v`` and ``E`` are the burst's final data-aided values,
``Et = E + 128 Tk + 2 D`` and ``Ed = 128 Tk + 2 D``, clamped to at least 1::

   LDA  = 2 log2(X) + 24576 - 2 log2(n) - log2(E)  + log2(v)
   LDD  = 2 log2(X) + 24576 - 2 log2(n) - log2(Et) + log2(v + Sk)
   LDP  = 2 log2(X) + 24576 - 2 log2(n) - log2(Ed) + log2(Sk)
   LMOM = log2(q) - log2(d)

``LMOM`` is ``LMIN = -27213`` when ``q = 0`` and ``LMAX = 81640`` when
``d <= 0``. ``LDP`` is the decision-directed estimate of the payload alone,
and ``LDC`` is ``LDP`` corrected for wrong decisions (see Decision
correction). ``LDA`` chooses the estimate:

============= ============== ===================== ============== ==============================
constellation LDD from       ``(LDA + LDC) / 2``   LMOM from      below
                             from
============= ============== ===================== ============== ==============================
QPSK          12246 (9 dB)   not used              5443 (4 dB)    ``(LMOM + LDA) / 2``
8PSK          17689 (13 dB)  not used              5443 (4 dB)    ``(LMOM + LDA) / 2``
16APSK        20410 (15 dB)  12246 (9 dB)          not used       ``(LMOM + LDA) / 2``, or
                                                                  ``LDA`` when ``S < 256``
============= ============== ===================== ============== ==============================

Both averages are floored. The result ``Lc`` is then blended with the
floor-aided estimate below, clamped to ``[LMIN, LMAX]`` (-20 dB to 60 dB) and
converted to decibels with 8 fraction bits as
``floor((L 12330 + 32768) / 65536)``, which is written to the descriptor's
Es/N0 field.

The moment estimate serves the low end, where decisions are unreliable and the
known symbols are too few. The decision-directed residual serves the high end,
where the fourth moment of 16APSK no longer separates signal from noise. For
16APSK between 9 and 15 dB neither serves alone. There the 80 known symbols
of a burst with ``K = 1408`` leave ``LDA`` a spread of about 0.55 dB, the
fourth moment spreads by 0.9 to 2.4 dB and ``LDD`` reads up to 1.7 dB high,
so the unit averages ``LDA`` with the corrected decision estimate. A 16APSK
burst with fewer than 256 payload symbols has no pilot block, and its fourth
moment over 83 to 255 symbols spreads by 1.2 dB or more from 7 dB up, so such
a burst takes ``LDA`` alone below 9 dB. ``Lc`` decides the result only where
the floor-aided weight is below 16, for example after reset until the
detector's reference is ready.

Decision correction
^^^^^^^^^^^^^^^^^^^

A 16APSK symbol in AWGN at an Es/N0 ``rho`` lies on average ``f(rho) N0``
(squared) from its nearest point, with ``f < 1`` because a symbol that has
crossed a decision boundary is measured from the wrong point. ``LDP``
therefore reads about ``log2(rho) - log2(f(rho))``. The table ``DT``
(``erh_snr_decision`` in ``erh_snr_decision.vh``) holds the difference at 31
points ``y_j = 10240 + 512 j``, 7.5 to 18.8 dB in steps of 0.38 dB:

.. code-block:: text

   log2(rho_j) - log2(f(rho_j)) = y_j / 4096
   DT[j] = round(y_j - 4096 log2(rho_j))

``f`` is taken for RING_RATIO 91. Between 82 and 101 no entry moves by more
than 113 (0.08 dB), and none from 12 dB up by more than 41. With
``o = LDP - 10240``:

.. code-block:: text

   B   = DT[0]                                          o < 0
   B   = DT[30]                                         o >= 15360
   B   = DT[i] + floor((DT[i + 1] - DT[i]) r / 512)     otherwise, i = floor(o / 512), r = o mod 512
   LDC = LDP - B,  or LDA when Sk = 0

``DT`` runs from 5,819 (4.3 dB) down to 4. The correction leaves out the
self-noise of the front end. The payload carries more of it than the pilot
blocks, whose phase is measured block by block, so in the model chain
``LDC`` reads 0.25 to 0.4 dB low from 10 dB up and ``LDA`` up to 0.2 dB low
(see Results).

Floor-aided estimate
^^^^^^^^^^^^^^^^^^^^

Below about 2 dB the known symbols and the payload moments leave more than
0.5 dB of spread, and at the high end they are biased by the front end's
self-noise, so the unit also subtracts the noise that the detector measures
outside bursts from the payload's mean power. The detector keeps an
ungated average ``Racc`` of its block means (see the detector chapter), which
is in matched-filter output power with 3 fraction bits. The interpolator of
the synchronizer passes less noise power between samples than at a sample,
so the reference is scaled by the noise gain at the burst's fractional timing
``mu``, which is ``TIMING mod 4096`` of the descriptor. The table ``GT`` is
``erh_snr_gain`` in ``erh_snr_gain.vh``::

   rho[i] = sum over n of c[n] c[n + i] / sum over n of c[n]^2,  i = 0 .. 3
   w(m)   = cubic Lagrange weights of the samples -1, 0, 1, 2 at m
   GT[j]  = round(32768 sum over i, k of w_i w_k rho[|i - k|]),  m = (j + 1/2) / 64

with ``c`` the 25 taps of ``ERH_RRC_COEFF``. ``GT`` runs from 32,727 at the
ends to 31,120 at ``mu = 1/2``.

``det_ref``, ``det_ref_age`` and ``det_ref_ready`` are taken with the burst's
first symbol, together with ``j = TIMING[11:6]``. At the end of the burst,
with ``T`` and ``S`` of the payload statistics::

   N   = floor(Racc GT[j] / 2^15)                (26 bits, 3 fraction bits)
   SN  = S N                                     (40 bits)
   Z   = 8 T - SN                                (41 bits, signed)
   LFA = log2(Z) - log2(SN)                      LMIN when Z <= 0

SNR_REF is read at this point, after the burst's last symbol.
``LFA`` is ``log2((T / S - N / 8) / (N / 8))``, the payload's mean power less
the reference noise over the reference noise. Its weight ``u`` (0 to 16) falls
with the reference's age ``a``::

   u = 0                                         ENABLE = 0, det_ref_ready = 0 or SN = 0
   u = 16                                        a <= AGE_FULL
   u = max(0, 16 - ((a - AGE_FULL) >> AGE_SHIFT)) otherwise

When ``u > 0`` the estimate is ``L = Lc + floor(u (LFA - Lc) / 16)``,
otherwise ``L = Lc``. The descriptor's ESN0_REF bit is written with the Es/N0
field and is 1 when ``u = 16``, where ``L = LFA``, and 0 otherwise.

The floor-aided figure is used at every Es/N0. At the high end the data-aided
and decision-directed estimates count the self-noise of the front end
(interpolation error, phase jitter) as noise and come out low against the
channel Es/N0, while the floor-aided figure measures the channel's noise
directly. The weight guards against a change of the noise
while back-to-back bursts keep the detector from measuring it. With the
default register values it is 16 for about 1,048,576 floor steps after the
last block mean and falls to zero over as many again.

Note that the reference and the burst must see the same AGC gain. The
detector empties the reference when the gain drifts by more than about 3 %
from the gain of its restart (see the detector chapter), so while the AGC is
adapting the estimate falls back to the data-aided and moment figures
until eight new block means are in. The first two blocks completed after a
gain move are not taken, because they may hold powers at the old gain.

A rise of the noise beyond the reference's block gate is followed 21 blocks
after it (see the detector chapter). Bursts in between take the old
reference, and their floor-aided figure reads high by about the rise, and by
more at a low Es/N0.

Demapper
--------

For each payload symbol the demapper computes the projections ``u``, ``v``
(with ``x - y``), ``a``, ``b``, ``c = x C15 - y S15`` and ``d = x S15 - y C15``
on the signed symbol, each rounded to sixteenths as above, and the gains of the
outer and inner rings from ``snr_amp_ref``. Four multipliers form the eight
products ``g p`` over two clocks and a squarer forms ``g^2``. The metric of
a point at angle ``θ`` on a ring with gain ``g`` is ``g^2 - g P(θ)``, where
``P(θ)`` is the projection at that angle, for example ``-v`` at 135 degrees.
For each coded bit the demapper takes the smallest metric over the points with
the bit at 1 and over those with the bit at 0, and::

   delta = min1 - min0                      (1/64 LSB squared)
   llr = floor((delta (128 + f) + 2^(e + 12)) / 2^(e + 13))

saturated to ``±(2^(LLR_WIDTH-1) - 1)``. Every LLR of a symbol with
``snr_sym_erase`` asserted is zero. Coded bit ``j`` is placed at
``demap_llr_data[j*LLR_WIDTH +: LLR_WIDTH]`` and unused fields are zero.

The minimum trees take one level a clock, four clocks in all. The first level
is shared by the eight trees: it takes the smaller metric of each pair of
points, and each tree then uses that minimum, one of the two metrics or
``METRIC_MAX``, as its labels decide. The four bits are scaled at once, with
``128 + f`` applied as ``16 (8 + f[6:4]) + f[3:0]`` in two products that are
summed with the rounding half a clock later. The operands of the four
multipliers are registered for each of their two clocks. The output follows
the input by 14 clocks, and ``demap_llr_abort`` follows ``snr_sym_abort`` by
the same 14 clocks. The constellation, ring radii, amplitude reference and
LLR scale of a symbol are registered beside it at every stage.

Each burst is given a tag at its first payload symbol, and the tag follows
every symbol and abort of the burst through the pipeline. The burst's
descriptor is kept in the queue entry of its tag, and every payload symbol of
the burst writes ``snr_desc`` into that entry, because Es/N0 and the fade bit
arrive while the burst passes. ``demap_desc`` is read from the entry of the
outgoing burst with each LLR and each abort, so the last LLR carries its own
burst's final descriptor and an abort names its own burst's bank. A payload
symbol of the same burst that enters in the clock of the read is passed
straight to ``demap_desc``.

The queue has four entries. Bursts truncated before their UW can start five
clocks apart, so the first payload symbol of burst ``b + n`` enters at least
``1 + 5 (n - 1)`` clocks after the last symbol or abort of burst ``b``. That
last entry is read 14 clocks after it entered, so bursts four apart can share
a queue entry (``1 + 5 x 3 = 16 > 14``) and bursts three apart cannot.

Verification
------------

The unit testbench drives ``erh_snr`` and ``erh_demap`` together with bursts
built in the testbench (known symbols and random payload, amplitude 300 to 500
LSBs, Gaussian noise at a set Es/N0, 12-bit rounding). It checks the stream
through the SNR unit, every LLR against a floating-point max-log computation
on the demapper's inputs (within 1 LSB), LLR signs against the transmitted bits
at high SNR, the fade flag, the erasure, the abort and the Es/N0 estimate. It
drives the detector's reference as the noise power that gives each burst's
symbol noise at its timing fraction, with a random error of the size the
reference average has. Within a back-to-back stream the reference is held and
ages.

The Es/N0 target is bias within 0.3 dB and standard deviation at most 0.5 dB
from -2 to 16 dB. It is measured on QPSK 1/3 with ``K = 1024`` (1,542 payload
symbols, 6 pilot blocks) and 16APSK 3/4 with ``K = 6144`` (2,051 payload
symbols, 8 pilot blocks), 100 bursts a point in the long test
``snr_demap_sweep``, each burst alone and all of a point in one back-to-back
stream.

The ``snr_demap_chain_*`` tests compare every descriptor bit with the model,
ESN0_REF included. Each of their streams holds a burst with SNR_REF.ENABLE
clear, bursts whose reference is not ready, bursts whose reference carries the full weight, and bursts with a ready
reference of a partial weight or of weight zero, too old or with ``N = 0``. ``tb_snr_demap`` checks ESN0_REF from the reference that it drives,
with ENABLE set and, in ``snr_demap_no_ref``, clear.

The estimate without the floor-aided term, which is the result while the
detector's reference is not ready, is measured through the model chain
(matched filter, synchronizer and SNR models, offsets up to 3%, random timing
and phase) by ``make snr-study SNR_STUDY_ARGS="--chain"``, on 16APSK 2/3 with
``K = 1408`` and ``K = 2816``, 16APSK 3/4 with ``K = 2816`` and 16APSK 4/5
with ``K = 256``, from 8 to 16 dB. The bit-exact unit tests
``snr_demap_chain_16apsk`` (and its 5-bit and 7-bit forms) hold bursts with a
floor-aided weight below 16 that take each branch of the 16APSK choice: the
mean with ``LDC``, ``LDC`` held at the first table entry, a burst without a
pilot block below 9 dB and a burst whose payload is erased throughout.

``snr_demap_slots`` sends bursts truncated before their UW, each one zero
payload symbol and an abort, among complete bursts. Banks are given as the LLR
buffer would grant them, so that two bursts in a row never share a bank, and
every burst starts in the first clock at which its bank is free again. Three
bursts are inside the unit at once after reset, behind a complete burst, after
a burst cut inside its UW and in a train of 24 truncated bursts that enter
three at a time, five clocks apart. Each truncated burst comes at least 20
clocks after a complete one. Every symbol, amplitude reference, LLR and
descriptor is compared with the model, which carries the held amplitude
reference and LLR scale from burst to burst. A copy of the unit with two
slots taken in turn gives 19 mismatches on this stream, and the same stream
with every bank taken one clock earlier fails the bound checker 28 times.
``snr_demap_slots_close`` is the same stream with each truncated burst as
close behind a complete burst as the synchronizer allows. The demapper's bound
checker asserts that ``demap_desc`` with the last LLR or the abort of a burst
equals ``snr_desc`` of the burst's last payload symbol, and that its fields
below ESN0 equal those of the burst's first payload symbol. It also asserts
that no burst enters while four bursts are inside the demapper.

The fade erasure is judged at the FER 1e-2 point of each MODCOD, which is the
decoding threshold of the random traffic test (0.4 dB for QPSK 1/3, 10.3 dB
for 8PSK 3/4 and 12.5 dB for 16APSK 3/4), and above it. There the decoder
model must fail no more of 1,000 unfaded blocks with the erasure on than with
it off, and from 2 dB above that point at least 90% of the payload symbols
inside a 30 dB fade of 56 symbols centred on a pilot block must be erased.
Unfaded 16APSK at 16 dB must have no symbol erased. The unit testbench
measures the fade on QPSK 1/3 bursts in ``snr_demap_fade`` and also requires
that at most 1% of the symbols more than 23 symbols away from the fade are
erased from 2.4 dB up and none from 8 dB. The decoder figures come from
``make erase-decode``, which decodes every burst of the model twice with the
fixed-point decoder model, once with the model's LLRs and once with every
payload symbol demapped.

The spread that an estimate can reach depends on the burst. With the
floor-aided estimate the float study (``make snr-study``, 200 bursts a point,
a reference with 1.1% spread) gives a standard deviation at -2 dB of 0.29 dB
for the QPSK burst and 0.27 dB for the 16APSK burst. For QPSK 1/3 with
``K = 256`` (390 payload symbols, one pilot block) it gives 0.54 dB at -2 dB,
0.47 dB at -1 dB and 0.37 dB at 0 dB. The variance of the mean power of 390
symbols alone accounts for 0.52 dB at -2 dB, so that burst cannot meet the
figure there and is listed below with its bound. The best non-data-aided
estimator of the study, maximum likelihood over the known and payload
symbols, gave 0.55 dB for the QPSK burst and 0.67 dB for the 16APSK burst at
-2 dB, and the data-aided and moment estimates left 0.63 to 0.71 dB there in
the long test before the floor-aided estimate was added.

Results
-------

``snr_demap_sweep`` (simulator seed 1) gave the following Es/N0 errors in
decibels, for bursts alone and, in the last column of each constellation, for
the back-to-back stream.

======== ======= ====== ======== ======= ====== ========
Es/N0    QPSK    QPSK   QPSK     16APSK  16APSK 16APSK
         bias    std    stream   bias    std    stream
======== ======= ====== ======== ======= ====== ========
-2       -0.03   0.30   0.29     0.00    0.30   0.23
0        -0.01   0.22   0.18     0.01    0.21   0.17
2        -0.01   0.16   0.14     0.00    0.15   0.13
4        -0.02   0.14   0.10     -0.01   0.11   0.10
6        0.01    0.10   0.09     0.00    0.10   0.09
8        -0.01   0.09   0.06     -0.01   0.10   0.07
10       -0.01   0.08   0.05     0.01    0.08   0.06
12       -0.01   0.06   0.04     0.01    0.08   0.05
14       0.00    0.06   0.03     -0.01   0.07   0.06
16       0.00    0.05   0.03     -0.01   0.06   0.05
======== ======= ====== ======== ======= ====== ========

The largest bias of the stream runs was 0.10 dB (QPSK at -2, 6 and 14 dB).
Every LLR of that run was within 0.54 LSB of the floating-point max-log value.

``top_snr_sweep_qpsk`` and ``top_snr_sweep_16apsk`` measure the report's
Es/N0 of the two target bursts through the whole chain, with the detector's
own reference, against the channel Es/N0, 100 bursts a point alone and back
to back. Their first runs, before the unit's own fade flag, gave for QPSK a
largest bias of 0.16 dB and a largest spread of
0.35 dB (both at -2 dB), and a spread of 0.03 to 0.09 dB from 8 to 16 dB,
where the data-aided and decision-directed estimates alone had read 0.26 to
0.40 dB low. The 16APSK run gave a largest bias of 0.19 dB (0 dB, stream) and
a largest spread of 0.33 dB (-2 dB). Both runs failed on fade flags of
unfaded bursts from 0 dB up, 1 to 28 of 100 a point, while the descriptor's
flag was the OR of this unit's in-phase pilot test and the synchronizer's fade
bit. A monitor bound to ``erh_snr`` for one run of each (seed 1, not kept in
the project) traced them to both tests: the synchronizer's bit was set on
every burst that this unit's test flagged, 86 QPSK and 108 16APSK bursts, and
on 5 QPSK bursts more. Both tests look at the same 8-symbol pilot block, so
neither alone could have removed the false flags. With the unit's own flag the
same runs flagged 7 and 7 of 100 unfaded QPSK bursts at -2 dB, 2 and 2 at
0 dB, 1 and 1 at 2 dB and none from 4 dB (alone and stream), and 12 and 15
16APSK bursts at -2 dB, 6 and 2 at 0 dB and none from 2 dB. On the release
RTL (3f504c9) both runs pass, with a largest bias of 0.142 dB and a largest
spread of 0.33 dB (verification chapter, section Results).

``snr_demap_sweep`` with the unit's own flag raised it on unfaded bursts only
at the low end: of 100 QPSK bursts 11 and 10 at -2 dB and 3 and 4 at 0 dB
(alone and stream), and of 100 16APSK bursts 12 and 15 at -2 dB, 7 and 5 at
0 dB and 1 at 2 dB in the stream. With the in-phase pilot test alone the same
test had raised 34, 12, 3 and 1 QPSK flags at -2, 0, 2 and 4 dB and 44, 16, 9
and 1 16APSK flags. None was raised from 4 dB up. The Es/N0 figures of the table come
out again to their two decimals with the present erasure, because the moments
and the floor-aided estimate take every payload symbol. Of the 154,200 payload
symbols of 100 unfaded QPSK bursts the erasure took 109 at -2 dB, 96 at 0 dB,
50 at 2 dB and 25 at 4 dB, and of the 205,100 of 100 16APSK bursts 84, 192, 708
and 103, with bursts alone, and none from 6 dB up.

Results without the floor-aided term
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``make snr-study SNR_STUDY_ARGS="--chain --bursts 100"`` (seed 1, the
detector's reference not ready, offsets up to 3%) gave the following Es/N0
errors in decibels through the model chain: the bias, the standard deviation
and the number of the 100 bursts that were more than 1 dB off.

======== ================= ================= ================= =================
Es/N0    16APSK 2/3        16APSK 2/3        16APSK 3/4        16APSK 4/5
         ``K = 1408``      ``K = 2816``      ``K = 2816``      ``K = 256``
======== ================= ================= ================= =================
8        0.03  0.50  3     -0.05  0.38  2    0.05  0.41  1     0.04  0.60  7
9        -0.05  0.48  3    0.00  0.44  2     -0.03  0.42  1    -0.17  0.64  14
10       -0.22  0.48  4    -0.21  0.45  4    -0.13  0.44  3    -0.10  0.62  12
11       -0.21  0.46  3    -0.18  0.38  2    -0.14  0.35  1    -0.11  0.47  3
12       -0.16  0.38  1    -0.23  0.31  2    -0.17  0.35  1    -0.20  0.58  10
13       -0.20  0.33  0    -0.23  0.29  0    -0.22  0.31  0    -0.29  0.49  9
14       -0.16  0.32  0    -0.26  0.31  1    -0.27  0.24  0    -0.30  0.42  4
15       -0.32  0.30  2    -0.28  0.26  1    -0.32  0.28  1    -0.14  0.47  4
16       -0.28  0.28  0    -0.30  0.24  1    -0.30  0.23  1    -0.23  0.43  2
======== ================= ================= ================= =================

From 10 to 14 dB the three bursts with pilot blocks were more than 1 dB off in
22 of 1,500 cases and more than 1.5 dB in 3. The earlier choice, ``LDA`` alone
from 11 dB and ``(LMOM + LDA) / 2`` below, gave 70 and 3 on the same bursts,
with a spread of up to 0.62 dB (``K = 1408`` at 11 dB). For the burst without a
pilot block the counts were 38 and 6 of 500, against 89 and 30 with a spread
of up to 2.79 dB at 9 dB. From 15 dB up, where ``LDD`` is chosen as before,
the estimate reads 0.28 to 0.32 dB low.

``snr_demap_sweep_no_ref`` runs the sweep of ``snr_demap_sweep`` with
SNR_REF.ENABLE clear (simulator seed 1). Its largest bias was 0.16 dB (QPSK at
4 dB). The spread was 0.71 and 0.70 dB for QPSK and 0.79 and 0.76 dB for
16APSK at -2 dB (alone and stream), 0.56 and 0.54 dB for 16APSK at 0 dB, and
at most 0.48 dB elsewhere.

With the reference ready (``--chain-ready 1``) the three bursts with pilot
blocks read 0.16 to 0.19 dB low from 10 to 14 dB, with a spread of at most
0.17 dB and none of 1,500 more than 1 dB off. That bias is larger than the
0.05 dB of ``top_snr_sweep_16apsk``, whose offsets stay within 1%, and its
cause was not traced.

Fade erasure results
^^^^^^^^^^^^^^^^^^^^

The erasure's figures are judged from the FER 1e-2 point of each MODCOD and
size at the reset decoder setting (verification specification, section Deep
fades). From the point up the decoder model must fail no more unfaded blocks
with the erasure on than with it off, and from 2 dB above it at least 90% of
the payload symbols inside a 30 dB fade of 56 symbols centred on a pilot
block must be erased. The points are -0.8 dB for QPSK 1/3 with ``K = 1024``,
8.7 dB for 8PSK 3/4 with ``K = 2048`` and 11.1 dB for 16APSK 3/4 with
``K = 6144``.

``snr_demap_fade`` (simulator seed 1) faded 100 QPSK 1/3 bursts of 1,542
payload symbols a point by 30 dB over 56 symbols centred on one of the first
five pilot blocks. A symbol is clear when it lies more than 23 symbols from
the fade. Its Es/N0 points were chosen before the rule above, and 2.4 dB lies
3.2 dB above the QPSK 1/3 point.

======== ====================== =======================
Es/N0    faded symbols erased   clear symbols erased
======== ====================== =======================
-1 dB    890 of 4,800 (18.5%)   182 of 144,800 (0.13%)
2.4 dB   4,442 of 4,800 (92.5%) 170 of 144,800 (0.12%)
8 dB     4,794 of 4,800 (99.9%) 0 of 144,800
======== ====================== =======================

``snr_demap_16apsk_clean`` erased none of the payload symbols of 100 unfaded
16APSK 3/4 bursts at 16 dB. Run with SNR_REF at ``0x0D636400`` and
``0x0E636400`` (``+snr_ref``), signal margins of 3.25 and 3.5, the same fade
test erased 95.8% of the faded and 0.17% of the clear symbols at 2.4 dB, and
87.5% and 0.05%.

At 2 dB above the point the model chain (``make fade-study``, 100 bursts a
case, 40 for 16APSK, see verification specification, section Deep fades)
erased 67.9%, 71.0% and 60.3% of the faded QPSK 1/3 payload symbols at
1.2 dB with the fade on the first, the middle and the last pilot block,
98.9% to 99.3% of those of 8PSK 3/4 at 10.7 dB and 99.4% to 100% of those
of 16APSK 3/4 at 13.1 dB. QPSK 1/3 misses the figure there, because below
about 2 dB the signal margin puts the threshold near the power of noise alone.

The decoder figures come from ``make erase-decode`` (``erase_decode.py`` of
the unit bench, with ``--modcod``, ``--k``, ``--bursts`` and ``--fade-pilot``
as in each row, and ``--esn0`` where the row is not at the point or 2 dB
above it) with the reset SNR_REF, 8 engines, 6-bit LLRs and 8 iterations.
Every burst is decoded with the model's LLRs (on) and with every payload
symbol demapped (off). Other symbols are those outside the fade, including
those next to it.

======================= ======== ========= ================== ==================== ============
burst                   Es/N0    fade on   faded erased       other erased         failed, on
                                 pilot                                             and off
======================= ======== ========= ================== ==================== ============
QPSK 1/3, K = 1,024     -1 dB    none                         1,097 of 1,542,000   19, 17
QPSK 1/3, K = 1,024     -0.8 dB  none                         1,268 of 1,542,000   3, 2
QPSK 1/3, K = 1,024     1.2 dB   none                         2,228 of 1,542,000   0, 0
QPSK 1/3, K = 1,024     0.4 dB   none                         1,773 of 1,542,000   0, 0
QPSK 1/3, K = 1,024     2.4 dB   none                         2,161 of 1,542,000   0, 0
8PSK 3/4, K = 2,048     8.7 dB   none                         0 of 915,000         4, 4
8PSK 3/4, K = 2,048     10.7 dB  none                         0 of 915,000         0, 0
8PSK 3/4, K = 2,048     10.3 dB  none                         0 of 915,000         0, 0
8PSK 3/4, K = 2,048     12.3 dB  none                         0 of 915,000         0, 0
16APSK 3/4, K = 6,144   12.5 dB  none                         0 of 2,051,000       0, 0
QPSK 1/3, K = 1,024     1.2 dB   1         9,513 of 14,400    2,147 of 448,200     32, 73
QPSK 1/3, K = 1,024     2.4 dB   1         13,233 of 14,400   3,284 of 448,200     6, 82
8PSK 3/4, K = 2,048     12.3 dB  2         9,485 of 9,600     202 of 173,400       200, 200
16APSK 3/4, K = 6,144   14.5 dB  2         4,795 of 4,800     51 of 200,300        94, 100
======================= ======== ========= ================== ==================== ============

The unfaded rows ran 1,000 bursts each and the faded rows 300, 300, 200 and
100. At -0.8 dB, the QPSK 1/3 point, the decoder model failed 3 of 1,000
unfaded blocks with the erasure on and 2 with it off, so the figure is missed
there, as at -1 dB (19 and 17). At 1.2 dB no block was lost to the erasure,
and 8PSK 3/4 had no symbol erased at 8.7 and 10.7 dB. 16APSK 3/4 was not run
at its point. The row at -1 dB and those at 0.4 and 2.4 dB (QPSK 1/3), 10.3
and 12.3 dB (8PSK 3/4) and 12.5 and 14.5 dB (16APSK 3/4) were measured with
``--esn0`` before the rule above, the last six at the traffic thresholds and
2 dB above them. In a fade the erasure saves most of the QPSK 1/3 blocks,
also at 1.2 dB, where it took 66% of the faded symbols and the decoder model
failed 32 of 300 blocks with it against 73 without.

Fade flag results
^^^^^^^^^^^^^^^^^

The flag's figures are at most 1% of unfaded bursts flagged and at most 1% of
bursts with a 30 dB fade of 56 symbols across the first, middle or last pilot
block left unflagged, from the FER 1e-2 point of the burst's MODCOD and size
at the reset decoder setting (verification specification, section Deep
fades) up. The fade is centred on the block, or covers the block and the 48
payload symbols before it or after it.

The whole-burst study of the bit-exact flag (``make snr-study
SNR_STUDY_ARGS="--flag --flag-k K --flag-modcods M"``, 1,000 bursts a point
at the point and 1, 2, 4 and 8 dB above it, with the reset value of
FADE_LEVEL) flagged no unfaded burst and missed no faded one for 8PSK 3/4
with ``K = 2048`` from 8.7 dB and 16APSK 3/4 with ``K = 6144`` from 11.1 dB.
QPSK 1/3 misses both figures from its points, -0.8 dB with ``K = 1024`` and
-1.0 dB with ``K = 6144``. A fade after the last block is not counted where
the burst ends less than 48 symbols after it, which is the case for both
sizes of QPSK 1/3:

========== ====== ======== ================ ================ ========== =========
QPSK 1/3   Es/N0  unfaded  missed, centred  missed, before   missed,    pilot
           dB     flagged  first/mid/last   first/mid/last   after      test
                                                             first/mid  alone,
                                                                        unfaded
                                                                        flagged
========== ====== ======== ================ ================ ========== =========
K = 1,024  -0.8   6.6%     4.1/3.4/6.6%     5.4/5.3/4.6%     6.5/6.5%   60%
K = 1,024  0.2    4.0%     2.5/2.1/3.1%     3.9/2.1/1.5%     2.7/2.9%   53%
K = 1,024  1.2    1.3%     0.1/0.2/1.0%     1.0/0.7/0.9%     0.8/0.5%   47%
K = 1,024  3.2    0.0%     0.0/0.0/0.0%     0.1/0.0/0.0%     0.1/0.0%   27%
K = 6,144  -1.0   31.3%    5.0/4.9/6.1%     5.9/6.8/4.5%     6.4/6.8%   99%
K = 6,144  0.0    16.9%    1.3/2.3/4.1%     2.8/4.0/2.9%     4.7/3.3%   98%
K = 6,144  1.0    6.1%     0.2/0.9/1.2%     1.6/1.4/0.9%     0.8/0.9%   96%
K = 6,144  3.0    0.2%     0.0/0.0/0.0%     0.0/0.0/0.0%     0.0/0.1%   81%
========== ====== ======== ================ ================ ========== =========

Both sizes meet the figures 4 dB above their points, and none was flagged
or missed 8 dB above them. QPSK
1/3 with ``K = 1024`` has 6 payload symbols after its last pilot block, so
that block is judged on 30 symbols by the two-sided test and on 48 before it
by the one-sided one. With 36 pilot blocks, ``K = 6144`` gives the pilot test
36 chances a burst, and the three window tests of each low block raise its
false flags above those of ``K = 1024``. With the noise known to the 1.1% of
the detector's reference in place of the UW's estimate
(``--flag-reference``) ``K = 1024`` gave 1.2% unfaded bursts flagged and at
most 2.2% faded bursts missed at 0.4 dB, so the 56 symbols of the fade
itself, not the noise estimate, set the limit there.

The other MODCODs were run only from their traffic thresholds (K = 256 at the
weakest decoder setting), where every one met both figures with
``K = 1024`` and ``K = 6144``. Their points at the reset decoder setting with
those sizes were not measured, so they are not yet judged under the rule
above.

``snr_demap_flag`` measures the same figures on the RTL, 100 bursts a point,
for QPSK 1/3 with ``K = 1024`` at 0.4, 1.4, 2.4 and 4.4 dB and 16APSK 3/4 with
``K = 6144`` at 12.5 and 14.5 dB (simulator seed 1), with the fade centred on
the first, middle and last block, ending with the middle and the last and
starting with the first and the middle. At 0.4 dB it flagged 3 of 100
unfaded QPSK bursts and left 3 of 100 bursts faded up to the middle block
unflagged, and at most 1 of 100 in every other case. At 1.4 dB it flagged 1
unfaded burst and left at most 1 faded burst unflagged, and from 2.4 dB and
for 16APSK it flagged no unfaded burst and missed no fade. Its points were
chosen from the traffic thresholds and lie 1.2 dB (QPSK) and 1.4 dB (16APSK)
above the points of the rule. ``snr_demap_fade`` flags 95 of 100 bursts with
the centred fade at -1 dB and every one at 2.4 and 8 dB.

Known issues
------------

* QPSK 1/3 misses the fade flag's figures at its threshold, 0.4 dB, and with
  ``K = 6144`` also at 1.4 and 2.4 dB, where 3.1% and 1.3% of unfaded bursts
  are flagged (see Fade flag results), because the 56 faded symbols around a
  pilot block cannot be told from noise more reliably there.
  Below the direct test's Es/N0 a fade that leaves the payload around the
  pilot block (a short fade over the block alone) is not flagged.
* A pilot block that is falsely taken as faded is left out of the data-aided
  estimate, which the floor-aided estimate makes up for at the low end.
* Below the FER 1e-2 point of QPSK 1/3 most of a deep fade is kept, because
  the signal margin pulls the threshold under the noise power there. At
  -1 dB 18.5% of the faded symbols are erased (``snr_demap_fade``).
* A window of 24 symbols cannot separate a clean QPSK window from a faded one
  near the FER 1e-2 point, so a clean window is now and then taken as faded,
  more often in a burst whose UW reads N0 high or Es low. The unit bench
  erases 0.13% of the clear symbols at -1 dB and 0.12% at 2.4 dB
  (``snr_demap_fade``). A larger signal margin trades these for faded symbols
  kept at 2.4 dB (see Fade erasure results).
* ``Ts`` leaves out the variance that the rings of 16APSK add, so unfaded
  16APSK bursts between 0 and 4 dB lose more symbols than QPSK, up to 0.35%
  at 2 dB (``snr_demap_sweep``). 16APSK is not decoded at that Es/N0.
* A 30 dB fade of 56 symbols leaves 8PSK 3/4 and 16APSK 3/4 blocks
  undecodable with or without the erasure (200 of 200 at 12.3 dB and 94 of
  100 at 14.5 dB, see Fade erasure results), because at rate 3/4 the code
  cannot restore 48 lost symbols in a row. The erasure only keeps their LLRs
  from carrying noise.
* The symbols next to a faded window are erased with it, up to 23 beyond the
  edge of a fade, and a fade that leaves fewer than 24 payload symbols of a
  segment faded is not erased.
* Until the detector has averaged eight block means after reset, and once the
  reference is older than AGE_FULL plus ``16 x 2^AGE_SHIFT`` units, the
  estimate falls back to the data-aided, decision and moment estimates, which
  miss 0.5 dB at -2 dB, and for 16APSK also at 0 dB
  (``snr_demap_sweep_no_ref``). For 16APSK through the model chain they read 0.28 to
  0.32 dB low at 15 and 16 dB, a burst without a pilot block (16APSK 4/5,
  ``K = 256``) spreads by up to 0.64 dB from 8 to 12 dB, and from 10 to
  14 dB 1.5% of the 16APSK 2/3 and 3/4 bursts with pilot blocks are more
  than 1 dB off and 0.2% more than 1.5 dB (see Results without the
  floor-aided term). The front end's self-noise in the payload is the main
  part of the low reading, and the decision correction does not remove it.
* The reference scales with the noise at the filter output. A change of the
  noise level inside a back-to-back stream, or another signal outside the
  planned occupancy, reaches the estimate until the reference follows it, and
  neither case is tested.
* QPSK 1/3 with ``K = 256`` misses the figure at -2 dB, with 0.54 dB in the
  float study against a bound of about 0.52 dB from its 390 payload symbols.
  It is not in the long test.
