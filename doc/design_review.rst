Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown with a failing case.
The table gives the fix taken into the architecture and the test or run that
covers it today. Test names are those of ``dv/tests.list``. A finding whose
test is missing or failing says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 22 8 26 40

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 1
     - A strong burst in a short aperture: correlator sidelobes and random data
       cross the noise threshold before the UW, so taking the first peak
       starts several symbols early and the CRC fails.
     - critical
     - Running maximum over the candidates of the aperture, declared after one
       UW length without a new maximum or at the aperture's end. The sample
       buffer covers the added latency.
     - ``detect_unit``: 16APSK bursts at 10 and 16 dB at each of the 128
       offsets of a 128-sample aperture, every one detected at the true sample.
   * - 2
     - The noise floor learns from a missed, rejected or unplanned burst, rises
       well above N0 and detection collapses for the rest of the stream.
     - critical
     - The floor and the AGC update only outside the planned occupancy of every
       committed entry, skip samples above a multiple of the floor, and freeze
       for one maximum burst length after any crossing.
     - ``detect_unit``: an unplanned 16 dB burst and a planned burst whose
       aperture misses it leave the floor within 10 % and the following bursts
       detected. ``top_rejected_transmits``: a rejected entry whose burst is
       still sent at 10 dB and an unplanned 16 dB burst leave the floor within
       10 % and the following bursts decoded. The same test and
       ``top_payload_in_next_aperture`` check the Es/N0 of the following
       bursts, which depends on the noise reference of the SNR estimate and
       its block gate.
   * - 3
     - At -1 dB the UW frequency estimate leaves 1.6 rad of phase uncertainty at
       the first pilot, and unwrapping against it slips a whole turn in about
       5 % of QPSK bursts.
     - major
     - Pilots are unwrapped against the phase of a decision-directed loop that
       runs as symbols arrive, with a fourth-power check if slips stay above
       0.2 %.
     - The fourth-power check over one pilot period was not built, because
       the float study showed that no test within one pilot period reaches
       0.2 %. The frequency is now chosen over a hold of several pilot
       blocks, see finding 14, whose runs also count the slips of this case.
       The target is still missed and listed as a known issue.
   * - 4
     - An overlap rule at issue rejects back-to-back bursts whose apertures are
       wider than the guard, and after a rejected entry with an unlisted size
       it reads a table row that does not exist.
     - major
     - No overlap rule at issue. One register holds the earliest allowed UW
       start for the next entry, and zero or oversized aperture lengths are
       rejected.
     - ``top_back_to_back``, ``top_overlap``, ``top_bound_after_reject``,
       ``top_rejects``.
   * - 5
     - Hard decisions leave each window in reverse order, so a per-lane CRC fed
       as produced checks a permuted block, and the first half-iteration
       compares against the previous block.
     - major
     - Decisions are gathered per window and folded in ascending order. The
       first half-iteration reads zero a priori and skips the agreement check.
     - Zero a priori in half-iteration 0 and iteration counts equal to the
       model's: ``siso_*`` and the ``dec_*`` tests. The stopping rule is not
       built yet, so its part of the finding has no test.
   * - 6
     - A capture that ends on a burst's last sample never delivers the filter
       tail, the bank stays FILLING and every later report waits for the next
       capture.
     - major
     - A burst is truncated when ``tlast`` arrives before its stated 16-sample
       filter tail, and integrators extend captures by that tail.
     - ``top_tlast``: ``tlast`` one sample before, at and after the tail,
       cuts in mid-burst and inside an open aperture, with no further input.
       ``sync_tail`` checks the same boundary in the synchronizer, and
       ``top_bound_after_truncation`` the burst that follows in the next
       capture.
   * - 7
     - Samples from a clock-crossing FIFO arrive with jitter or in consecutive
       clocks, and a one-sample input register counts them as overruns.
     - major
     - An 8-entry input FIFO, overrun only when it is full, average rate at
       most one sample per four clocks.
     - ``top_spacing``: jittered and grouped samples with no loss, and
       sustained over-rate input that counts overruns without a hang.
   * - 8
     - UW and pilots alone cannot reach 0.5 dB standard deviation of Es/N0 at
       -2 dB, and the pilot self-fit adds bias.
     - major
     - Payload moments and decision-directed residual power are combined with
       the data-aided estimate, with the bias corrections stated.
     - ``snr_demap_sweep`` fails at -2 dB (0.63 dB for QPSK 1/3 at K = 1,024,
       0.70 dB for 16APSK 3/4 at K = 6,144) and meets the figure from 0 to
       16 dB. Listed as a known issue.
   * - 9
     - A threshold taken from a Gaussian tail gives about ten times the
       intended false alarms, and the 5,000-aperture test then fails often.
     - major
     - k is taken from the true tail of the statistic at one false alarm per
       4,000 apertures, the floor averages over at least 2,000 samples and the
       statistic sums the two samples around the symbol instant.
     - The detector model measured 1.74e-4 false alarms per aperture at the
       DET_K reset value over 1,200,000 apertures. ``detect_target``: 7 missed
       of 2,000 bursts at -1 dB and 2 false alarms in 5,000 noise-only
       apertures.
   * - 10
     - Six builds, 200 full-size bursts and the target runs need far more
       clocks than ten minutes allow.
     - major
     - Test tiers: short bursts per landing, targets on the smallest assembly
       that holds them, full-size runs in a longer tier, accuracy in the model.
     - The tiers of ``dv/tests.list`` (``unit``, ``top``, ``long``). CI run
       times are given in the README.
   * - 11
     - Twenty errors per point give about 0.12 dB of uncertainty on the
       difference of two independent curves.
     - minor
     - Fixed-point and floating-point decoders run in pairs on the same
       payloads and noise, with the crossing fitted over at least three points.
     - ``model/accuracy.py`` pairs the runs and fits the crossing. Only smoke
       runs of 20 to 40 bursts were made. The 2,000-burst run has not been
       made.
   * - 12
     - A reset during an output packet leaves the sink without ``tlast``.
     - minor
     - The host and the sink are reset together with ``rst_n``, as the
       interface specification states.
     - ``top_resets`` and ``top_reset_first_cycle``: resets in mid-burst,
       mid-decode, mid-packet and mid-access, then a write and a sample in the
       first clock after the reset ends.
   * - 13
     - The latency budget left out the drain of the last held payload segment.
     - minor
     - The budget now includes it, about 48 us against 60 us.
     - ``top_throughput`` (50 bursts of 16APSK 3/4 at K = 6,144, tier
       ``long``) and ``top_throughput_10`` report the worst last-symbol-to-last
       byte time, 16,449 clocks (45.7 us).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 22 30 44

   * - #
     - failing case
     - fix
     - test or run
   * - 1
     - After more than 2^31 samples between apertures the modulo-2^32 order
       check rejects a valid entry, and a stale lower bound refuses its burst.
     - The reference start and the lower bound stop counting once the search
       time is 2^30 samples past them.
     - ``top_long_gap`` checks the order rule at the ports, and
       ``plan_rules`` drives the search time directly to check the 2^30
       boundary, which a top-level simulation cannot reach.
   * - 2
     - A 10 dB noise rise, or a floor start 10 dB low, gates every sample out
       of the floor average and holds the freeze, so the floor and the AGC
       never recover.
     - A floor escape on 1,024-sample block means outside occupancy, reloading
       the floor from the window's smallest block after a window whose blocks
       all lie above the floor, or from the largest when all lie below.
     - ``detect_noise_init``, ``detect_noise_step``, ``detect_noise_fall``,
       ``detect_noise_small_rise``, ``detect_noise_deep_step`` against truth,
       and the ``detect_model_noise_*`` tests bit-exact against the model.
   * - 3
     - After a truncated burst the bound lies in the next capture, and after a
       rejected entry the bound can move backwards.
     - Rejected entries leave the bound unchanged, other entries only move it
       later, and a capture end moves it to the first sample of the next
       capture.
     - ``top_bound_after_reject``, ``top_bound_after_truncation`` and the
       aperture cut by ``tlast`` in ``top_tlast``.
   * - 4
     - Strong payload of a missed or rejected burst crosses the noise threshold
       in the next aperture and is declared as a burst.
     - The statistic must exceed a register fraction of the squared window
       energy, and a window with at least 1.75 times the predicted noise
       energy must also pass the signal test. Its statistic must reach a quarter of
       the squared signal energy, and each half of the window must carry an
       eighth of that energy. The quiet run, the declaration and the lower
       bound are unchanged, so the detection latency and the sample buffer
       of the synchronizer are not affected.
     - ``top_payload_in_next_aperture`` on five seeds passes. On the model,
       10 and 16 dB payload of three MODCODs in apertures opening 1,000 and
       2,000 candidates before a UW, or holding payload alone, gave no false
       declaration over 1,194 bursts, against 11 to 32 per 199 without the
       test. In the aperture of a burst whose UW was lost, 16 samples after
       the previous burst, 10 dB bursts gave 5 false declarations in 600 and
       16 dB bursts none, against 78 to 154 per 200 without the test. The two
       that were examined came from a window that holds the last few symbols
       of the previous burst and stayed below the first strong level of twice
       the noise energy. At 1.75 times, ``detect_payload_edge`` declares none
       of its 600 apertures. ``detect_target`` gave 8 missed bursts and 2
       false alarms against 7 and 2 before.
   * - 5
     - Overlapping apertures are rejected as late although their bursts can
       still be found.
     - An entry is late only when the later of its start and the lower bound
       has passed, and the next entry is validated in advance.
     - ``top_overlap``.
   * - 6
     - At -1 dB the decision-directed loop cannot carry phase to the first
       pilot, and a fourth-power test over 256 symbols cannot choose the turn.
     - The loop is held until the first pilot, the UW frequency is line-fitted
       over eight segments and every pilot corrects the loop frequency. A
       joint choice of frequency and turn over several pilots would need a
       three-period symbol buffer and is not built.
     - ``sync_lowsnr`` fails, as for finding 3.

