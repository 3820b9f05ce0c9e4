Detector
========

``erh_detect`` takes the conditioned samples from ``erh_ingest``, runs them
through the matched filter and a segmented differential UW correlator, and
looks for a UW start in the aperture of the plan entry that is armed. It keeps
the noise floor that sets its threshold, tells the AGC when it may step, and
holds the lower bound on the next UW start. Every input sample is handled in
four clocks, and the multipliers are shared over those clocks.

The unit is split into ``erh_detect_mf`` (matched filter),
``erh_detect_corr`` (correlator, statistic and sample powers),
``erh_detect_floor`` (noise floor and threshold), ``erh_detect_search``
(aperture, running maximum, lower bound) and ``erh_detect_cordic`` (phase of
the correlation at the peak).

All arithmetic below is in integers. ``>>`` is an arithmetic shift that
rounds toward minus infinity, and ``clamp(x, a, b)`` limits ``x`` to the range
from ``a`` to ``b``. A time is a sample time as carried on ``ing_time``, and
time comparisons are made on the 32-bit difference taken as a signed number.

Matched filter
--------------

The filter uses the 25 taps ``c[n]`` of ``ERH_RRC_COEFF``. Because the taps
are symmetric, the two samples that share a tap are added first, so 13
products are formed for each rail. The output for the sample at time ``t``
is

.. code-block:: text

   A(t)  = sum over n = 0..24 of c[n] x(t + 12 - n)        (26 bits)
   y(t)  = clamp((A(t) + 256) >> 9, -2047, 2047)            (12 bits)

for I and Q alike. With the taps scaled to a centre of 511 the noise power
gain of the filter is ``sum c[n]^2 / 2^18 = 1.79``. The output is symmetric,
so ``-2048`` never occurs. ``det_mf_time`` is the time of the centre sample
``t``, and ``det_mf_last`` repeats the ``ing_last`` flag of that sample. The
output for ``t`` leaves seven clocks after sample ``t + 12`` has been taken,
so the last 12 outputs of a capture leave only once the next capture begins.
The first 12 samples after reset produce no output, and the filter history
starts from zero.

Correlator
----------

The UW symbol ``n`` is ``u[n] = (1 - 2 b[2n]) + j (1 - 2 b[2n+1])`` with
``b`` the bits of ``ERH_UW_BITS``, so ``u[n]`` is one of ``+-1 +-j`` and
products with ``conj(u[n])`` are adds. For a candidate UW start ``t`` the
coherent segments, the differential correlation and its scaled form are

.. code-block:: text

   Y_j(t) = sum over m = 0..3 of conj(u[4j + m]) y(t + 8j + 2m)     j = 0..15   (16 bits)
   D(t)   = sum over j = 1..15 of Y_j(t) conj(Y_{j-1}(t))                       (34 bits)
   Dq(t)  = clamp((D(t) + 2^15) >> 16, -32767, 32767)   per rail                (16 bits)
   M(t)   = Re(Dq)^2 + Im(Dq)^2                                                 (31 bits)
   S(t)   = M(t) + M(t + 1)                                                     (32 bits)

``S(t)`` is the statistic of candidate ``t``. It adds the two samples around
the symbol instant, so a UW whose true start lies in ``[t, t + 1)`` peaks at
``t``. A start that falls exactly on a sample gives two nearly equal values,
and either neighbour may win.

The scale of ``Dq`` is chosen so that ``Dq`` never saturates. With every
filter output limited to 2,047 per rail, ``|Y_j|`` is at most 16,376 and
``|D|`` at most ``15 x 16376^2``, which is ``30,690 x 2^16``.

The energy of the correlator window and its scaled form are

.. code-block:: text

   p(t)   = y_i(t)^2 + y_q(t)^2                                   (23 bits)
   E(t)   = sum over m = 0..63 of p(t + 2m)                       (30 bits)
   Eq(t)  = min(65535, (E(t) + 4096) >> 13)                       (16 bits)

A clean UW gives ``|Dq| = 0.94 Eq``. The energy test of candidate ``t`` is
``256 M(t) >= DET_ENERGY x Eq(t)^2``, which a strong stretch of random data
or noise rarely passes while a UW at -1 dB does.

