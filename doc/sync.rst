Synchronizer
============

``erh_sync`` turns the matched-filter samples of a detected burst into
phase-corrected symbols at one symbol per sample pair. Every sample is written
into a circular sample buffer. For each detection the unit asks for an LLR
bank, estimates the fractional timing from the buffered UW, and then runs the
main pass: an NCO removes the coarse frequency, a cubic Farrow interpolator
picks the symbol and midpoint instants, and a Gardner detector with a
proportional-integral loop tracks the timing. The UW gives the phase and a
fine frequency, and the first pilot block corrects that frequency before the
decision-directed phase loop is allowed to steer. The symbols are held until
the next pilot block has been measured and leave in the order of the symbol
stream with the phase interpolated between pilots.

The unit is split into these modules:

=========================== ==================================================
module                      content
=========================== ==================================================
``erh_sync``                sample buffer, descriptor queue, bank request,
                            descriptor store
``erh_sync_prepass``        UW segment energies and fractional timing
``erh_sync_timing``         fetch, NCO, window, Gardner detector and loop
``erh_sync_farrow``         cubic Farrow interpolator
``erh_sync_phase``          UW segments, phase loop, pilots, fade, release jobs
``erh_sync_phase_track``    tracking CORDICs, phase error, rotated symbols
``erh_sync_uwfreq``         UW phase, frequency and level from segment angles
``erh_sync_release``        symbol buffer, pilot registers, final rotation,
                            stream
``erh_sync_cordic``         pipelined CORDIC used in both modes
=========================== ==================================================

All arithmetic is in integers. ``>>`` is an arithmetic shift that rounds
toward minus infinity. Angles are fractions of a turn: 16 bits for a turn in
the CORDICs and 24 bits for a turn in the loop and release accumulators.
Times are sample times, compared on their 32-bit difference.

Ports
-----

=========================== ===== ==== =============================================
port                        width dir  use
=========================== ===== ==== =============================================
``clk``, ``rst_n``          1     in   clock and synchronized reset
``cfg_sync_timing``         16    in   timing loop gains, see Registers
``cfg_sync_phase``          16    in   phase loop gains, see Registers
``cfg_fade_level``          8     in   pilot fade threshold, U0.8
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
FADE_LEVEL register, which the SNR unit also reads.

The three detector statistics ``det_burst_stat_*`` are accepted and not used,
because the pre-pass measures the timing from the buffered UW itself.
``det_mf_last`` is also accepted and not used. It reaches the unit with the
filtered sample of the capture end, which depends on the 12 input samples
after it, so capture ends are taken from ``ing_last`` instead.

Registers
---------

Both loop registers hold two shifts. A gain of ``2^-s`` is applied as an
arithmetic shift by ``s``, so a larger value gives a slower loop. Bits 7:5 and
15:13 are reserved.

=============== ======= ========================================= ===========
register        bits    meaning                                   recommended
=============== ======= ========================================= ===========
SYNC_TIMING     4:0     proportional shift of the timing loop     8
SYNC_TIMING     12:8    integral shift of the timing loop         14
SYNC_PHASE      4:0     proportional shift of the phase loop      6
SYNC_PHASE      12:8    integral shift of the phase loop          12
FADE_LEVEL      7:0     pilot power threshold, U0.8 of UW power   64
=============== ======= ========================================= ===========

The recommended values (``0x0E08`` and ``0x0C06``) were chosen on the unit
test bursts at 10 dB and -1 dB. A faster timing loop adds jitter at -1 dB,
and a proportional shift of 3 or less makes it unstable.

Sample buffer and queue
-----------------------

The sample buffer is an ``erh_ram_1rw`` of 4,096 words of 24 bits (Q in the
upper half), addressed by the low 12 bits of ``det_mf_time``. Each input
sample is registered and written in the next clock. The write has the port
first, the pre-pass second and the main pass last, so with one write in four
clocks at least three clocks in four are left for reads. ``write_end`` is one
past the time of the last sample written. A read is issued only for a time
before ``write_end``.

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

Pre-pass
--------

The pre-pass reads the 130 samples from ``t0 - 1`` to ``t0 + 128``, where
``t0`` is ``det_burst_uw_time``, at up to one per clock. For each whole-sample
offset ``k`` from -1 to 2 it forms the 16 segment sums of four UW symbols and
their energy