Third review
------------

The third review read the changes to synchronization and SNR estimation with
the requirements and the plan. Its findings are numbered on from the first
review.

.. list-table::
   :header-rows: 1
   :widths: 4 22 8 26 40

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 14
     - QPSK 1/3 at -1 dB with four pilot blocks: the candidate one turn per
       pilot period away from the right frequency misses every pilot block
       by a few tenths of a radian, so the UW and the pilots alone choose it
       in about one burst in 40 however many blocks are held.
     - critical
     - The hold also sums the fourth powers of the held QPSK payload, which
       the alias turns about four times across each pilot period. The alias
       pair either side of the coarse winner is always scored, and the fine
       stage weighs the fourth-power sum taken along the candidate's own
       phase against the UW and pilot sum. The weight, the grid and the
       FREQ_PILOTS resets come from the fixed-point study described in the
       synchronizer specification (section Low Es/N0).
     - The study (``make sync-study SYNC_STUDY_ARGS=--choice``) gives
       32 whole-turn slips in 3,000 QPSK 1/3 bursts of 1,024 bits at -1 dB
       with a hold of four blocks and the timing held, against 190 without a
       hold and 76 with the pilots alone. Choosing between the two alias
       candidates by the exact likelihood of every held symbol (``--bound``)
       gives 33, so no score over four blocks comes near the target of under
       0.2 %, which is missed. The
       bit-exact model (``--model``) slips in 30 of 2,000 such bursts with
       the timing loop at 0x120A. The other eleven MODCODs at or below their
       FER 1e-2 points stay at 0 or 1 slip in 2,000 bursts with their resets,
       and the bit-exact model slips in none of 2,000 bursts each of QPSK 1/2
       at 1 dB, QPSK 2/3 at 3 dB and 8PSK 1/2 at 4.3 dB.
       In the unit, ``sync_lowsnr`` and ``sync_lowsnr_seed2`` to
       ``sync_lowsnr_seed5`` count 5 slips in 200 bursts of 256 to 1,024
       bits, 4 of them in bursts with one pilot block, and fail, also on main
       passes that start late behind the choice of the burst before. The
       ``sync_model_hold_*`` tests compare held bursts with the model bit for
       bit and pass, except ``sync_model_hold_qpsk12``, which stops on a late
       start.
   * - 15
     - FREQ_PILOTS at 8 with an 8-block burst: the hold needs 2,176 stored
       symbols, the 2,048-word symbol buffer fills first, the main pass
       stops, the last held block never arrives and the reports stop.
     - critical
     - The field acts as 4 above 4, and the hold also ends at the burst's end
       and when the buffer could not take another pilot period. The bound
       checker asserts the clamp.
     - ``top_hold_max`` writes 15 to every field, reads it back as written
       and decodes the longest QPSK 1/3 bursts back to back with 8PSK and
       16APSK ones, with no overrun and every report right; it passes.
       ``top_hold_events`` ends captures inside holds of one, two and four
       blocks, and drops a burst that follows a one-block burst 16 samples
       later while the other banks are held behind a stalled sink; it
       passes. In ``sync_hold_events`` such a drop leaves before the held
       symbols of the burst before it. ``sync_hold_max``, ``sync_hold_events``,
       ``sync_hold_short`` and ``sync_fade_hold`` release every symbol as the
       model does and pass. The buffer rule itself is reached only when the
       input outruns the release, and no test reaches it.
   * - 16
     - An Es/N0 that subtracts the detector's noise floor from the burst power
       needs that floor to about 3 %, which it does not give. At -2 dB the
       gated floor settles near 0.97 N0 (+0.33 dB), a reload after a floor
       escape lands anywhere from 0.95 to 1.04 N0 (+0.55 to -0.46 dB), a
       back-to-back stream leaves it without noise-only samples for a long
       time, and the cubic interpolator passes about 5 % less noise power at
       half-sample timing than at whole-sample timing.
     - major
     - The float study chose the floor-aided form over an iterative estimator
       on the payload, which stayed above 0.5 dB at -2 dB. The detector keeps
       an ungated average of its escape block means with its age, the SNR
       unit scales it by the interpolator's noise gain at the burst's timing
       fraction, and the floor-aided figure is blended in at every Es/N0
       with a weight that falls with the age of the reference. The reference
       refuses block means above 1.25 times itself, so a burst outside the
       planned occupancy cannot raise it, and it restarts when the AGC gain
       drifts from the gain it was taken at.
     - ``snr_demap_sweep`` (bench reference with 1.1 % spread, held and
       ageing within a stream) measures bias and standard deviation at every
       even Es/N0 from -2 to 16 dB, 100 bursts a point, for QPSK 1/3 at
       K = 1,024 and 16APSK 3/4 at K = 6,144, on bursts with idle time
       between them and on back-to-back streams. It meets the bias and spread
       figures at every point (worst 0.30 dB spread at -2 dB) and fails on
       false fade flags from 0 to 4 dB. ``top_snr_sweep_qpsk`` and
       ``top_snr_sweep_16apsk`` measure the report's Es/N0 through the whole
       chain against the channel, alone and back to back, with a noise step
       between points. With the blend at every Es/N0 both meet the bias and
       spread figures at every point (largest bias 0.19 dB, largest spread
       0.35 dB, both at the low end), and both raise false fade flags from
       0 dB up. All three are listed as known issues for the fade flags. A change of the noise level inside a
       back-to-back stream is not tested.
   * - 17
     - The fade erasure compares the window's power with a fraction of the
       UW's symbol power and ignores the noise. With QPSK 1/3 at -1 dB and a
       30 dB fade, a faded window holds about 1.26 A^2 of noise against a
       level of 0.255 A^2, so nothing is erased. With a ring ratio of 2.85,
       16APSK above 10.4 dB erases any eight inner-ring symbols in a row,
       about one burst in 21.
     - major
     - The window's power less the UW's noise estimate is compared with the
       level, and each 16APSK symbol is judged against the power of its
       decided ring. Because an 8-symbol window cannot tell a fade from noise
       at the low end, a gate in SNR_REF, set at reset, allows erasure only in
       bursts whose fade level reaches the UW's noise estimate (from about
       6 dB for QPSK). The pilot fade test compares the pilot's in-phase sum,
       which carries no noise bias, with the UW's amplitude.
     - ``snr_demap_fade``: 100 QPSK 1/3 bursts at each of -1, 3 and 8 dB with
       a 30 dB fade over a pilot block and 24 symbols either side, where every
       faded payload symbol whose erasure window lies inside the fade must be
       erased, none away from it, and every burst must raise the fade flag.
       ``top_fade_erase``: the same fade at the top level on three bursts a
       point, decoded at 3 and 8 dB. Both fail and are listed as known
       issues. With the gate set nothing is erased at -1 and 3 dB, and one
       3 dB burst then fails the CRC. With the gate cleared
       (``snr_demap_fade_ungated``) 17 % of the clean symbols at -1 dB are
       erased, and the decoder model loses 207 of 300 blocks of QPSK 1/3 at
       K = 1,024 against 1 of 300 without erasure. ``snr_demap_16apsk_clean`` (100 unfaded 16APSK
       3/4 bursts at 16 dB with RING_RATIO 91, no erased symbol and no fade
       flag) passes. The 56-symbol QPSK fade of ``top_fade_pilot`` at 10 dB
       must decode on seeds 1 to 13 (``top_fade_pilot`` and
       ``top_fade_pilot_seed2`` to ``_seed13``) and does. Seed 11 also fades
       the first pilot block, which the QPSK hold now rides through.

Deep fades, hard-block pins and timing
--------------------------------------

The changes for deep fades (the synchronizer's pilot test and loop restore,
the fade flag of the SNR unit and the erasure of 24-symbol windows) were read
by one reviewer with the specification and the model after their RTL was
written, and findings 27 to 31 come from that reading. The other rows come
from failing tests, from layout runs and from synthesis. Findings are
numbered on from the third review.