The signal test below also needs the energy of the later half of the window:

.. code-block:: text

   H(t)   = sum over m = 32..63 of p(t + 2m)                      (29 bits)

Threshold
---------

The threshold of candidate ``t`` is built from ``F``, the integer part of the
noise floor after the floor step of sample ``t - 2``:

.. code-block:: text

   q      = F >> 6                                               (18 bits)
   T(t)   = (DET_K x q^2) >> 18                                  (35 bits)

Candidate ``t`` crosses the threshold when ``S(t) > T(t)`` and its energy
test holds. A crossing loads the floor freeze below. The candidate passes when
it crosses and its signal test holds, and only passes take part in the
aperture search. For noise alone the mean of ``S`` is about
``1.87 F^2 / 2^22``, so ``DET_K / 256`` is about 1.87 times the threshold in
units of that mean.

Signal test
-----------

The energy test is set for a UW at -1 dB, so strong random data passes it now
and then. That data is the payload of a burst whose UW was lost or whose entry
was rejected, and it can lie in the aperture of the next entry. A candidate
whose window is strong must therefore also look like a UW. Its statistic must
be close to the square of the signal energy in the window, and that energy
must be spread over the whole window. With ``F`` the same floor as for the
threshold of candidate ``t``:

.. code-block:: text

   Es(t)  = min(65535, max(0, E(t) - 64 F) >> 13)                (16 bits)

The window of ``t`` is strong when ``E(t) >= 112 F``, which is 1.75 times the
noise energy that the floor predicts for 64 filter outputs. A window that is
not strong always passes the signal test. A strong window passes when all three
of these hold:

.. code-block:: text

   4 S(t)         >= Es(t)^2
   8 H(t) - E(t)  >= 192 F
   7 E(t) - 8 H(t) >= 192 F

The last two hold when each half of the window carries at least one eighth of
the signal energy ``E(t) - 64 F``. The comparisons are exact integer
comparisons.

A UW gives ``256 S / Es^2`` between about 250 and 330 at 10 dB and above. At
-1 dB the lowest value over 1,986 detected UWs of the model was 65.5, so the
margin there is thin. Random data that fills the window
gives a median of about 16 and stays below 50, so the factor of 64 separates
the two at every level where the window is strong. A window that holds only
the first or last few symbols of a strong burst concentrates its signal in one
half and fails the spread conditions. The floor freeze is loaded by every
crossing, whether or not it passes.

The strong level is set below twice the noise energy because a window that
holds only a few symbols of a strong burst can reach 1.86 to 1.99 times the
noise energy. At ``128 F`` such a window skipped the test and passed on the
energy test alone, which gave about 1 % false declarations at 10 dB in the
aperture of a burst whose UW was lost. At ``112 F`` the model declared none of
600 apertures of bursts with a blanked UW and none of 300 apertures over 10 dB
payload. Over eight streams of 2,000 UWs at -1 dB the model missed 130 UWs at
``112 F`` against 119 at ``128 F``, 0.07 % of UWs more, and its worst stream
missed 20. Nine of the eleven UWs lost by the change fail a spread condition,
because near ``112 F`` the signal energy is only about ``48 F`` and the noise in
the later half decides. A level of ``96 F`` missed 18 of 2,000 on the stream
where ``112 F`` and ``128 F`` missed 14.

The lower level puts most weak UWs through the test. On the ``detect_target``
stimulus (2,000 UWs at -1 dB and 5,000 noise-only apertures) the model makes
1,994 declarations, and 1,209 of their windows are strong (328 at ``128 F``).
Those pass on the ratio above, the lowest at 65.2.

Noise floor
-----------

The floor is held as a 24-bit integer with 16 fraction bits, ``Facc``, and
``det_floor`` is its integer part ``F``. Until the first floor step after
reset ``Facc`` follows ``FLOOR_INIT``. A floor step is made for every
candidate ``t`` at the sample ``tau = t``, so a crossing at ``t`` is known
before sample ``t`` is judged. The short-window power is

.. code-block:: text

   W(tau) = sum over i = -8..7 of p(tau + i)                      (28 bits)

