Synchronizer
============

``erh_sync`` turns the matched-filter samples of a detected burst into
phase-corrected symbols at one symbol per sample pair. Every sample is written
into a circular sample buffer. For each detection the unit asks for an LLR
bank, estimates the fractional timing from the buffered UW, and then runs the
main pass: an NCO removes the coarse frequency, a cubic Farrow interpolator
picks the symbol and midpoint instants, and a Gardner detector with a
proportional-integral loop tracks the timing. The UW gives the phase and a
fine frequency. The symbols after the UW are then held, rotated by the UW
line, over up to four pilot periods (the hold, set per MODCOD by FREQ_PILOTS).
At the end of the hold the frequency is chosen from a grid of candidates by
scoring the UW, the pilot blocks and, for QPSK, the fourth powers of the
held payload together. The decision-directed phase loop starts from that
choice. Later symbols are held until the next pilot block has been measured
and leave with the phase interpolated between pilots.

The unit is split into these modules:

=========================== ==================================================
module                      content
=========================== ==================================================
``erh_sync``                sample buffer, descriptor queue, bank request,
                            descriptor store
``erh_sync_prepass``        UW segment energies and fractional timing
``erh_sync_timing``         input registers, fetch, NCO, window, control
``erh_sync_timing_loop``    Gardner detector, loop filter, correction queue
``erh_sync_farrow``         cubic Farrow interpolator
``erh_sync_phase``          phase stage, connects the modules below
``erh_sync_phase_jobs``     phase stage control, symbol buffer writes, pilot
                            residuals, release jobs
``erh_sync_phase_gain``     UW segments, pilot sums, their shared CORDIC, UW
                            fade reference and pilot fade test
``erh_sync_phase_noise``    UW noise floor for the pilot fade test
``erh_sync_phase_loop``     error queue, loop filter, loop phase and frequency,
                            freeze after a faded pilot
``erh_sync_phase_track``    tracking CORDICs, phase error, rotated symbols
``erh_sync_uwfreq``         UW phase, frequency and level from segment angles
``erh_sync_freq``           input registers, candidate walk, choice
``erh_sync_freq_hold``      held UW and pilot terms, magnitude sums,
                            fourth-power memories
``erh_sync_freq_score``     term rotations, coherent sums, candidate scores
``erh_sync_freq_terms``     fourth-power partial sums of the held payload
``erh_sync_freq_anchor``    anchors, jobs and loop start on the chosen line
``erh_sync_release``        symbol buffer, final rotation, stream
``erh_sync_cordic``         pipelined CORDIC used in both modes
=========================== ==================================================

Arithmetic
----------

All arithmetic is in integers and two's complement. ``>>`` is an arithmetic
shift that rounds toward minus infinity, and ``x 2^n`` is a shift to the left.
Every quantity is kept in the width given for it and wraps, unless it is said
to be clamped. ``clampN(x)`` limits ``x`` to the range of an N-bit signed
number, ``-2^(N-1)`` to ``2^(N-1) - 1``. ``mod`` returns a value from zero
up.

Angles are fractions of a turn, 16 bits to a turn in the CORDICs and the
error paths and 24 bits to a turn in the loop and release accumulators. An
angle of 24 bits is applied to a CORDIC as its upper 16 bits (``phi[23:8]``).
``arg D`` is ``det_burst_phase`` read as a signed 12-bit number, 4,096 to a
turn over four symbols. Times are sample times, compared on their 32-bit
difference taken as a signed number. ``t0`` is ``det_burst_uw_time`` and ``B``
is ``det_burst_len``, the burst length in samples, which is even. ``x(t)`` is
the matched-filter sample of time ``t`` (12 bits per rail, I in the lower
half of the sample-buffer word).

The UW symbols are ``u[n] = (1 - 2 b[2n]) + j (1 - 2 b[2n+1])`` with ``b``
the bits of ``ERH_UW_BITS``, and pilot ``n`` of a block is ``p[n]``, formed
the same way from ``ERH_PILOT_BITS``. A product with ``conj(u[n])`` is

.. code-block:: text

   Re = (1 - 2 b[2n]) Re(x) + (1 - 2 b[2n+1]) Im(x)
   Im = (1 - 2 b[2n]) Im(x) - (1 - 2 b[2n+1]) Re(x)

Ports
-----

=========================== ===== ==== =============================================
port                        width dir  use
=========================== ===== ==== =============================================
``clk``, ``rst_n``          1     in   clock and synchronized reset
``cfg_sync_timing``         16    in   timing loop gains, see Registers
``cfg_sync_phase``          16    in   phase loop gains, see Registers
``cfg_fade_level``          8     in   pilot fade level, U0.8
``cfg_freq_pilots``         48    in   FREQ_PILOTS fields, MODCOD ``m`` in bits
                                       ``4m+3:4m``
``ing_valid``               1     in   an input sample, from the ingest unit
``ing_last``                1     in   that sample ends the capture
``ing_time``                32    in   its sample time
``det_mf_*``                bus   in   matched-filter samples
``det_burst_*``             bus   in   detections
``sync_bank_req``           1     out  pulse at a burst start
``llr_bank_ack``            1     in   answer, one clock after the request
``llr_bank_ok``             1     in   a bank was given
``llr_bank_id``             2     in   the bank
``sync_drop_valid``         1     out  the burst in ``sync_drop_slot`` is dropped
``sync_drop_slot``          6     out  ring index
``sync_sym_*``              bus   out  symbol stream
``sync_desc``               66    out  burst descriptor
=========================== ===== ==== =============================================

The widths and meanings of the detector, stream and descriptor signals are
those of the architecture's unit interfaces. ``cfg_fade_level`` is the
FADE_LEVEL register, which the SNR unit also reads. ``cfg_freq_pilots`` is
FREQ_PILOTS1 bits 15:0 above FREQ_PILOTS0.

The three detector statistics ``det_burst_stat_*`` are accepted and not used,
because the pre-pass measures the timing from the buffered UW itself.
``det_mf_last`` is also accepted and not used. It reaches the unit with the
filtered sample of the capture end, which depends on the 12 input samples
after it, so capture ends are taken from ``ing_last`` instead.

Registers
---------

Both loop registers hold two shifts. A gain of ``2^-s`` is applied as an
arithmetic shift by ``s``, so a larger value gives a slower loop. Bits 7:5 and
15:13 are reserved. Both loops take their shifts when the main pass of a
burst starts and keep them to its end.

=============== ======= ========================================= ===========
register        bits    meaning                                   recommended
=============== ======= ========================================= ===========
SYNC_TIMING     4:0     proportional shift of the timing loop     10
SYNC_TIMING     12:8    integral shift of the timing loop         18
SYNC_PHASE      4:0     proportional shift of the phase loop      6
SYNC_PHASE      12:8    integral shift of the phase loop          12
FADE_LEVEL      7:0     pilot power threshold, U0.8 of UW power   64
=============== ======= ========================================= ===========

The recommended values, which are also the resets, are ``0x120A`` and
``0x0C06``. The phase gains were chosen on the unit test bursts at 10 dB and
-1 dB. A burst without pilots uses the phase shifts lowered by one and two
(see Phase), so a SYNC_PHASE ``Kp`` below 5 gives it a proportional shift of 3
or less, which fails far more often (see Short bursts). The timing gains
were slowed from ``0x0E08`` once the loop rounded to nearest, because at
-1 dB the faster loop slips whole samples and with them the phase: in the
bit-exact model with a QPSK hold of 4, ``0x0E08`` slips a whole turn in 196
of 2,000 QPSK 1/3 bursts and ``0x120A`` in 14 of 600
(``python3 -m model.erh_model.sync_study --model --seed 41``). A
proportional shift of 3 or less makes the loop unstable.

FREQ_PILOTS0 holds the hold lengths of MODCODs 0 to 7 and FREQ_PILOTS1 those
of MODCODs 8 to 11, four bits each, MODCOD ``m`` in bits ``4(m mod 8)+3`` to
``4(m mod 8)``. The unused bits 31:16 of FREQ_PILOTS1 are reserved. A field
is the number of pilot blocks held before the frequency is chosen. Values
above 4 are taken as 4, the most the symbol buffer holds. A burst takes the
field of its MODCOD when it starts.

=========== ======= ==========================================================
MODCOD      reset   reason
=========== ======= ==========================================================
0 to 4      4       QPSK near its operating point needs the choice over
                    several blocks
5 to 8      0       8PSK operates at 4.6 dB and above, where the UW
                    frequency error rarely reaches a turn at the first pilot
9 to 11     0       keeps the latency of the 16APSK 3/4 burst of the
                    throughput target
=========== ======= ==========================================================

The resets are ``0x00044444`` for FREQ_PILOTS0 and ``0x00000000`` for
FREQ_PILOTS1.

Sample buffer and queue
-----------------------

The sample buffer is an ``erh_ram_1rw`` of 4,096 words of 24 bits (Q in the
upper half), addressed by the low 12 bits of ``det_mf_time``. Each input
sample passes two registers and is written two clocks after it arrives. The
write has the port first, so with one write in four clocks at least three
clocks in four are left for reads. The pre-pass reads in the clocks without a
write. The main pass is granted the port when no sample arrives two clocks
earlier, so ``erh_sync_timing`` can register the grant and issue its read
from a register a clock later. The grant leaves the pre-pass out, because the
pre-pass and the main pass never run at the same time, and the bound checker
asserts that they never read together. ``write_end`` is one past the time of
the last sample written. A read is issued only for a time before
``write_end``. A sample is overwritten 4,096 samples later, and the bound
checker requires the main pass to stay within 3,800 samples of the newest
one.