.. list-table::
   :header-rows: 1
   :widths: 4 22 8 26 40

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 18
     - QPSK 1/3 at -1 dB with a 30 dB fade of 56 symbols over pilot block 1:
       the noise of the faded block passes the pilot test against FADE_LEVEL
       times the UW's power (in 16 % of blocks at -1 dB, 6 % at 1 dB), its
       residual of -63 degrees anchors the phase and 136 of 1,000 bits fail.
     - major
     - The synchronizer's pilot test adds a noise floor measured on the UW.
       After a faded pilot the loop returns to the frequency of the last good
       pilot and takes no error from the next 32 symbols, except after a
       faded first pilot without a hold.
     - ``sync_fade_hold``, ``sync_fade_track`` (bit-exact, fails its phase
       check on one burst and is listed), ``top_llr_chain_fade_*``,
       ``make fade-study`` (faded pilot caught in 99 of 100 QPSK bursts at
       2.4 dB). The noise floor takes about 9 % of good pilots as faded at
       -1 dB, and ``sync_lowsnr`` slips in 7 of 200 bursts against 5 before.
   * - 19
     - The report's FADE bit ORs the synchronizer's pilot test and the SNR
       unit's in-phase pilot test on the same 8-symbol block: 10 to 15 of 100
       unfaded QPSK 1/3 and 16APSK 3/4 bursts at 0 dB are flagged through the
       whole chain, and the synchronizer's bit is set on every burst that the
       SNR unit flags.
     - major
     - One flag, raised by the SNR unit. A low pilot block raises it when the
       24 payload symbols on either side, or the 48 wholly before or wholly
       after it, less the UW's noise, sum below WINDOW_LEVEL of the UW's
       symbol power. Above the direct test's Es/N0 a pilot block left out of
       the estimates raises it alone. The synchronizer passes the bit as 0.
     - ``snr_demap_flag`` (long), ``snr_demap_chain_fade``,
       ``top_fade_deep_*``, ``make snr-study SNR_STUDY_ARGS="--flag --flag-k
       1024 6144"``: every MODCOD meets 1 % both ways from its threshold
       except QPSK 1/3, which is listed (``fade_flag_qpsk13``).
   * - 20
     - 8-symbol erasure windows cannot tell a fade from noise at the low end.
       With the gate of SNR_REF set nothing was erased below about 6 dB for
       QPSK. Without it 16 % of clean QPSK 1/3 symbols were erased at -1 dB
       and the decoder model lost 207 of 300 blocks against 1.
     - major
     - 24-symbol windows faded below the smaller of two UW-based thresholds,
       NOISE_MARGIN deviations above the noise-only power and SIGNAL_MARGIN
       deviations below the signal-plus-noise power. Every symbol that a
       faded window covers in its segment is erased. Bit 17 of SNR_REF is
       ERASE, which turns the erasure off for comparison.
     - ``snr_demap_fade`` (92.5 % and 99.9 % of faded symbols erased at 2.4
       and 8 dB), ``snr_demap_16apsk_clean``, ``make erase-decode`` (no block
       lost at the traffic thresholds and 2 dB above, 6 against 82 of 300
       with a fade at 2.4 dB). Missed below 2.4 dB (``fade_erase_low``).
   * - 21
     - A two-sided window decides a symbol up to 23 symbols late, after the
       64-clock tap of the SNR unit had read it, and 64 entries cannot hold
       240 clocks once abort pulses are counted.
     - major
     - Tap at 176 and output at 240 clocks with 128 entries. Decisions leave
       a 32-entry ring in order, one a clock.
     - Checkers on decisions in time, ring room and release order in every
       ``snr_demap`` bench; ``snr_demap_chain_*``, ``snr_demap_direct_*`` and
       ``top_llr_chain_*`` bit-exact.
   * - 22
     - A 30 dB fade of 56 symbols on a pilot block of 8PSK 3/4 or 16APSK 3/4:
       the decoder model fails 200 of 200 8PSK 3/4 bursts even at 20 dB with
       every faded symbol erased, because the air interface has no channel
       interleaver and 108 to 144 consecutive trellis steps lose their
       systematic bits.
     - major
     - None in the receiver. The top-level tests require decoding where the
       decoder model, with the fade erased, fails at most 10 % of such
       bursts, and accept CRC failed elsewhere.
     - ``top_fade_deep_*`` (``make fade-points``), ``sync_fade_target``
       listed.
   * - 23
     - After a noise rise of 1.5 dB the noise reference's gate refused every
       block, and a block passed by chance restarted the count of 64. Bursts
       alone then read the old noise, up to +1.84 dB of Es/N0 bias in
       ``top_snr_sweep_qpsk``.
     - major
     - The reference restarts after 20 refused blocks, the most that the
       longest burst covers, and only a block at or below the reference ends
       the run. The detector model keeps the reference.
     - ``top_snr_sweep_qpsk`` and ``top_snr_sweep_16apsk`` meet bias and
       spread at every point. ``detect_model_*`` compare the reference after
       every block, and ``detect_model_noise_gate_rise`` plays the rise.
   * - 24
     - ``sync_phase`` and ``sync`` missed setup at WC by 320.7 and 22.8 ps
       into the ``sync_freq`` block, whose timing model asked for 1,637 ps of
       setup at a pin against the 800 ps input delay.
     - major
     - Every input of ``erh_sync_freq`` and every input but ``tim_grant`` of
       ``erh_sync_timing`` registered inside the block. The frequency choice
       ends one clock later (2,372 clocks).
     - ``make pnr``, runs ``sync_freq``, ``sync_timing``, ``sync_phase`` and
       ``sync``. The other pins of the hard blocks were registered later
       (finding 55).
   * - 25
     - ``erh_out``, ``erh_plan`` and ``erh_iter`` failed routing with 253, 344
       and 759 violations on M4, where the macro placer had put the pin edges
       of two register files under 5 um apart.
     - major
     - The memories of these runs stand in two columns at the core edges,
       pins facing the core and a third of a pitch inside an M5 track
       (``syn/macro_place.tcl``).
     - ``make pnr``, runs ``out``, ``plan`` and ``iter``.
   * - 26
     - The routed netlist of ``erh_snr_calc`` was undecided after 1,200 s of
       the single equivalence check.
     - minor
     - The check runs in two steps, RTL against the synthesized netlist and
       that against the routed one, each with up to 7,200 s.
     - ``make pnr``, run ``snr_calc``. A gate changed by hand in a copy of the
       routed netlist fails the second step.
   * - 27
     - After a faded pilot the errors of pilot symbols 6 and 7 of the faded
       block were still queued and steered the loop after its restore (QPSK
       at 20 dB: the restored frequency 385 moved to 588 and 544).
     - major
     - The restore drops the used tag of both queued errors, in the model and
       the RTL.
     - ``sync_fade_track``, ``sync_fade_hold``, ``top_fade_pilot*``.
   * - 28
     - A fade of 56 symbols that starts or ends at a pilot block leaves 24
       clean symbols in the two-sided window, and only about 40 % of such
       QPSK 1/3 bursts were flagged.
     - major
     - The 48 symbols wholly before and wholly after a low block are also
       tested, against 7/8 of the window level.
     - ``snr_demap_chain_fade`` (four edge fades), ``snr_demap_flag``,
       ``make snr-study``. The side windows raise more false flags for QPSK
       1/3 near its threshold (``fade_flag_qpsk13``).
   * - 29
     - FADE_LEVEL.WINDOW, and SYNC_PHASE in the phase loop, were read every
       clock, so a write in mid-burst changed part of a burst.
     - minor
     - Both are taken once a burst. The interface specification gives the
       event at which each unit takes FADE_LEVEL.
     - ``snr_demap`` and ``snr_demap_chain_fade`` rewrite FADE_LEVEL in
       mid-burst. No test writes SYNC_PHASE in mid-burst.
   * - 30
     - A 16APSK burst with a fade of 3.4 to 16.6 dB is neither erased nor
       rescaled, so its outer symbols cross the ring boundary at full
       confidence (10 of 10 bursts fail at 14.5 dB with a 10 dB fade).
     - major
     - Open. Scaling the amplitude reference by the window's power is the
       proposed fix.
     - Listed (``fade_partial_16apsk``); no test.
   * - 31
     - A fade over the UW is never flagged and corrupts the burst's noise and
       amplitude figures, and bursts without a pilot block are never flagged.
     - minor
     - Open.
     - Listed (``fade_uw_unflagged``); no test.
   * - 32
     - ``erh_sync_freq``, ``erh_snr`` and ``erh_sync_phase`` held 952, 992 and
       903 lines, past the 600-line rule.
     - minor
     - Split along their stages: the frequency hold, scoring and candidate
       walk; the known-symbol statistics and the flag of the SNR unit; the
       phase loop, gains and noise of the synchronizer.
     - Every ``sync_*``, ``snr_demap_*`` and ``top_llr_chain_*`` test
       bit-exact after the splits. ``erh_sync_phase`` was split again into
       ``erh_sync_phase`` and ``erh_sync_phase_jobs`` (finding 51).
   * - 33
     - The synchronizer bench's start limit of 600 clocks failed main passes
       that start legitimately behind a four-block frequency choice.
     - minor
     - The limit is the worst start delay that the synchronizer chapter
       computes from its clock counts.
     - ``sync_model_hold_qpsk12`` and ``sync_model_lowsnr_hold`` pass.

Fourth review
-------------

The fourth review read three later changes, each before or beside its RTL:
the AGC hold of every owned plan entry, the decision estimate of 16APSK
Es/N0, and the phase loop of bursts without pilots. Its findings are
numbered on from the third review.