and the step for ``tau`` applies these rules in order:

#. If candidate ``tau`` crossed, the freeze count is loaded with the longest
   burst in the burst-length table (19,148 samples), otherwise a nonzero
   count is decremented.
#. The gate holds when ``W(tau) < FLOOR_GATE x F``, with ``F`` the floor
   after step ``tau - 1``. ``W`` is a sum of 16 powers and the gate has four
   fraction bits, so the comparison is exact.
#. If a reload is pending (see the floor escape), ``Facc`` takes the reload
   value, the freeze count is cleared, the reload is no longer pending and
   the step ends.
#. Otherwise, if ``tau`` is outside the planned occupancy, the gate holds and
   the freeze count is zero, then
   ``Facc = Facc + ((p(tau) x 2^16 - Facc) >> FLOOR_CTRL.SHIFT)``, and
   ``det_agc_step`` is pulsed unless ``plan_agc_hold`` is set for ``tau``.

The occupancy question is asked with ``det_floor_time = tau`` and a pulse on
``det_floor_time_valid``. The plan answers with ``plan_occupied`` and
``plan_agc_hold``, which are both sampled two clocks after the pulse.
``det_agc_step`` follows the query by five clocks.

``plan_agc_hold`` is the AGC hold of ``tau`` as the interface specification
defines it (section Front-end conditioning). It is set when the plan entry
reached by the occupancy scan has its START from ``tau + 1`` to ``tau + 192``,
whether or not that entry is armed, and while the scan reads the next entry.
The floor update itself is made as usual. The hold is needed because the
statistic of candidate ``tau`` waits for the filter outputs up to ``tau + 128``,
so the step reaches the gain while the samples about 140 after ``tau`` are
conditioned, and its level ``m`` is taken from one of them. Without the hold
the updates just ahead of START would step the gain on the first samples of
the burst, with levels taken from the burst itself. At AGC_CTRL.SHIFT 6 a
single clipped sample can move the gain by more than 30. A crossing keeps
the floor frozen ahead of a burst that follows another closely, so the
updates that the hold removes mostly lie ahead of the first burst after a
reset or a quiet gap.

Floor escape
^^^^^^^^^^^^

The gated average cannot climb to a noise level far above ``F``. Every
window then fails the gate, and the statistic, which grows with the square
of the noise, crosses often enough to keep the freeze loaded. The AGC steps
only with the floor, so it cannot help either. A stream of detected bursts
closer than the freeze length also stops the average, in either direction.
The escape therefore keeps a second estimate of the noise from block means
of ``p`` that ignore the gate and the freeze, and reloads ``F`` from it when
every block of a window lies on the same side of ``F``.

The powers of unoccupied steps are collected in segments of 32 consecutive
steps. A segment is begun by the first unoccupied step after reset, after an
occupied step or after the previous segment closed. An occupied step
discards the segment being formed and the held segment. When a segment
closes with its 32nd power, the held segment, if there is one, is added to
the block sum, and the closed segment becomes the held segment. A power thus
reaches a block only after 32 further unoccupied steps. This keeps the
filter response ahead of a planned burst out of the block means, because it
begins up to 24 samples before the UW start, which may be the aperture
start.

A block is 32 added segments, which is 1,024 powers, and the window is 64
blocks. Blocks and windows are counted from reset. Occupied steps do not
advance either count, and the block sum is kept across them. At the step
``tau`` that adds the last segment of a block

.. code-block:: text

   B      = (block sum) >> 10                                      (23 bits)
   Bmin   = B for the first block of a window, else min(Bmin, B)   (23 bits)
   Bmax   = B for the first block of a window, else max(Bmax, B)   (23 bits)

and the block sum restarts from zero. When the block is the 64th of its
window, the window restarts, and a reload is made pending if
``Bmin > F`` or ``Bmax < F``, with ``F`` the floor after step ``tau``. The
reload value is ``Facc = Bmin x 71 x 2^10``, which is ``F = Bmin x 71 / 64``
for either direction. The reload is made by rule 3 at the next floor step,
whatever the occupancy, the gate and the freeze of that step.