Detections are queued in an ``erh_fifo`` of four entries (slot, UW time,
``arg D``, MODCOD, size, burst length). The head stays in the queue while its
burst is processed. A detection that arrives while four are queued is
reported at once on ``sync_drop_*``, and the bound checker flags it, because
the detector's spacing of bursts should never allow it.

Capture ends are kept in a second ``erh_fifo`` of four times. The time of an
input sample with ``ing_last`` is pushed one clock after it arrives, and the
time one past the newest input sample (``ing_end``) is updated in the same
clock. Before a burst starts, every capture end older than its UW time is
popped, so the head is the first capture end at or after the burst.

Burst start
-----------

A burst starts when the queue is not empty, the previous main pass has ended
and the phase stage is idle. ``sync_bank_req`` is pulsed and the answer is
sampled one clock later. Without ``llr_bank_ok`` the slot is reported on
``sync_drop_*``, the entry is popped and nothing else is done with the burst.
With a bank, its number goes into the descriptor and the pre-pass starts.
Bursts are processed one at a time in the order of their detections. A drop
is reported at once, so it can come while the held symbols of the burst
before it are still being released. The report order does not depend on it,
because reports follow the plan ring.

Pre-pass
--------

The pre-pass reads the 130 samples from ``t0 - 1`` to ``t0 + 128`` without
NCO. For each whole-sample offset ``k`` from -1 to 2 it forms the 16 segment
sums of four UW symbols and their energy

.. code-block:: text

   Y_k[j] = sum over m = 0..3 of conj(u[4j + m]) x(t0 + k + 8j + 2m)     (15 bits)
   E_k    = sum over j = 0..15 of Re(Y_k[j])^2 + Im(Y_k[j])^2           (36 bits, unsigned)

Each sample feeds the two offsets of its parity, and one segment closes per
sample, so a single squarer pair is enough. The energies are non-coherent over
segments and so tolerate a 3% carrier offset.

The centre ``c`` is offset 0 when ``max(E_-1, E_0) >= max(E_1, E_2)`` and
offset 1 otherwise. The fractional part comes from a triangle fit through the
centre and its neighbours, because the data and noise floor under the peak
make a parabola fit biased by up to half a sample. The fit is a normalized
division with a 32-entry reciprocal table:

.. code-block:: text

   num    = E_(c+1) - E_(c-1)                                  (38 bits)
   den    = E_c - min(E_(c-1), E_(c+1))                        (38 bits)
   h      = position of the leading one of den
   dn     = den >> (h - 15)  or  den x 2^(15 - h)              (16 bits, bit 15 set)
   nn     = clamp18(num >> (h - 15))  or  clamp18(num x 2^(15 - h))
   r      = R[dn[14:10]],   R[i] = round(2^31 / ((32 + i + 0.5) 2^10))
   delta  = clamp(nn r >> 20, -4096, 4096)
   offset = 4096 c + delta          when den > 0
   offset = 4096 c                  when den <= 0

The right shift is used when ``h > 15`` and the left shift otherwise. The
left-shifted numerator is formed without loss before the clamp. ``nn r`` is a
35-bit signed product and never wraps. ``delta`` is ``num / (2 den)`` in
1/4096 sample. The table ``R`` runs from 64,528 for ``i = 0`` down to 33,026
for ``i = 31``. The offset is a 16-bit signed number from -4,096 to 8,192.

``L`` is the position of the leading one of the largest of the four energies
(0 for an energy of zero), where a tie goes to the smaller ``k``. It sets the
normalization of the Gardner detector.

The offset is the descriptor's timing field, at 4,096 per sample. The UW start
lies at ``UW_TIME + TIMING / 4096`` samples, where ``UW_TIME`` is
``det_burst_uw_time``, the detector's candidate and the earlier of the two
samples around the symbol instant.

CORDIC
------

Every angle and rotation is made by ``erh_sync_cordic`` with 14 iterations
on ``W``-bit inputs widened to ``W + 2`` bits. The NCO and the tracking
CORDICs take two iterations per register stage. The shared UW and pilot
CORDIC, the release CORDIC and those of the frequency choice take one, which
makes them 15 clocks long instead of 8. The stage split never changes a
result. Its angle table is

.. code-block:: text

   A[i] = round(2^16 atan(2^-i) / (2 pi))
        = 8192 4836 2555 1297 651 326 163 81 41 20 10 5 3 1      i = 0..13

In vectoring mode an input with ``x < 0`` is negated and starts with
``z = 2^15``, otherwise ``z = 0``. In rotating mode by an angle ``a`` the
input is negated and ``z = a + 2^15`` when bits 15 and 14 of ``a`` differ,
otherwise ``z = a``. Then for ``i = 0..13``

.. code-block:: text

   ccw = (y < 0)          vectoring
   ccw = (z >= 0)         rotating, z as a signed 16-bit number
   ccw:    x' = x - (y >> i),  y' = y + (x >> i),  z' = z - A[i]
   other:  x' = x + (y >> i),  y' = y - (x >> i),  z' = z + A[i]

with ``z`` kept in 16 bits. Vectoring gives the magnitude times the gain
``K = 1.6468`` in ``x`` and the angle of the input in ``z``. Rotating gives
the input turned counter-clockwise by ``a`` and multiplied by ``K``. Where
the gain is removed, each output rail is

.. code-block:: text

   g(v) = clampN((v x 19898) >> 15)

with ``19898 = round(2^15 / K)`` and ``N`` the width of the destination.

============================ ===== ======== ==============================
use                          ``W`` mode     output
============================ ===== ======== ==============================
NCO derotation               12    rotating ``g`` to 13 bits
UW segments and pilot sum    18    vector   angle, magnitude (20 bits)
tracking angle               14    vector   angle, magnitude (16 bits)
tracking rotation            14    rotating ``g`` to 12 bits
release                      12    rotating ``g`` to 12 bits
============================ ===== ======== ==============================

The release CORDIC is used for every symbol, also at an angle of zero, so a
symbol released at phase zero still passes through ``g``.

Main pass
---------

The first symbol instant is ``t0 + offset / 4096``, split into the base sample
``m = t0 + (offset >> 12)`` and the 20-bit fraction
``mu = (offset mod 4096) x 2^8``. Samples are fetched from ``m - 1`` onward,
in order and without gaps, each derotated by the NCO and pushed into a
16-entry FIFO. The NCO step and the angle of the sample at time ``t`` are

.. code-block:: text

   step    = arg D x 2^9                             (24 bits, 2^-24 turn per sample)
   phase_t = (step (t - t0)) mod 2^24
   xd(t)   = g(rotate(x(t), -phase_t[23:8]))         (13 bits per rail)

with the rotation by the 16-bit angle ``(-phase_t[23:8]) mod 2^16``. Fetch to
FIFO takes 11 clocks.

A four-sample window ``xd(m-1) .. xd(m+2)`` shifts one sample per clock from
the FIFO until it is aligned with ``m``. An interpolant is issued at most
every second clock, alternately a symbol instant and a midpoint, starting with
a symbol instant. With ``u`` the upper 12 bits of ``mu`` (0 to 4,095), the
cubic Lagrange interpolator is evaluated in Farrow form with the coefficients
scaled by six:

.. code-block:: text

   C1 = -2 xd(m-1) - 3 xd(m) + 6 xd(m+1) - xd(m+2)              (18 bits)
   C2 =  3 xd(m-1) - 6 xd(m) + 3 xd(m+1)                        (18 bits)
   C3 = -xd(m-1) + 3 xd(m) - 3 xd(m+1) + xd(m+2)                (18 bits)
   a2 = ((C3 u) >> 12) + C2                                     (19 bits)
   a1 = ((a2 u) >> 12) + C1                                     (20 bits)
   q  = (a1 u) >> 8                                             (25 bits)
   y  = clamp14(xd(m) + ((q x 10923) >> 20))

for each rail. None of the intermediate values can wrap. Each product is
registered before its add, so the interpolator takes eight clocks. After
each interpolant, symbol instant and midpoint alike, the position moves by
one sample plus the loop correction ``w``:

.. code-block:: text

   mu' = mu + 2^20 + w,   m' = m + (mu' >> 20),   mu' = mu' mod 2^20

At each symbol instant ``n`` from 1 on, the Gardner error is taken on the
symbol ``y_n``, the midpoint ``y_(n-1/2)`` issued just before it and the
symbol ``y_(n-1)``, and the loop is updated in this order:

.. code-block:: text

   e  = Re(y_(n-1/2)) Re(y_(n-1) - y_n) + Im(y_(n-1/2)) Im(y_(n-1) - y_n)    (30 bits)
   en = clamp24(e >> (L - 19))   when L > 19
   en = clamp24(e x 2^(19 - L))  otherwise, formed in 48 bits
   w  = clamp(rnd(en x 2^10, Kp) + I, -2^18, 2^18)      with I before this update
   I  = clamp(I + rnd(en x 2^10, Ki), -2^18, 2^18)
   rnd(x, K) = (x >> K) + bit K - 1 of x   for K > 0,   x for K = 0

where ``Kp`` and ``Ki`` are the SYNC_TIMING shifts, taken at the burst start,
and ``rnd`` rounds to nearest with halves up in 36 bits. A plain shift would
feed half an LSB of bias into the integrator at every symbol, which at -1 dB
drifts the timing by about a sample over 1,600 symbols. ``w`` and ``I`` are in
2^-20 sample and start from zero with every burst, so the first interpolants
move by exactly one sample. The error of symbol ``n`` sets the ``w`` of the
steps after symbol ``n + 3`` and after the midpoint that follows it, so the
steps up to symbol 3 use ``w = 0``. Each correction waits in a queue of three
until it is due. It is always ready in time, because the six interpolants up
to symbol ``n + 3`` take at least 12 clocks, the time from a symbol instant to
its correction.

The main pass issues ``B - 1`` interpolants, which are the ``B / 2`` symbols
with their midpoints between them. It reads at up to three samples in four
clocks and consumes at most two, so it gains one sample of lag in every four
clocks until it is waiting on the input. The symbol after the UW and the
symbol after each pilot block are held until the phase stage has finished
that block, so that the loop state is updated before the next symbol reaches
it. The midpoint before a held symbol is issued. A hold lasts about 40
clocks, and the one after the last block of a frequency hold also waits for
the choice. The holds, the lag and the symbol-buffer limit decide when an
interpolant is issued, never its value.

Phase
-----

The interpolants of the symbol instants go to the phase stage in order. The
64 UW symbols are written to the symbol buffer as ``clamp12(y)`` and summed
against the UW in eight segments of eight symbols:

.. code-block:: text

   S_j = sum over n = 8j..8j+7 of conj(u[n]) y_n       (terms 15 bits, sum 18 bits)

Neither the terms nor the sums can wrap, because the interpolator keeps
``|y|`` below about 5,200. Each ``S_j`` goes through the shared vectoring
CORDIC as soon as it is complete, which gives its angle ``a_j`` (16 bits) and
magnitude ``|S_j|`` (20 bits, with the gain). The angles are unwrapped in
order and a line is fitted through them:

.. code-block:: text

   v_0  = a_0 as a signed 16-bit number                          (20 bits)
   v_j  = v_(j-1) + ((a_j - a_(j-1)) mod 2^16 as a signed number)  j = 1..7
   F    = sum over j of (2j - 7) v_j                             (26 bits)
   D    = (F x 24966) >> 16                                      (24 bits)
   mid  = (sum over j of v_j) x 2^5                              (24 bits)
   M_uw = (sum over j of |S_j|) >> 3                             (20 bits)
   phi  = mid + 32 D + (D >> 1)                                  loop phase, 24 bits
   nu   = D                                                      loop frequency, 24 bits
   ring = (M_uw >> 4) + (M_uw >> 7)                              16APSK ring threshold
   ref  = M_uw^2 x FADE_LEVEL                                    fade reference, 48 bits

``D`` is the frequency step in 2^-24 turn per symbol and ``mid`` the phase at
the UW centre. The constant 24966 is ``round(2^24 / 672)``, the least-squares
slope for segment centres eight symbols apart. ``phi`` is the loop phase at
payload symbol 0, 32.5 symbols after the UW centre. ``ring`` is about 0.8 of
the symbol amplitude times the CORDIC gain. The segment differences wrap only
when the frequency left by ``arg D`` exceeds a sixteenth of a turn per symbol,
where the two-half difference used before wrapped at a sixty-fourth. At -1 dB
``arg D`` leaves more than that in about 3% of bursts.

Every symbol after the UW is tracked, payload and pilots alike. A tracked
symbol ``y`` enters two CORDICs at once with the loop phase ``phi`` of that
moment. The vectoring one gives ``|y|`` and ``angle(y)``, and the rotating one
gives the symbol for the buffer:

.. code-block:: text

   z     = g(rotate(y, -phi[23:8]))          12 bits per rail
   theta = (angle(y) - phi[23:8]) mod 2^16

Every ``z`` goes to the symbol buffer, and a pilot's ``z`` also to the pilot
sum. The phase error ``e`` is formed from ``theta`` as a 16-bit
value that wraps, which folds it onto the nearest point, and a scale:

============================ ===================================== ==========
symbol                       value before scaling (16 bits)        scale
============================ ===================================== ==========
pilot ``n``                  ``theta - angle(p[n])``               65536
QPSK                         ``4 theta - 2^15``                    16384
8PSK                         ``8 theta``                           8192
16APSK, ``|y| > ring``       ``12 theta - 2^15``                   5461
16APSK, ``|y| <= ring``      ``4 theta - 2^15``                    2048
============================ ===================================== ==========

.. code-block:: text

   e = (value x scale) >> 16                  16 bits

``angle(p[n])`` is 8192, 24576, 40960 or 57344 for ``p[n]`` of ``1 + j``,
``-1 + j``, ``-1 - j`` and ``1 - j``. The inner ring of 16APSK is scaled by
1/32 instead of 1/4, because inner-ring angles are about three times as noisy
as outer ones. The loop registers change as follows:

.. code-block:: text

   at every tracked symbol, after it has taken phi:   phi = phi + nu
   at every phase error that is used:                 phi = phi + ((e x 2^8) >> Kp)
                                                      nu  = nu  + ((e x 2^8) >> Ki)

with the SYNC_PHASE shifts and ``e x 2^8`` in 24 bits. The error of tracked
symbol ``n`` is applied after symbol ``n + 2`` has taken ``phi`` and made its
step with the ``nu`` of that moment, and before symbol ``n + 3`` takes
``phi``, so symbol ``k`` and its step see the errors up to symbol ``k - 3``. The errors of the last three symbols of a burst reach no symbol.
An error waits in a queue of two until it is due. It always arrives in time,
because it takes 12 clocks and three symbols take at least 12.

In a burst with at least one pilot block (328 symbols or more) every error is
discarded until the hold has ended, pilot errors included, so the loop phase
follows the UW line exactly over the hold. With FREQ_PILOTS at 0 the hold
ends at the first pilot block, as described in Pilots. Otherwise it ends as
described in Frequency choice.

At -1 dB the UW leaves about 1.6 rad of phase uncertainty at the first
pilot, and a loop that steers on its own decisions over that distance slips a
quarter turn in a fifth of the bursts. In a burst without pilots the loop runs
from payload symbol 0 to the end of the burst with both shifts lowered, ``Kp``
by one and ``Ki`` by two, neither below zero. Such a burst has only the UW
frequency, and the loop must follow its error alone (see Short bursts).

Pilots
------

The eight pilot symbols of a block count 256 to 263 of the tracked symbols in
their pilot period. Their ``z`` are written to the symbol buffer like the
payload, summed against the pilot sequence, and the sum goes through the
shared CORDIC:

.. code-block:: text

   Gp = sum over n = 0..7 of conj(p[n]) z_n       (terms 14 bits, sum 18 bits)
   r  = angle(Gp) x 2^8                           residual, 24 bits
   Mp = |Gp| with the gain                        20 bits

``r`` is the residual of the loop at that pilot, which lies within half a turn
of the loop phase by construction. A term reaches 4,096 when both rails of a
clipped pilot are -2,048, which is why the terms have 14 bits.

A pilot whose power does not clearly exceed that of noise alone must not
anchor the phase, so the fade test compares the pilot power with the UW
power and the UW noise. While the UW arrives, ``erh_sync_phase_noise`` sums
the power of its symbols and of its eight segment sums:

.. code-block:: text

   P     = sum over n = 0..63 of Re(y_n)^2 + Im(y_n)^2          35 bits
   C     = sum over j = 0..7 of Re(S_j)^2 + Im(S_j)^2           40 bits
   floor = (max(16 P - C, 0) x 3174) >> 8                      43 bits

For UW symbols of energy ``Es`` and noise of power ``N`` per symbol, ``16 P -
C`` averages ``896 N``, and a pilot sum of noise alone averages ``Mp^2 = 16
K^2 N``. 3174 is ``round(2^16 K^2 / 56)``, so ``floor`` is that power times
2^8. Every square is registered before it is summed, and the floor is ready
a few clocks after the last UW symbol, long before the first pilot. The pilot
is faded when

.. code-block:: text

   Mp^2 x 2^8 < ref + floor                                    49 bits

The power of a pilot sum of noise alone is exponentially distributed about
its mean. With ``M_uw^2`` taken as ``K^2 (128 Es + 16 N)`` and FADE_LEVEL at
64, a pilot inside a deep fade passes the test in ``exp(-1/4 - 2 Es/N)`` of
the blocks without the floor (6% at 1 dB, 1.4% at 3 dB) and in ``exp(-5/4 -
2 Es/N)`` with it (0.9% at 2.4 dB). The price is paid at low Es/N0, where an
unfaded pilot is taken as faded in about 9% of the blocks at -1 dB, against
3% without the floor.

A faded pilot anchors neither the phase nor the frequency. Its ``r`` and
``s`` are taken as zero, which carries the previous residual across.
Otherwise the phase of the held payload is interpolated between the previous
anchor and the pilot centre with a constant reciprocal. The previous anchor
is the UW centre (292 symbols before the first pilot centre) or the previous
pilot centre (264 symbols):

.. code-block:: text

   s = (r x 57456) >> 24        first pilot, 57456 = round(2^24 / 292)
   s = (r x 63550) >> 24        every later pilot, 63550 = round(2^24 / 264)

When the pilot has been measured the loop is corrected before the next symbol
reaches it:

.. code-block:: text

   nu  = nu + s               pilot not faded
   nu  = nu_good              pilot faded
   phi = phi + r + 4 s + (s >> 1)

so the loop starts every pilot period centred on the pilot at the frequency
the pilots measured, and the residual of the previous pilot is zero in the
frame of the next one. ``nu_good`` is the loop frequency just after the last
pilot that was not faded, or after the loop start of the UW or of the hold,
so a faded pilot drops whatever frequency the loop learned since then,
including what it learned from noise inside the fade. After a pilot that is
not faded, the errors of the block's last two pilot symbols are applied after
the correction, as the next two symbols enter. After a faded pilot they are
discarded from the queue with the restore of ``nu``, because they were formed
inside the fade and would otherwise steer the restored frequency. The UW
counts as a residual of zero.

After a faded pilot the loop is also frozen for the next 32 tracked symbols.
It keeps stepping ``phi`` by ``nu``, but their errors are discarded, so that
a fade of up to 72 symbols centred on a pilot block never steers the loop
after the block. A faded first pilot of a burst without a hold is the
exception. The loop has then followed only the UW line, whose error at the
pilot its own errors correct better than an open line would, so it starts to
steer at once, as after an unfaded pilot. The count is taken on the errors as they arrive, which are
those of the symbols after the block, because the symbol after the block is
held until the block has been measured. The freeze is not extended beyond 32
symbols because a short fade over the block alone would otherwise leave good
symbols unused, and the payload after the last pilot of a burst has no later
pilot to restart the loop.

The descriptor's fade bit is always zero. The burst's fade flag is raised by
the SNR unit, and the pilot fade test of this unit only decides the anchors,
the hold terms and the freeze.

Inside a hold a pilot block is measured and tested for fade in the same way,
but ``r`` and ``s`` are not formed and the loop is not corrected. The block
only adds its ``Gp``, ``angle(Gp)`` and fade result to the hold, and the
symbol after it is let go as soon as the fade test is done. When the last
block of a hold is faded, the loop starts with the freeze of 32 symbols after
the choice.

Frequency choice
----------------

A hold is kept in every burst of 328 symbols or more whose MODCOD has a
FREQ_PILOTS field ``F`` above zero (``F`` taken as 4 when larger). Over the
hold the loop follows the UW line, so every stored ``z``, payload and pilot
alike, is the symbol rotated by the UW line alone. The hold collects three
kinds of terms, each with its distance ``d`` in symbols from the UW centre:

======================== ===================================== =========================
term                     value                                 distance ``d``
======================== ===================================== =========================
UW segment ``j``         ``S_j`` as formed in Phase, 18 bits   ``8j - 28``
pilot block ``p``        ``Gp`` of the ``p``-th block of the   ``28 + 264 p``
                         burst, 18 bits
fourth power ``(p, q)``  ``Q`` below, 16 bits, QPSK only       ``36 + 264 (p - 1) + 8 q``
======================== ===================================== =========================

A faded pilot block adds no term. The fourth-power terms of block ``p`` are
formed from the 256 payload symbols before it, ``q = 0..31`` taking the
payload symbols ``8q`` to ``8q + 7`` of that period:

.. code-block:: text

   a  = Re(z) + Im(z),  b = Re(z) - Im(z)                  13 bits
   u  = clamp16((a b) >> 7)                                Re(z^2)
   v  = clamp16((2 Re(z) Im(z)) >> 7)                      Im(z^2)
   x4 = (u + v)(u - v),  y4 = 2 u v                        Re, Im of z^4, 34 bits
   Q  = clamp16((sum of x4) >> 16) + j clamp16((sum of y4) >> 16)

with the sums over the eight symbols in 37 bits. Only the periods before the
held blocks contribute, so payload after the last held block adds nothing.

Hold end
~~~~~~~~

The hold ends when the first of these happens:

#. The ``F``-th pilot block has been measured.
#. The burst ends, complete or truncated, after at least one pilot block has
   been measured. A complete burst whose last symbol is a pilot waits for its
   end in the same way.
#. A pilot block has been measured while the symbol buffer has more than
   1,784 of its 2,048 entries in use, so that another pilot period might not
   fit.

A burst that ends before its first pilot block has been measured ends as a
burst without a hold. The third rule is reached only when the input overruns
the release rate, and it depends on the clock, see Clock-level dependence.
It keeps the main pass from stopping on a full buffer while the phase stage
waits for a pilot block that cannot arrive.

Scoring
~~~~~~~

Every candidate is a frequency ``delta`` in 2^-24 turn per symbol, relative
to ``D``. For a candidate each term is turned back by its angle with the
rotating CORDIC (``W = 18``, gain kept, 20-bit outputs), the fourth-power
terms sign-extended to 18 bits, and the results are summed:

.. code-block:: text

   angle, UW segment j   = (mid + (D + delta) d) mod 2^24
   angle, pilot block    = (delta d) mod 2^24
   angle, fourth power   = (4 delta d) mod 2^24
   term' = rotate(term, (-angle[23:8]) mod 2^16)

   C_P = sum of term' over the UW segments and pilot blocks       24 bits
   C_4 = sum of term' over every fourth-power term of the hold    24 bits
   m_P = |clamp18(C_P >> 6)|,   theta = angle(clamp18(C_P >> 6))
   x   = Re(rotate(clamp18(C_4 >> 5), (-4 theta) mod 2^16))
   m_4 = -x when x < 0, otherwise 0

with ``m_P`` and ``theta`` from the 18-bit vectoring CORDIC (20-bit
magnitude, gain kept) and ``x`` from a rotating one (20 bits, gain kept). A
faded block's term is taken as zero. ``m_4`` is the fourth-power sum along
the phase that the candidate's own UW and pilots give, and it is negated
because every QPSK point has a fourth power of ``-1`` times its amplitude. The choice
runs in three stages, each of which keeps the first candidate with the
highest score in its order, a later one replacing it only with a strictly
higher score:

#. Coarse: ``delta = k 1986`` for ``k = 0, -1, 1, -2, 2, .., -34, 34``,
   scored by ``m_P``. The winner is ``delta_1`` with ``theta_1``.
#. Alias: ``delta_1 - 63552`` and then ``delta_1 + 63552``, scored by
   ``m_P``. The winner minus ``delta_1`` is the alias step ``a``.
#. Fine: ``delta_1 + j 993`` for ``j = -4..4`` and then
   ``delta_1 + a + j 993`` for ``j = -4..4``, scored by

   .. code-block:: text

      score = m_P nQ + ((23 m_4) >> 8) nP                          45 bits

The chosen frequency is the fine winner with its ``theta``. The alias and
fine stages run only in a QPSK hold, and otherwise ``delta_1`` and
``theta_1`` are chosen. The grid step 1986 is ``round(2^24 / (264 x 32))``,
so ``k = +-32`` and the alias step 63552 are one turn per pilot period. The
normalizers count every term of the hold once:

.. code-block:: text

   amag(x) = max(|Re x|, |Im x|) + (min(|Re x|, |Im x|) >> 1)
   nP = sum of amag over the UW segments and the unfaded pilot blocks   24 bits
   nQ = sum of amag over the fourth-power terms                        24 bits

so the score weighs the two coherences ``m_P / nP`` and ``m_4 / nQ`` at 23 to
256. The pilots alone line up almost as well with the alias as with the right
frequency, while the alias turns the fourth power about four times across
every pilot period. The fine stage steps at half the coarse grid, because
the fourth power turns four times faster than the pilots.

Phase after the choice
~~~~~~~~~~~~~~~~~~~~~~

The chosen line in the frame of the stored symbols is
``L(d) = (theta x 2^8 + delta d) mod 2^24``. Its anchors are the UW centre,
with ``A_0 = theta x 2^8``, and the pilot blocks ``p = 1..n`` of the hold,
taken in order:

.. code-block:: text

   r_0   = 0
   r_p   = sext24(((angle(Gp) - L(d_p)[23:8]) mod 2^16) x 2^8)   not faded
   r_p   = r_(p-1)                                              faded
   s_p   = ((r_p - r_(p-1)) x INV) >> 24                        25-bit difference
   s_p   = 0                                                    faded
   sig_p = delta + s_p
   A_p   = L(d_p) + r_p

with ``INV`` 57456 for ``p = 1`` and 63550 otherwise, the constants of
Pilots. ``sext24`` takes the 16-bit value as signed. Each block then queues
its pilot job and the payload job of the period before it:

==================== =========================================== ============
job                  start                                       slope
==================== =========================================== ============
pilot block ``p``    ``A_p - 3 sig_p - (sig_p >> 1)``            ``sig_p``
payload, ``p = 1``   ``A_0 + 32 sig_p + (sig_p >> 1)``           ``sig_p``
payload, ``p > 1``   ``A_(p-1) + 4 sig_p + (sig_p >> 1)``        ``sig_p``
==================== =========================================== ============

and after the last block ``n`` the loop is set before the next symbol
reaches it:

.. code-block:: text

   nu  = nu + sig_n
   phi = phi + A_n + 4 sig_n + (sig_n >> 1)

From there the loop uses its errors, and every later pilot block is handled
as in Pilots with the constant 63550. When the hold was ended by the end of
the burst, the payload after block ``n`` is released with start
``A_n + 4 sig_n + (sig_n >> 1)`` and slope ``sig_n``. The descriptor's
frequency field keeps the UW estimate, because the descriptor leaves with the
UW, before the choice is made.

All sums in this section are modulo 2^24 unless a width is given, and every
product is registered before it is added.

Scoring time
~~~~~~~~~~~~

The UW and pilot terms are held in registers and the fourth-power terms in
two 64-word memories, even ``q`` in one and odd ``q`` in the other. Two
rotating CORDICs take one term each per clock, the first taking the UW and
pilot terms before its fourth-power terms. A candidate takes ``8 + n``
clocks in the coarse and alias stages and ``8 + 17 n`` in the fine stage,
with ``n`` the blocks of the hold, and each stage ends with about 40 clocks
of pipeline. Four QPSK blocks take 69 x 12 + 2 x 12 + 18 x 76 + 120 = 2,340
clocks, and the jobs about 7 clocks per block more. ``erh_sync_freq`` takes
every input through a register, which adds one clock before the scoring
starts. The main pass waits for the jobs on the symbol after the last held
block.

The hold assumes that the carrier frequency is constant across it, within
the rate limit of Limits.

Symbol buffer and release
-------------------------

The symbol buffer is an ``erh_ram_1rw`` of 2,048 words of 24 bits, one
macro, used as a ring. A burst with the longest hold keeps its UW and four
pilot periods, 1,120 symbols, until the frequency has been chosen, and the
release of the previous burst may still be behind by a few hundred symbols
when it starts. Every symbol of a burst is written in order, the UW as
``clamp12(y)`` and every tracked symbol as its ``z``, pilots included. The
main pass counts the entries in use, including symbols still in its
pipeline, and stops issuing symbol instants at 2,048, so the buffer never
overflows. The phase stage writes with priority, and the release engine reads
in the clocks between.

Each finished part of a burst is queued as a job of 76 bits (kind, address,
count, start phase, slope, first, last, burst tag) in an ``erh_fifo``
of 16. Address and count have 11 bits. The release
engine takes the jobs in order. Symbol ``k`` of a job, counted from 0, leaves
as

.. code-block:: text

   out_k = g(rotate(z_k, -(start + k slope)[23:8]))       12 bits per rail

with ``start + k slope`` in 24 bits, where ``z_k`` is the stored symbol. The
jobs of a burst without a hold, or with FREQ_PILOTS at 0, are:

================================= ======= =========================== =========
job                               count   start                       slope
================================= ======= =========================== =========
UW, after the UW estimates        64      ``mid - 32 D + (D >> 1)``   ``D``
pilot block, once measured        8       ``r``                       0
payload before the first pilot    256     ``32 s + (s >> 1)``         ``s``
payload before a later pilot      256     ``4 s + (s >> 1)``          ``s``
payload after the last pilot      rest    0                           0
================================= ======= =========================== =========

The jobs of the held blocks are those of Frequency choice, queued together
when the choice is made. They stand in the order of the blocks, each pilot
job before the payload job of its period.

The stream is therefore the UW, then for every pilot block its pilots
followed by the payload before them, then the payload after the last pilot.
``sync_sym_first`` is set on the first UW symbol and ``sync_sym_last`` on the
last symbol of the last job. When the last symbol of the burst is a pilot,
that block's two jobs wait for the end of the burst and its payload job
carries the last flag. In a burst without pilots the payload is released at
phase zero after the UW. The release engine reads one symbol at most every
four clocks, and from the read to ``sync_sym_valid`` takes 18 clocks.

Descriptor
----------

The descriptor store holds four entries, indexed by a burst tag that counts
started bursts. The entry is written when the pre-pass ends and updated when
the UW estimates are done. ``sync_desc`` is loaded from the
store with the first symbol of a burst and again with the abort.

=============== ====================================================================
field           value
=============== ====================================================================
slot, MODCOD,   from the detection
size
bank            ``llr_bank_id`` of the grant
frequency       ``(4 arg D + (D >> 8)) mod 2^16``, cycles per symbol times 2^16,
                ``4 arg D`` until the UW estimates are done
timing          pre-pass offset, 4,096 per sample, relative to ``det_burst_uw_time``,
                zero when the pre-pass was abandoned
Es/N0           zero, filled in by the SNR unit
fade            zero, raised by the SNR unit
=============== ====================================================================

Truncation
----------

The truncation rule counts from the UW start rounded to the nearest sample,
``s = t0 + ((offset + 2048) >> 12)``, so halves are rounded up. A burst of
``B`` samples is complete when its capture end ``T`` satisfies
``T >= s + B + 15`` and truncated otherwise. A capture end on sample
``s + B + 14`` therefore truncates the burst, and one on ``s + B + 15``
completes it. Every decision is taken from input times, so it never waits for
filtered samples that depend on the next capture.

A burst is decided as follows:

#. When the head of the capture-end queue satisfies ``T - t0 < 140`` during
   the pre-pass, the pre-pass is abandoned, because its last sample,
   ``t0 + 128``, needs input from the next capture. The descriptor is written
   with a timing of zero, and the main pass starts with an offset of zero and
   ends before the UW is complete, so no symbol is released. Any other capture
   end lets the pre-pass finish.
#. The burst is truncated when a capture end with ``T < s + B + 15`` is at the
   head during its main pass. The main pass runs on over the samples up to
   ``T - 12`` and ends with an abort at the first interpolant that needs a
   later sample. What it has produced by then is released, so the part of the
   burst that leaves depends only on ``T``.
#. The burst is complete when the main pass has issued every interpolant and
   either a capture end with ``T >= s + B + 15`` is at the head or input
   sample ``s + B + 14`` has arrived without one.

When the capture has ended, the filtered samples up to ``T - 12`` exist
without further input. The main pass never fetches a sample later than that,
and it never fetches past ``s + B + 14`` in any case. A complete burst needs
samples up to about ``s + B + 2``, so the limit is reached only when the
timing loop has moved the interpolants by more than a sample. If the window
still needs samples when every existing sample has been fetched, zeros are
shifted in so that the remaining interpolants are issued and the burst ends.
A window sample later than ``min(T - 12, s + B + 14)`` of a complete burst is
therefore zero, and every earlier one is the filtered sample. A truncated
burst is never padded.

On a truncated end the phase stage first finishes the UW, when all 64 of its
symbols were interpolated, and every pilot block that was completed, and then
queues an abort job in place of the remaining jobs. That frees the held
symbols and makes the release engine pulse ``sync_sym_abort`` with the burst's
descriptor once every earlier symbol has left. Symbols released before the
abort stay part of the stream. The units downstream take the descriptor from
the payload symbols, so a burst aborted before any of its payload symbols was
released is sent one payload symbol of value zero, followed four clocks later
by the abort. That symbol carries ``sync_sym_first`` and the descriptor when
no symbol of the burst had left before it.

Clock-level dependence
----------------------

The symbols, their flags, the descriptors and the aborts that leave the unit
are set by the samples, the capture ends, the detections, the bank answers and
the registers alone. The clock at which samples arrive only moves them in
time. This holds as long as none of the overflow cases of Known limitations
occurs (a fifth queued detection, a fifth capture end inside the buffered
span, a main pass more than 3,800 samples behind the input, a hold ended by
the symbol-buffer rule), which the bound checker reports.

Timing and rates
----------------

Every multiplier result is registered before it is added, and a CORDIC stage
is one or two add-subtract steps of 16 to 20 bits. The main pass gains one sample of
lag every four clocks while it catches up, the pre-pass takes about 190 clocks
with one write in four, and each burst start adds four clocks for the bank.
``erh_sync_timing`` and ``erh_sync_freq`` take every input through a register
and drive every output from one. The start and the release after a hold
therefore reach the timing loop a clock after the signals that carry them.
The main pass decides each read a clock before the memory access, and the
data enters the NCO rotation two clocks after the access. A sample can
therefore be read five clocks after it arrives at the earliest, which adds
less than a sample to the lag figures below. Without holds every main pass of
``sync_unit`` (``make test``) started at most 198 clocks after its detection,
so the lag of a back-to-back stream with 8-symbol guards does not carry from
one burst to the next. A burst whose hold ends with its
own end makes its choice after its main pass, and the next main pass waits
for it, up to the choice time of Frequency choice. In the unit tests with
holds (``sync_model_hold_qpsk12``, input gaps of up to 8 clocks) a main pass
started up to 920 clocks after its detection. A burst shorter than the detection latency
(about 300 samples) cannot catch up within itself and ends up to 175 samples
behind the input, which the next detection then absorbs.

The choice of a hold stops the main pass for up to 2,373 clocks, 594
samples, after the last held block. Three of them are the input and output
registers of the frequency stage and the input register of the timing loop. This and the figures below are computed
from the clock counts of Frequency choice, not measured. The sample buffer keeps its 4,096 words,
because the worst lag of back-to-back bursts with the longest hold stays
well inside it:

===================================================== ==========
part of the lag                                       samples
===================================================== ==========
detection latency, before the main pass starts        300
pre-pass, bank and the UW hold                        60
pilot measurements inside the hold, 4 x 40 clocks     40
choice and jobs of four QPSK blocks, 2,373 clocks     594
carried over from the previous burst                  0
total                                                 994
===================================================== ==========

Nothing is carried over, because the main pass catches up by one sample
every four clocks and so recovers the 594 samples within 594 input samples,
while the shortest burst with four held blocks lasts 2,256 samples and starts
its own scoring only after its fourth block, 2,176 samples past its start.
Bursts with fewer blocks score in proportion. A QPSK 1/3 burst of 256 bits
(462 symbols, one block) needs about 1,850 clocks of main pass, 190 of
pre-pass, 80 of UW and pilot holds and 1,220 of choice, 3,340 in all,
against 3,760 clocks of input with an 8-symbol guard, so a stream of them
keeps up. The bound of 3,800 samples is left
unchanged.

Limits
------

The hold fits one straight frequency line over up to 1,120 symbols. A
carrier whose frequency changes by ``a`` cycles per symbol in every symbol
bends that line by ``pi a (560)^2`` rad at the ends of the longest hold,
which stays below 0.1 rad for ``a`` up to ``1e-7``. That is the rate the
unit supports. A low-orbit relay at 500 km passing overhead with a carrier
of up to 3 GHz changes its Doppler shift by at most about 1.2 kHz/s
(``f v^2 / (c h)``), which is within the limit for every symbol rate above
110 ksym/s. The highly elliptical relays change theirs far more slowly.

Verification
------------

The unit testbench ``tb_sync`` drives bursts from the model transmitter,
filtered by the quantized matched filter, into the unit with descriptors at
the true UW time and the ``arg D`` that the detector would report, about 300
samples after each UW start. Each filtered sample is driven after the input
sample 12 later, as the detector delivers it. The testbench models the LLR
bank answers and checks every symbol's kind and flags, the descriptor fields,
the frequency (within 131, that is 0.002 cycles per symbol) and timing (within
819, 0.2 sample) against the transmitted truth, the modulation error ratio,
the payload symbol errors and the phase error over every 32 symbols. The fade
bit of the descriptor must stay clear. An aborted burst must have had a first
symbol, and a zero payload symbol is accepted only directly before the abort.

Every main pass must start within 1,467 clocks of its detection. The worst
start follows a burst whose hold of four QPSK blocks ends with its own end, so
that its choice is made after its main pass. That burst is complete when
input sample ``s + B + 14`` has arrived, 60 clocks after its last sample at
four clocks per sample. The limit allows 40 clocks for the measurement of
its last pilot block, 2,373 clocks for the choice and its jobs (Frequency
choice) and 194 clocks for the pre-pass and bank request of the next burst
(Timing and rates). The
next detection is released 300 samples, 1,200 clocks, after a UW start that
lies after the end of the burst before. The limit is therefore
``60 + 40 + 2,373 + 194 - 1,200 = 1,467`` clocks. Slower input only moves the
detection later in clocks.

When a capture end is followed by silence, the testbench stops both the input
and the filtered samples for that many clocks and requires every burst with a
UW time before the capture end to have ended (last symbol or abort) within
4,000 clocks.

The bound checker ``erh_sync_checker`` checks the symbol spacing, the bank
answer, the abort, the burst framing, the sample-buffer lag and the job queue.
It also checks that the main pass of a complete burst never fetches a sample
later than ``T - 12`` once the capture has ended, that a truncated main pass
never goes 64 clocks without reading a sample, interpolating a symbol or
releasing one, and that every abort follows a first symbol of its burst.
The 64 clocks are counted outside the frequency choice, because a truncated
burst whose main pass reaches the end of its hold waits for the choice like
any other. The choice itself must end within 2,373 clocks.
The lag of the main pass is checked while ``tim_busy`` is high. ``tim_busy``
rises in the clock in which the fetch time of the new burst is loaded, and
between bursts the fetch time holds the last read of the previous burst, or
zero after reset, which a gap of more than 3,800 samples would turn into lag.
While ``tim_busy`` is low and the head of the detection queue has not yet
had its main pass, ``write_end`` minus the head's UW time less two must stay
below the same 3,800 samples. A detection that is never started is caught
that way before its UW samples are overwritten. The head whose main pass has
ended stays queued until it is popped and is not checked, and neither is an
idle gap with an empty queue.

Two checkers bound to ``erh_sync_timing_loop`` and ``erh_sync_phase_loop`` check
the loop lags: a timing correction is never due before it has been computed,
every tracked symbol takes its phase with exactly the errors up to three
symbols before it, and neither queue overflows.

The ``sync_model_*`` tests compare every released symbol, descriptor and
abort with the reference model bit for bit, on the stimuli above and on
bursts cut inside and after the UW.

The plusargs ``+sync_timing=`` and ``+sync_phase=`` override the loop
registers, ``+freq_pilots=`` sets ``cfg_freq_pilots`` in hexadecimal (zero
by default), and ``+survey`` reports every failed check instead of stopping at
the first, for tuning. Stimulus comes from ``dv/unit/sync/sync_stim.py``
with ``--scenario`` and ``--seed``.

================= =================================================== =========
test              content                                             result
================= =================================================== =========
``sync_unit``     10 back-to-back bursts at 10 and 20 dB, all three   passes
                  constellations, random timing and phase, offsets
                  up to 3%, one dropped, one truncated, and one
                  whose first pilot block is 20 dB down
``sync_unit_``    the same plan with stimulus seed 2                  passes
``seed2``
``sync_long``     26 bursts of random MODCOD and size at 10 dB, two   passes
                  of them the 16APSK 3/4 target burst
``sync_lowsnr``   40 QPSK 1/3 bursts at -1 dB with up to 3% offset    fails
``sync_fade_``    six QPSK, 8PSK and 16APSK bursts from 2 to 14 dB    fails
``track``         whose pilot block after the hold, or in a burst
                  without one, is 20 dB down with a symbol either
                  side
``sync_tail``     three QPSK 1/2 bursts whose captures end on         passes
                  ``s + B + 14``, ``s + B + 15`` and ``s + B + 16``
                  with 50,000 silent clocks after each, one ending on
                  ``s + B + 15`` with the next capture right after
                  it, then an 8PSK burst
================= =================================================== =========

Measured on ``sync_unit`` (stimulus seed 1):

======= ======== ======= ======== ============ ================ ==============
burst   MODCOD   Es/N0   MER      payload      frequency error  timing error
                 (dB)    (dB)     errors       (1/65536 cycle)  (1/4096 sample)
======= ======== ======= ======== ============ ================ ==============
0       1        10      9.47     0 of 262     26               300
1       6        10      9.73     27 of 260    -24              113
2       10       10      9.69     92 of 345    -22              75
4       0        10      9.39     3 of 390     3                -161
5       8        20      19.81    0 of 218     -11              96
6       11       20      19.90    0 of 323     -7               -16
8       3        10      9.96     0 of 689     21               166
9       1        10      9.55     4 of 1030    4                70
======= ======== ======= ======== ============ ================ ==============

Burst 3 was dropped as planned. Burst 7 was truncated in its middle, before
its first pilot, so its UW was released and followed by the zero payload
symbol and the abort. The faded first pilot of burst 9 was taken as faded, and
its loop stayed frozen for the 32 symbols after it. Every main pass started at most
198 clocks after its detection, and the worst phase error over 32 symbols was
0.21 rad (0.21 rad with seed 2). The two target bursts of ``sync_long``
reached 9.29 and 10.17 dB with 27% and 23% symbol errors, against 23% for an
ideal receiver. Its 332-symbol 8PSK burst had 11% symbol errors (limit 15%)
and its 153-symbol 16APSK burst 25% (limit 35%).

The simulator seed changes only the one-clock gaps between input samples. The
symbol streams of ``sync_unit`` and ``sync_tail``, descriptors included, are
the same for the seeds 1, 3, 7 and 11.

In ``sync_tail`` the burst cut on ``s + B + 14`` was aborted after 328 of its
334 symbols, and the other three completed. Every burst before a silent
capture end ended between 1,058 and 1,093 clocks after it, most of it the
release of the held payload at one symbol per four clocks. With the fetch
limit moved from ``T - 12`` to ``T`` in a copy of the main pass, the checker
fails on the fourth burst, and with the truncation compare made inclusive the
testbench fails on the second.

Low Es/N0
---------

The phase schemes were compared in floating point on 1,000 QPSK 1/3 bursts
of 1,024 bits at -1 dB from the model transmitter, with offsets up to 3%,
random timing and phase, the detector's 12-bit ``arg D`` removed and symbols
taken at the true timing (``python3 -m model.erh_model.sync_study``). A block
is a run of 32 payload symbols, and a wrong turn is a first-pilot residual
more than half a turn from the true one.

====================================== ======= ======== ====== ========= ========
scheme                                 blocks  blocks   wrong  phase     MER
                                       > 45    > 1.1    turn   error     (dB)
                                       degree  rad             rms (rad)
====================================== ======= ======== ====== ========= ========
two UW halves, loop from the UW (6/12) 195     144      116    0.650     -1.75
UW segments, loop from the UW (6/12)   172     110      80     0.563     -1.56
UW segments, pilots only               131     92       74     0.550     -1.52
UW segments, loop after pilot 1 (8/16) 133     92       74     0.548     -1.52
UW segments, loop after pilot 1 (6/12) 155     107      74     0.572     -1.57
pilots only, turn by likelihood        118     78       60     0.505     -1.43
pilots only, true turn                 67      24       1      0.258     -1.07
====================================== ======= ======== ====== ========= ========

The counts are bursts with at least one such block. The unit is built as the
row "UW segments, loop after pilot 1", with the loop gains of the SYNC_PHASE
register. The likelihood row chooses the first pilot's turn from the held
payload (exact QPSK log-likelihood over the three candidate turns, with a
prior from the UW) and is not built. The last row shows that, with every turn
right, an 8-symbol pilot at -1 dB still puts about 2% of bursts over 1.1 rad.

The frequency choice was studied with the fixed-point front end of the
model and the timing held at the pre-pass estimate, 1,024-bit bursts at or
below each MODCOD's FER 1e-2 point
(``python3 -m model.erh_model.sync_study --choice --coherent --weight 38
--modcods M --seed S --bursts N``, the weight without the CORDIC gain). A
slip is a held or later pilot block whose unwrapped phase is a whole turn
off the truth.

======= ======= ======= ====== ======= ======= ======= ======= =======
MODCOD  Es/N0   bursts  seed   hold 0  1       2       3       4
        (dB)
======= ======= ======= ====== ======= ======= ======= ======= =======
0       -1.0    3,000   11     190     186     82      49      32
1       1.0     2,000   12     40      23      1       1       0
2       3.0     2,000   15     4       0       0       0       0
3       4.0     2,000   17     1       1       0       0       0
4       4.6     2,000   20     3       0       0       0       0
5       4.3     2,000   13     1       1       0       0       0
6 to 11 6.6 up  2,000   18-24  0       0       0       0       0
======= ======= ======= ====== ======= ======= ======= ======= =======

Every QPSK MODCOD therefore holds four blocks by default. QPSK 1/3 at -1 dB
stays at 1.07% with four blocks, and choosing between the two alias
candidates by the exact QPSK likelihood of all held symbols gives 33 slips of
the same 3,000 bursts, so four blocks cannot reach 0.2% whatever the score.
At K = 2,048 (seed 14, 2,000 bursts) holds of 0, 2, 4 and 8 blocks slip 150,
68, 35 and 9 times, and at K = 256, a burst of one block, the hold brings
124 slips of 2,000 down to 107 only.

A faded first pilot block with FREQ_PILOTS at 0 was traced in
``top_fade_pilot_seed11`` (QPSK 1/2, K = 2,048, 8 dB, pilot block 1 and two
symbols either side 30 dB down) from a waveform of the phase stage. The UW
frequency there is 0.0060 rad per symbol off, about three standard
deviations. Pilot 1 is faded (``Mp`` 233 against about 11,000 for the
others), so ``r`` and ``s`` are zero and the loop keeps the UW frequency,
1.75 rad off at pilot 1. The payload before pilot 1 leaves along the UW line
with that error growing across it, and the decision-directed loop then pulls
its frequency in by itself and slips a quarter turn. Pilot 2 measures a
residual of 85 degrees and pilot 3 one of -133 degrees, which the linear
interpolation cannot undo, and 41 of 2,024 bits fail the CRC. With a hold
of 4 the faded block takes no part, the UW and pilots 2 to 4 choose the
frequency, and the burst decodes.

Deep fades
~~~~~~~~~~

``top_fade_erase`` was traced through the model chain from the unit
interfaces its probe recorded. Its QPSK 1/3 bursts of K = 1,024 carry a
56-symbol fade of 30 dB centred on pilot block 1, 2 or 3, all inside the
hold of four. Where the phase goes wrong is a faded pilot that passes the
fade test. The faded block 1 of the -1 dB burst passed the test of
FADE_LEVEL against the UW power, and its residual of -63 degrees anchored
the payload of the two periods beside it, so that 136 of 1,000 bits failed.
That pilot also passes the test with the noise floor, which lets a pilot of
noise alone through in about 6% of the blocks at -1 dB. A block taken as
faded inside the hold only drops out of the choice and carries the previous
residual, and every 3 dB and 8 dB burst of the test then has its faded block
taken as faded. The 3 dB burst faded over block 3 still fails with 2 bits
wrong, with LLRs equal to the model chain's, because its faded payload is
not erased. In the study below such 2-bit failures at 2.4 dB decode once the
LLRs of the 48 faded payload symbols are set to zero. Without the floor, a
faded block of 100 bursts at 3 dB passed the test in 2, and one of those
bursts failed. The decision-directed loop moves by only a few degrees over
the noise inside such a fade, and the interpolation is anchored on the
faded block only when it passes the test.

The study runs bursts of the model transmitter with a 30 dB fade of 56
symbols centred on the first, a middle or the last pilot block through the
matched filter, synchronizer, SNR and demapper models and the decoder model
at the reset registers, 100 bursts a case, with offsets up to 0.5% at the
traffic threshold of the MODCOD (FER 1e-2 at K = 256 in the weakest decoder
setting) plus 2 dB (``make fade-study``). A burst counts as decoded when its
payload equals the transmitted one. Each burst is also decoded with the LLRs
of its faded payload symbols set to zero, which leaves the synchronizer's
share of the losses. The phase column is the median over the bursts of the
worst phase error over 32 released symbols away from the fade, and the last
column counts the bursts with a worst error above 45 degrees. The rows with
the test of FADE_LEVEL alone and without the freeze were run with the model
of the previous design.

========== ====== ====== ====== ======== ========== ========== ============ ========
MODCOD     K      Es/N0  pilot  decoded  decoded,   pilot      phase        over 45
                  (dB)   block           fade       taken as   (degree)     degree
                                         erased     faded
========== ====== ====== ====== ======== ========== ========== ============ ========
QPSK 1/3   1,024  2.4    0      95 (67)  99 (99)    99 (95)    22.8 (23.3)  1 (3)
QPSK 1/3   1,024  2.4    2      99 (89)  99 (98)    99 (98)    23.4 (23.3)  1 (2)
QPSK 1/3   1,024  2.4    5      63 (76)  64 (94)    99 (97)    25.6 (25.6)  7 (9)
8PSK 3/4   2,048  12.3   0      0 (0)    0 (0)      100 (100)  12.1 (12.1)  2 (2)
8PSK 3/4   2,048  12.3   1      0 (2)    0 (0)      100 (100)  6.1 (7.0)    0 (0)
8PSK 3/4   2,048  12.3   2      0 (0)    0 (0)      100 (100)  6.0 (6.5)    0 (0)
16APSK 3/4 6,144  14.5   0      1 (1)    1 (1)      100 (100)  10.8 (10.8)  0 (0)
16APSK 3/4 6,144  14.5   3      4 (0)    4 (4)      100 (100)  6.5 (7.0)    0 (0)
16APSK 3/4 6,144  14.5   7      80 (53)  82 (84)    100 (100)  6.4 (6.4)    0 (0)
========== ====== ====== ====== ======== ========== ========== ============ ========

The figures of the previous design, with the pilot test against FADE_LEVEL
alone, no freeze and the erasure of 8-symbol windows, are in parentheses. The
erasure of 24-symbol windows now takes the faded payload at this Es/N0, so
the decoded column nearly equals the column with the fade erased, and QPSK
1/3 decodes 95 and 99 of 100 bursts faded over the first and the middle
block. Over the last block 63 decode. The payload after the last pilot has no
later pilot, and the frequency left by the last unfaded pilot, an 8-symbol
residual over 264 symbols, turns it by up to 85 degrees over the 256 symbols
after the fade in the failing bursts. Discarding the errors of a faded
block's last two pilot symbols lowered the phase figures of the 8PSK rows
over blocks 1 and 2 and of the 16APSK row over block 3 by 0.3 to 0.6 degrees.
No case reaches 99 of 100 in every block. Erasing the LLRs of 48 payload
symbols of 30 of the same bursts without any fade makes all 30 8PSK 3/4
bursts fail and 28 of the 30 16APSK 3/4 bursts, against none without the
erasure, so the loss of the rate-3/4 rows is the code's and not the phase's.
The figures without a fade in the bit-exact model at
-1 dB are unchanged, 6 whole-turn slips in 300 QPSK 1/3 bursts
(``make sync-study SYNC_STUDY_ARGS="--model --seed 41 --bursts 300"``).

Short bursts
------------

A burst of fewer than 328 symbols has no pilot block, so its phase comes from
the UW line and the decision-directed loop alone. The UW frequency is a line
fit over 64 symbols, and its error is close to the bound of such a fit,
``sqrt(6 / ((2 pi)^2 N (N^2 - 1) Es/N0))`` cycles per symbol with ``N = 64``,
which is 1.6e-4 at 13.75 dB and 3.6e-4 at 6.5 dB. Left uncorrected, that
error turns the last of 255 payload symbols by 0.3 rad and 0.65 rad rms.

The loss of such bursts was traced in the model chain
(``make short-study SHORT_STUDY_ARGS="--modcod M --k K --esn0 E --bursts N"``,
with the options named below). Each burst, with an offset of up
to 3% and random timing and phase, is decoded three times with the same noise
and the same SNR, demapper and decoder models: as released, from the
interpolants of the unit turned by the true carrier (true phase), and from the
received samples turned by the true carrier and filtered at the true instants
(ideal). Of 600 16APSK 3/4 bursts of K = 512 at 13.75 dB, the previous loop
failed 6, and neither other path failed any. The pre-pass timing error was
0.034 sample rms and 0.13 sample at most, so the timing loop, the pre-pass
and the interpolator are not the cause. The UW frequency error was 1.5e-4
cycles per symbol rms, at the bound, and 4.4e-4 at most. In every failing
burst the loop phase error had the sign of the UW frequency error and grew
along the payload. In the burst with the largest error it grew from
-0.10 rad at the first payload symbol to -0.50 rad at the last, nearly at the
slope of the UW error, so the loop hardly corrected it.

The loop is weak because its detector folds. The outer 16APSK ring folds the
phase error at 15 degrees, and at 13 dB an outer symbol has about 0.14 rad of
phase noise, so once the error reaches 0.13 rad one outer symbol in five
lands beyond the fold and counts with the wrong sign. The mean error that
the loop sees then falls to about a third of the true one in the burst
above, and the lag that holds the phase against a frequency error, ``2^Kp``
times that error divided by this fraction, exceeds the fold for the largest
UW errors. The faster proportional gain of the first 64 errors, which
the previous design applied to bursts without pilots, left the integrator
too slow to take the frequency before it ended. In 8PSK 1/2 at 6.66 dB the
phase noise of a symbol, 0.33 rad, nearly fills the fold of 22.5 degrees, so
the loop can do little there. With the loop opened (SYNC_PHASE ``0x1F1F``),
129 of 400 8PSK 1/2 bursts of K = 256 at 6.66 dB failed, against 123 with
the reset value (``--seed 2``).

The shifts were swept over bursts without pilots (16APSK 3/4, K = 512,
13.0 dB, 800 bursts, ``--sync-phase``), with the lowered shifts of Phase
applied to the register value:

=================== ========== ========= ======== ==============================
SYNC_PHASE          ``Kp``     ``Ki``    failed   loop phase error over the
                    in use     in use             payload, rms (rad)
=================== ========== ========= ======== ==============================
previous rule       4, then 6  12        34       0.079
``0x0E07``          6          12        66       0.095
``0x0C06``          5          10        22       0.068
``0x0C05``          4          10        15       0.068
``0x0D05``          4          11        15       0.068
``0x0B05``          4          9         30       0.079
``0x0B04``          3          9         62       0.126
=================== ========== ========= ======== ==============================

Neither the true-phase nor the ideal path failed any of these bursts. A
faster integrator takes noise from the folded errors, and a proportional shift
of 3 fails far more often. ``Kp`` of 4 does better here but worse in 8PSK
without pilots. Of 400 8PSK 1/2 bursts of K = 256 at 6.66 dB (``--seed 2``)
it failed 146 against 123, and of 400 8PSK 2/3 bursts of K = 256 at 9.56 dB
(``--seed 4``) 22 against 15. The lowered shifts are therefore 5 and 10 for
the reset value, the same for every constellation.

At the FER 1e-2 crossing of ideal symbols plus 1 dB, with offsets up to 3%
and 400 bursts a point (``--seed 7``), the bursts without pilots fail as
follows. The crossings are those of the front-end loss study, with the
decoder at 4 iterations and EXT_SCALE 12. The goal of 1 dB allows 4 failures
of 400.

============ ====== ======== ======== ========== ========== ==========
MODCOD       K      Es/N0    ideal    true       previous   lowered
                    (dB)              phase      rule       shifts
============ ====== ======== ======== ========== ========== ==========
8PSK 1/2     256    6.66     0        0          114        115
8PSK 2/3     256    9.56     1        1          31         31
8PSK 3/4     256    10.89    0        0          6          8
8PSK 4/5     256    11.74    0        0          3          3
16APSK 2/3   256    11.72    1        1          30         26
16APSK 3/4   256    13.34    0        0          5          5
16APSK 4/5   256    13.96    0        0          3          2
8PSK 3/4     512    10.45    0        0          32         12
8PSK 4/5     512    11.26    0        0          9          7
16APSK 2/3   512    11.36    0        0          98         71
16APSK 3/4   512    12.80    0        0          23         12
16APSK 4/5   512    13.55    0        0          13         8
============ ====== ======== ======== ========== ========== ==========

The true-phase path failed as often as the ideal path. The lowered shifts
gain where the burst is long, because the previous rule already tracked the
first 64 errors faster. Only 8PSK 4/5 and 16APSK 4/5 at K = 256 stay within
4 failures, which 400 bursts cannot show to be a FER below 1e-2 (3 and 2
failures bound it at 1.9% and 1.6% with 95% confidence). The goal is missed
by far for 8PSK 1/2 and 2/3 and 16APSK 2/3 at K = 256 and 16APSK 2/3 at
K = 512, where the UW alone leaves too large a frequency error near the
threshold and the decision-directed loop cannot recover it at that Es/N0. A
pilot block in bursts below 328 symbols, or a second phase pass over the held
payload of such a burst, would be needed. Neither is built.

The longest bursts without pilots, of up to 244 payload symbols, were run at
the crossing of K = 512 plus 1 dB, which lies above their own crossing plus
1 dB (400 bursts, ``--seed 7``). 16APSK 4/5 at K = 768 (243 payload symbols)
failed 7 against 17 with the previous rule, 16APSK 2/3 at K = 640 (243) 73
against 94, and 8PSK 4/5 at K = 576 (244) 4 against 16. The ideal and
true-phase paths failed none.

8PSK 1/2 and 2/3 at K = 512 carry one pilot block and keep the register's
shifts. 8PSK 2/3 failed none of its 400 bursts at 9.03 dB, and 8PSK 1/2 10
at 6.31 dB, on the loop after its only pilot.

The QPSK bursts without pilots (QPSK 2/3 and 3/4 at K = 256 and 4/5 at
K = 256 and 384) run the same lowered shifts. At their traffic thresholds
plus 1 dB (6.1, 7.2, 7.6 and 7.6 dB, 400 bursts, ``--seed 7``) they failed 1,
0, 1 and 0 times, against 3, 0, 0 and 0 with the previous rule, and the ideal
path failed none.

Two traffic bursts of this kind fail with the lowered shifts as before. The
16APSK 3/4 burst of K = 512 at 13.75 dB in
``top_random_traffic_long_reset_seed15`` still fails its CRC, with 40 of 488
bits wrong instead of 47. Such bursts fail 2 times in 600 in the study
above, against 6 before. The 8PSK 4/5 burst of K = 320 at 12.15 dB in
``top_random_traffic_front_seed31`` was traced through the model chain from
the samples that the LLR probe recorded. Its UW line is 7.5e-4 cycles per
symbol below the frequency of the testbench, four times the rms error of
the UW fit at that Es/N0 in the study (1.9e-4), so the payload leaves
0.29 rad behind and slips one 8PSK point after 48 symbols. The lowered
shifts do not recover it, and what made its UW error so large was not
traced.

Known limitations
-----------------

The figures below were measured with the unit testbench, except the first,
which comes from the model chain (Short bursts).

* Bursts without pilots lose more than 1 dB against ideal symbols in every
  8PSK and 16APSK MODCOD at K = 256 and 512 except 8PSK 4/5 and 16APSK 4/5
  at K = 256, by far in 8PSK 1/2 and 2/3 and 16APSK 2/3. The larger sizes
  without pilots (K = 576 to 768) fail about as often at the points of
  K = 512. Their UW frequency error is at the bound
  of a 64-symbol fit, and near threshold the decision-directed loop recovers
  little of it.

* ``sync_lowsnr`` and its seeds 2 to 5 (``make long``) fail on whole-turn
  slips: 7 of their 200 bursts slip with the resets, where the target allows
  none. Their main passes start at most 899 clocks after their detections,
  within the limit of Verification. Runs made by hand before the noise floor on the stimulus of seeds 1 to 6 (240 bursts) with
  the QPSK hold of 4 and the rounded loop slip in 6 bursts with SYNC_TIMING
  at ``0x120A``, four of them bursts of one block, and in 16 with
  ``0x0E08``. The pre-pass timing error reaches 0.31 sample (0.14 sample
  rms) against the test's 0.2 sample.
* The pilot fade test is a statistical decision on eight symbols. An unfaded
  pilot at -1 dB is taken as faded in about 9% of the blocks, against 3%
  without the noise floor, and then adds no term to the hold, or freezes the
  loop for 32 symbols and puts it back on the frequency of the last unfaded
  pilot. ``sync_lowsnr`` and its seeds 2 to 5 slip in 7 of their 200 bursts
  against 5 without the floor. Both added slips (seed 2 burst 17, a burst of
  one block, and seed 4 burst 27) follow unfaded blocks taken as faded, and
  the model of the same bursts without the floor does not slip. The
  bit-exact model study of 300 bursts slips 6 times with and without the
  floor. A pilot of noise alone inside a deep fade still passes in about
  0.9% of the blocks at 2.4 dB and 6% at -1 dB, and then anchors the phase
  on noise. With the floor doubled in a copy of the model (and the loop
  frozen up to the next good pilot) the same 300 bursts slipped 13 times.
* The target of 0.2% whole-turn slips at -1 dB is missed. With the longest
  hold the choice slips in 1.07% of QPSK 1/3 bursts of 1,024 bits in the
  study above, and no score over four blocks does better than 1.1%. A hold of six or seven
  blocks, which the 2,048-word buffer cannot take, or pilots at irregular
  spacing would be needed. A burst with one pilot block gains nothing from
  the hold, because the alias lines up with its only block.
* The study's slip figures in Low Es/N0 were taken with the timing held. With
  the timing loop at ``0x120A`` the bit-exact model slips in 2.3% of QPSK 1/3
  bursts with a hold of 4, so in the unit the timing loop adds to them.
* A faded first pilot with FREQ_PILOTS at 0 leaves the payload before it on
  the UW line and the loop on the UW frequency. In ``sync_fade_track`` the 16APSK 3/4 burst of K = 6,144 at 14 dB
  with its first pilot block 20 dB down reaches a phase error of 0.51 rad
  over 32 symbols of that payload, against the test's 0.5 rad, and an MER of
  11.6 dB against 12 dB. Every one of the test's 11,143 symbols equals the
  model.
* Each pilot residual is an 8-symbol estimate, about 0.08 rad rms at 10 dB
  and 0.28 rad at -1 dB, and the interpolation carries it into the
  neighbouring payload.
* At 20 dB the modulation error ratio is 19.4 to 20.1 dB.
* A fifth queued detection is only dropped and reported, and a fifth capture
  end inside the buffered span is lost. A burst whose capture end was lost
  waits for input beyond it.
* The zero padding of the interpolator window after a capture end is not
  reached by any unit test, because the stimulus has no sample-clock drift.
* The zero payload symbol before an early abort reaches the demapper and
  the LLR bank, which is freed by the abort that follows.
* The saturation of the pre-pass numerator engages when ``|num|`` exceeds
  about ``2^17 den / dn``, a few times ``den``, which happens only for a
  detection two or more samples off the UW. ``delta`` is then at its clamp
  already, so the saturation changes only which value a wider numerator
  would have wrapped to. ``sync_model_prepass_clamp`` reaches it at both
  signs.