.. list-table::
   :header-rows: 1
   :widths: 4 22 8 26 40

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 34
     - An entry reported before its START (rejected with ENABLE just set, or
       held behind a stalled sink) leaves the plan reading the next entry for
       8 clocks. The two floor queries in that gap get no hold, and their AGC
       steps land inside the next burst's UW when the STARTs are less than
       about 146 samples apart.
     - major
     - The hold is also answered while the occupancy scan reads the next
       owned entry.
     - ``plan_hold`` sweeps the report of the entry ahead over the 255
       samples before the next START.
   * - 35
     - The first text of the hold excluded bursts whose earlier entry was
       reported inside their lead, which most dense plans do, so it could not
       serve as a test rule.
     - minor
     - The condition is dropped, since the fix of finding 34 covers the case.
     - ``plan_hold``.
   * - 36
     - An entry committed after sample ``START - 192`` has entered, which the
       host procedure allowed, has gain steps decided for its first samples
       before the plan can know of it.
     - minor
     - Committing before sample ``START - 192`` enters is a host rule, and the
       interface specification's promise of a constant gain refers to it.
     - ``plan_hold`` (a late commit). No top-level test commits at the limit.
   * - 37
     - Without the floor-aided term, 16APSK bursts without a pilot block
       spread 1.18 to 1.34 dB at 9 dB and 0.55 to 0.64 dB at 10 to 11 dB
       under the mean with the corrected decision estimate.
     - major
     - A burst without a pilot block below 9 dB takes the data-aided estimate
       alone. The spread of 16APSK 4/5 K = 256 stays at 0.64 dB and is
       listed.
     - ``make snr-study SNR_STUDY_ARGS="--chain"``, ``snr_demap_sweep_no_ref``
       (fails, listed), ``snr_fallback_16apsk`` (listed).
   * - 38
     - The chapter's sentence on the synchronizer's self-noise contradicted
       its own figures, and the bias of the fallback was not shown.
     - minor
     - Sentence corrected, and the chain's bias of -0.13 to -0.32 dB given.
     - ``make snr-study SNR_STUDY_ARGS="--chain"``.
   * - 39
     - No test reached the decision estimate, its table or the new choice.
     - minor
     - Bit-exact bursts for every branch.
     - ``snr_demap_chain_16apsk`` and its 5 and 7-bit forms,
       ``snr_demap_sweep_no_ref``.
   * - 40
     - Short 8PSK and 16APSK bursts without pilots still lose more than 1 dB
       against ideal symbols after the lowered phase shifts (8PSK 1/2 K = 256
       fails 115 of 400 at the ideal point plus 1 dB), because the UW leaves
       a frequency error at the bound of a 64-symbol fit and the
       decision-directed loop sees only part of it past the fold.
     - critical
     - Open. A second phase pass over the held payload was tried in a float
       model and gained nothing. A pilot block or a longer UW in short bursts
       changes the air interface and is not made.
     - ``make frontend-loss``, ``make short-study``,
       ``top_frontend_loss_8psk12_k256`` (fails, listed),
       ``top_random_traffic_long_reset_seed15`` and
       ``top_random_traffic_front_seed31`` (fail, listed).
   * - 41
     - The lowered shifts also apply to QPSK bursts without pilots (QPSK 2/3,
       3/4 and 4/5 at the smallest sizes), which no figure covered.
     - major
     - Measured: 1, 0, 1 and 0 failures of 400 against 3, 0, 0 and 0 before.
     - ``make short-study`` on MODCODs 2 to 4.
   * - 42
     - The study stopped at K = 512, while bursts without pilots reach 244
       payload symbols (16APSK 4/5 K = 768, 8PSK 4/5 K = 576).
     - minor
     - The largest sizes were run and are given in the synchronizer chapter.
     - ``make short-study``.
   * - 43
     - 400 bursts cannot show an FER of 1e-2 either way.
     - minor
     - The counts are given with their confidence bounds, and the front-end
       loss study fits crossings over 1,000 bursts a point.
     - ``make frontend-loss``.
   * - 44
     - A register phase shift of 4 now gives bursts without pilots a shift of
       3, where the sweep fails 62 of 800 bursts.
     - minor
     - The synchronizer chapter states the shifts in use and the lowest safe
       register value.
     - The sweep of the synchronizer chapter.
   * - 45
     - The decision estimate reads 0.25 to 0.4 dB low from 10 dB up and the
       data-aided one up to 0.2 dB low in the model chain, so their mean can
       sit at the 0.3 dB bias limit with no margin.
     - minor
     - The chain figures are given in the SNR chapter's results. The table is
       still built from AWGN, and the low reading at 15 and 16 dB is listed.
     - ``make snr-study SNR_STUDY_ARGS="--chain"``, ``snr_fallback_16apsk``
       (listed).

Release review
--------------

The changes made for release 1.0 were read by one reviewer with the
requirements and the plan, beside their RTL: the SNR unit's descriptor slots,
the ESN0_REF report bit, the registered pins of every hard block and the
synchronizer checker's lag property. The table also holds the faults that
were found by reasoning, by the checkers bound at the top and on a new machine
during the same work. Findings are numbered on from the fourth review.
Findings 60 to 63 come from a later reading of the known-symbol statistics of
the SNR unit, which were made a hard block so that the unit can be laid out.
Finding 64 was found by the top-level testbench's ESN0_REF rule, and 65 by the
timing models of the release runs.