The factor 71/64 (1.109) removes the bias of the minimum. Adjacent filter
outputs are correlated, so a block mean of noise power behaves like the mean
of about 540 independent powers and has a standard deviation of 0.043 of the
mean power. The smallest of 64 such means is on average 0.902 of the mean
power, with 1% and 99% points at 0.857 and 0.936. A reload therefore lands
between 0.95 and 1.04 of the noise power. The gated average settles near
0.97 of the noise power, where the chance that all 64 blocks lie above it is
below ``10^-6`` per window, so the escape stays idle while the floor is
right. It fires once the floor is about 0.5 dB or more from the noise.

Recovery from a change of the noise takes at most two windows (131,072
block powers) after the change, because the window that holds the change
also holds blocks from before it, which keep ``Bmin`` below or ``Bmax`` above
the old floor. Using the minimum for a raise and the maximum for a fall
means that bursts in the blocks can only hold back a fall, never cause one.

A burst outside the planned occupancy (unplanned, or from a rejected entry)
raises only the blocks it overlaps, and the window minimum passes over them.
The window spans 65,536 powers, about 3.4 of the longest bursts, so such
bursts must cover every block of a window to cause a raise. A reload that is
too high is undone by the gated average, or by the escape in the first
window whose blocks all lie below it. Note that the escape stays idle while the planned occupancy leaves no
gap of 64 steps, because no segment can be added.

Noise reference
^^^^^^^^^^^^^^^

The block means ``B`` of the escape also feed a noise reference for the SNR
estimator. It ignores the floor's sample gate and freeze, so it carries
neither the gate's bias nor the error of a reload. At every step that
completes a block that the block gate below takes::

   Racc = 8 B                          first taken block after reset
   Racc = Racc - (Racc >> 3) + B       every later taken block    (26 bits)

so ``Racc / 8`` is an average of the block means with a weight of 1/8 for the
newest one. ``det_ref_ready`` is asserted from the eighth taken block after
reset on. A block mean of noise has a relative standard deviation of 0.043, and the
reference 0.011.

A block is taken only when its mean is at most 1.25 times the reference,
``8 B <= Racc + (Racc >> 2)``, or, while the reference is not ready, at most
1.25 times the floor, ``8 B <= 10 F``. A burst outside the planned occupancy
(unplanned, missed or from a rejected entry) would otherwise raise the
reference by a large factor for many blocks, and every Es/N0 estimate after
it would read far too low. A noise block passes the gate with a margin of
about five standard deviations, so the gate adds no measurable bias. A
refused block changes neither ``Racc`` nor the count of blocks. The longest
burst (19,148 samples) and its filter response touch at most 20 blocks, so a
longer run of refused blocks means that the noise itself has risen, or that
the floor is far from the noise after reset. The run of refused blocks ends
only at a taken block whose mean is at most the reference itself
(``8 B <= Racc``, or ``8 B <= 8 F`` while the reference is not ready),
because after a rise a block can still pass the gate by chance. After 20
refused blocks in a run the next block is taken whatever its mean and
restarts the average as ``Racc = 8 B``, as the first taken block after reset
does. A rise of the noise by more than the gate's factor is thus followed 21
blocks after it, and a smaller rise is followed by the blocks that pass the
gate. Two unplanned bursts close together can also make a run of 20, and the
restart then takes a block of burst power, which later noise blocks pull
down by 1/8 of the difference each. The gate and the end of the run take
``F`` as it was before the floor step that completes the block, and
``Racc`` as the previous block left it.

The reference must be in the scale of the AGC gain that the burst sees. The
gain ``G0`` in force when the average last restarted is kept, and a clock
after the gain differs from it by more than ``G0 >> 5`` (about 3 %), the
gain has moved. Reset sets ``G0`` to 256, the reset value of the AGC gain,
so a move is judged from the first clock after reset, also before the first
block is taken. A move clears the count of taken blocks and the run of refused
blocks, sets ``G0`` to the gain in force, and sets a skip count of two.
The next move is judged against that gain from the clock after the move.
``det_ref_ready`` then falls. A block completed while the skip count is
nonzero only decrements it, and is neither taken nor refused. After that,
the next taken block restarts the average at the new gain and sets ``G0``
again. A move is also judged while the skip count is nonzero, and it sets
the count to two again. A completed block reaches the reference in the clock
after ``det_floor_pass_valid`` of the step that completes it. A move in an
earlier clock, which includes a gain change at that step, makes the block
the first one skipped. A move in that clock wins over the block, which then
neither counts against the skip nor is taken. A steady AGC, or a disabled one, never
restarts it.