.. code-block:: text

   Y_k[j] = sum over m = 0..3 of conj(u[4j + m]) x(t0 + k + 8j + 2m)     (15 bits)
   E_k    = sum over j = 0..15 of Re(Y_k[j])^2 + Im(Y_k[j])^2           (36 bits)

with ``u[n]`` the UW symbols ``+-1 +-j``. Each sample feeds the two offsets of
its parity, and one segment closes per sample, so a single squarer pair is
enough. The energies are non-coherent over segments and so tolerate a 3%
carrier offset.

The centre ``c`` is offset 0 when ``max(E_-1, E_0) >= max(E_1, E_2)`` and
offset 1 otherwise. The fractional part comes from a triangle fit through the
centre and its neighbours, because the data and noise floor under the peak
make a parabola fit biased by up to half a sample:

.. code-block:: text

   num   = E_(c+1) - E_(c-1)
   den   = E_c - min(E_(c-1), E_(c+1))
   delta = num / (2 den)   in 1/4096 sample, clamped to +-4096, 0 when den <= 0
   offset = 4096 c + delta

The division is a normalization of ``den`` to 16 bits with its leading one
at bit 15, a 32-entry reciprocal table indexed by bits 14:10 (entry ``i`` is
``round(2^31 / ((32 + i + 0.5) 2^10))``) and a product with the equally
shifted numerator, of which bits 34:20 are ``delta``. The position of the
leading one of ``E_c``, ``L``, is kept to normalize the Gardner detector.

The offset is the descriptor's timing field, at 4,096 per sample. The UW start
lies at ``UW_TIME + TIMING / 4096`` samples, where ``UW_TIME`` is
``det_burst_uw_time``, the detector's candidate and the earlier of the two
samples around the symbol instant.

Main pass
---------

The first symbol instant is ``t0 + offset / 4096``, split into a base sample
``m`` and a 20-bit fraction ``mu``. Samples are fetched from ``m - 1`` onward,
each derotated by the NCO and pushed into a 16-entry FIFO. The NCO step per
sample and its start are

.. code-block:: text

   step  = arg D x 2^9                 (24 bits, 2^-24 turn per sample)
   phase = step x (first fetch - t0)   (one of -2, -1, 0, 1 steps)

and the sample is turned by ``-phase[23:8]`` in a rotating CORDIC of 14
iterations, two per register stage, followed by the gain correction
``x 19898 >> 15`` (1 / 1.6468) and a clamp to 13 bits. Fetch to FIFO takes
11 clocks.

A four-sample window ``x(m-1) .. x(m+2)`` shifts one sample per clock from
the FIFO until it is aligned with ``m``. An interpolant is issued at most
every second clock, alternately a symbol instant and a midpoint. The cubic
Lagrange interpolator is evaluated in Farrow form with the coefficients
scaled by six, ``mu`` taken as 12 bits:

.. code-block:: text

   6 c1 = -2 x(m-1) - 3 x(m) + 6 x(m+1) - x(m+2)
   6 c2 =  3 x(m-1) - 6 x(m) + 3 x(m+1)
   6 c3 = -x(m-1) + 3 x(m) - 3 x(m+1) + x(m+2)
   a2   = (6 c3 mu >> 12) + 6 c2
   a1   = (a2 mu >> 12) + 6 c1
   y    = x(m) + (((a1 mu >> 8) x 10923) >> 20)    clamped to 14 bits

Each product is registered before its add, so the interpolator takes eight
clocks. After each interpolant the position moves by one sample plus the loop
correction ``w``:

.. code-block:: text

   mu' = mu + 2^20 + w,   m' = m + (mu' >> 20),   mu' = mu' mod 2^20

At each symbol instant after the first, the Gardner error and its
normalization by the UW energy are

.. code-block:: text

   e  = Re(mid) Re(prev - cur) + Im(mid) Im(prev - cur)          (30 bits)
   en = e x 2^(19 - L), clamped to 24 bits
   I' = I + ((en x 2^10) >> Ki)                                  (clamped to +-2^18)
   w  = ((en x 2^10) >> Kp) + I                                  (clamped to +-2^18)

where ``Kp`` and ``Ki`` are the SYNC_TIMING shifts. ``w`` and ``I`` are in
2^-20 sample.

The main pass issues ``B - 1`` interpolants for a burst of ``B`` samples,
which is ``B / 2`` symbols. It reads at up to three samples in four clocks
and consumes at most two, so it gains one sample of lag in every four clocks
until it is waiting on the input. The symbol after the UW and the symbol after
each pilot block are held until the phase stage has finished that block, so
that the loop state is updated before the next symbol reaches it. A hold
lasts about 25 clocks.

Phase
-----

The UW symbols are stored as they come and summed against the UW in eight
segments of eight symbols. Each segment sum ``S_j`` goes through a shared
vectoring CORDIC (18-bit inputs) as soon as it is complete, so the eight
angles ``a_j`` (16 bits per turn) and magnitudes are ready a few clocks after
the last UW symbol. Each angle is unwrapped against the previous one, and a
line is fitted through the unwrapped angles ``u_j``:

.. code-block:: text

   D    = (sum over j of (2j - 7) u_j) x 24966 >> 16     frequency step, 2^-24 turn per symbol
   mid  = (sum over j of u_j) x 2^5                      phase at the UW centre, 2^-24 turn
   M_uw = (sum over j of |S_j|) >> 3                     UW level times the CORDIC gain
   phi  = mid + 32.5 D                                   loop phase at payload symbol 0
   nu   = D                                              loop frequency
   ring = (M_uw >> 4) + (M_uw >> 7)                      16APSK ring threshold, about 0.8 of the
                                                         symbol amplitude times the CORDIC gain
   ref  = M_uw^2 x FADE_LEVEL                            fade reference

The constant 24966 is ``round(2^24 / 672)``, the least-squares slope for
segment centres eight symbols apart. The segment differences wrap only when
the frequency left by ``arg D`` exceeds a sixteenth of a turn per symbol,
where the two-half difference used before wrapped at a sixty-fourth. At -1 dB
``arg D`` leaves more than that in about 3% of bursts.

Payload and pilot symbols ``y`` enter two CORDICs at once. The vectoring one
gives ``|y|`` and ``angle(y)``, and the rotating one gives ``z = y e^(-j phi)``
with the gain removed and a clamp to 12 bits, which is written to the symbol
buffer. The error is taken on ``theta = angle(y) - phi[23:8]``:

============================ ===================================== ========
symbol                       error before scaling                  scale
============================ ===================================== ========
pilot ``n``                  ``theta - angle(p[n])``               1
QPSK, 16APSK inner ring      ``4 theta - 2^15``                    1/4
8PSK                         ``8 theta``                           1/8
16APSK outer ring            ``12 theta - 2^15``                   1/12
============================ ===================================== ========

The value before scaling wraps in 16 bits, which folds it onto the nearest
point, and the scale is a product with 16384, 8192 or 5461 followed by
``>> 16``. A 16APSK symbol is on the outer ring when ``|y| > ring``. Its inner
ring error is scaled by 1/32 instead of 1/4, because inner-ring angles are
about three times as noisy as outer ones. The loop then updates

.. code-block:: text

   phi' = phi + nu (at every tracked symbol) + ((e x 2^8) >> Kp)
   nu'  = nu + ((e x 2^8) >> Ki)

with the SYNC_PHASE shifts. The error reaches the loop 12 clocks after its
symbol, three symbols later at the catch-up rate.

In a burst with at least one pilot block (328 symbols or more) the errors are
discarded until the first pilot block has been processed, so the loop phase
follows the UW line exactly. At -1 dB the UW leaves about 1.6 rad of phase
uncertainty at the first pilot, and a loop that steers on its own decisions
over that distance slips a quarter turn in a fifth of the bursts. In a burst
without pilots the loop runs from payload symbol 0, and for its first 64
errors the proportional shift is two less, to pull in the error left by
extrapolating the UW phase.

Pilots
------

The eight rotated pilot symbols go into eight registers rather than the
symbol buffer, and their sum against the pilot sequence, ``Gp``, goes through
the shared CORDIC. Its angle is the residual ``r`` of the loop at that pilot,
which lies within half a turn of the loop phase by construction. The phase of
each held payload symbol is interpolated between the previous anchor and the
pilot centre with a constant reciprocal. The previous anchor is the UW centre
(292 symbols before the first pilot centre) or the previous pilot centre (264
symbols):

.. code-block:: text

   s     = (r x 57456) >> 24        first pilot, 2^-24 turn per symbol
   s     = (r x 63550) >> 24        every later pilot
   start = 32.5 s                   first pilot, first payload symbol after the UW
   start = 4.5 s                    later pilots, first payload symbol after the previous pilot

When the pilot has been measured the loop is corrected before the next symbol
reaches it:

.. code-block:: text

   nu'  = nu + s
   phi' = phi + r + 4.5 s

so the loop starts every pilot period centred on the pilot at the frequency
the pilots measured, and the residual of the previous pilot is zero in the
frame of the next one. A pilot whose power is below the fade threshold,

.. code-block:: text

   2^8 Mp^2 < M_uw^2 x FADE_LEVEL

is not used: its residual and slope are taken as zero, which carries the
previous ones across, and the descriptor's fade bit is set. The UW also counts
as a residual of zero. Symbols after the last pilot are released with no
further correction.

Symbol buffer and release
-------------------------

The symbol buffer is an ``erh_ram_1rw`` of 264 words of 24 bits. It holds
the UW and the payload of one pilot period, which is the most held at once,
plus room for the symbols that arrive while a pilot is being measured. The
main pass counts the entries in use, including symbols still in its
pipeline, and stops issuing symbol instants at 264, so the buffer never
overflows. The phase stage writes with priority, and the release engine reads
in the clocks between.

Each finished part of a burst is queued as a job of 72 bits (kind, address,
count, start phase, slope, first, last, burst tag) in an ``erh_fifo`` of
eight. The jobs of a burst are:

#. the UW, 64 symbols, phase ``mid - 31.5 D + n D``, after the UW estimates;
#. for each pilot block, its eight pilots at phase ``r`` and then the 256
   held payload symbols with the interpolated phase, once the pilot is
   measured;
#. at the end, the payload after the last pilot at phase zero, with the last
   flag.

When the last symbol of the burst is a pilot, that block's two jobs wait for
the end of the burst and the payload job carries the last flag. The release
engine reads one symbol at most every four clocks, turns it by minus its phase
in a third CORDIC, removes the gain and clamps it to 12 bits. ``sync_desc`` is
loaded from the descriptor store with the first symbol of a burst, and its
fade bit is refreshed with every symbol. From the read to ``sync_sym_valid``
takes 11 clocks.

Descriptor
----------

The descriptor store holds four entries, indexed by a burst tag that counts
started bursts. The entry is written when the pre-pass ends and updated when
the UW estimates and each pilot are done.

=============== ====================================================================
field           value
=============== ====================================================================
slot, MODCOD,   from the detection
size
bank            ``llr_bank_id`` of the grant
frequency       ``4 arg D + (D >> 8)``, cycles per symbol times 2^16
timing          pre-pass offset, 4,096 per sample, relative to ``det_burst_uw_time``
Es/N0           zero, filled in by the SNR unit
fade            set by the first pilot below the fade threshold
=============== ====================================================================

Truncation
----------

The truncation rule counts from the UW start rounded to the nearest sample,
``s = t0 + round(offset / 4096)``, with halves rounded up. A burst of ``B``
samples is complete when its capture end ``T`` satisfies ``T >= s + B + 15``
and truncated otherwise. A capture end on sample ``s + B + 14`` therefore
truncates the burst, and one on ``s + B + 15`` completes it. Every decision is
taken from input times, so it never waits for filtered samples that depend on
the next capture.

A burst is decided as follows:

#. When the head of the capture-end queue satisfies ``T - t0 < B + 14`` during
   the pre-pass, the burst is truncated whatever the pre-pass would find. The
   pre-pass is abandoned, the descriptor is written with a timing of zero and
   the main pass starts and ends at once.
#. During the main pass the burst is truncated as soon as a capture end with
   ``T < s + B + 15`` is at the head. The main pass stops issuing
   interpolants, drains its pipelines and ends with an abort, even when
   samples before ``T`` are still unprocessed.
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

On a truncated end the phase stage queues an abort job in place of the
remaining jobs, which frees the held symbols and makes the release engine
pulse ``sync_sym_abort`` with the burst's descriptor once every earlier symbol
has left. Symbols released before the abort stay part of the stream. The units
downstream take the descriptor from the first symbol of a burst, so a burst
aborted before any of its symbols was released is sent as one UW symbol of
value zero with ``sync_sym_first`` set, followed four clocks later by the
abort.

Timing and rates
----------------

Every multiplier result is registered before it is added, and a CORDIC stage
is two add-subtract steps of 16 to 20 bits. The main pass gains one sample of
lag every four clocks while it catches up, the pre-pass takes about 190 clocks
with one write in four, and each burst start adds four clocks for the bank.
In the unit test every main pass started at most 194 clocks after its
detection, so the lag of a back-to-back stream with 8-symbol guards does not
carry from one burst to the next. A burst shorter than the detection latency
(about 300 samples) cannot catch up within itself and ends up to 175 samples
behind the input, which the next detection then absorbs.

Verification
------------

The unit testbench ``tb_sync`` drives bursts from the model transmitter,
filtered by the quantized matched filter, into the unit with descriptors at
the true UW time and the ``arg D`` that the detector would report, about 300
samples after each UW start. Each filtered sample is driven after the input
sample 12 later, as the detector delivers it. The testbench models the LLR
bank answers and checks every symbol's kind and flags, the descriptor fields,
the frequency (within 131, that is 0.002 cycles per symbol) and timing (within
819, 0.2 sample) against the transmitted truth, the fade flag, the modulation
error ratio, the payload symbol errors and the phase error over every 32
symbols. An aborted burst must have had a first symbol, and a zero payload
symbol is accepted only directly before the abort.

When a capture end is followed by silence, the testbench stops both the input
and the filtered samples for that many clocks and requires every burst with a
UW time before the capture end to have ended (last symbol or abort) within
4,000 clocks.

The bound checker ``erh_sync_checker`` checks the symbol spacing, the bank
answer, the abort, the burst framing, the sample-buffer lag and the job queue.
It also checks that the main pass of a complete burst never fetches a sample
later than ``T - 12`` once the capture has ended, that a truncated main pass
ends within 64 clocks, and that every abort follows a first symbol of its
burst.

The plusargs ``+sync_timing=`` and ``+sync_phase=`` override the loop
registers, and ``+survey`` reports every failed check instead of stopping at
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
0       1        10      9.70     0 of 262     25               300
1       6        10      9.70     24 of 260    -25              113
2       10       10      9.68     92 of 345    -22              75
4       0        10      9.34     4 of 390     3                -161
5       8        20      19.86    0 of 218     -11              96
6       11       20      19.71    0 of 323     -7               -16
8       3        10      9.90     0 of 689     21               166
9       1        10      9.46     5 of 1030    4                70
======= ======== ======= ======== ============ ================ ==============

Burst 3 was dropped as planned. The capture end of burst 7 is known from the
input before its main pass starts, so it was aborted with the zero payload
symbol alone. Burst 9 carried the fade flag. Every main pass started at most
193 clocks after its detection, and the worst phase error over 32 symbols was
0.19 rad (0.23 rad with seed 2). The two target bursts of ``sync_long``
reached 9.28 and 10.16 dB with 26% and 24% symbol errors, against 23% for an
ideal receiver. Its 332-symbol 8PSK burst had 12% symbol errors (limit 15%)
and its 153-symbol 16APSK burst 24% (limit 35%).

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

Known limitations
-----------------

The figures below were measured with the unit testbench.

* ``sync_lowsnr`` fails. Six of its 40 bursts have a phase error above 1.1 rad
  over 32 symbols (three of them are whole-turn slips at a pilot), four have
  a modulation error ratio below -3 dB, and the mean is -1.5 dB. Six bursts
  carry a fade flag, because an 8-symbol pilot at -1 dB falls below a
  FADE_LEVEL of 64 in about 4% of pilots. The pre-pass timing error reaches
  0.31 sample (0.14 sample rms) against the test's 0.2 sample.
* The target of 0.2% whole-turn slips at -1 dB cannot be met with a
  one-pilot-period symbol buffer. The UW predicts the first pilot's phase to
  about 1.6 rad, and even the exact likelihood over the held payload leaves
  6% wrong turns in the float study. A hand estimate from the same
  statistics, not simulated, puts 0.2% within reach when the turn is chosen
  from the UW, three pilots and their payload, which needs a symbol buffer of
  three pilot periods (792 symbols). By that estimate a burst with fewer than
  three pilots cannot reach 0.2% with any buffer.
* A faded first pilot leaves the loop on the UW frequency.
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