.. list-table::
   :header-rows: 1
   :widths: 4 22 8 26 40

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 46
     - The SNR unit kept the descriptors of two bursts under a one-bit tag.
       Three bursts inside its 240-clock delay line (two of them truncated)
       would let the third overwrite the first one's descriptor, and a report
       would carry another burst's fields.
     - critical
     - One descriptor slot per LLR bank, indexed by the burst's bank, which
       every delay-line entry carries. A bank is granted again only after its
       burst's last entry has left the unit, so a slot is never written while
       it is owned. A checker assertion states it.
     - ``snr_demap_slots`` (three bursts inside the unit at once, fails on the
       two-slot RTL). ``top_descriptor_slots`` and
       ``top_llr_chain_descriptor_slots`` cannot reach three bursts at the top,
       because each detected burst sends its 64 UW symbols (listed).
   * - 47
     - A first fix sized the slots for a train of bursts cut before their UW,
       five clocks apart: 49 slots, about 8,200 cells. Bank ownership allows
       at most three bursts inside the unit.
     - minor
     - Slots indexed by bank, as in finding 46.
     - ``snr_demap_slots``.
   * - 48
     - The demapper took the descriptor from each payload symbol as it
       entered and sent it with LLRs 14 clocks later. A burst cut before its
       UW right behind a complete burst put its descriptor on that burst's
       last LLR, so the bank was decoded with the wrong MODCOD and size, the
       wrong bank was aborted and the report stream could stop.
     - critical
     - The descriptor travels with its burst through the demapper pipeline,
       and a checker assertion compares the descriptor that leaves with a
       burst's last LLR with the one that entered with it.
     - ``snr_demap_slots_close``.
   * - 49
     - Without the detector's noise reference the Es/N0 spread reaches
       0.79 dB, and the report did not say which estimate it holds.
     - major
     - Report bit ESN0_REF (beat 1 bit 35, descriptor bit 66).
     - ``top_esn0_ref_cold``, ``top_esn0_ref_disabled``,
       ``top_esn0_ref_warm`` and their ``top_llr_chain_*`` forms, the ESN0_REF
       check of every top-level report, ``snr_demap_chain_*``.
   * - 50
     - ESN0_REF set for any nonzero floor-aided weight would mark blends of
       weight 1 to 15 as reference estimates, whose spread reaches that of the
       fallback (a back-to-back stream 22.6 ms after its last block mean).
       The zero reference (``SN = 0``) was missing from the definition.
     - major
     - ESN0_REF is 1 only at the full weight, where the estimate is the
       floor-aided one. The interface states the zero-reference case.
     - ``snr_demap_chain_*`` (partial weights among their bursts),
       ``tb_snr_demap``.
   * - 51
     - The reference is taken when the burst's first symbol reaches the SNR
       unit, a number of clocks after the detection that depends on the
       synchronizer's work, so an age step or the eighth block mean in that
       window gives a result that depends on the sample spacing.
     - minor
     - The interface states that the outcome in that window is free.
     - None.
   * - 52
     - The synchronizer checker's lag property fired in ``top_hold_max`` and
       ``top_llr_chain_hold_buffer``: the busy flag rose a clock before the
       fetch address of the new burst was loaded, so the property read the
       previous burst's last fetch (0 after reset).
     - major
     - The property was wrong. Busy now rises with the address load. The
       worst lag in those tests is 589 samples against the 3,800 bound.
     - The whole top tier with the checker bound.
   * - 53
     - The lag property, checked only while the timing stage is busy, misses
       a synchronizer that stops starting bursts while a detection waits and
       its UW samples are overwritten.
     - minor
     - A property on the head of the detection queue while the stage is idle.
     - The sync unit tier and the top tier with the checker bound.
   * - 54
     - The checker's bound on the frequency choice and the sync bench's start
       limit were counted before the registered pins of ``erh_sync_freq``.
     - minor
     - Both recounted from the chapter's clock counts.
     - ``sync_model_hold_*``, ``top_hold_max``.
   * - 55
     - Pins of the hard blocks needed far more than the 800 ps port budget
       (``cfg_det_energy`` 2,231 ps, ``iter_start`` 1,697 ps, ``tim_read``
       1,972 ps), so the parents' timing rested on the inside of each block.
     - major
     - Every input and output pin of ``erh_detect_corr``, ``erh_siso``,
       ``erh_snr_calc``, ``erh_snr_erase``, ``erh_sync_timing`` and
       ``erh_sync_freq`` is registered inside the block, ``tim_grant``
       included, with the latencies in the chapters.
     - ``make pnr`` on the release commit. The timing models give at most
       366.4 ps of input setup, and every output needs at most 734.6 ps.
   * - 56
     - ``erh_iter`` missed setup by 92.6 ps at 30 % and global routing at
       40 %: an input path padded with hold buffers behind a clock tree of
       large latency, and channels between the engines short of tracks.
     - major
     - Every input of ``erh_iter`` and both sides of each engine pin
       registered. The engines are placed in two rows of four between the
       memory columns, with routing channels.
     - ``make pnr`` on the release commit: ``iter`` meets every check at
       28 % (setup 606.6 ps at WC), with 29,169 hold buffers listed as
       ``pnr_iter_hold``.
   * - 57
     - ``.ci/run`` stopped before any test on a new machine: installing lcov
       brings an externally managed Python, and ``pip install`` refuses it.
     - major
     - The model's packages go into a virtual environment in the build
       folder, whose ``python3`` runs every Python step.
     - ``.ci/run`` from a clean clone with the system PATH, an empty HOME and
       neither lcov nor the model's packages installed.
   * - 58
     - The fade goals were measured at two sets of Es/N0 points, so the model
       studies judged them up to 1.4 dB higher than the top-level tests.
     - minor
     - One set: each block size's FER 1e-2 point at the reset decoder setting,
       read by every study from the include of ``make fade-points``.
     - ``make fade-study``, ``make snr-study``, ``make erase-decode``.
   * - 59
     - QPSK 1/3 with a fade over the last pilot block decoded 63 of 100
       bursts against 76 before the erasure changed. The 24-symbol windows
       also erase clean symbols before the fade, among them the second
       parity of a bit whose other values lie in the fade.
     - minor
     - Traced and listed. Holding the erasure to the faded symbols gains the
       last block and loses the first.
     - ``make fade-study`` (``fade_last_block_qpsk13`` listed).
   * - 60
     - Two counts were not moved with the input registers of
       ``erh_snr_known``. The interface specification still had the SNR unit
       take FADE_LEVEL four clocks after the last UW symbol enters, where it
       now takes it five clocks after. The SNR dump bench still held 23
       symbols to 165 clocks, a figure from before the erasure stage's input
       registers, where the chapter now gives 163.
     - minor
     - Both counts corrected. The bench's gap budget of 60 clocks keeps 23
       symbol spacings within 152 clocks, so its stimulus is unchanged.
     - None. The counts were read from the RTL.
   * - 61
     - The SNR chapter said that ERASE and the two margins are taken with
       ``T``. The erasure stage takes them eight clocks after the last UW
       symbol enters, 62 clocks before ``T``, so a write in between applies
       from the next burst, as the interface specification states. The new
       hard-block paragraph also read as if every UW figure counted only the
       input registers of the statistics, while ``T`` and the first window
       count those of the erasure stage as well.
     - minor
     - Both sentences corrected.
     - None. The counts were read from the RTL.
   * - 62
     - The bound checker counts an erase decision as late only once its entry
       has left the part of the delay line between the tap and the write
       pointer. A decision in the clock in which the tap takes its entry
       passes, although the tap has already read the erase bit, so the
       decision-directed residual keeps a symbol that the output erases and
       ``Tk`` leaves out. The chapter's bound of 163 clocks for 23 symbols is
       exact, and the checker accepts 164.
     - minor
     - A second property of the checker fails a decision that arrives while
       the tap takes the entry it names. The RTL is unchanged.
     - No test reaches that clock. The unit benches space 23 symbols by at
       most 152 clocks (92 in ``tb_snr_demap``). The SNR unit tests pass with
       the property bound.
   * - 63
     - Registering every input of ``erh_snr_known`` delays its outputs by a
       clock against the delay line, against the burst state that is taken as
       symbols enter and against the final program, which the tap starts.
     - none
     - No fault found. Every ordering between the statistics and the rest of
       the unit still holds. The six registers of the input stage without
       reset load in every clock from the synchronizer's symbol outputs and
       ``snr_wr_ptr``, which are reset, and every reader is gated by
       ``snr_valid_s0``, which is reset. No X from them reaches a control
       output.
     - Margins in clocks from the chapter's counts, with one symbol every four
       clocks, at least 65 symbols a burst and at least 83 payload symbols
       after a burst's last known block, before the change in parentheses:

       * erase decision ahead of the tap, 71 (72)
       * ``snr_last_*`` held until ``fin_*`` is taken, 224 (225), and 84 when
         the last decision lands just before the tap
       * ``fin_*`` ahead of the final program, 147 (148), and 7 in that case
       * ``fin_*`` held through the final program, 43 (42), and ``fin_bank``
         through the ESN0 write, 41 (40)
       * fade flag settled before ``fin_fade`` is taken, 4 (4)
       * amplitude reference and gains ahead of the output and the tap, 220
         and 153 (221, 154)
       * ``snr_in_const`` and the radii held through the reference program,
         313 (314)

       The ESN0 write still lands 8 clocks before the last symbol leaves. A
       burst aborted right after a known block can be followed within those
       clocks, but the gains its reference program then forms reach no
       result. ``snr_demap`` and ``snr_demap_slots`` pass on the change, and
       ``make gate`` on the release commit passes the start from X.
   * - 64
     - The interface specification ended an entry's planned occupancy when
       its report leaves, while the architecture, the plan and the model keep
       it, whatever the outcome, once the floor has reached START. A
       truncated burst can still be on the air after its report.
     - minor
     - The specification now states the kept occupancy, and an entry whose
       report leaves before the floor reaches START covers nothing. The
       top-level testbench's ESN0_REF rule follows it.
     - ``top_hold_events`` and ``top_llr_chain_hold_events``, which failed
       on the old rule, pass.
   * - 65
     - The timing model of ``erh_snr_known`` needed 820.5 ps from the clock
       to ``snr_block_coh_b`` against the 800 ps output delay, because the
       multipliers inside the block read the same register.
     - minor
     - Kept copies of the registers serve the inside, so every output
       register of the block drives its pin alone, ``uw_pipe``,
       ``snr_block_uw_b`` and ``snr_block_valid_b`` included.
     - ``make pnr`` on the release commit: at most 651.7 ps on every output
       of the block.

Aperture end and noise reference review
---------------------------------------