Two blocks are skipped because a power reaches a block long after its
samples were conditioned. The floor step of ``tau`` is made about 140
samples after ``tau`` entered the detector, a power waits for one more
segment before it is added, and the block being collected at the move
already holds earlier powers. The first block completed after the move can
therefore hold powers at the old gain, and so can the second when the first
completes soon after the move. The third holds only powers of samples
conditioned after it.

The age ``det_ref_age`` counts floor steps since the last completed block in
units of 1,024. Every floor step that completes a block clears it and its
10-bit prescaler. Every other floor step adds one to the prescaler, and the
carry adds one to the age, which stops at 4,095. Occupied steps count, so the
age grows while back-to-back bursts leave no gap for a block.

Aperture search
---------------

One plan entry is taken at a time. ``det_arm_ready`` is high while no entry
is held, and it is low in reset and in the first clock after it. An entry
covers the candidates ``t`` with ``0 <= t - start < length`` and, while the
bound is valid, ``t >= det_bound``. For each of them:

#. If ``t`` passes and no maximum is held, or ``S(t)`` is greater than the
   held maximum, ``t`` becomes the peak. The early statistic is ``S(t - 1)``.
#. Otherwise, once a peak is held, the candidate counts toward the quiet run.
   The candidate after the peak gives the late statistic ``S(t + 1)``.
#. The detection is declared when the quiet run reaches 128 candidates or
   when the aperture's last candidate has been evaluated with a peak held.
#. A peak on the last candidate ``e - 1``, with ``e = start + length``,
   waits for candidate ``e``, which lies outside the aperture. ``S(e)`` is
   its late statistic. If ``e`` passes, ``S(e)`` is greater than the peak,
   and the plan offers an entry whose aperture covers ``e``, the peak is
   left to that entry. Such an entry starts at ``e``, because the plan
   holds back an entry that starts before the search time as late. The
   held entry is then not detected and is resolved in the clock of
   candidate ``e``, and candidate ``e`` is kept for the offered entry.
   Otherwise the detection is declared with that late statistic.
#. An aperture whose last candidate is evaluated without a peak is not
   detected.

A declared detection is resolved once the phase of ``Dq`` at the peak is
known, 17 clocks later. Every entry is resolved exactly once, in the
order taken, with one pulse on ``det_res_valid``. A detection also sends the
burst descriptor to ``erh_sync`` in the same clock.

The offer is judged on ``plan_arm_valid``, ``plan_arm_start`` and
``plan_arm_length`` as registered in the clock before candidate ``e``
arrives. A kept candidate is evaluated for the offered entry as if it
arrived in the clock after that entry is taken, with ``S(e - 1)`` as its
early statistic. The entry is taken in the clock after the resolution,
because it is already offered and ``det_arm_ready`` rises then, and
candidates arrive at least four clocks apart. A kept candidate that no entry has
taken when candidate ``e + 1`` arrives is dropped. While the candidate is kept,
``det_search_time`` stays at ``e``. A capture end that arrives while the
candidate is kept is handled first, so an offered entry with
``start <= T`` is resolved as not detected by the capture-end rule below.

Without an offered entry the peak at ``e - 1`` is declared whatever
``S(e)`` is, so a UW centred just before ``e`` is never lost to an entry that
does not exist. The plan offers the next entry from the clock after the
held one is taken and resolves entries nested inside the held aperture
without arming them (interface specification, section Late entries), so an
entry that starts at ``e``, with no entry between the two covering ``e``, is
offered before candidate ``e`` arrives, however short the held aperture is,
within the limit given there. Because
``S(e - 1)`` and ``S(e)`` straddle ``e`` evenly, a UW centred within a small fraction of a sample of ``e`` can
go to either entry.