The change to the detector's aperture search and noise reference was read
against the requirements and the specification before its RTL was written. The change makes a peak on an aperture's last candidate beat the candidate
after it, keeps that candidate for the next entry, and skips two blocks of the
noise reference after an AGC gain move. The arming path was followed clock by
clock through the plan ring, its entry store and the detector's search as
their RTL stands today. The figures below come from the reference model's
statistic of single bursts placed in noise at a chosen fraction of a sample
(QPSK 1/3, K = 256, 3 % offset, the unit tests' noise and settings) and from
the AGC step rule run sample by sample on Gaussian noise of 128 LSB rms. No
RTL or testbench of the change was run. Findings are numbered on from the
release review.

Several cases were worked through without a fault. Candidates reach the
search at least four clocks apart, because the input FIFO is read once every
four clocks and the pipeline behind it has a fixed length, so uneven sample
spacing only widens the gaps. A capture end resolves an entry that waits for
candidate ``e`` before ``e`` can arrive. A tie ``S(e) = S(e - 1)`` and a
candidate ``e`` that fails keep the declaration at ``e - 1``. An entry whose
aperture starts after ``e`` ignores the replay, and one that starts before
``e`` is bounded at ``e`` and still sees it. The claim that the third block
after a move holds no power at the old gain holds. The last power that
contains a sample conditioned before the move reaches a block sum at most
about 220 unoccupied steps after the move (145 samples of pipeline lag, 12 of
filter span and up to 63 steps of segment wait), and an occupied step in
between discards such powers instead of delaying them.

.. list-table::
   :header-rows: 1
   :widths: 4 22 8 26 40

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 66
     - With the AGC enabled on steady noise the noise reference is never
       ready, so ESN0_REF is 0 on every report. The AGC steps on nearly
       every unoccupied sample of noise, from the level of one sample, and its gain jitters
       by more than the 1/32 limit. At the reset values (AGC_TARGET 512,
       SHIFT 8) and 128 LSB rms the gain settles at 481 with a standard
       deviation of 10.5 against a limit of 15 (1/32 of 481). Over 3,000,000 samples
       (2,929 blocks) the changed rule sees 7,444 moves, each of which sets
       the skip to two again, and not one block with the reference ready.
       At AGC_TARGET 160 or 210 with SHIFT 6, inside the range that the
       random top-level runs draw, a move comes every 28 or 29 samples. The rule before
       the change was never ready either, since it needs eight blocks
       without a move and the change raises that to ten.
     - major
     - Not fixed in this release. The proposal was to judge a move on the
       gain averaged over each completed block, with a limit above the
       AGC's own jitter, which changes the reference's design and needs its
       own study. The rule before the change had the same fault, and it is
       listed in the known issues (``esn0_ref_agc``).
     - None. The figures come from the study above, which is not one of the
       project's targets.
   * - 67
     - A kept candidate is lost when the next entry is not yet validated,
       and that entry is then rejected as late. Entry Z (START 10,000, APLEN
       100, noise only), entry A (START 10,100, APLEN 1), entry X (MODCOD 12)
       and entry B (START 10,101, APLEN 128) are committed in advance. A UW
       is centred at 10,101.15 at 10 dB, where the model's candidate 10,100
       passed and was beaten by ``S(10,101)`` in 84 of 100 bursts. Z misses at candidate 10,099 in clock ``c``,
       and A is taken at ``c + 1``. The plan reads the next entry only once
       A leaves its arm register, and Z's report read wins the port at
       ``c + 2``. X is read at ``c + 3`` and rejected at ``c + 7``, and B is
       read at ``c + 8`` and offered at ``c + 14``. Candidates 10,100,
       10,101 and 10,102 arrive at ``c + 4``, ``c + 8`` and ``c + 12``. A
       resolves as not detected at ``c + 8`` and keeps 10,101, which is
       dropped at ``c + 12``. At ``c + 14`` the search time 10,103 is later
       than B's START and the bound 10,101, and B is rejected with reason 7.
       The UW is lost, where A declared it before the change. Without X, a
       host write to a free entry at ``c + 3`` delays B's offer to
       ``c + 11``, whose replay falls in the clock of candidate 10,102,
       which the rule "taken before candidate ``e + 1`` arrives" allows.
     - major
     - Taken. Candidate ``e`` is kept only when the plan offers, in the
       clock before ``e``, an entry whose aperture covers ``e``, and the
       peak at ``e - 1`` is declared otherwise. The offered entry is taken in
       the clock after the resolution, and a kept candidate that no entry
       has taken when ``e + 1`` arrives is dropped.
     - ``detect_model_abut`` and ``detect_abut`` play an offered entry and a
       missing one at the unit's ports. The chain through the plan with a
       rejected entry between A and B is not tested.
   * - 68
     - A UW inside the aperture, centred within a few hundredths of a sample
       before ``e``, now makes the entry not detected, and it is lost when
       no entry starts at ``e``. ``S(e) > S(e - 1)`` reduces to
       ``M(e + 1) > M(e - 1)``, two samples placed evenly around ``e``, so
       the test cannot tell a centre just before ``e`` from one just after. With
       the aperture ending at ``e`` and nothing planned after it, a UW
       centred at ``e - 0.05`` was declared by the model in 200 of 200
       bursts at 10 dB before the change and is lost in 26 of them after it.
       At ``e - 0.02`` it is lost in 77 of 200 at 10 dB and 57 of 200 at
       16 dB. This is the requirements' corner case of a burst starting on
       an aperture's last sample. The other side is not absolute either. A
       UW centred at ``e + 0.15`` at -1 dB is still declared by the entry in
       8 of 200 bursts.
     - major
     - Taken with the fix of finding 67. The interface specification's Entry
       words paragraph states that a UW centred within a small fraction of a
       sample of ``START + APLEN`` can go to either entry.
     - ``detect_abut``: UWs centred 0.05 and 0.02 sample before the end of
       an aperture with no entry after it are reported by that entry, and
       UWs 0.15 to 0.25 after a boundary by the later entry.
       ``detect_model_abut`` compares the same cases with the model from 2
       to 16 dB, and ``top_aperture_abut`` plays them at the ports.
   * - 69
     - The arming text claims that the next entry is ready when the current
       one resolves, so that no candidate is lost (interface specification,
       section Late entries, and the new detector text). The plan validates
       the next entry only after the current one is taken, which takes at
       least seven clocks. Z (START 10,000, APLEN 100) misses at candidate
       10,099 in clock ``c``, A (START 10,100, APLEN 1, noise) is taken at
       ``c + 1`` and misses at ``c + 4``, and B (START 10,101) is offered at
       ``c + 8`` at the earliest, the clock in which candidate 10,101
       arrives. B never sees its first candidate. This holds before the
       change too, and the change makes such a chain more frequent, because
       an entry that starts at a kept ``e`` is taken one clock before
       ``e`` is replayed.
     - minor
     - The plan keeps up to three validated entries behind the armed one
       and offers the next from the clock after a take (section Plan arming
       review).
     - ``top_short_aperture`` plays the case and a second one at the ports,
       and ``top_short_aperture_random`` random runs on three builds.
       ``plan_arming`` checks the offer clock after every take.
   * - 70
     - The noise reference's rule does not say what ``G0`` is between reset
       and the first taken block, and a move now has an effect there. A
       model written from the text with ``G0`` cleared by reset, as the RTL
       clears its register, sees a move one clock after reset with
       CTRL.AGC_ENABLE 0 and GAIN_INIT 256. The first two blocks are then
       skipped, and ``det_ref_ready`` rises at the tenth completed block
       instead of the eighth, which breaks "a disabled one never restarts
       it" and the ESN0_REF rule of the top-level testbench. The RTL judges
       a move only while the count of taken blocks is nonzero, which would
       in turn miss the move during the skip that the text asks for.
     - minor
     - Reset sets ``G0`` to 256, the AGC gain's reset value, and a move is
       judged in every clock but the one after a move.
     - ``detect_model_gain_move`` and ``detect_model_gain_reset`` compare
       the reference and its ready flag with the model after every block
       from reset. ``top_esn0_gain_reset`` writes GAIN_INIT before the
       first block. ``top_esn0_ref_cold`` and ``top_esn0_gain_move`` pass.
   * - 71
     - A move and a completed block can meet in one clock, and the text
       gives no order. The skip count is 1 after a first move, and a second
       move is seen in the clock of the floor step that completes a block.
       If the decrement is applied last, the count ends at 0 and the next
       block, which holds up to about 220 steps of powers at the gain before
       the second move, restarts the reference.
     - minor
     - Taken. The move wins, in the RTL and in the model.
     - The model's self-test places a move on a block's step. No RTL test
       places a move in the clock of a block completion, because the unit
       bench sets its gain steps clear of them.
   * - 72
     - The start edge paragraph says that a UW whose true start lies in
       ``[start - 1, start)`` is usually taken with the peak at
       ``start``. Near ``start - 1`` candidate ``start`` fails the energy
       test. The entry took a UW centred at ``start - 0.95`` in 6 of 100
       bursts at 10 dB, 0 of 100 at 16 dB and 36 of 200 at -1 dB, and one
       centred at ``start - 0.9`` in 33 of 100 at 10 dB. At
       ``start - 0.8`` it took 93 of 100.
     - minor
     - Taken in part. The text says that such a UW is taken often, and more
       rarely the closer it lies to ``start - 1``, because candidate
       ``start`` then fails the energy test. The figures by distance were not
       written into the specification.
     - ``top_aperture_abut`` plays a UW centred 0.3 sample before a
       boundary, which the earlier entry takes. No test plays a lone
       aperture with the UW before START.
   * - 73
     - An entry taken after a capture end with START at or before it is
       resolved as not detected in the clock after it is taken, which is
       also the clock in which a kept candidate is replayed to it. The text
       gives no order. Entry A resolves at candidate ``e`` and keeps it,
       ``ing_last`` arrives for a sample after ``e`` in the next clock, and
       B (START ``e``, APLEN 1) is taken. If the replay wins, B's peak on
       ``e`` waits for candidate ``e + 1``, which needs samples of the next
       capture.
     - minor
     - Taken. The capture end is handled first, and B is resolved as not
       detected by the capture-end rule.
     - None. No test places a capture end between a resolution that keeps
       ``e`` and the replay.

The RTL of the change was then read against the same text, beside the plan's
arming code and the model, and the unit bench was run with stimulus placed
for the cases below.

.. list-table::
   :header-rows: 1
   :widths: 4 22 8 26 40

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 74
     - A gain move at the floor step that completes a block. The RTL sees
       the move before that block reaches the reference, so the block is
       the first one skipped, while the model let the move win over it and
       restarted the average a block later. With the first move of the
       gain stimulus placed on such a step the bench failed 27 reference
       and 128 ready compares.
     - major
     - The model and the text follow the RTL. The text gives the clock in
       which a block reaches the reference, and a move in that clock alone
       wins over the block.
     - ``detect_model_gain_move`` now places a move on a block's step.
   * - 75
     - An entry that starts before ``e`` is never offered while ``e`` is
       searched, because the plan holds back an entry whose START lies
       before the search time as late, while the model and the interface
       text gave it the UW. Entry A (START 1,000, APLEN 128), entry B
       (START 1,100, APLEN 128) and a UW centred near 1,128.3: the RTL
       declares A at 1,127, and the model gave B the UW at 1,128.
     - minor
     - The model offers only an entry that starts at ``e``, and the
       Detector specification and the Entry words paragraph say so.
     - The model's self-test of an overlapping entry. No test plays the case
       at the ports.
   * - 76
     - In the clock after a take, the registered offer still shows the
       entry just taken. B (START ``e``, APLEN 1) is taken late with the
       replay, so it waits for ``e + 1``, and if ``e + 1`` beats ``e`` in
       the next clock, B hands its peak to itself and is not detected. The
       take is late only when CTRL.ENABLE is low for the clocks after the
       resolution.
     - minor
     - The offer is not judged in the clock after a take.
     - The search checker fails a keep in that clock. No test withholds a
       take.

Plan arming review
------------------

The plan validated the next entry only after the detector had taken the one
before it, so an entry behind an aperture of one sample was offered after its
first candidate (findings 69 and 70 and the noise reference's reset gain were
mended with it). The change puts up to three validated entries in a queue
behind the armed one, with the head offered from the clock after a take. The
change was read against the requirements and the specification before its
RTL was written, and every case below was worked clock by clock through the
plan ring, its entry store and the detector's search. No RTL of the change
existed then. Findings are numbered on from the previous review.

The two cases that showed the fault, and a run of one-sample apertures with
no rejected entry between them, work out without a fault. So do two entries
under check with the first one rejected, a pass in the clock of a take, a
reset, and the ownership of an entry that waits in the queue.

.. list-table::
   :header-rows: 1
   :widths: 4 22 8 26 40

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 77
     - With checks at one entry every three clocks, a rejected entry takes
       a turn of the checks and adds nothing to the queue. In a run of
       one-sample apertures A1 (12,600), A2 (12,601) and so on, each
       followed by an entry with MODCOD 12, A7 reaches the head in the
       clock of its only candidate, which is lost.
     - major
     - The checks take one entry per clock, with the order reference
       forwarded from the entries ahead in the pipeline. The interface
       specification (section Late entries) gives the number of rejected
       entries that a run of one-sample apertures can carry.
     - ``plan_arming`` (chains with rejected entries),
       ``top_short_aperture_random`` (a one-sample aperture followed by an
       entry with MODCOD 12 to 15).
   * - 78
     - Entries whose apertures lie inside an earlier one. Z (START 10,000,
       APLEN 2,048, not detected), H (11,000, 100) and N (12,048, 1). After
       Z misses on 12,047, H is taken and resolved as stale in its first
       clock, and N is taken in the clock of its only candidate, which is
       lost. With four such entries late against the new bound, N is
       itself rejected as late.
     - major
     - The plan resolves a waiting entry whose aperture has passed without
       arming it (see Passed-aperture review below, findings 88 to 95).
     - ``top_nested_entries``, ``top_nested_entries_random`` and its seeds
       and builds, ``plan_arming``.
   * - 79
     - The late rejection waited three clocks after ``det_res_valid``. The
       bound's stale flag is cleared a clock after a new bound, so without
       the wait an entry inside a just-detected burst is rejected as late
       after more than 2^30 samples without a result. With the wait, the
       entry after a late one loses candidates.
     - minor
     - A bound that changed in the previous clock counts as fresh, and the
       late rejection is made in the clock after ``det_res_valid``,
       one per clock for consecutive late entries.
     - ``plan_arming`` (late entries after a result, in a row, and late
       against the old bound only).
   * - 80
     - A late rejection of the head and a failed check in the same clock.
       The single record writer takes the failed check, the late entry
       never gets its record, and the report stream stops at it.
     - critical
     - A second record writer for late rejections.
     - The plan checker asserts a record for every rejection in every plan
       and top-level test. ``plan_arming`` (random rejections and late runs).
   * - 81
     - Host writes and reads of entry words, and the report release, came
       ahead of the checks on the entry store's read port, so host traffic
       could delay the next entry without limit.
     - major
     - The checks go ahead of host reads and the report release. An
       occupancy read that has waited two clocks goes ahead of the checks.
       The Host procedure states the commit lead that keeps an entry in
       time.
     - The plan checker bounds the occupancy read's wait.
       ``plan_arming`` (random traffic with host accesses).
   * - 82
     - Late flags kept for places 0 and 1 and moved with their entries.
       After two shifts in a row the entry from place 2, or one placed
       straight from the checks, reaches the head with another entry's
       flag, and an entry that is not late is rejected with reason 7.
     - major
     - The head's flag is loaded from the compare made for the entry that
       becomes the head, whether it comes from place 1 or from the checks.
     - The plan checker compares the head's flag with its own START.
       ``plan_arming`` (consecutive late entries).
   * - 83
     - CTRL.ENABLE falls in the clock after the detector left candidate
       ``e`` to the offered entry A. A is not taken, the kept candidate is
       dropped, and A is later rejected as late, so no entry reports the
       UW. The old RTL had the same fault.
     - major
     - An entry offered when ENABLE falls stays offered until the detector
       takes it. The CTRL section says so.
     - ``plan_arming`` (ENABLE cleared with entries waiting behind a held
       one).
   * - 84
     - The text said that the bound only moves forward, that ENABLE stops
       every check, and nothing about the clock of the values that the
       late rule reads.
     - minor
     - The Late entries section says how far a capture end moves the bound
       back and that the rule reads the previous clock's values. The CTRL
       section says that a check already started completes.
     - None, text only.

The RTL of the change was then read against the same text and the review
above, with the real detector search bound to the plan ring in a separate
bench, and the plan's arming testbench was brought to the clocks that the
text now gives.

.. list-table::
   :header-rows: 1
   :widths: 4 22 8 26 40

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 85
     - The offer held over ENABLE fell as soon as the head turned late. Z
       (START 1,000, APLEN 64) declares its peak at 1,063 after candidate
       1,064, A (START 1,064) is offered when ENABLE falls, and the search
       time passes A's START before Z's result. Z's result brings the bound
       1,987, so A is no longer late, but it is never offered again. When
       ENABLE returns A is rejected as late and the UW at 2,050 is lost.
     - major
     - The hold lasts until the head leaves the queue, and the head is
       offered whenever it is not late.
     - ``plan_arming_enable_held`` plays the case and two variants. The
       queue checker asserts the offer once the head is no longer late.
   * - 86
     - An occupancy read that had waited two clocks kept the entry words
       from the checks in the clock after its request was withdrawn, so a
       check read came a clock late.
     - minor
     - The occupancy read goes ahead only while it is requested.
     - ``plan_arming`` requires a check read in every clock that the
       counting rule allows.
   * - 87
     - The rule that counts every entry under check as passing lets a run
       of one-sample apertures carry one rejected entry between two of its
       entries. With two, 14 of 20 entries lost their candidate in the
       bench with the real detector, and with three some were rejected as
       late.
     - minor
     - Not changed. The interface specification (section Late entries)
       states the limit of one. A deeper queue would raise it.
     - ``top_short_aperture_random`` plays one rejected entry after a
       one-sample aperture.

Passed-aperture review
----------------------

Entries whose apertures lay inside an earlier one were offered, taken and
resolved as stale by the detector, two clocks each, after the enclosing
entry resolved (finding 78). The entry that starts where the enclosing
aperture ends then lost its first candidate, or was rejected as late, and a
peak on the enclosing aperture's last candidate was declared by that entry
because no entry covering the next sample was offered. The change lets the
plan resolve a waiting entry whose aperture has passed as not detected,
without arming it, at any place of its queue. The rule was read against the
specification, the plan ring and the detector's search before its RTL was
written, and every case below was worked clock by clock. The four cases that
showed the fault work out with the rule. So do the kept candidate (an entry
that covers it has not passed), the record writers, which name different
slots in every clock, and the packing of the queue for every pattern of
leaving places.

.. list-table::
   :header-rows: 1
   :widths: 4 22 8 26 40

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 88
     - Z (START 17,512, APLEN 706) holds H1 (17,666, 552) and H2 (17,900,
       318), which both end where Z ends, at 18,218. B (18,218, 1) and B2
       (18,219, 1) follow, with the UW at 18,219. H1, H2 and B fill the
       queue, so B2 is read only after H1 and H2 are resolved in the second
       clock after candidate 18,217, and it is offered four clocks too late
       for candidate 18,219.
     - major
     - H1 and H2 are shadowed by Z and take no place, so B2 is read long
       before ``e`` (Shadowed-entry review below).
     - ``top_nested_crowd``, ``top_nested_crowd_random`` and its seeds and
       builds, ``plan_arming``.
   * - 89
     - An entry W (13,160, 20) between the nested H and B of the third case
       covers ``e`` and starts before the search time, so it is late while
       Z is armed and neither offered nor resolved. Z declares its peak on
       ``e - 1`` and B's UW is lost, although the limit as first written
       promised B its first candidate.
     - minor
     - The specification promises B its first candidate only while no
       entry between the two covers ``e``. An overlapping entry takes ``e``
       by the aperture search's own rule.
     - None, text only.
   * - 90
     - The queue checker, the ordering proof and the specification assumed
       that an offer is withdrawn only when the head turns late. A waiting
       head inside a detected burst's bound passes while offered and is
       resolved, so the offer drops.
     - minor
     - The specification says an offer lasts until the entry is taken,
       turns late or is resolved with its aperture passed. The checker's
       offer properties and the proof's record writers include the new
       resolution.
     - ``plan_arming``, ``make formal`` (ordering task).
   * - 91
     - ENABLE falls while Z is armed, from search time 13,000 to 14,500,
       in the third case. The rule resolves H as not detected at 12,840 and
       B is the offered head when ENABLE falls, so B is armed after Z. The
       old rule rejected H and B as late once ENABLE returned.
     - minor
     - The new outcome stands. The specification says that nothing is
       resolved while ENABLE is 0, and the model and the testbenches follow
       the new rule.
     - None.

The RTL of the change was then read against the same text and run on copies
of the tree with the unit benches, the ordering proof and synthesis of the
plan unit.

.. list-table::
   :header-rows: 1
   :widths: 4 22 8 26 40

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 92
     - The time compares were functions with static locals, called from a
       combinational block. The proof front end turned their locals into
       registers driving ``det_search_time`` and the queue's STARTs (128
       warnings of conflicting drivers), so the ordering proof and the
       equivalence proofs read a different circuit from the simulators.
     - major
     - The flags come from continuous assignments in a generate loop, and
       the packing uses a running count of staying places.
     - ``make formal``, ``make equiv``.
   * - 93
     - The passed-aperture flag subtracted START from the search time and
       compared the difference with APLEN in one carry chain. It became the
       plan unit's longest path and missed the synthesis estimate by 7 ps.
     - minor
     - Each entry carries ``START + APLEN`` from its last check stage, so
       the flag needs one compare beside the START compare.
     - ``make pnr`` (plan run), ``make synth``.
   * - 94
     - The specification said the entry is resolved without being offered
       (the head can be offered first), that a waiting entry cannot turn
       late while an entry is armed, and that a nested entry takes no
       detector time (one whose aperture has not passed is still searched).
     - minor
     - The sentences now say without being armed, that the bound is not
       consulted while an entry is armed, and that an entry whose aperture
       has passed takes no detector time.
     - None, text only.
   * - 95
     - With ENABLE 0, a held offer whose aperture has passed is taken and
       resolved as stale with its end as the bound, below the search time.
       If ENABLE returns in that clock, a waiting entry whose aperture has
       passed is resolved as not detected, where the old rule rejected it
       as late.
     - minor
     - Not changed. The rule resolves a passed entry whatever the bound
       while an entry is armed, and either outcome reports an aperture that
       was not searched.
     - None.

Shadowed-entry review
---------------------

Entries nested inside an earlier aperture kept their places in the queue of
three until the search time passed their ends, so the entry that starts
where that aperture ends was read, checked and offered after its first
candidate whenever more entries lay between than the queue cleared in time
(six nested entries ending two samples short of ``e``, or three of them and
four rejected entries). A deeper queue only moves the limit. The change
shadows an entry whose aperture ends no later than that of the entry it
follows. Such an entry takes no place and is resolved with that entry. It is
read again when that entry leaves before its aperture has passed. The rule was
worked clock by clock against the specification, the plan ring and the
detector's search before its RTL was written, and the cases below came out
of that reading.

.. list-table::
   :header-rows: 1
   :widths: 4 22 8 26 40

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 96
     - Resolving the entries shadowed by the armed entry with its
       not-detected result. A capture end resolves Z as not detected before
       its end, and an entry shadowed by Z that starts in the next capture
       would be reported not detected without a search.
     - major
     - The entries shadowed by the armed entry are resolved only once the
       search time has reached its end. Otherwise they are read again.
     - ``plan_arming`` (capture-end resolution with shadowed entries behind).
   * - 97
     - An entry shadowed by the armed entry in the clock in which the
       armed entry's shadowed entries are resolved. Its bit is set after the
       group is cleared and is never resolved, so its report holds every
       later report back.
     - major
     - The entry was first queued. Finding 102 replaced that, so it takes
       no place and is resolved in the next clock.
     - ``plan_arming``, queue checker (every shadowed entry belongs to a
       live group).
   * - 98
     - The entry a passing entry falls behind, taken from the queue as it
       stands, can leave in the same clock. A shadowed entry behind a place
       that retires would be left without a group.
     - major
     - The entry followed is the last place that stays, else the entry
       taken in that clock, else the armed entry while its result has not
       arrived.
     - ``plan_arming``, queue checker.
   * - 99
     - Entries read again after a drop check their order against the
       reference of later entries and are rejected with reason 6, and an
       entry rejected before forwards its START to the next check.
     - major
     - Entries read again up to the end of the earlier reads skip the checks
       and neither forward their START nor move the reference. Those
       resolved before are passed over.
     - ``plan_arming`` (detections and late rejections with shadowed
       entries behind), ``make formal`` (ordering task).
   * - 100
     - A second drop while entries are still read again would set the end
       of the earlier reads back to the second drop's point, and the entries
       between would be checked a second time.
     - minor
     - The end of the earlier reads is kept while entries are read again.
     - ``plan_arming`` (random chains with detections).