The rule is not mirrored at the start of an aperture. A UW whose true start
lies in ``[start - 1, start)`` peaks at ``start - 1``, which the entry does
not cover, and its first candidate ``start`` then often holds the largest
statistic in the aperture. Such a UW is taken with the peak at ``start``,
and the synchronizer's timing estimate places it before that sample. The
closer the UW lies to ``start - 1``, the more often candidate ``start``
fails the energy test and the UW is not detected. An entry whose aperture
ends at ``start`` takes the UW first by rule 4.

============================ ============================================================
output                       value
============================ ============================================================
``det_res_uw_time``          peak ``t``, or zero when not detected
``det_res_metric``           ``S`` at the peak, or zero when not detected
``det_burst_uw_time``        peak ``t``
``det_burst_stat_early``     ``S(t - 1)``
``det_burst_stat_peak``      ``S(t)``
``det_burst_stat_late``      ``S(t + 1)``
``det_burst_phase``          ``arg Dq(t)``, 4,096 to a turn
``det_burst_modcod``         copied from the armed entry
``det_burst_size``           copied from the armed entry
``det_burst_len``            copied from the armed entry
============================ ============================================================

The phase comes from a vectoring CORDIC with one iteration per clock. Its
iteration count is held one-hot, so the shifts and the angle table are and-or
selects. The vector is folded into the right half plane first (``x < 0``
negates both components and starts the angle at 32,768). Then for
``i = 0..13`` with ``x`` and ``y`` 19 bits wide and the angle ``z`` 16 bits
wide modulo 65,536:

.. code-block:: text

   y >= 0:  x' = x + (y >> i),  y' = y - (x >> i),  z' = z + a[i]
   y < 0:   x' = x - (y >> i),  y' = y + (x >> i),  z' = z - a[i]
   a = 8192 4836 2555 1297 651 326 163 81 41 20 10 5 3 1
   det_burst_phase = (z >> 4) + bit 3 of z, modulo 4096

Because ``D`` compares segments four symbols apart, a carrier offset of
``f`` cycles per symbol gives ``det_burst_phase`` close to ``16384 f``.

Capture end and lower bound
---------------------------

A capture ends with the sample that carries ``ing_last``. When it arrives at
time ``T`` while an entry is held with ``start <= T``, and its detection has
not been declared or still waits for its late statistic, the entry is resolved at once as not detected, because the
candidates near ``T`` would need samples of the next capture. The time ``T``
is kept until ``det_search_time`` passes it, and an entry taken in that time
with ``start <= T`` is resolved as not detected in the clock after it is
taken. An entry whose last candidate has already been produced when it is
taken is resolved as not detected in the same way. A kept candidate counts
as not yet produced.

``det_search_time`` is one past the last candidate evaluated, which is the
earliest UW start whose statistic is not yet produced, or the kept
candidate. The bound follows
these rules:

============================================== ==========================================
event                                          bound
============================================== ==========================================
detection at ``t`` of a burst of length ``B``  ``t + B``
entry not detected                             ``start + length``
capture end at ``T`` while the last declared   ``T + 1``, the first sample of the next
burst is incomplete (``T < t + B + 15``), or   capture
while the bound lies beyond ``T``
============================================== ==========================================

The first two only move the bound later. The capture-end rule may move it
earlier, because neither a truncated burst nor an aperture cut by the capture
end holds the samples after it. While the capture end ``T`` is kept, a result
whose bound would lie beyond ``T`` sets it to ``T + 1`` instead.
The three possible results ``t + B``, ``start + length`` and ``T + 1`` are
held in registers, and every compare of the bound is made against all three at
once and then selected, so the rules take one compare in the clock of the
result.
``det_bound_valid`` and the stored capture end are cleared once
``det_search_time`` has passed the stored time, which keeps every comparison
within half the time range.

Timing
------

======================================== ===================================================
step                                     clocks
======================================== ===================================================
input sample to filter output            7 after sample ``t + 12``
filter output to statistic ``S(t)``      13 after filter output ``t + 127``
statistic to pass flag and floor step    1 and 2
declaration to ``det_res_valid``         17, or one more candidate when the late statistic
                                         is missing
======================================== ===================================================

Every multiplier result is registered before it is added. The filter uses
eight 13 by 10 multipliers, the correlator sixteen 16 by 16 multipliers for
``D`` (four segment pairs per clock), two 16 by 16 for ``M``, one 16 by 16 and
one 8 by 32 for the energy test, and four 12 by 12 for the sample powers. The
threshold squares the floor in two 18 by 9 parts a clock before it scales the
square by ``K`` in eight 4 by 18 parts, and the signal test squares ``Es`` in
two 16 by 8 parts. The threshold is then in place one clock before the
candidate that it is compared with.

The correlator is laid out alone and stands in the detector as a hard block,
so every input but the clock and the reset goes straight into a register
inside it and every output leaves a register. The filter output is written
into the sample line in the clock after it arrives, and the first step of the
correlation reads the new sample from the input register, which keeps the
steps above at the lengths given. ``cfg_det_energy`` is registered too, so a
DET_ENERGY write reaches the energy test one clock after it reaches the
correlator.

Widths
------

=================== ====== ==========================================================
value               bits   worst case
=================== ====== ==========================================================
filter sum ``A``    26     ``13 x 4096 x 512``, signed
``Y_j``             16     ``4 x 4094``, signed
segment product     30     ``16376^2``, signed
``D``               34     ``15 x 2 x 16376^2``, signed
``M``               31     ``2 x 32767^2``
``S``               32     ``4 x 32767^2``
``p``               23     ``2 x 2047^2``
``E``               30     ``64 x 2 x 2047^2``
``W``               28     ``16 x 2 x 2047^2``
``H``               29     ``32 x 2 x 2047^2``
``Es^2``            32     ``65535^2``
``7 E - 8 H``       34     ``7 x 64 x 2 x 2047^2``, signed
``e x Eq^2``        40     ``255 x 65535^2``
``DET_K x q^2``     52     ``65535 x (2^18 - 1)^2``, 35 bits after the shift
escape segment      28     ``32 x 2 x 2047^2``
escape block sum    33     ``1024 x 2 x 2047^2``
``B``, extremes     23     ``2 x 2047^2``
``Bmin x 71``       30     reload before the shift, 24 bits as ``F``
floor ``Facc``      40     24 integer and 16 fraction bits
reference ``Racc``  26     ``8 x 2 x 2047^2``, 3 fraction bits
=================== ====== ==========================================================

Registers
---------

=============== ======================= ========= ==========================================
register        signal                  format    use
=============== ======================= ========= ==========================================
``FLOOR_INIT``  ``cfg_floor_init``      24 bits   floor after reset, in filter output power
``DET_K``       ``cfg_det_k``           U8.8      threshold factor
``FLOOR_CTRL``  ``cfg_floor_shift``     4 bits    averaging shift of the floor
``FLOOR_GATE``  ``cfg_floor_gate``      U4.4      gate on the short-window power
``DET_ENERGY``  ``cfg_det_energy``      U0.8      energy test factor
=============== ======================= ========= ==========================================

The unit tests run with the noise at 128 LSB rms per component at the
detector input and these settings:

=============== ===================== ===========================================
register        value                 reason
=============== ===================== ===========================================
``FLOOR_INIT``  58,711                ``2 x 128^2 x 1.79``, the expected floor
``DET_K``       8,064 (31.5)          one false alarm in 4,000 apertures of 128 samples needs 7,873
``FLOOR_CTRL``  11                    average over 2,048 samples
``FLOOR_GATE``  32 (2.0)              passes about 99% of noise windows
``DET_ENERGY``  12 (0.047)            about 0.5% loss at -1 dB, worst timing
=============== ===================== ===========================================

Every candidate of an aperture can cross the threshold, so the false-alarm rate
per aperture grows about in proportion to the aperture length, and a host that
plans longer apertures needs a larger ``DET_K`` for the same rate. The model's
noise-only study (``make false-alarms``) gives the rate and the ``DET_K`` for a
chosen rate at any aperture length.

Verification
------------