The RTL of the change was then run against the plan arming bench, brought up
to the new text from the specification alone.

.. list-table::
   :header-rows: 1
   :widths: 4 22 8 26 40

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 101
     - Z (START b, APLEN 100) is armed, X (b + 60, 4, MODCOD 12) is rejected
       and S (b + 70, 8) is shadowed by Z. Z is resolved early, the reports
       of Z and X leave, and the drop reads X again. Its resolved flag was
       cleared with its report, so X passed, was offered with MODCOD 12 and
       armed, and its slot later carried a second record.
     - critical
     - An entry read again whose report has left, or that is resolved, is
       passed over. It stops counting in the third clock after its read, as
       a rejected entry does.
     - ``plan_arming`` (the directed case of a rejected entry between the
       armed and the shadowed entries, and its random chains with early
       detections).
   * - 102
     - An entry shadowed by the armed entry in the clock in which the entries
       that entry shadows were resolved was queued instead (finding 97) and
       counted one clock longer, so the next read came a clock late.
     - minor
     - Such an entry takes no place and is resolved in the next clock,
       which also keeps its aperture compare off the record writes.
     - ``plan_arming`` (two entries inside Z finishing their checks in
       consecutive clocks after the search time has passed Z's end).

The queue checker and the ordering harness were then brought up to the change
and run against its RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 22 8 26 40

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 103
     - Z is armed with a rejected entry X and shadowed entries behind it.
       ENABLE falls, Z is resolved while it is 0, the reports of Z and X
       leave and PLAN_CONS passes X, and the host commits X's slot again.
       When ENABLE returns and X's old place is read again, the released
       test, made against PLAN_CONS, took the wrapped index for an open
       entry and passed the new contents of the slot, which were then read
       a second time in their own turn.
     - critical
     - An entry read again counts as open only if its index lies between
       the release index and PLAN_PROD and it has no outcome.
     - Queue checker, ``plan_arming`` (entries read again whose reports have
       left, with and without their slots committed again).
   * - 104
     - A drop in the clock in which a waiting entry retires. The staying
       places are all cleared by the drop, so the shadow resolution saw no
       staying place and resolved every shadowed entry as not detected,
       also those of groups whose aperture had not passed.
     - major
     - No shadowed entry is resolved in the clock of a drop. They are all
       read again.
     - Queue checker, ``make formal`` (ordering task).
   * - 105
     - With the passed-aperture flags free, as in the ordering proof, a
       place could retire while a place ahead of it stayed, and the entries
       shadowed by the retiring place would fall into the group ahead. In
       the RTL the aperture ends rise along the queue, so the case needs the
       free flags.
     - minor
     - Only a prefix of the queue retires.
     - ``make formal`` (ordering task).

The ring was then read once more against the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 22 8 26 40

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 106
     - ``det_arm_ready`` reached the write enables of all 64 records through
       the take, the staying places and the shadow resolution, although a
       take never falls in a clock of shadow resolution. Synthesized alone
       with that input 800 ps into the clock, the unit had 971 late
       endpoints in the ideal-clock report, 822 of them from that input.
     - minor
     - The staying places of the shadow resolution are found from the
       places that do not retire. That a take or a late rejection never
       falls in a clock of shadow resolution rests on a reading of the ring,
       and no equivalence run was made of the change. The report-order proof
       and the plan tests passed on the changed ring.
     - ``make synth``, ``make pnr`` (``plan``).
   * - 107
     - Z is armed with S shadowed and N waiting. Z misses on ``e - 1`` in
       clock ``c``, its result arrives in ``c + 1``, S is resolved in
       ``c + 2`` and N is taken in ``c + 3``, one clock later than the
       specification said.
     - cosmetic
     - The specification gives the third clock. Candidate ``e`` arrives
       after the offer, so nothing is lost.
     - ``plan_arming`` (crowded nested entries).
   * - 108
     - An entry that the armed entry shadows in the clock its group is
       resolved is resolved in the next clock even when ENABLE has fallen,
       against the list of what ENABLE 0 stops.
     - cosmetic
     - The specification names the exception. Holding the entry instead
       would leave it without a group.
     - No directed case. The queue checker checks the resolution wherever
       it occurs.
   * - 109
     - "The last waiting entry" left open whether an entry resolved in that
       clock still counts. The ring takes the last place that stays, and a
       passing entry behind a retiring place takes a place of its own.
     - cosmetic
     - The specification says the last waiting entry not resolved in that
       clock.
     - ``plan_arming``, queue checker.