``dv/unit/detect/tb_detect.sv`` plays a stream built by
``dv/unit/detect/make_stimulus.py`` from bursts of the reference transmitter,
acts as the plan (arming, occupancy) and checks every result against the
transmitted UW start. The same testbench runs in two more modes, chosen with a
plusarg. With ``+mode=model`` every result field, the floor and the noise
reference after every block are compared bit-exact with the model, and with ``+mode=noise`` the floor is compared with
the noise level once it has settled after a change of noise. The bench drives
``ing_gain`` from the stimulus, at unity unless a test moves it. A move is
applied two clocks after the floor query of its step and is placed clear of
any block completion, and with ``+mode=model`` ``det_ref_ready`` is also
compared at sampled queries.
In every mode the testbench answers ``plan_agc_hold`` for every entry it
commits, armed or not, and fails an AGC step for a sample whose hold it set.
``dv/checkers/erh_detect_checker.sv`` is bound to the unit and checks the
handshakes, the input spacing, the order of resolution and that no AGC step
follows a query whose hold was set. A second checker in the same file is bound
to ``erh_detect_search`` and checks the kept candidate: it is kept only from
the late wait with an entry offered, its entry is resolved as not detected in
its clock, ``det_search_time`` rests on it, and it is evaluated or dropped no
later than the next candidate.

============================ ============================================================================
test                         content
============================ ============================================================================
``detect_unit``              16APSK 3/4 bursts at 10 and 16 dB at every offset of a 128-sample aperture
                             (exact sample and phase), 32 noise-only apertures, 24 QPSK 1/3 bursts at
                             -1 dB with a 3% offset (one miss allowed), an unplanned 16 dB burst and a
                             missed planned burst with the floor held within 10%, and two capture ends
``detect_unit_jitter``       the same with another seed and uneven sample spacing
``detect_target``            2,000 QPSK 1/3 bursts at -1 dB, 3% offset, random timing (at most 20
                             missed), and 5,000 noise-only apertures of 128 samples (at most 5 false
                             alarms)
``detect_target_2048``       5,000 noise-only apertures of 2,048 samples (at most 5 false alarms),
                             16 to 64 samples apart, for entries of QPSK 1/3 K = 1,024 whose
                             occupancy holds the floor unchanged from the first aperture on
``detect_payload``           10 and 16 dB payload ahead of a UW and alone, bursts with a blanked UW,
                             against the transmitted truth (``detect_payload_long`` and
                             ``detect_payload_edge`` in the long tier)
``detect_model_*``           descriptors, floor and noise reference against the model, including the
                             payload scenario and the windows just below the strong level
                             (``detect_model_payload_edge``)
``detect_model_abut``        abutting apertures with the first UW symbol centred from 0.3 sample before
                             to 0.3 after the boundary at 2 to 16 dB, apertures of one candidate at the
                             boundary, and UWs just before the end of an aperture that no entry at the
                             boundary follows, against the model (and ``_seed2`` with uneven spacing)
``detect_abut``              the same against the truth: a UW centred 0.15 to 0.25 after the boundary
                             is reported by the later entry at the boundary, one centred 0.3 before it
                             by the earlier entry, and one centred 0.05 or 0.02 before the end of an
                             aperture with no entry at the boundary by that aperture's entry
``detect_model_gain_move``   eight gain steps in noise (down 6 dB, two moves within one skip, a change of
                             exactly a 32nd that is no move, a rise that the floor cannot follow, and a
                             move at the step that completes a block)
                             with the reference after every block and its ready flag against the model
``detect_model_gain_reset*`` gain changes ahead of the first block after reset: 6 dB down after 400 floor
                             steps, and in ``_up`` exactly a 32nd above the reset gain (no move), one
                             more (a move), a 32nd above the gain of the restart (no move) and 6 dB up,
                             with the reference after every block and its ready flag against the model
============================ ============================================================================

With ``DET_K`` at 8,064 and the signal test the target run gave 8 missed
bursts and 2 false alarms. The top-level tests ``top_payload_in_next_aperture``
place a 10 dB burst whose entry is rejected or whose UW is blanked before a
burst whose aperture opens 1,000 samples early, inside the first payload. The
first must not be detected and the second must be found at its UW.
