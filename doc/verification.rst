Verification
============

Every test is a SystemVerilog testbench listed in ``dv/tests.list`` with its
file list, top module, tier and plusargs. ``make test`` runs the ``unit`` and
``top`` tiers in the simulator, ``make long`` the ``long`` tier. A test passes
when it prints ``TEST PASSED`` and exits with 0. Expected values come from the
reference model in ``model/`` or from the transmitted payload and channel
truth, never from the design. A test that fails today stays in the list and is
named in ``dv/known_issues.list`` with its reason and the failure it is
expected to show. It still runs, and that failure is reported without failing
the run, but any other failure of the test fails it (see Known issues).

Results
-------

The table gives every figure of the specification's targets and goals with
the make target that measured it. The README keeps one row per target of the
requirements. The reasons for every missed figure are in
``dv/known_issues.list``.

.. list-table::
   :header-rows: 1
   :widths: 26 18 40 16

   * - figure
     - target
     - measured
     - make target
   * - decoder loss at FER 1e-2, QPSK 1/3, K = 1,024
     - at most 0.25 dB
     - 0.090 dB, 2,000 bursts per point
     - ``make accuracy ACCURACY_ARGS="--only K=1024"``
   * - decoder loss at FER 1e-2, 16APSK 3/4, K = 1,024
     - at most 0.25 dB
     - 0.063 dB, 2,000 bursts per point
     - ``make accuracy ACCURACY_ARGS="--only K=1024"``
   * - decoder loss at FER 1e-2, QPSK 1/3, K = 6,144
     - at most 0.25 dB
     - 0.037 dB (spread 0.035 dB), 2,000 bursts per point
     - ``make accuracy ACCURACY_ARGS="--only K=6144"``
   * - decoder loss at FER 1e-2, 16APSK 3/4, K = 6,144
     - at most 0.25 dB
     - 0.010 dB (spread 0.005 dB), 2,000 bursts per point
     - ``make accuracy ACCURACY_ARGS="--only K=6144"``
   * - RTL decoder bit-exact to the model
     - 200 bursts
     - 200 distinct blocks of every size and MODCOD with the stopping rule,
       plus one block in each of about 150 decoder tests
     - ``make test`` (``dec_mix200``, ``dec_*``)
   * - LLRs bit-exact to the model at the top level
     - every burst
     - every symbol and LLR of the top-level runs and random traffic seeds with
       the probe, and the noise reference of each of their bursts against the
       floor model (196 of 196 in the top tier, 129 of 129 on four long seeds),
       symbols of 19 synchronizer runs with and without the frequency hold
     - ``make test`` (``top_llr_chain_*``, ``sync_model_*``,
       ``top_random_traffic_*llr_chain*``), ``make long``
   * - front-end conditioning bit-exact to the model at the top level
     - every sample
     - every conditioned sample of the DC runs (DC_CTRL.SHIFT 0 to 15, offsets
       up to 220 LSB stepped between and inside bursts, writes with samples in
       flight) and of the random traffic probe seeds, overrun discards included
     - ``make test``, ``make long`` (``top_llr_chain_dc_*``,
       ``top_random_traffic_*llr_chain*``)
   * - AGC gain inside planned bursts, entries armed, committed while ENABLE is
       0, behind a search and rejected
     - unchanged from START to the burst's end
     - unchanged in every span
     - ``make test`` (``top_llr_chain_agc_hold``, ``plan_hold``)
   * - DC removal loss at each MODCOD's threshold plus 1 dB, estimate settled
     - none in the requirements; the interface specification names SHIFT 10 to
       12 for traffic
     - at most 0.09 dB from SHIFT 10; no burst of 40 lost from SHIFT 4 (QPSK
       1/3), 5 (QPSK 3/4) and 7 (8PSK and 16APSK); the Es/N0 estimate at 15.4
       dB loses 1.0, 0.5 and 0.2 dB at SHIFT 7, 8 and 9
     - ``make dc-loss``, ``make dc-study``
   * - 8 iterations plus hand-over, K = 6,144, 8 engines
     - under 17,496 cycles
     - 15,052 cycles (41.8 us), 15,087 with the stop check on every natural
       half-iteration
     - ``make test`` (``iter_budget``, ``iter_budget_stop``)
   * - half-iteration length
     - L plus about 150
     - L + 118 natural, L + 129 interleaved, plus 5 clocks for the stop check
     - ``make test`` (``iter_budget``, ``iter_*`` checker)
   * - missed detection, -1 dB, 3 % offset, 2,000 bursts
     - at most 1 %
     - 8 (0.4 %)
     - ``make test`` (``detect_target``)
   * - false alarms, 5,000 noise-only apertures of 128 samples
     - at most 5
     - 2
     - ``make test`` (``detect_target``)
   * - false alarms, 5,000 noise-only apertures of 2,048 samples, the longest
       aperture of the interface, ``DET_K`` at 8,064
     - at most 5
     - 18 (3.6 per 1,000), missed
     - ``make test`` (``detect_target_2048``)
   * - false alarms per noise-only aperture in the detector model, running
       floor, ``DET_K`` at 8,064
     - at most 1e-3
     - 1.97e-4 at 128 samples (236 in 1,200,000), 7.87e-4 at 512 samples
       (236 in 300,000) and 3.13e-3 at 2,048 samples (235 in 75,000), missed
       there; one in 1,000 apertures of 2,048 samples needs ``DET_K`` 9,271
     - ``make false-alarms FALSE_ALARMS_ARGS="--apertures 1200000"``, ``make
       false-alarms FALSE_ALARMS_ARGS="--aperture 512 --apertures 300000
       --per-alarm 1000"``, ``make false-alarms FALSE_ALARMS_ARGS="--aperture
       2048 --apertures 75000 --per-alarm 1000"``
   * - false alarms per noise-only aperture of 128 samples in the detector
       model against the noise at the detector input, ``FLOOR_INIT`` at the
       floor of that noise, 200,000 apertures a level
     - at most 1e-3 from 25 LSB rms per component up (interface specification,
       section Front-end conditioning)
     - 2.25e-4 at 128, 2.45e-4 at 64, 2.4e-4 at 50, 2.75e-4 at 40, 2.95e-4 at 35, 3.3e-4 at
       30 and 4.75e-4 at 25 LSB rms, then 9.2e-4 at 20, 2.47e-3 at 16 and
       3.5e-2 at 13.2 LSB rms; apertures of 770 samples, 20,000 a level: 2.0e-3
       at 25 and 0.18 at 13.2 LSB rms
     - ``make false-alarms FALSE_ALARMS_ARGS="--apertures 200000 --noise-rms
       N"``, ``make false-alarms FALSE_ALARMS_ARGS="--aperture 770 --apertures
       20000 --noise-rms N"``
   * - throughput, 50 bursts of 16APSK 3/4, K = 6,144, 8-symbol guards
     - none dropped, last byte within 60 us
     - none dropped, worst 46.42 us on 3f504c9
     - ``make long`` (``top_throughput``)
   * - Es/N0 bias, -2 to 16 dB, reports with ESN0_REF set, bursts alone and
       back to back
     - within 0.3 dB
     - within 0.11 dB in the SNR unit, within 0.15 dB through the whole chain
       with a noise step between points
     - ``make long`` (``snr_demap_sweep``, ``top_snr_sweep_*``)
   * - Es/N0 standard deviation, -2 to 16 dB, reports with ESN0_REF set,
       alone and back to back
     - at most 0.5 dB
     - at most 0.30 dB at -2 dB and 0.22 dB elsewhere in the SNR unit, at most
       0.33 dB at -2 dB and 0.23 dB elsewhere through the whole chain
     - ``make long`` (``snr_demap_sweep``, ``top_snr_sweep_*``)
   * - fade flag from each MODCOD's FER 1e-2 point: unfaded bursts flagged, and
       bursts with a 30 dB fade of 56 symbols across the first, middle or last
       pilot block (centred or starting or ending at the block) left unflagged
     - at most 1 % each
     - met by every MODCOD but QPSK 1/3 from its traffic threshold; QPSK 1/3 at
       0.4 dB flags 1.8 % (K = 1,024) and 11.0 % (K = 6,144) of unfaded bursts
       and misses up to 3.2 %, missed; the unit bench flags none of 100 QPSK
       and 16APSK bursts from 2 dB and from 12.5 dB
     - ``make snr-study SNR_STUDY_ARGS="--flag --flag-k 1024 6144"``, ``make
       long`` (``snr_demap_flag``, ``snr_demap_sweep``, ``top_snr_sweep_*``)
   * - fade erasure, 30 dB fade of 56 symbols across a pilot block, from 2 dB
       above the FER 1e-2 point
     - at least 90 % of the faded symbols erased
     - 92.5 % for QPSK 1/3 at 2.4 dB, 99.9 % at 8 dB, 98.8 % for 8PSK 3/4 at
       12.3 dB and 99.9 % for 16APSK 3/4 at 14.5 dB; few or none at 1.2 dB, 2
       dB above the K = 1,024 point at the reset decoder setting, missed
     - ``make test`` (``snr_demap_fade``, ``top_fade_deep_*``), ``make erase-
       decode``
   * - blocks lost to the erasure, unfaded, from the FER 1e-2 point
     - none of 1,000
     - none for QPSK 1/3 at 0.4 and 2.4 dB, 8PSK 3/4 at 10.3 and 12.3 dB and
       16APSK 3/4 at 12.5 dB; 19 against 17 at -1 dB, missed
     - ``make erase-decode``
   * - decoding through a 30 dB fade of 56 symbols across a pilot block, 2 dB
       above the FER 1e-2 point
     - 99 of 100 bursts
     - QPSK 1/3 K = 1,024 at 2.4 dB: 95, 99 and 63 with the fade on the first,
       middle and last block; 8PSK 3/4 K = 2,048: none; 16APSK 3/4 K = 6,144:
       1, 4 and 80; the rate-3/4 codes cannot restore the fade with it erased
       either, missed
     - ``make fade-study``
   * - front-end loss against ideal symbols, 8PSK and 16APSK, K = 256 to 1,024,
       3 % offset, random timing
     - chain FER at most 1 % at the ideal FER 1e-2 point plus 1 dB (the random
       traffic's margin)
     - missed: before the lowered phase shifts of bursts without pilots, met by
       7 of 21 cases (losses 0.56 to 1.01 dB) and missed by all 12 cases
       without a pilot block (FER 1.3 % to 33 %, losses 0.94 dB to above 3 dB),
       8PSK 1/2 K = 1,024 (6.5 %) and 8PSK 2/3 K = 1,024 (1.1 %), 1,000 bursts
       a point; with them, of 400 bursts, 8PSK 4/5 and 16APSK 4/5 at K = 256
       fail 3 and 2, 8PSK 1/2, 2/3 and 16APSK 2/3 at K = 256 fail 115, 31 and
       26, 16APSK 2/3 and 3/4 at K = 512 fail 71 and 12
     - ``make frontend-loss``, ``make short-study``
   * - Es/N0 without the detector's noise reference, 16APSK 2/3 and 3/4 with
       pilot blocks, 10 to 14 dB, offsets up to 3 %
     - bias within 0.3 dB, standard deviation at most 0.5 dB
     - bias -0.13 to -0.27 dB, standard deviation at most 0.48 dB; 22 of 1,500
       bursts more than 1 dB off (70 before the decision estimate), 3 more than
       1.5 dB; 0.28 to 0.32 dB low at 15 and 16 dB and 0.64 dB spread for
       16APSK 4/5 K = 256, missed
     - ``make snr-study SNR_STUDY_ARGS="--chain --bursts 100"``, ``make long``
       (``snr_demap_sweep_no_ref``)
   * - whole-turn phase slips, QPSK 1/3, -1 dB, 3 % offset
     - under 0.2 % of bursts
     - 30 of 2,000 (1.5 %) in the bit-exact model with the hold of four blocks,
       32 of 3,000 (1.07 %) in the fixed-point study, 7 of 200 in the RTL (5
       before the noise-aware pilot test), missed
     - ``make sync-study SYNC_STUDY_ARGS="--model --bursts 2000"``, ``make
       long`` (``sync_lowsnr*``)
   * - whole-turn slips, the other eleven MODCODs at their FER 1e-2 points
     - under 0.2 % of bursts
     - 0 or 1 of 2,000 each in the study, 0 of 2,000 in the bit-exact model for
       QPSK 1/2, QPSK 2/3 and 8PSK 1/2
     - ``make sync-study``
   * - random top-level traffic
     - every seed passes
     - 17 seeds per landing, 1 of them failing as listed, and 36 in the long
       tier, 3 of them failing as listed; DC offsets with removal on in the
       front-end seeds; every build covered
     - ``make test``, ``make long`` (``top_random_traffic_*``)
   * - line and branch coverage, unit and top tiers
     - 90 % each
     - 99.1 % of the RTL's source lines (6,592 of 6,655, lcov), 91.7 % of
       branch points (10,749 of 11,728, verilator_coverage), 27 of 27 cover
       points, on c001960 (RTL of the release commit a1f95d2); the tool's own
       line figure, which counts each parameter set and testbench of a module
       apart, is 86.1 %
     - ``make coverage``
   * - slow-corner timing, default build
     - 2,777 ps (360 MHz)
     - met by the synthesis estimate with 6 ps to spare, 540,005 cells, on
       the release commit a1f95d2
     - ``make synth``
   * - 280 ps of margin at the slow corner
     - every path
     - met by the synthesis estimate of the clock shortened to 2,497 ps with
       3 ps to spare, on a1f95d2; the ideal-clock report of ``make synth``
       has 1,876 endpoints over 2,777 ps (worst -670.2 ps in erh_detect, 898
       of them in erh_sync) and 4,236 more over 2,497 ps, which the layout
       runs, not that report, sign off
     - ``make synth``, ``make synth-margin``
   * - layout of every unit: all nets routed, no DRC, no negative setup or hold
       slack at both corners
     - every run
     - 28 of 28 runs meet every check in one call on the release commit
       a1f95d2; worst setup 38.4 ps at WC (snr), worst hold 4.6 ps at BC
       (iter)
     - ``make pnr``
   * - routed netlists equal to their RTL
     - every run
     - all 28 routed netlists proven in both steps, on a1f95d2
     - ``make pnr``
   * - synthesized default netlist: ``decode_k1024``, and reset from an unknown
       state
     - pass, every control output known
     - both pass on the netlist of a1f95d2 (612,842 cells)
     - ``make gate``

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 18 64 18

   * - group
     - what is checked
     - tier
   * - ``detect_*``
     - detection at the true sample, floor rules and escape, capture ends, detection target, bit-exact against the model
     - unit, long
   * - ``detect_payload*``
     - strong payload ahead of an aperture, a blanked UW and a weak burst anywhere in its aperture, declared bursts and misses against the model's rule
     - unit, long
   * - ``sync_*``
     - symbol stream, truncation boundary, drops, low SNR
     - unit, long
   * - ``sync_model_*``
     - every symbol and the whole descriptor bit-exact against the synchronizer model, with input gaps, all four modulations, capture ends inside the pre-pass span, the UW and the payload, and detections one to three samples off the UW that clamp the pre-pass numerator at both signs
     - unit, long
   * - ``snr_demap_*``
     - Es/N0 and fade flag figures, LLRs against a float max-log, bit-exact chain against the model
     - unit, long
   * - ``snr_demap_chain_sync*``
     - SNR unit and demapper bit-exact on the symbols of the synchronizer model, LLR widths 6 and 5
     - unit
   * - ``siso_*``
     - one engine bit-exact against the model's half-iterations
     - unit
   * - ``iter_*``
     - decoding, hand-over and the cycle budget on every build
     - unit
   * - ``iter_budget_stop``
     - cycle budget of an 8-iteration block of 6,144 bits with STOP_ENABLE set, where every natural half-iteration waits for its stop result
     - unit
   * - ``dec_*``
     - LLR banks and decoder bit-exact against the model for all 32 sizes, five rates and every build
     - unit, long
   * - ``dec_stop_*``
     - early stop at high Es/N0 over rates, modulations, sizes with a short last window and every build, with truncated bursts and output stalls, iteration count against the model
     - unit
   * - ``dec_crc_*``
     - a CRC that passes while decisions still change, and blocks whose CRC fails, which run to a cap of 3 or 4 iterations with STOP_ENABLE set
     - unit
   * - ``dec_margin_index``, ``dec_stop_margin``
     - margin index at both clamps and on each side of every step against programmed thresholds, and the table's cap together with early stopping
     - unit
   * - ``dec_reconfigure``
     - CAP, STOP_ENABLE, EXT_SCALE, thresholds and margin table changed two clocks after every take apply from the next block only
     - unit
   * - ``dec_mix200``
     - 200 random blocks of every size and MODCOD around their waterfall, with early stopping and the margin table
     - unit
   * - ``qpp*``, ``llrbuf*``
     - interleaver addresses and lane network, depuncturing and bank states
     - unit
   * - ``plan_*``
     - entry store, start order and reserved register bits
     - unit
   * - ``ingest_dc``
     - DC removal and the fixed gain of the front end against the formulas of the interface specification at every DC_CTRL.SHIFT, at the rails, with the gain away from unity, with SHIFT written while a sample is in the pipeline, and across a reset
     - unit
   * - ``plan_hold``
     - AGC hold for every owned entry in ring order against the rule of the interface specification, with CTRL.ENABLE 0 and toggled, an entry waiting while an earlier one is searched, STARTs 100 samples apart and out of time order, rejected entries reported before their START and the report of the entry ahead at distances of 1 to 255 samples from the next START, a commit inside the lead, a reset and the wrap of the sample time, then 300 random entries
     - unit
   * - ``plan_arming*``
     - every read for the checks against the entry-word port of the plan, in ring order and in each clock in which fewer than three entries wait or are under check unless a host write or an occupancy read that waited two clocks takes the port, with a rejected entry counted for two clocks and a shadowed one for four, every entry that passes judged in the fifth clock after its read as waiting or as shadowed by the last waiting entry or the armed one, offers from the fifth clock after the read, from the clock after the take of the entry ahead, from the clock ENABLE is set, from the clock after a late rejection and from the clock after the entries shadowed by the armed entry are resolved, and never earlier, late rejections in the clock after the result and one per clock after it (two clocks of allowance where no result paces them), waiting entries whose aperture the search time has passed resolved as not detected in the clock after, with the entries they shadow, and those that finish their checks with it passed in the fifth clock after the read, at any place and several in one clock, while an entry is armed or while they are not late and never while ENABLE is 0, with their offers withdrawn and the next entry offered in the following clock, shadowed entries never offered and resolved with the entry they follow, or, when that entry leaves before its aperture has passed by a detection, a capture end, a result while ENABLE is 0 or a late rejection, dropped with every entry behind it in the first clock with ENABLE 1 and no entry armed, read again from the entry after it (entries rejected or resolved before take one read each and are not reported again) and the first of them offered in the sixth clock after the drop, where a drop that follows a late rejection is allowed in the clock of the rejection or the next, entries read again after a detection or a capture end offered before their first candidate, the entry that heads the queue when CTRL.ENABLE falls, if it was ever offered, offered again whenever it is not late, never offered late to a ready detector, and armed while ENABLE is 0 with no other offer, on chains of 12 to 20 entries with apertures of 1 to 5 samples resolved 4 to 8 clocks after each take, rejections of every reason between them, late entries alone and in runs with and without a bound in force, rejections waiting at the ring head, entries nested in earlier apertures behind a search time that steps one sample every four clocks, among them an entry starting at the end ``e`` of an aperture behind 1 to 30 entries inside it that end at ``e - 2``, ``e - 1`` and ``e``, with and without four entries rejected by check 1 between them, and behind entries inside a waiting entry that covers ``e``, which must be offered and armed by the clock before candidate ``e`` arrives, with the entries inside resolved as not detected by the clock after the search time shows ``e``, a detection early in an aperture with entries inside it on both sides of the burst's bound and a capture end inside an aperture, after which the entries inside are read again, offered in ring order and armed, a late rejection of a waiting entry with entries inside it, ENABLE cleared while entries wait inside the armed one, with a result detected at the end of the aperture, detected early or not detected while ENABLE is 0, entries rejected by the checks behind an entry that leaves early, which must never be armed nor reported twice, also after the ring has gone round, entries inside the armed one that finish their checks after the search has passed its end, nested entries that pass while ENABLE is 0, entries that reach the checks with their aperture passed under a bound ahead of the search time and entries across the end of the armed one that the search passes while they wait, a reset with entries waiting and a write in the first clock after it, then 300 random entries with nested ones, 200 more planned a few apertures ahead of the stepping search time with detections, and 500 in chains of one to three apertures end to end with up to 40 entries nested in each, check rejections among them and detections early or late in the apertures, each random phase closed by a few draws aimed at the events its floors count (late rejections at a result with an entry behind that is not late, entries inside and across the end of the armed entry, some holding an entry of their own, that the search passes before or at its result, detections at the end of a short aperture with entries across its end, entries planned behind the search with and without a bound in force, and chains with an early detection or with claimed aperture ends), one report per entry in ring order throughout, with the UW time and metric of every detected burst, across the wrap of the sample time on seed 2 and on the MAX_K = 2,048 build on seed 3. After a further reset, an entry inside the armed one that passes its checks in the clock in which the armed entry's result reaches the plan, with no entry waiting, must take a place and be offered from the next clock, and is armed there after an early detection, resolved as not detected after a result at the aperture's end and rejected as late after a result whose search time has passed the bound. When the detector takes a waiting entry in that clock, the entry must be shadowed by it, and an entry that passes one clock before the result is shadowed by the armed entry, dropped and read again after an early detection and resolved with it otherwise. Two entries rejected by check 1 behind an armed entry that is resolved early while ENABLE is 0 must take one read each and be passed over when ENABLE returns and the entries behind the armed one are read again, after their reports have left and their slots were either written and left uncommitted or committed again across the wrap of the 7-bit ring index, in which case the new entries in those slots are checked once, in ring order. The same entries are passed over with one read each when the first one's report has begun to leave but not finished as ENABLE returns, so that PLAN_CONS still points at it (its last beat in the clock of that read, one clock later or 60 clocks later, and with a second rejected entry whose record has not been taken). In ``plan_arming_enable_held`` ENABLE falls while the next entry (START 64 samples after that of the armed one, APLEN 2,000, MODCOD 0, K = 256) is offered, and the armed entry's search time then passes that START with no bound in force. Three cases follow: a result whose bound (a UW 63 samples after the armed START plus the burst length of 924) lies beyond the search time, after which the entry must be armed in the clock after the result with ENABLE still 0, a result that leaves it late, after which it must be rejected with reason 7 once ENABLE returns and the entry behind it offered, and ENABLE set while it is late ahead of a result that moves the bound, after which it must be armed in the clock after the result. In a fourth case ENABLE falls only after the offer was withdrawn as late, and the entry must again be armed in the clock after the result that moves the bound beyond the search time, with ENABLE still 0
     - unit
   * - ``plan_counters``
     - CNT_OVERRUN and CNT_SATURATION counted past 2^16 and 2^17 on random events, a clear while the lower half is full, and the registered wrap flag of every counter against its lower half
     - unit
   * - ``top_*``
     - whole block: decoding, back-to-back bursts with backpressure, rejects, a rejected entry reported while the host holds back the response to its PLAN_PROD write, registers, resets, sample spacing, ``tlast``, drops, CRC failures, throughput, impairments
     - top, long
   * - ``top_llr_chain_*``
     - samples entering the detector against the front-end model run on the samples at the input port, and LLRs entering the LLR buffer inside ``erh_top`` against the model chain from the samples that entered the detector, and the noise reference that the SNR unit takes with each burst against the floor model on the same samples, on decodes, back-to-back bursts, drops, ``tlast``, impairments, pilot fades, the fade erasure, back-to-back bursts of three pilot blocks that keep all their symbols until their frequency choice at the largest FREQ_PILOTS (``top_llr_chain_hold_buffer``), 8PSK, 16APSK and LLR widths 5 and 7 (see Front-end conditioning)
     - top
   * - ``top_llr_chain_dc_removal``, ``top_llr_chain_dc_sweep*``
     - DC offsets of 0 to 220 LSB on I and Q, stepped between bursts and in the middle of a burst, under every DC_CTRL.SHIFT from 1 to 15 and the bypass: every conditioned sample and LLR equal to the model chain's, and the burst decoded where the setting keeps the loss small
     - top, long
   * - ``top_llr_chain_dc_writes``
     - DC_CTRL written to 0, 8 and 9 while samples stream, 500 samples apart: every conditioned sample equal to the model with each setting taken from one of the samples in flight, and a burst decoded after them
     - top
   * - ``top_llr_chain_agc_hold``
     - AGC enabled, entries committed with CTRL.ENABLE 1, committed while it is 0, behind a long empty aperture and rejected behind a held report: one gain from START to the end of every planned burst and over the first 256 samples of the rejected entry, and every burst decoded
     - top
   * - ``top_early_stop``, ``top_margin_caps``, ``top_no_stop``
     - iteration count of every decoded and CRC-failed report against the cap from its own ESN0 and the stopping rule, three half-iterations on clean blocks, exact caps from programmed thresholds and margin table, STOP_ENABLE at 0
     - top
   * - ``top_aperture_edges``, ``top_fade_pilot``, ``top_phase_noise``
     - UW on the first and last sample of 1, 2, 128 and 2,048-sample apertures, a 30 dB fade across a pilot block (fade flag set and an outcome that matches the payload), Wiener phase noise of 200 Hz to 1 kHz linewidth
     - top
   * - ``top_aperture_abut*``
     - two abutting entries committed 1,500 samples ahead of their START, the burst 8 dB above its decoding threshold with its first UW symbol centred 0.15 to 0.25 sample after the boundary (the later entry decodes it with UW_TIME on the boundary, the earlier one is not detected) or 0.3 before it (the earlier entry decodes it)
     - top
   * - ``top_short_aperture``
     - three abutting entries committed together 1,500 samples ahead, the middle one of one sample, with the UW centred 0.17 and 0.24 sample after the START of the last: only the last entry decodes it, with UW_TIME on its START and TIMING within 0.2 sample of the truth
     - top
   * - ``top_short_aperture_random*``
     - eight random chains a seed on the default, two-engine and 2,048-bit builds, each an entry of 100 to 500 samples, one to three entries of one sample (or one of 2 to 6 samples, or one followed by an entry rejected for its MODCOD) and an entry of 100 to 300 samples with the UW centred 0.17 to 0.8 sample after its START, 8 dB above its decoding threshold: only the last entry decodes it, with UW_TIME on its START
     - top
   * - ``top_nested_entries``
     - four chains committed together 1,500 samples ahead, each an entry Z, one or three entries whose apertures lie inside Z's and an entry B that starts at Z's end, with the UW centred 0.20 to 0.69 sample after B's START: every entry but B is not detected, and B decodes the burst with UW_TIME on its START and TIMING within 0.2 sample of the truth
     - top
   * - ``top_nested_entries_random*``
     - eight random chains a seed on the default, two-engine and 2,048-bit builds, each an entry Z of 300 to 1,500 samples, one to three entries nested inside it (in half the chains ending 0 to 5 samples short of Z's end, at most two of them on its end or one sample short of it) and an entry B of one sample or 2 to 300 samples at Z's end, with the UW centred 0.17 to 0.25 or 0.35 to 0.8 sample after B's START, 8 dB above its decoding threshold: every entry but B is not detected, and B decodes the burst with UW_TIME on its START
     - top
   * - ``top_nested_crowd``
     - three chains, each after a reset and committed 1,500 samples ahead of Z. The first has six entries nested inside Z that end two samples short of its end ahead of B (MODCOD 2 at 12.0 dB). The second has three nested entries ending two samples short and four entries rejected for their MODCOD ahead of a one-sample B (MODCOD 11 at 21.2 dB). The third has three nested entries ending on Z's end or one sample short of it ahead of B (MODCOD 7 at 17.5 dB). The UW is centred 0.17 to 0.21 sample after B's START. Every nested entry and Z must be reported not detected, the rejected ones with reason 1, and B must decode the burst with UW_TIME on its START and TIMING within 0.2 sample of the truth
     - top
   * - ``top_nested_crowd_random*``
     - 16 random chains a seed on the default, two-engine and 2,048-bit builds, each an entry Z of 400 to 1,500 samples, up to 12 entries nested inside it (ends spread over the last 12 samples of Z, most of them on its last three samples, or each nested inside the one before), or an entry W across Z's end with entries nested inside W, then up to four entries rejected for their MODCOD and an entry B of one sample or 2 to 300 samples at the end of Z or W, with the UW centred 0.17 to 0.25 or 0.35 to 0.8 sample after B's START, 8 dB above its decoding threshold: every entry but B not detected or rejected with its reason, and B decodes the burst with UW_TIME on its START
     - top
   * - ``top_nested_reread*``
     - chains committed with one PLAN_PROD write 1,500 samples ahead of an entry Z of up to 2,048 samples that leaves before its aperture has passed, so that the plan reads the entries nested inside it again. Z either decodes a burst 1 to 150 samples after its START or is cut by a ``tlast`` inside its aperture, with the next capture following at once or up to 3,000 clocks later. The nested entries end inside Z's burst, on its bound or a sample either side of it, or across the capture end, and an entry N that starts 8 to 120 samples after the bound, or in the next capture, holds its own burst, followed by entries inside N, entries between N's end and Z's, and in half the chains one to four entries rejected for their MODCOD (most of them of one sample) among them. An entry B at Z's end holds the last burst, and every burst lies 8 dB above its decoding threshold. Every burst must be decoded by the entry it was placed in, with UW_TIME on the sample before its UW centre and the transmitted payload, and every other entry is not detected or rejected with reason 1. The directed test runs four chains after a reset with TIMING within 0.2 sample of the truth, and the random one 16 chains a seed on the default, two-engine and 2,048-bit builds
     - top
   * - ``top_rearm_enable``
     - three chains, each after a reset and committed 1,500 samples ahead of an entry Z with entries nested inside it that end no later than Z's end. CTRL.ENABLE is cleared 100 samples after the commit, while an entry is armed, and set again once it has resolved. When Z finds nothing, its three nested entries are rejected with reason 7 once ENABLE is set, because the search has passed Z's bound, and the next entry, whose START lies 134 samples behind the input when ENABLE is set, decodes a UW two samples after that START. When Z decodes a burst 40 samples into its aperture and ENABLE returns under that burst, the nested entries under the bound are not detected and the one beyond it decodes its own burst. An entry Z that is offered behind an entry A when ENABLE falls is armed once A resolves and decodes its burst with ENABLE still 0. Every burst is decoded with UW_TIME on the sample before its centre, TIMING within 0.2 sample of the truth and the transmitted payload. STATUS.ARMED is checked when ENABLE is cleared and again before it is set, together with the reports that have left by then, and the counters, IRQ_STATUS and ``irq`` with REJECTED enabled after each chain
     - top
   * - ``top_rearm_late``
     - two chains in which an entry Z with entries nested inside it is rejected with reason 7 at the head of the queue. In the first, Z is committed into an idle plan 740 samples after its START. In the second, Z waits behind an entry A when ENABLE is cleared, A resolves with ENABLE 0, and the search passes Z's START before ENABLE is set. An entry nested inside A keeps Z from being offered there. The nested entries whose START the search has passed are rejected with reason 7 too, and the nested entry whose START lies 134 samples behind the input at the commit or when ENABLE is set decodes a UW two samples after that START. An entry at Z's end holds the last burst. The checks are those of ``top_rearm_enable``
     - top
   * - ``top_rearm_random*``
     - eight random chains a seed on the default, two-engine and 2,048-bit builds, two of each kind of the directed tests: Z finding nothing while ENABLE is 0 with one to four entries inside it, Z decoding a burst 1 to 150 samples into its aperture while ENABLE is 0 with one to three entries under the bound and one beyond it with its own burst, Z committed late, and Z late behind an entry that holds one or two entries and resolves while ENABLE is 0. The entry after the drop starts up to 3 samples later than in the directed tests, an entry at the end of Z holds the last burst, and every burst lies 8 dB above its decoding threshold
     - top
   * - ``top_esn0_gain_move``
     - GAIN_INIT down 6 dB and back with the AGC disabled, six QPSK 1/2 bursts at 10 dB after each write: ESN0_REF by the rule below and every report with ESN0_REF set within 0.9 dB of the channel Es/N0 (the target's 0.3 dB bias and four standard deviations of one estimate)
     - top
   * - ``top_esn0_gain_reset*``
     - FLOOR_INIT at the noise after a reset and GAIN_INIT written 6 dB down with the AGC disabled after 142 to 1,462 samples of noise (823 in the first draw of seed 1), four noise draws per seed, then ten QPSK 1/2 bursts with K = 256 at 10 dB, 4,000 samples apart, each in a 50-sample aperture: ESN0_REF by the detector's rule of two skipped and eight taken blocks after the move, every report with ESN0_REF set within 0.9 dB of the channel Es/N0, and over those reports a mean error within the 0.3 dB bias plus four standard deviations of the mean and a standard deviation of at most 0.5 dB
     - top
   * - ``top_fade_erase``
     - QPSK 1/3 bursts with K = 1,024 at -1, 3 and 8 dB, each with a 30 dB fade of 56 symbols centred on pilot block 1, 2 or 3: every payload symbol whose erasure window lies inside the fade erased and none whose window lies clear of it, fade flag set, and the transmitted payload decoded at 3 and 8 dB
     - top
   * - ``top_fade_deep_*``
     - QPSK 1/3 with K = 1,024, 8PSK 3/4 with K = 2,048 and 16APSK 3/4 with K = 6,144, 2 dB above the FER 1e-2 point of each, with a 30 dB fade of 56 or of 12 symbols centred on the first, a middle or the last pilot block, and unfaded: the fade flag set exactly on the faded bursts, every LLR equal to the model chain's, and the transmitted payload decoded wherever the decoder model decodes such bursts with the faded symbols erased (see Deep fades)
     - top, long
   * - ``top_frontend_loss_*``
     - 8PSK 1/2 and 2/3 with K = 256 and 16APSK 2/3 with K = 512, bursts alone 1 dB above the ideal FER 1e-2 point with a 3% offset and random timing: every LLR equal to the model chain's, each outcome equal to the decoder model's on those LLRs, and the CRC failures held to the 1 dB goal (see Front-end loss)
     - top, long
   * - ``top_builds_*``
     - BUILD register and four short decodes, one CRC-failed, on each build other than the default
     - top
   * - ``top_random_traffic_*``
     - random streams of planned bursts with invalid, late and empty entries, ``tlast`` cuts, backpressure and stalls that drop bursts, register rewrites, ENABLE toggles and a reset, every report, payload, counter and bank against the plan model and the transmitted payload, on some seeds with the LLR probe, every seed with the simulation copies of the formal properties (see Random traffic)
     - top, long

The cover points of the test plan are ``cover property`` statements in
``dv/checkers/erh_cover.sv``, bound to ``erh_top``: every outcome leaving the
block, every reject reason, all three banks busy, a drop, a truncation, an
input overrun and a saturated sample, a detection and a miss, output
backpressure, a decoder held at the hand-over, a decoder take and the
interrupt. Three more watch the iteration count at the decoder's hand-over:
a block that stopped early, a block that ran its full cap of at least two
iterations with STOP_ENABLE set, and a block that ran to a cap from the
margin table below CAP. The checker forms the cap from the descriptor and the
``cfg_*`` levels at ``iter_take``. ``make coverage`` requires every cover point
to be hit.

Bound checkers
~~~~~~~~~~~~~~

The properties of each unit are concurrent assertions in ``dv/checkers``. A
checker is bound with ``bind`` to the module it watches, so a testbench runs
it by naming its file in the file list, and it sees every instance of that
module. A failed assertion fails the test in the simulator and under
Verilator.

=========================== =================================== ====================== =========
file                        bound to                            unit testbenches       top level
=========================== =================================== ====================== =========
``erh_top_checker.sv``      ``erh_top``                                                yes
``erh_cover.sv``            ``erh_top``                                                yes
``erh_ingest_checker.sv``   ``erh_ingest``                      ingest                 yes
``erh_detect_checker.sv``   ``erh_detect``                      detect                 yes
``erh_sync_checker.sv``     ``erh_sync``                        sync                   yes
``erh_demap_checker.sv``    ``erh_demap``, ``erh_snr``,         SNR and demapper       yes
                            ``erh_snr_erase``
``erh_llrbuf_checker.sv``   ``erh_llrbuf``                      LLR buffer, decoder    yes
``erh_qpp_checker.sv``      ``erh_qpp``                         QPP, decoder           yes
``erh_iter_checker.sv``     ``erh_iter``                        decoder, cycle budget  yes
``erh_out_checker.sv``      ``erh_out``                                                yes
``erh_ram_1r1w_checker.sv`` ``erh_ram_1r1w``                    plan                   yes
``erh_plan_checker.sv``     ``erh_plan``, ``erh_plan_ring``     plan                   yes
``erh_axil_checker.sv``     ``erh_plan``                        plan                   yes
``erh_formal_props.sv``     ``erh_llrbuf``, ``erh_plan_ring``   LLR buffer             yes
=========================== =================================== ====================== =========

The top-level file list binds every checker, so every top-level test runs
them on the build that its parameters select. The plan testbenches bind the
plan and AXI4-Lite checkers from their own top modules, and
``erh_plan_bind.sv`` binds them for the top level. The checker of the queue of
validated entries is bound to ``erh_plan_ring`` in ``erh_plan_checker.sv``
itself, so every file list that holds that file runs it.

The queue checker keeps a model of the reads, the four stages of the checks,
the waiting entries with their aperture ends, the shadowed entries with the
entry each one follows, the armed entry and the outcome of every slot, and
compares the ring with it in every clock. It takes the check results, the
passed-aperture flags and the bound from the ring, whose flags it checks
against the search time, and decides alone which entry is shadowed, which
shadowed entries are resolved, when a rewind falls and from which entry the
reads resume. An entry shadowed by the armed entry in the clock in which the
armed entry's group is resolved joins no group and must be resolved in the
next clock. The checker also requires the aperture ends to rise along the
queue and to lie beyond that of the armed entry while it is armed and entries
shadowed by it wait. An entry queued after the armed entry's result may end
earlier, and it must then be resolved no later than that group. Every
shadowed entry must lie in the group of a waiting or armed entry whose flag is
set. An entry read again passes only if it was committed and had no outcome
when it reached the second stage, where the ring judges it, and every
committed entry must stay in the checks, the queue, a group or at the
detector until it has exactly one outcome.

Two properties are narrower at the top level than in the unit testbenches,
and the checker gives the reason beside each. The read and write of one row
of ``erh_ram_1r1w`` in the same clock is checked only where the wrapper uses
macros, because the engine stacks of the decoder core read the entry they
overwrite on purpose behind a bypass register and the flip-flop form returns
the stored word. The AXI4-Lite checker in ``erh_plan`` leaves the host's
reset rule to ``erh_top_checker``, because the host is reset by ``rst_n``
while the plan unit takes the synchronized reset two clocks later.

The gate-level testbench binds ``erh_top_checker`` alone. The synthesized
netlist is flat, so the units and internal signals that the other checkers
bind to do not exist in it.

Random traffic
~~~~~~~~~~~~~~

The random traffic test (``+ERH_TEST=random_traffic``) plans a stream of
bursts from its seed (``+ERH_SEED``), plays it through ``erh_top`` and checks
it with the scoreboard of the directed tests, with the plan model and the
transmitted payload as the truth. ``+ERH_BURSTS`` sets the number of bursts on
air and ``+ERH_RESET`` adds a reset. ``+ERH_DENSE`` raises the rates of the
mixed-in items to the dense figures of the table below. ``+ERH_SPACING`` plays
each capture with regular, jittered or grouped sample spacing, drawn from a
generator of its own so that the stream itself is unchanged, and lets the
input FIFO drain for 32 clocks before each capture because a grouped capture
starts with a group of consecutive samples. The host commits entries ahead of
their apertures as the ring has room, in ring order, while the input plays.
With ``+ERH_TIGHT`` it holds each entry that expects a search until 64 to 575
samples before its aperture opens, a margin drawn from a third generator.
With ``+ERH_TOGGLE`` half of the gaps of 3,000 samples or more behind a whole
burst of 1,000 samples or more clear CTRL.ENABLE 100 samples after the burst
and set it again up to 1,000 samples later. Such a gap holds no late or empty
entry, and the next aperture opens at least 600 samples after ENABLE returns,
so every outcome stays as planned.

``+ERH_SLOTS`` adds pairs of bursts whose captures end a short time after
their UW, back to back, each followed by a burst that must decode, so that
several bursts with truncated captures pass the SNR unit and the demapper
close together (``top_random_traffic_slots_seed9``).

Every report is checked for ESN0_REF by the rule of the interface
specification wherever that rule decides it without the model: 0 while
SNR_REF.ENABLE is clear, 0 for a burst whose START lies before the noise
after a reset can hold eight block means, and 1 where the unoccupied noise
before START must already hold them, at the nominal noise and the reset
SNR_REF with the AGC and DC removal untouched. A FLOOR_INIT written within 10%
of the noise's filter output power stands for the nominal noise. After an
AGC_CTRL.GAIN_INIT move written with the AGC disabled, the rule counts the
blocks completed from the move to the first symbol by stepping through the
committed occupancy, skips two and asks for eight more, as the detector
chapter gives it. A rejected entry whose report
leaves after sample START has entered the block counts as occupied but is never
taken to cover a burst, because the testbench cannot tell whether the floor had
reached START by then. Other reports are left open and counted by reason.
Where the LLR probe runs, ESN0_REF, ESN0 and FADE of every decoded and
CRC-failed report are compared with the model chain. The directed
tests ``top_esn0_ref_cold`` (bursts after a reset and after a second reset,
then a burst once the reference is ready), ``top_esn0_ref_disabled`` (ENABLE
clear, then set) and ``top_esn0_ref_warm`` (six MODCODs with the reference
ready) demand the bit. ``top_descriptor_slots`` plays two bursts whose
captures end shortly after their UW and a third that must decode.

The Es/N0 sweeps ``top_snr_sweep_qpsk`` and ``top_snr_sweep_16apsk`` take
the bias and standard deviation of each point over the SNR unit's descriptors
with ESN0_REF set, and print how many were set and clear beside the figures
over every measured burst. A point fails when fewer than nine in ten of its
bursts give a descriptor with ESN0_REF set. The run also fails unless the
reference is known to be ready after the settling at the nominal noise before
the first point. With the AGC and DC removal off nothing empties it
afterwards, so ESN0_REF must be set on every measured burst whose reference
age, counted from the last block that must have completed before START, stays
below AGE_FULL.

``+ERH_FRONT`` draws the front end of the run from a generator of its own.
The AGC and DC removal are each enabled in half of the runs, DC removal with
a constant offset on both components of every sample. A share of the bursts
arrive loud enough to reach the ADC rails, and after the stream a run of
samples in consecutive clocks overruns the input FIFO. The registers are
written before the noise floor settles and again in the first clocks after a
reset. With DC removal a 6,000-sample capture with the offset follows the
settling, so that the estimate converges before the first aperture.

``+ERH_OVERRUN`` plays, in half of the gaps of 3,000 samples or more behind a
whole burst, a run of samples in consecutive clocks 200 samples after the
burst, drawn from a generator of its own. The source then reads CNT_OVERRUN
and skips as many planned samples of the gap as the input FIFO kept, so that
every later sample keeps its planned time. Such a gap holds no late or empty
entry, and the next aperture opens at least 800 samples after the run. A
wrong count therefore moves every later burst off its planned time, which the
UW_TIME and TIMING checks catch.

Every burst draws its MODCOD from all 12, its block size from the listed sizes
up to the build's ``MAX_K``, its Es/N0 uniformly from the decoding threshold of
its MODCOD (see below) to 16 dB, its frequency offset uniformly within 3% of
the symbol rate and its fractional timing uniformly within one sample. 6% of
the bursts carry an inverted CRC bit and are drawn at least 1 dB above their
threshold. The stream is drawn as follows:

================================ ================================================================
item                             draw
================================ ================================================================
gap to the next UW               the 8-symbol guard (30%, dense 50%), 16 to 2,000 samples (40%,
                                 dense 20%), 2,000 to 8,000 samples (30%)
aperture width                   1 to 16 (20%), 17 to 256 (50%), 257 to 2,048 samples (30%)
aperture position                any that holds the UW, starts after the previous entry and ends
                                 before the next UW, which lets it open inside the previous burst
invalid entry                    before 15% (dense 40%) of the bursts: MODCOD 12 to 15, an
                                 unlisted size, a size above ``MAX_K``, APLEN 0, APLEN above
                                 2,048, or a start not later than the reference start
late entry                       in 40% (dense 80%) of the gaps of 3,400 samples or more,
                                 committed 1,224 samples after both its start and the end of the
                                 previous burst
entry with nothing on air        in 40% (dense 80%) of the gaps of 1,200 samples or more, 200
                                 samples clear of the previous burst and 400 ahead of the next UW
``tlast`` cut                    in 10% (dense 30%) of the bursts over 400 samples, from 300
                                 samples after the UW to 20 samples past the filter tail
register rewrite                 in 25% (dense 60%) of the gaps, within its first half: ITER_CAP
                                 with STOP_ENABLE (CAP 4 to 16), EXT_SCALE (12 to 16) and one to
                                 three MODCOD_THRESH words (-4 to 12 dB)
output readiness                 from each burst on, a stall over the next 6 to 8 bursts (12%,
                                 dense 25%) or a ready probability of 5% to 100% (30% of the
                                 rest)
reset                            with ``+ERH_RESET``, at a random clock in the first half of the
                                 stream
AGC (``+ERH_FRONT``)             enabled in 50% of the runs, AGC_TARGET 160 to 210, SHIFT 6 to 10,
                                 GAIN_INIT 256; the step rounds down, so with these targets the
                                 gain falls well below 256 (to about 113 in seed 34)
DC offset (``+ERH_FRONT``)       in 50% of the runs, -200 to 200 on I and Q, with DC_CTRL.SHIFT
                                 10 to 12, which settles at 8 before the drawn value is written
loud burst (``+ERH_FRONT``)      5% to 20% of the bursts, drawn per run: QPSK of any rate at 20 to
                                 26 dB, clipped at the rails by the sample quantizer
overrun run                      12 to 48 samples in consecutive clocks, after the stream
                                 (``+ERH_FRONT``) and in gaps (``+ERH_OVERRUN``)
================================ ================================================================

The margin table is written once after every reset with non-decreasing caps
from 4 to 16. After the reset the second half of the stream offers its first
sample and a CTRL write in the first clock, and samples run on while the
registers are written. A UW on the first or last sample of its aperture takes
its timing from 0.25 to 0.75 sample, to avoid a candidate that noise moves
across the aperture edge. The burst after a ``tlast`` cut has its aperture in
the next capture, because an aperture open at ``tlast`` ends as not detected.

The scoreboard holds every report to the outcome that the plan model predicts
at commit, in ring order, with these additions:

* Where the LLR probe runs, every burst's outcome comes from the model
  decoder. ``dv/top/model_decode.py`` decodes the LLRs that the probe recorded,
  which the model chain has already matched, with the iteration cap, stopping
  rule and EXT_SCALE in force when the block was taken. The report must then
  carry the model's outcome, payload and half-iteration count. CRC failed is
  accepted only where the model's decode fails too, and decoded is required
  where the model decodes.
* Where the probe does not run, a burst drawn less than 1 dB above its
  threshold, or a loud burst, may end CRC failed instead of decoded, and its
  payload is then not compared. Every other decoded burst must match its
  payload bit for bit.
* Every register write opens a new decoder setting. A block is taken after the
  last sample of its burst has arrived and before the first beat of its
  report. A setting is a candidate when it may have been in force inside that
  window, which runs from the start of its own write to the end of the next
  one. With one candidate the setting is decided, and the iteration count
  must be one that the stopping rule allows under it, or in the model decode
  exactly the model's count. With several, one of them must give that result.
* A drop is accepted in place of a decoded, CRC-failed or truncated outcome
  only when at least three earlier detected bursts began their report no
  earlier than 64 clocks before the first UW sample of the dropped burst
  entered the block. A bank is returned once its hard decisions are in the
  payload buffer, which is before the first beat of its report, and the bank
  request follows the last UW sample, which arrives over 500 clocks after the
  first. With fewer than three such bursts a bank was free, so the drop
  fails.
* A stall over the detection of 6 bursts to decode must drop at least one of
  them, because the two payload-buffer halves and the three banks hold five.
* CNT_SATURATION must equal the number of samples sent since the last reset
  with I or Q at -2,048 or +2,047, counted from the words of the captures.
  The overrun run carries no such sample, so the discarded samples do not
  change the count.
* AGC_GAIN is read 40 samples after the UW start and 200 samples before the
  end of every burst of 600 samples or more. For a decoded or CRC-failed burst
  whose entry was committed before its UW, the two reads must agree, because
  the entry then covered the burst from its commit to its report and the gain
  never changes inside a planned burst.
* An overrun run starts after 128 clocks without input, when the input FIFO
  is empty, so its first 8 samples enter the FIFO, and the conditioning takes
  at most one sample every four clocks. A run of N samples must therefore
  raise CNT_OVERRUN by N - 8 - ceil(N / 4) to N - 8, SAMPLE_TIME must then
  equal the samples sent less those lost, and IRQ_STATUS must hold OVERRUN at
  the end.
* Every 500 to 3,500 clocks one outcome counter, PLAN_CONS or the PENDING
  field of STATUS is read while traffic runs. It must lie between the reports
  collected before the read and one more than those collected after it,
  because the testbench takes a packet up to a clock after its last beat.
* After the stream the sink is stalled and the ring is filled to 64 entries
  with entries that validation rejects. STATUS must then show 64 pending, and
  a PLAN_PROD write one further and a write to an owned entry must be refused
  with SLVERR and change nothing. The sink is then released.
* At the end STATUS must show every bank free, no entry pending and the ring
  empty. CNT_DETECTED, the outcome counters and PLAN_CONS must match the
  reports since the last reset, CNT_OVERRUN must hold the value read after the
  overrun run (zero without one) and IRQ_STATUS must hold exactly the causes
  of those reports and of the overrun. ``irq`` must then follow a random
  IRQ_ENABLE.
* Every committed entry must be reported before the input has been idle for
  200,000 clocks.
* The cycle watchdog is set from the stream once it is drawn, and the test
  prints the limit with its parts. The parts are counted as if nothing
  overlapped: the samples up to the later of the last aperture's end and the
  last capture sample at four clocks each, the decoding of every burst at the
  largest cap in force, four report beats for every entry and ``K / 64``
  payload beats for every burst at the lowest ready probability drawn, the
  drawn stalls, and the overrun runs and input FIFO drains. A block with lane
  length ``L = K / ENGINES`` and cap ``N`` is allowed
  ``2 N (L + 150) + 5 (N - 1) + L + 1`` clocks, which are the half-iteration
  bound and the stop-check wait of the decoder core chapter and the hand-over
  of ``L`` words. The sum is raised by 50% and by 100,000 clocks for the
  ring fill and the checks at the end. The cap is the largest MARGIN_TABLE
  entry written before the stream, and 16 for the stream after a reset, whose
  table is written later. ``+ERH_WATCHDOG`` overrides the limit, and an
  expiry fails the test.

The fields FREQ, TIMING, ESN0 and FADE are held to the tolerances of the
directed tests, and FADE to the transmitted truth at every Es/N0. The checks
have these limits:

* The drop rule counts a bank as busy until the first beat of its report,
  which is later than its return. Behind a stall three reports usually wait,
  so a drop while a bank is already free can still pass there.
* With several candidate settings, a block taken with the wrong one passes
  when both give its result. Dense seeds write often, and about half of their
  blocks have several candidates.
* EXT_SCALE is checked only through the model decode on the probe seeds. At
  the Es/N0 drawn, most blocks stop after three half-iterations under any
  EXT_SCALE from 11 to 16, so a wrong scale is seen mainly on bursts near
  their threshold.
* The specification does not fix the clock in which the conditioning takes a
  sample from the FIFO, so the loss of a run is known only within the bounds
  above. Within them the source follows the block's own count, and the later
  bursts check that count only through their times.
* Where the probe runs, the conditioned samples are compared with the
  front-end model (see Front-end conditioning). Elsewhere the AGC gain and
  the DC estimate are seen only through detection, decoding and the measured
  fields.

The top tier runs eight seeds of 10 to 16 bursts, which took 96 s in all, one
core each, under ``make test``: two on the default build, one with a reset, one
on the ``MAX_K = 2,048`` build, one with dense items and drawn spacing, one
with ENABLE toggles, one built from ``formal/top_props.f`` and one with the
LLR probe, which compares every synchronizer symbol and LLR with the model
chain. Seven more seeds of 12 to 16 bursts took 107 s in all: five with
``+ERH_FRONT`` (seeds 31 to 35), one of them with a reset and one with the LLR
probe, and two with ``+ERH_OVERRUN`` (seeds 44 and 45), one of them with a
reset. Seed 625 (43 s) runs like seed 35 with the AGC drawn on. Its gain falls
from 256 to 66 and restarts the noise reference 36 times, the last of them a
clock before a completed block. The long tier runs 26 seeds of 40
to 80 bursts over every build, fifteen of them dense, six with
``+ERH_TIGHT``, four with ``+ERH_TOGGLE``, one built from
``formal/top_props.f`` and one with the LLR probe. Since the top-level file
list binds the simulation copies of the formal properties in every test, the
seeds built from ``formal/top_props.f`` differ from the others only in their
seeds. Seven of them (seeds 306, 317, 318, 411, 420, 612 and
613) were added because they failed in exploratory runs. Ten more long seeds
(36 to 43, 46 and 47) run with ``+ERH_FRONT`` on every build except
``ENGINES = 4``, with ``+ERH_OVERRUN`` or with the LLR probe. A seed that
fails stays in the list and is named in ``dv/known_issues.list`` with its
reason.

``+ERH_TEST=traffic_case`` narrows a failure. It plays one burst of given
parameters, or with ``+ERH_LEAD_MODCOD`` a burst behind a leading one, alone in
its capture and repeated, and counts the bursts that fail a check. In a
``+ERH_FRONT`` run, ``+ERH_NO_AGC``, ``+ERH_NO_DC``, ``+ERH_NO_DC_REMOVAL``,
``+ERH_AGC_SHIFT``, ``+ERH_AGC_TARGET`` and ``+ERH_DC_SHIFT`` change one part of
the drawn front end, and ``+ERH_VERBOSE`` prints every burst whose gain moved.

Decoding thresholds
^^^^^^^^^^^^^^^^^^^

The threshold of a MODCOD is the Es/N0 at which the fixed-point decoder of the
model reaches FER 1e-2 on K = 256 with ideal symbols through AWGN, 8 engines,
4 iterations and EXT_SCALE 12, the weakest setting that the test writes, at
the LLR width of the build. ``make traffic-thresholds`` measures it at 5, 6 and
7 bits with 300 bursts per 0.25 dB step, fits log10 FER as a straight line over
the steps with some but not all bursts in error, rounds the crossing up to
0.1 dB and writes one table per width: ``dv/top/erh_traffic_thresholds.svh``
for 6 bits and ``erh_traffic_thresholds_llr5.svh`` and
``erh_traffic_thresholds_llr7.svh`` beside it. It then decodes 1,000 bursts at
the threshold plus 1 dB. The random traffic test takes the table of its
build's ``LLR_WIDTH``. The 5 and 7-bit tables took 23 and 7 minutes on three
cores of a shared machine, and the 6-bit table was not measured again with
them.

====== ============== ================== ====================================
MODCOD modulation     threshold (dB)     bursts failed at threshold + 1 dB
                      5 / 6 / 7 bits     5 / 6 / 7 bits, of 1,000 each
====== ============== ================== ====================================
0      QPSK 1/3       0.4 / 0.4 / 0.4    0 / 0 / 0
1      QPSK 1/2       2.7 / 2.7 / 2.7    0 / 0 / 0
2      QPSK 2/3       5.1 / 5.1 / 5.1    0 / 0 / 0
3      QPSK 3/4       6.3 / 6.2 / 6.2    0 / 0 / 0
4      QPSK 4/5       6.7 / 6.6 / 6.6    0 / 0 / 0
5      8PSK 1/2       6.1 / 6.1 / 6.1    0 / 0 / 0
6      8PSK 2/3       9.0 / 9.0 / 9.0    0 / 0 / 0
7      8PSK 3/4       10.3 / 10.3 / 10.3 0 / 0 / 0
8      8PSK 4/5       11.4 / 11.0 / 11.0 1 / 0 / 0
9      16APSK 2/3     11.3 / 11.0 / 11.0 0 / 0 / 0
10     16APSK 3/4     12.7 / 12.5 / 12.5 1 / 0 / 0
11     16APSK 4/5     13.3 / 13.2 / 13.2 0 / 0 / 0
====== ============== ================== ====================================

The table is measured in the weakest setting on the shortest block. Larger
blocks, more iterations and an EXT_SCALE nearer 16 are expected to decode at
least as well, which was not measured separately. The synchronizer, the
Es/N0 estimate and the demapper are not in this figure, and a CRC failure of a
burst 1 dB or more above its threshold is a test failure where the probe does
not run. At 5 bits one of 1,000 bursts failed 1 dB above the thresholds of
MODCOD 8 and 10.

Front-end conditioning
~~~~~~~~~~~~~~~~~~~~~~

The LLR probe also records every sample transferred at the input port, the
overrun pulses and the AGC step pulses, and the front-end settings
(DC_CTRL.SHIFT, AGC_CTRL.GAIN_INIT and CTRL.AGC_ENABLE) each time one of them
changes, with the counts of transferred and conditioned samples at that
clock. ``dv/top/llr_chain.py`` runs the transferred samples through the
front-end model of ``model/erh_model/front.py`` before the rest of the chain
and compares the result with the samples entering the detector:

* With the AGC disabled every conditioned sample must equal the model's. A
  transferred sample that the model cannot match is taken as discarded only
  within 32 samples of an overrun pulse, and no more of them than there were
  overruns.
* With the AGC enabled the DC-removed samples come from the model, and the
  gain of each conditioned sample is bounded from it. The samples are split
  into the fewest runs of one gain each. The first run must hold GAIN_INIT,
  and there must be no more runs than AGC step pulses. An adapting gain
  leaves no exact value to tell a discarded sample by, so the comparison ends
  32 samples ahead of the first overrun, and at most 100 conditioned samples
  may remain unchecked. The random traffic plays its overrun run after the
  stream, so only that run is left out.
* A test may list spans of samples in ``holds.txt`` beside the probe file.
  One gain must then explain every sample of each span.
* The floor model behind the noise reference takes the plan's occupancy
  answer of each floor step and the AGC gain of the clock in which that
  step's block reaches the reference, three clocks after the answer. At one
  sample per four clocks the gain step of the floor step before lands between
  the two, and the detector judges that move before the block (Detector
  specification, section Noise reference).
* A setting that changes while samples are in the front end applies from one
  of the samples in flight. With the AGC disabled the check takes the first of
  them from which the new setting explains the next 512 conditioned samples,
  and fails when none does. With the AGC enabled such a change cannot be
  placed and fails the check, so the tests change AGC settings with the input
  idle. A reset after the first sample also fails it.

The DC tests play each burst alone in its capture behind a noise capture with
the offset in force, long enough for the estimate to settle
(``16 x 2^SHIFT`` samples, at least 2,000). A SHIFT above 8 is entered from an
estimate settled at 8, because the estimate is kept when SHIFT changes between
nonzero values. A change of offset between bursts falls in that noise
capture, or 4,500 samples ahead of the UW, and a step of 20 LSB falls in the
middle of a burst. ``top_llr_chain_dc_sweep`` runs QPSK 1/3 with K = 1,024 at
6 dB, and its ``_8psk`` and ``_16apsk`` variants 8PSK 3/4 with K = 2,048 at
13 dB and 16APSK 3/4 with K = 2,048 at 16 dB, with the step inside the burst
below SHIFT 10. A burst must decode at SHIFT 10 and above with the UW at least
``4 x 2^SHIFT`` samples after the last change of offset, and with DC removal
bypassed and no offset, which is where the interface specification keeps the
loss small. Any other burst may end with any outcome, while its samples and
LLRs are still compared.

``make dc-study`` gives those settings. It decodes 40 bursts a case through
the model chain at the traffic threshold plus 1 dB, with an offset of
(200, -80) LSB settled at each SHIFT. The table gives the bursts decoded at
each DC_CTRL.SHIFT, and a blank was not run:

====== ===== ===== === === === === === === === === =======
MODCOD K     Es/N0 1   2   3   4   5   6   7   8   9 to 15
====== ===== ===== === === === === === === === === =======
0      1,024 1.4   0   28  38  40  40  40  40  40  40
3      1,024 7.2           33  39  40  40  40  40
7      2,048 11.3          0   16  38  39  40  40
10     2,048 13.5  0   0   0   0   28  39  40  40  40
11     2,048 14.2          0   0   19  39  40  40
====== ===== ===== === === === === === === === === =======

Every reference case without offset and with DC removal bypassed decodes 40
of 40. Below SHIFT 5 for QPSK and 7 for 8PSK and 16APSK the estimate follows
the burst itself and removes enough of the signal to lose bursts.

At high Es/N0 the estimate's own noise, which grows with the signal power,
costs more. With the Es/N0 taken from the burst alone (``make dc-study
DC_STUDY_ARGS="--cases 9:768 --margin 4.4 --shifts 0,7,8,9,10,12
--no-reference"``), 16APSK 2/3 with K = 768 at 15.4 dB decodes 40 of 40 at
every SHIFT, but its mean Es/N0 falls from 15.66 dB without DC removal to
14.67, 15.18, 15.45, 15.62 and 15.58 dB at SHIFT 7, 8, 9, 10 and 12. The
random traffic draws Es/N0 up to 16 dB and loud bursts above 20 dB, and
takes SHIFT 10 to 12.

The AGC hold test sets AGC_TARGET to 300 with AGC_CTRL.SHIFT 3 and places
every START after a quiet stretch of the longest burst plus 1,500 samples,
because a crossing freezes the floor, and with it the AGC, for the longest
burst. Entries committed with CTRL.ENABLE 0 have ENABLE set 60 samples after
their START, while the detector is still short of it, and cleared 50 samples
later. The rejected entry (MODCOD 12) waits behind the report of the burst
before it, which a stalled sink holds until 600 samples after its START. The
case behind a long search cannot tell a hold on the armed entry alone from
the hold on every owned entry, because the samples ahead of the next START
lie in the searched entry's occupancy, where the floor takes no step. On a
hold that looks only at the armed entry the test fails on the three entries
committed while ENABLE is 0 and on the rejected entry, with gain steps from
the first sample after START.

Deep fades
~~~~~~~~~~

Every goal on the fade flag, the fade erasure and decoding through a deep fade
is judged from the FER 1e-2 point of the burst's MODCOD and block size with
the decoder at its reset setting, which is the Es/N0 at which a user of the
block loses 1% of unfaded bursts. A goal stated from 2 dB above the point is
judged there and above. ``make fade-points`` measures the points, and the
deep-fade tests, ``make fade-study``, ``make snr-study`` and
``make erase-decode`` read them from the include it writes. The thresholds of
the random traffic test hold for K = 256 at the weakest decoder setting and
are not used for any fade goal. They lie 1.2 dB (QPSK 1/3), 1.6 dB (8PSK 3/4)
and 1.4 dB (16APSK 3/4) above the points of the deep-fade cases.

The deep-fade test (``+ERH_TEST=fade_deep``) plays one burst alone in its
capture with every register at its reset value. ``+ERH_MODCOD`` and
``+ERH_KBITS`` choose the case, and ``+ERH_FADE`` the fade: ``first``,
``middle`` or ``last`` puts a 30 dB fade of 56 symbols on that pilot block and
the 24 symbols either side of it, and ``none`` leaves the burst unfaded.
``+ERH_FADE_SYMBOLS=12`` narrows the fade to the pilot block and 2 symbols
either side. The middle block of a burst with ``P`` pilot blocks is block
``floor(P / 2)``, counted from 0. Fewer than 24 payload symbols follow the
last pilot block, so a 56-symbol fade there runs past the end of the burst
and covers the tail bits of the code. The frequency offset is drawn within
0.5% of the symbol rate and the timing within one sample, and every deep-fade
test runs the LLR probe. The same seed gives the same burst and noise with and
without the fade.

The burst is sent 2 dB above the FER 1e-2 point of its case. The fade flag
must be set exactly when the burst is faded, and every synchronizer symbol and
LLR must equal the model chain. The burst must be decoded with its
transmitted payload where the decoder model, given such bursts with the LLRs
of every faded payload symbol set to zero, fails at most 10% of them. Where
the model fails more, no receiver can be expected to decode the burst, and
CRC failed is accepted in its place. A decoded payload must match bit for bit
in either case. The other report fields are held to the tolerances of the
directed tests, with the mean power of the faded burst in the Es/N0 truth.
The test prints the erased payload symbols, inside the fade and in all, and
leaves the check of the erasure to ``top_fade_erase``.

``make fade-points`` measures the points on the decoder model with ideal
symbols through AWGN, 6-bit LLRs, 8 engines and the decoder at its reset
setting (8 iterations, EXT_SCALE 16, STOP_ENABLE set). It steps by 0.5 dB
while most of 40 bursts fail and then by 0.1 dB with 200 bursts a step, until
two steps pass without an error. It fits log10 FER as a straight line over
the steps with some but not all bursts in error and rounds the crossing up to
0.1 dB. A step ends early once 40 of its bursts have failed. At the test
point it decodes 200 bursts unfaded and 200 with each fade erased, a fade
ending early once 21 have failed, which already puts it above 10%. The table
is written into ``dv/top/erh_fade_points.svh``. The target also measures the
point of every MODCOD at K = 1,024 and K = 6,144, the sizes of the fade flag
study, in the same way and writes it into the same include.
``--only MODCOD:K`` measures some cases again and keeps the others as the
include has them.

The last seven columns give the FER of the decoder model at the test point,
unfaded and with each fade of 56 or 12 symbols erased. A figure of 0.967 is a check that stopped
after 29 of 30 bursts had failed. Only 3 payload symbols follow the last pilot
block of the 16APSK case, so its last 56-symbol fade takes 27 payload
symbols, not 48.

===================== ======== ========== ======= ====== ====== ====== ====== ====== ======
case                  FER 1e-2 test point unfaded first  middle last   first  middle last
                                                  56     56     56     12     12     12
===================== ======== ========== ======= ====== ====== ====== ====== ====== ======
QPSK 1/3, K = 1,024   -0.8 dB  1.2 dB     0.000   0.000  0.000  0.010  0.000  0.000  0.000
8PSK 3/4, K = 2,048   8.7 dB   10.7 dB    0.000   1.000  1.000  1.000  0.000  0.000  0.000
16APSK 3/4, K = 6,144 11.1 dB  13.1 dB    0.000   0.967  0.967  0.035  0.000  0.000  0.000
===================== ======== ========== ======= ====== ====== ====== ====== ====== ======

The include also holds the point of QPSK 1/3 with K = 6,144, -1.0 dB,
measured with 100 bursts a step
(``FADE_POINTS_ARGS="--only 0:6144 --bursts 100 --jobs 1"``). The points of
the other MODCODs with K = 1,024 and K = 6,144 have not been measured, and
``make snr-study`` stops on a case without a point.

A 56-symbol fade on the first or a middle pilot block takes the channel
values of 48 consecutive payload symbols. The code has no channel
interleaver, so at rate 3/4 these are about 108 (8PSK) and 144 (16APSK)
consecutive trellis positions with no systematic bit and only the kept parity
of the other encoder, and the decoder model fails such bursts. A higher Es/N0
does not help: with 8PSK 3/4 it failed 200 of 200 bursts at 20 dB for each
fade position (``dv/top/fade_points.py --at 7 2048 20``). This is the bound
of a rate-3/4 code on an air interface without a channel interleaver, which
is kept as it is. QPSK 1/3 loses 32 positions and decodes. The 56-symbol fades of 8PSK, where the decoder model failed every burst,
therefore check the report of a burst that cannot be decoded: CRC failed, with
the fade flag set and the measured fields within their tolerances. Those of
16APSK on the first and the middle block, where the model decoded one burst of
30, accept either outcome, and a decoded payload must match. A 12-symbol fade takes 4
payload symbols, which the decoder model recovers in every case, so the
narrow fades judge decoding through a faded pilot block on all three cases.

The allowances of ``top_fade_pilot`` and ``top_fade_erase`` for their
56-symbol fades agree with this rule. With the fade erased, the decoder model
fails 96% of 8PSK 2/3 bursts with K = 2,048 at 14 dB faded on pilot block 2
(``--at 6 2048 14``), and 7% to 8% of QPSK 1/3 bursts with K = 1,024 at -1 dB
faded on pilot block 1, 2 or 3 (``--at 0 1024 -1``), where the unfaded FER is
1%. Those bursts may end CRC failed. At 3 dB it fails none of 200 on any
pilot block (``--at 0 1024 3``), so the QPSK bursts at 3 and 8 dB must decode.

``make fade-study`` runs the three cases through the model chain. Each burst
comes from the model transmitter with a 30 dB fade of 56 symbols centred on
the first, a middle or the last pilot block, an offset of up to 0.5% and
random timing and phase, 2 dB above the point of its case. It goes through
the matched filter, synchronizer, SNR and demapper models and the decoder
model at the reset registers. Each burst is decoded as the SNR unit leaves
it, and again with every payload symbol demapped and the faded ones set to
zero, which leaves the synchronizer's share of the losses. The table gives
the bursts decoded both ways, those whose faded pilot block the synchronizer
took as faded, those with the fade flag set, the CRC failures (in
parentheses those with the flag set), the median over the bursts of the
worst phase error over 32 released symbols away from the fade, the bursts
whose worst error exceeds 45 degrees, the share of the faded payload symbols
that the unit erased and the other payload symbols that it erased. QPSK 1/3
and 8PSK 3/4 ran 100 bursts a case (``FADE_STUDY_ARGS="--processes 1"``) and
16APSK 3/4 the first 40 of the same bursts
(``FADE_STUDY_ARGS="--cases 10:6144 --bursts 40 --processes 2"``).

=========== ====== ===== ======= ======== ======== ===== ========= ====== ===== ====== ======
case        Es/N0  pilot decoded decoded, pilot    flag  CRC       phase  over  faded  others
            (dB)   block         fade     taken as set   failed    (deg)  45    erased erased
                                 erased   faded          (flag)           deg
=========== ====== ===== ======= ======== ======== ===== ========= ====== ===== ====== ======
QPSK 1/3    1.2    0     89      97       96       99    11 (10)   25.4   6     67.9%  855
QPSK 1/3    1.2    2     95      97       98       99    5 (4)     26.3   3     71.0%  960
QPSK 1/3    1.2    5     64      87       97       100   36 (36)   29.8   18    60.3%  676
8PSK 3/4    10.7   0     0       0        100      100   100 (100) 15.6   5     98.9%  212
8PSK 3/4    10.7   1     0       0        100      100   100 (100) 8.0    0     99.3%  219
8PSK 3/4    10.7   2     0       0        100      100   100 (100) 7.4    0     98.9%  207
16APSK 3/4  13.1   0     0       0        40       40    40 (40)   13.2   0     99.4%  57
16APSK 3/4  13.1   3     2       2        40       40    38 (38)   8.2    0     99.4%  46
16APSK 3/4  13.1   7     27      31       40       40    13 (13)   8.2    0     100.0% 53
=========== ====== ===== ======= ======== ======== ===== ========= ====== ===== ====== ======

QPSK 1/3 is K = 1,024, 8PSK 3/4 K = 2,048 and 16APSK 3/4 K = 6,144. No case
decodes 99 of 100 on every block. Every 8PSK 3/4 burst ended CRC failed with
the fade flag set, and so did every failing 16APSK 3/4 burst (40, 38 and 13
of 40), so the report of such a burst tells the user that the fade took it. At 1.2 dB the erasure took 60% to 71% of the
faded QPSK symbols, against 90% (SNR estimator and demapper, section Fade
erasure results). With the fade erased the chain loses 3, 3 and 13 of 100
QPSK 1/3 bursts, against FER 0, 0 and 1% of the decoder model on ideal
symbols in the table above, so most of that loss is the synchronizer's. On
the last block the payload after the last pilot has no later pilot to
correct its phase. The synchronizer specification's deep-fade study ran the
same bursts 1.2 to 1.6 dB higher, at the traffic thresholds.

The last block of QPSK 1/3 was traced at 2.4 dB, where it decoded 63 of 100
bursts against 76 on the model of dbc49fe, before the present fade flag,
erasure and noise-aware pilot test. The same 100 bursts went through both
models. The pilot residuals were the same in 94 of them, and the others
differed by pilot blocks taken as faded. 23 bursts decoded before and fail
now, and 10 failed before and decode now, 9 of them because the fade is now
erased where its noise had been demapped. 22 of the 23 decode again when the
erasure is held to the faded symbols. 35 of the 37 failures are a single
wrong bit, and in each of the 8 looked at it was bit 1,011 of the block. The
fade takes payload symbols 1,512 to 1,541, that is the
trellis steps from 1,008 on and the tail. With f1 = 31 and f2 = 64 the
interleaver puts the parity of the second encoder for bit 1,011 at step
1,005, in payload symbol 1,508. The 24-symbol windows that end inside the fade
and hold a few clean symbols also read as faded at this Es/N0, so the
erasure took clean payload symbols before the fade in 82 of the 100 bursts
(5 in the median, 777 in all), and it took symbol 1,508 in 21 of the 23.
Bit 1,011 then has no channel value left, and the trellis alone does not
recover it. The erasure's reach of up to 23 symbols beyond a fade is a
property of the design, so the cause is listed and not fixed here.
Before this change the study's column with the fade erased zeroed the fade
on top of the unit's erasures, so it also carried these clean symbols and
gave 64 where the synchronizer's share is 94.

The top tier runs seed 1 of each of the 21 tests and the long tier seeds 2
and 3. Each of the 63 took 2 to 8 s on the shared 8-core machine, run two at a
time by ``dv/run_tests.py``, and the 21 of the top tier 75 s in all.

Front-end loss
~~~~~~~~~~~~~~

The front-end loss is the Es/N0 that the matched filter, synchronizer, SNR
unit and demapper cost against ideal symbols at FER 1e-2. The random traffic
test lets a burst fail its CRC only within 1 dB of its threshold, so the goal
is a chain FER of at most 1% at the ideal FER 1e-2 point plus 1 dB.

``make frontend-loss`` measures it for every 8PSK and 16APSK MODCOD with
K = 256, 512 and 1,024. Each burst comes from the model transmitter with a
frequency offset of 3% of the symbol rate (random sign), random timing within
one sample and random phase, and is decoded in the decoder setting of the
traffic thresholds (4 iterations, EXT_SCALE 12, 8 engines, 6-bit LLRs) with
STOP_ENABLE set. The chain runs the matched-filter, synchronizer, SNR and
demapper models with every other register at its reset value, with the
detection at the true UW sample and the 12-bit D of the filtered UW. The
ideal path demaps the transmitted payload symbols plus the same channel noise,
taken through the matched filter at the true symbol instants, with the max-log
demapper and the true Es/N0. Both paths decode the same payload and noise.

The ideal curve starts 1.5 dB below the traffic threshold of the MODCOD and
steps by 0.25 dB with 1,000 bursts a step, a step ending early once 100 bursts
have failed, until a step has at most 2 failures. log10 FER is fitted as a
straight line over the steps at or below FER 0.5, as for the traffic
thresholds, and the crossing of FER 1e-2 is taken from the fit. The chain then
runs 1,000 bursts at the ideal point plus 1 dB. Where its FER there is at most
0.1, the chain's curve follows from the ideal point upwards in the same steps,
for at most 3 dB, a step ending early once 100 bursts have failed, until a
step has at most 2 failures. Its crossing is fitted in the same way, and only
where a step lies at or below FER 1e-2. Every failing burst of the chain
is written to ``build/frontend_loss/failures.txt`` with its timing error, the
residual frequency of the descriptor and the phase of the last 32 UW symbols
against the truth, the phase of its last 32 symbols and the frequency fitted
over its last 128, the worst phase of a 32-symbol window, its pilot blocks
taken as faded, the error of its Es/N0 estimate and the outcome of the ideal
path. ``digest.txt`` beside it gives their medians per step.

The table gives the ideal point, the chain's FER over 1,000 bursts at the
ideal point plus 1 dB, and the chain's point and the loss. The payload column
gives the payload symbols and, in parentheses, the pilot blocks of the burst.
The chain's curves of 8PSK 1/2 with K = 256 and 16APSK 2/3 with K = 512 were
run 3 dB up with ``--all-curves`` in spite of their FER at the goal and
ended there at FER 8.3% and 2.3%, so no crossing was fitted for them.

========== ===== ================ ========== ============ ========== =========
MODCOD     K     payload (pilots) ideal (dB) FER at +1 dB chain (dB) loss (dB)
========== ===== ================ ========== ============ ========== =========
8PSK 1/2   256   175 (0)          5.66       0.330        > 8.66     > 3.00
8PSK 2/3   256   132 (0)          8.56       0.087        10.57      2.01
8PSK 3/4   256   118 (0)          9.89       0.022        11.23      1.34
8PSK 4/5   256   111 (0)          10.74      0.013        11.80      1.06
16APSK 2/3 256   99 (0)           10.72      0.057        12.76      2.04
16APSK 3/4 256   89 (0)           12.34      0.016        13.49      1.15
16APSK 4/5 256   83 (0)           12.96      0.015        13.90      0.94
8PSK 1/2   512   346 (1)          5.31       0.010        6.31       1.00
8PSK 2/3   512   260 (1)          8.03       0.002        8.59       0.56
8PSK 3/4   512   232 (0)          9.45       0.068        11.39      1.94
8PSK 4/5   512   218 (0)          10.26      0.031        11.75      1.49
16APSK 2/3 512   195 (0)          10.36      0.207        > 13.36    > 3.00
16APSK 3/4 512   174 (0)          11.80      0.076        14.05      2.25
16APSK 4/5 512   163 (0)          12.55      0.048        14.15      1.60
8PSK 1/2   1,024 687 (2)          5.08       0.065        7.59       2.51
8PSK 2/3   1,024 516 (2)          7.84       0.011        8.74       0.90
8PSK 3/4   1,024 460 (1)          9.23       0.006        10.24      1.01
8PSK 4/5   1,024 431 (1)          10.15      0.003        10.90      0.75
16APSK 2/3 1,024 387 (1)          10.17      0.010        11.18      1.01
16APSK 3/4 1,024 345 (1)          11.67      0.003        12.27      0.60
16APSK 4/5 1,024 323 (1)          12.40      0.007        13.08      0.68
========== ===== ================ ========== ============ ========== =========

The traffic thresholds lie 0.16 to 0.44 dB above the ideal points at
K = 256. They are rounded up to 0.1 dB and come from 300 bursts a step with
noise drawn per symbol, and their fit takes every step below FER 1, where
this one stops at FER 0.5.

Every case without a pilot block misses the goal, with FER 1.3% to 33% at
the goal and losses of 0.94 dB to more than 3 dB, and so does 8PSK 1/2 with
K = 1,024 (2.51 dB), whose last 175 payload symbols follow its last pilot
block. The other cases with pilot blocks meet it, except 8PSK 2/3 with
K = 1,024 at 1.1%, with losses of 0.56 to 1.01 dB. Of the 9,789 failures of
the chain over all steps, 192 also failed on the ideal path.

In the cases without a pilot block the failures at the goal have a timing
error within 0.07 sample and a phase within 1 degree over the last UW symbols
(medians), but the descriptor frequency is 2.3 to 4.9e-4 cycles per symbol
off the truth, and the frequency fitted over the last 128 symbols of the
burst is the same error with the opposite sign (correlation -0.94 over the
330 failures of 8PSK 1/2 with K = 256). The decision-directed loop thus takes
out almost none of the frequency error that the UW leaves, and the phase at
the end of the burst is 8 to 35 degrees off (medians), beyond half the point
spacing in 90% of those 8PSK 1/2 failures. One failing burst in all had a
pilot block taken as faded, and the Es/N0 estimate was within 0.4 to 1.1 dB
(medians).

The chain's curves of 8PSK 3/4 and 16APSK 2/3 with K = 1,024 flatten near 1%
(0.6% at 1 and 1.25 dB above the ideal point for 8PSK 3/4), so the
straight-line fit puts their crossings 1.01 dB above the ideal point although
their FER at 1 dB meets the goal.

The front-end loss tests (``+ERH_TEST=frontend_loss``) play
``+ERH_BURSTS`` bursts of ``+ERH_MODCOD`` and ``+ERH_KBITS`` alone at the ideal
point of the table plus 1 dB, from ``dv/top/erh_frontend_points.svh``, which
``make frontend-points`` writes. Each burst has a frequency offset of 3% of
the symbol rate with a random sign and random timing. The test writes ITER_CAP
4 with STOP_ENABLE and EXT_SCALE 12 and runs the LLR probe, so that every LLR
must equal the model chain's and each report must carry the outcome, payload
and half-iteration count of the decoder model on those LLRs. A CRC failure
is accepted as an outcome, but CNT_CRC_FAILED must not exceed the smallest
count that a FER of 1% exceeds with a probability below 0.001, which is 1 of
4 bursts and 2 of 8. The top tier runs 4 bursts of 8PSK 1/2 with K = 256 and
the long tier 8 bursts of each of the two other cases, all with seed 1.

At seed 1 every LLR and every outcome of the three tests equals the model's.
8PSK 1/2 fails its count with 3 CRC failures in 4 bursts, as the decoder
model does on the same LLRs, in the simulator and under Verilator
(``make test``, ``make coverage``), and 8PSK 2/3 and 16APSK 2/3 pass with 1 in
8 each. On a handful of bursts the count is a weak
check: at the chain's FER of 33%, 8.7% and 20.7% at these points, runs of 4,
8 and 8 bursts stay within it with probabilities of 60%, 97% and 78%.

Known issues
------------

``dv/known_issues.list`` names each test that fails today, with the reason
and the failure that the test is expected to show. An entry starts at the
beginning of a line with the test's name, followed by the reason. One or more
indented lines below it hold the word ``expect`` and a pattern, which is a
Python regular expression:

.. code-block:: text

   top_fade_hold slots 3 and 4 (QPSK 1/3, K = 1,024, -1 dB, ...) decode but raise no fade flag ... (make test)
       expect slot 3: no fade flag on a burst faded across a pilot block$
       expect slot 4: no fade flag on a burst faded across a pilot block$

A name that is not a test of ``dv/tests.list`` stands for a missed target, a
missing feature, a limit of the tests or a failure seen on a seed outside the
test list. It has a reason and no ``expect`` line, and the runners do not
judge it. The list is read before any test runs, and the run stops with a
message if an indented line is not ``expect`` with a pattern, a pattern does
not compile, a name is listed twice, a name with ``expect`` lines is not a test
of ``dv/tests.list``, or a test of ``dv/tests.list`` is listed without one.

The patterns are searched in the failure lines of the test's log. These are
the lines by which a testbench, a host model or the simulator reports a failed
check:

=============================== ==============================================
source                          failure line
=============================== ==============================================
top-level testbench, host model ``ERROR ...``
unit testbenches                ``check failed: ...``, ``mismatch: ...``,
                                ``survey: ...``
LLR and SNR probes              ``TEST FAILED: ...`` with a message
simulator of ``make test``      its error, fatal and fault reports, whose
                                forms the tool include gives (``tools/``)
Verilator (``make coverage``)   ``%Error ...``, ``%Fatal ...``
=============================== ==============================================

A failed assertion of a bound checker, ``$error``, ``$fatal`` and the
watchdogs of the testbenches all print such a line. The closing line by which
a testbench counts its failures (``N checks failed``) is counted apart.

A listed test that fails is reported as ``KNOWN`` and leaves the run's result
unchanged only if all of the following hold:

* its prep commands pass, its model is built (``make coverage``) and it ends
  within the wall-clock limit
* it exits with 0 or with the simulator's code for a failed check, which is 1
  for both simulators
* its log holds exactly one verdict line, ``TEST FAILED``, and no
  ``TEST PASSED``
* every failure line except the closing count matches one of its patterns
* every pattern matches at least one failure line
* the closing count is not larger than the number of the other failure lines,
  because the unit testbenches print only their first 20 or 40 failures

Otherwise the test is reported as ``FAIL`` and fails the run. The output gives
its reason, its patterns and each line or condition beyond them, the first 20
of them. A hang, a watchdog, a checker's assertion, a crash that leaves no
verdict line, and a payload, outcome or register mismatch that no pattern names
therefore fail the run although the test is listed. A listed test that passes
is reported as ``PASS`` and counted with the passed tests, with a note to
remove it from the list, and does not fail the run. ``make test``,
``make long`` and ``make coverage`` judge known issues alike. Under Verilator
a run stops at its first ``$error``, which the testbenches raise after their
verdict line.

A pattern names the failed check and the slot, burst or Es/N0 point of the
failure. A count that measures the miss is left open (``\d+``), and register
values that follow from a known CRC failure are written out, so the test
stays known while the count moves, but a failure of another check or case
fails the run. The checks of a listed test that pass are held to passing in
this way. Counts can differ between the two simulators, because the unit
testbenches draw their noise from the simulator's own generator
(``snr_demap_fade`` misses the flag on 5 of 100 faded bursts in the simulator
and on 6 under Verilator). Every pattern was taken from a run of its test with
``make test`` or ``make long``, and those of the ``unit`` and ``top`` tiers
were also met under ``make coverage``. ``tb_sync`` stops at its first failed check unless ``+survey`` is
given, so in ``sync_fade_track`` the checks after the listed phase error are
not run.

Formal proofs
-------------

Two properties of the block are checked on the RTL with SymbiYosys: the
ownership of the LLR banks in ``erh_llrbuf`` and the order of the report
records in ``erh_plan_ring``. Both are proven for all time. Each proof has a
harness in ``formal/`` that instantiates the unit, drives its inputs as free
signals and constrains them by the interface contract of the architecture
specification. The properties
are immediate assertions, because the proof front end takes no concurrent
SVA. The same properties are written again as concurrent SVA in
``dv/checkers/erh_formal_props.sv``, which is bound to both units and checks
them in every simulation that includes it (see Simulation copies).

``make formal`` runs every task below. A task passes only when SymbiYosys
reports PASS. A failed, undecided or aborted task fails the target.

======================== ============== ============================ ============ ===========
task                     unit           method                       result       run time
======================== ============== ============================ ============ ===========
``llrbuf_own safety``    ``erh_llrbuf`` unbounded, abc pdr           PASS         16 s
``llrbuf_own progress``  ``erh_llrbuf`` unbounded, abc pdr           PASS         49 s
``llrbuf_own reach``     ``erh_llrbuf`` cover, depth 40              all reached  4 s
``plan_order order``     ``erh_plan``   unbounded, k-induction,      PASS         77 to 131 min
                                        depth 1, bitwuzla
``plan_order reach``     ``erh_plan``   cover, depth 18              all reached  2 min
======================== ============== ============================ ============ ===========

The run times were measured on a shared 8-core machine. ``plan_order order``
spends nearly all of its time in one query of the inductive step, which needs
one to two hours of processor time. It took 85 min (62 min of processor time)
beside the other targets of ``make ci`` on 4d3b235, 131 min (111 min) in a
CI run on c001960 beside another CI run and other simulations, with the same
query as on 4d3b235 (the harness and the RTL are unchanged), and 77 min (65 min)
beside layout runs and simulations on the RTL before the last change of the
ring (7c705ff). With the harness before the shadowed entries the same task
with yices, boolector or abc pdr had not finished after 60 min.

The cover tasks show that the constrained inputs still reach the states of
interest. A contract that is too tight would make every assertion pass
without exercising the design, so a cover that is not reached is treated as
a failure.

LLR bank ownership
~~~~~~~~~~~~~~~~~~

The proof uses the smallest build, ``ENGINES = 2``, ``MAX_K = 256`` and
``LLR_WIDTH = 5``. 256 is the smallest listed block size. The lane memories
and the descriptor store drive no property and are removed before the proof,
so the result holds for the other builds only as far as the control logic is
independent of the build parameters. The descriptor fields other than the
bank are left free. Bank code 3 names no bank. The RTL reads it from views
with a constant fourth entry, so no read of a bank array is undefined.

The environment follows the contract of the synchronizer, the demapper and
the decoder:

* A payload symbol arrives at most once every four clocks and carries 2, 3 or
  4 LLRs.
* ``demap_llr_first`` is set exactly on the first symbol of a burst.
* A symbol or an abort belongs to the oldest burst that was granted a bank
  and has not ended, and ``demap_desc`` names that bank.
* An abort never comes with a symbol, and only after a grant.
* ``iter_take`` comes only while ``llr_full_valid`` is high.
* ``iter_release`` names a bank that the decoder took and has not released.

The number of symbols in a burst is not constrained, so short and empty
bursts are included.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - property
     - checked as
   * - a position or tail write goes to a FILLING bank
     - ``dep_wr_*``, ``dep_tail_*``
   * - a bank's memories are written only while it is FILLING
     - write enable per bank
   * - a bank's memories are read only while it is DECODING
     - read enable per bank
   * - a bank is DECODING exactly while the decoder holds it
     - state against the taken banks
   * - every bank granted to a burst still on the stream is FILLING, and no two such bursts share a bank
     - state against the grant order
   * - a grant goes to the lowest FREE bank, which then is FILLING
     - state one clock before the ack
   * - a request is refused only when no bank is FREE
     - state one clock before the ack
   * - at most one bank becomes FULL per clock
     - state changes
   * - a bank is FULL exactly while it waits in fill order, and ``llr_full_bank`` is the oldest of them
     - a fill-order model

The progress task adds a fair decoder. It holds one bank at a time, takes a
presented bank after at most 2 clocks of waiting (``TAKE_WAIT``) and releases
it at the latest 4 clocks after it starts holding it (``HOLD_MAX``). Under
these assumptions a bank stays in FULL or DECODING for at most 19 consecutive
clocks before it is FREE again. This bound is exact for these values, because
the proof fails with 18 clocks. The bound follows from the arbitration of
three banks and is not a figure of the specification. The progress of a
FILLING bank depends on the length of the burst and is not part of the proof.

Report ordering
~~~~~~~~~~~~~~~

The ring is proven as built, with 64 entries and 7-bit indices. The entry
words are taken from the entry store as free values in every clock. This
abstraction covers every content the host can write, and the ordering does not
depend on it. The host interface (entry writes, entry reads and PLAN_PROD
writes) is left free, so refused writes and overfilling attempts are covered.

The environment follows the contract of the detector, the synchronizer, the
LLR buffer and the output unit:

* The detector takes a new entry only while no entry is armed, or in the
  clock in which it resolves the armed one.
* A detector result names the armed entry.
* A drop or an LLR result names an entry whose burst was detected and has no
  result yet, and the two never name the same entry in one clock.
* ``out_done_valid`` comes only for a record that the output unit has taken
  and not finished.

================================================================ ===========================
property                                                         checked as
================================================================ ===========================
PLAN_CONS never passes PLAN_PROD, and at most 64 entries pend    ``ring_prod``, ``ring_cons``
records are handed over in ring order, one per entry             slot against a count of
                                                                 records taken
a record is handed over only for a committed entry               count against the indices
a record is handed over only once its entry has a final outcome
written since it was last committed                              per-entry model
the record carries the outcome its entry was given               per-entry model
a record waiting for ``out_rec_ready`` is held unchanged         slot and outcome
no two outcomes are written for one entry in one clock           record writers
================================================================ ===========================

Four outcomes are written inside the ring: the reject at the checks, the
late reject at the head of the queue, not detected for a waiting entry whose
aperture has passed, which can leave from any place of the queue, and not
detected for a shadowed entry resolved with the entry it follows
(``shadow_hit``, and ``shadow_now_valid`` one clock later for an entry
shadowed by the armed entry as its group resolves). The per-entry model takes these from the ring and the others
from the results of the detector, the synchronizer and the LLR buffer.

For the ordering task the six check results of the validation pipeline
(``val_modcod_bad_s2`` to ``val_order_bad_s2``), the start flag of the head
of the queue (``arm_passed``), the flag of an open bound (``bound_open_s1``),
the passed-aperture flags of the three queue places (``queue_over``) and of
the armed entry (``arm_over``), and the comparisons of a passing entry's
aperture end with those of the waiting entries and the armed entry
(``place_shadows``, ``armed_shadows``) are also replaced by free values in
every clock. An entry can therefore pass validation, be rejected, be
shadowed, turn late or have its aperture pass at any time and in any place of
the queue, which includes every sequence the real checks produce. The aperture
ends of the waiting entries then need not rise along the queue, and any place
may have its aperture pass while the places ahead of it wait. The late check
(``arm_late``) is kept as the start flag gated by the bound flag. A free late check could be raised while the bound is open, which
the ring never does, and the head would then be rejected as late and resolved
as not detected in the same clock. The entry words, the time comparisons and
the size lookup then drive no property and are removed. The reach task keeps
the real checks.

The harness holds helper assertions on the ring state. They relate the
release and issue indices, the stages of the validation pipeline, the queue
of validated entries, the shadowed entries, the armed flag and the outcome
flags and codes of every entry to the per-entry model, and keep the queue
packed and in ring order behind the armed entry, whichever places entries
leave it from. Every shadowed entry is open, lies between the armed entry and
the checks, and falls in a group whose flag is set, that of the armed entry
up to the head of the queue or else that of the waiting entry it follows. An
entry waiting in ``shadow_now_valid`` is open and held nowhere else, and no
other outcome is written for it in that clock.
After a rewind the entries behind ``redo_ptr`` are read again in ring order
from the one after ``arm_ptr``, ahead of every entry read for the first time.
An entry read again that has been released carries no other claim, and any
other is open or already resolved. From the second stage on, its open flag
(``val_redo_open_s2``, ``val_redo_open_s3``) is set while the entry is still
open and clear once it is released or resolved. A stage keeps its redo flag when it
empties and the ring reads the flags without their valid bits, so the
assertions on ``redo_ptr`` and ``checked_ptr`` follow the same flags. One
assertion shows that every entry read stays in a stage, in the queue, among
the shadowed entries, in ``shadow_now_valid`` or at the detector until it has
a result, unless it waits to be read again. With them the assertions are inductive at depth 1, so the
proof covers the wrap of the 7-bit indices and every ring occupancy. The
inductive step is solved with bitwuzla. When the engine was chosen, on an
earlier harness, yices had not finished it after 10 minutes and abc pdr had
not converged after 18 minutes.

The proof does not show that a resolved entry is released within a bounded
time. The release competes with host accesses for the read port of the entry
store, so such a bound needs a contract on the host bus, which has not been
written.

Simulation copies
~~~~~~~~~~~~~~~~~

``dv/checkers/erh_formal_props.sv`` holds the properties above as concurrent
assertions and the interface contract as assumptions, which the simulator
checks like assertions. The helper assertions of the ring on the indices,
the check stages, the queue, the armed entry and the outcome of every entry
are included, and reach the registers inside ``erh_plan_ring`` through the
bind. Those on the shadowed entries and the entries read again are not, and
the queue checker of the plan ring checks those states against its own model
instead (section Bound checkers). The fair
decoder and the progress bound are left out, because the decoder of a real
run holds a bank for thousands of clocks, far beyond ``HOLD_MAX``. The checker
is included by ``formal/llrbuf_props.f`` (the LLR buffer unit testbench) and
by the top-level file list, so every top-level test runs it.

Mutants
-------

The mutant table (``dv/mutants/mutants.tsv``) holds 36 deliberate test bugs,
each a one-line change to the RTL with the test that must catch it.
``make mutants`` applies every fault to a copy of the tree under
``build/mutants/<id>`` and runs its test there, so the product RTL never
contains one. A fault is killed when its test builds, runs and fails; a
failure of the testbench's cycle watchdog counts, a build error or a
wall-clock time-out does not. The target fails on a build error, a time-out,
a row whose line no longer holds its old text, and a survivor that is neither
proved nor waived, and its last lines give the counts of the whole table.
``dv/mutants/reanchor.py`` moves a row to the line that now holds its text.

M01 to M32 came from the draw script (``dv/mutants/draw.py``), which draws
the lines with ``shuf`` from a fixed seed and takes the fault from a fixed
list of operators; M07 and M09 of that draw are now M33 and M34. A later draw
only adds rows with new numbers, and a row should leave the table only when
its fault does not build or its line is gone. Where a change to the RTL
rewrote a row's line, the row followed the line that now does the same job:

* M01: the decrement of the demapper's bit counter lost its sized constant
  (``- 4'd1`` became ``- 1'b1``), and the fault follows (``+ 1'b1``).
* M28: the busy flag of the phase stage moved with its text into
  ``erh_sync_phase_jobs``.
* M33, drawn as M07: the decoder core's busy flag was a comparison of the
  state (``iter_state != STATE_IDLE``, fault ``==``). It is now a register set
  at the take and cleared at the release, and no one line inverts it, so the
  fault keeps it from being set (``iter_busy <= 1'b1`` becomes ``1'b0``).
* M34, drawn as M09: the write-back strobe followed ``siso_out_valid`` and
  now follows the return stage (``ret_valid``). The fault is the same ``==``
  to ``!=`` on the half-iteration state.

Seven rows were moved to a stronger test: M16 to M18 from the detector's unit
test to its bit-exact model comparison, M19 and M21 from the SNR unit test to
the bit-exact chain comparison, M20 to the SNR run without the detector's
noise reference, and M29 from the synchronizer's unit test to its model
comparison.

Five rows left the table while their line, or the line that now does their
job, was still in the RTL. They are back as the extra rows M33 to M37, with
their first faults or, for M33 and M34, those faults on the lines that now do
their jobs (above), and each is killed by its test:

* M33 and M34, first M07 and M09. When the decoder core was restaged, both
  rows were taken out as gone and two rows of unit ``iter`` were drawn in
  their place (M31 and M32). The drawn pair was then taken out because M32
  could not be proven in time, and M07 and M09 were put back on their new
  lines. Later M31 and M32 came back, with M32 proven, and M07 and M09 were
  taken out again because those lines were not the draw's.
* M35, a row written by hand for the demapper's descriptor queue (the
  descriptor written at the previous burst's tag), caught by
  ``snr_demap_slots_close``. It was numbered M31 and was left out when two
  lines of work that had both added an M31 were merged.
* M36 and M37, two rows written by hand for the SNR unit's erasure (the limit
  taken from the larger of the two thresholds, and the last allowed position
  of a window one sample later), caught by ``snr_demap_chain_fade``. They were
  numbered M31 and M32 and were taken out because they had not been drawn.

M38 was written by hand for the reads after a drop. Its copy skips the read
of an entry already resolved, which the specification does not allow (an
entry read again takes its read and is passed over). ``plan_arming`` catches
it with its read check and the queue checker.

Seven faults of the table are not detected by their tests. Six are proven
equivalent to the original RTL and one, M24, is waived with its reason in
``dv/mutants/waived.tsv``. ``dv/mutants/proved.tsv`` names the command that
repeats each proof, and ``make equiv`` runs every one of them. A proof that
fails or does not finish fails the target. The faulty copy is made under
``build/equiv/<id>`` from the table's old and new text.

==== ================================= ========================================= ==========================
id   fault                             method and scope                          result
==== ================================= ========================================= ==========================
M10  generate loop over ``lane <=      eqy from an arbitrary state, ``erh_qpp``,  equivalent
     ENGINES`` in ``erh_qpp``          default build
M13  reset value of ``dep_wr_addr``    miter from reset, ``erh_llrbuf``,          equivalent
     all ones                          ``ENGINES = 2``, ``MAX_K = 256``,
                                       ``LLR_WIDTH = 5``
M16  reset value of                    eqy from the reset state,                  equivalent
     ``det_corr_cand_s5`` set          ``erh_detect_corr``
M22  reset value of                    eqy from the reset state,                  equivalent
     ``val_aplen_long_s2`` set         ``erh_plan_ring``, ``MAX_K = 256``
M26  ``<`` to ``<=`` on the lower      eqy from an arbitrary state,               equivalent
     gain limit of the AGC             ``erh_ingest``
M32  tail input of the lanes below     eqy from the reset state,                  equivalent
     the last all ones in              ``erh_iter_engines``, default build
     ``erh_iter_engines``
M24  reset value of the gather         waived                                     not proven
     register of ``erh_out`` set
==== ================================= ========================================= ==========================

The extra lane of M10 reads and writes outside its vectors. The front end must
be told to accept those selects (``-Wno-index-oob``, ``-Wno-range-oob``), and
the lane has no load once they are dropped.

A fault in a reset value cannot be shown equivalent from an arbitrary start
state, because the two designs differ exactly there. M22 is compared by eqy
after both designs have been reset by simulation (``sim -w``), with the
mutated register and the stage flag that qualifies it left unmatched, so that
they are proven together with their reader. M13 does not close that way,
because the lane memory addresses of ``erh_llrbuf`` are driven from the
mutated register whether or not a write takes place. It is proven instead by
the SymbiYosys job ``dv/mutants/equiv/M13.sby`` on the miter
``dv/mutants/equiv/M13_miter.sv``, which ``prove.sh`` runs after it has made
the faulty copy and renamed its modules. The miter instantiates ``erh_llrbuf``
and the faulty copy with the same inputs, holds both in reset in the first
clock, after which the reset is a free input like the others, and gives the
registers that have no reset (``llr_tail``, ``llr_desc``
and ``llr_tail_mem``) equal start values. Every lane memory is replaced by the
cut of ``ram_cut.v``, whose read value is free in every clock and equal in both
designs. The miter asserts equal outputs in every clock and equal memory
enables, with equal write enables and addresses while a memory is enabled and
equal write data while it is written.

abc pdr proves these assertions without a depth bound. A cover task of depth
20 reaches a write into a lane memory and a later read of it, which shows that
the assumptions leave the memory traffic free. The front end ignores the
``anyseq`` attribute of the cut, so the job turns undriven wires into free
values (``setundef -undriven -anyseq``). Without that step the read values
would be constant zero. A miter built the same way found M24 not equivalent,
but only with decoder inputs that break the decoder's transfer rules
(addresses out of order, data while the buffer is not ready), so M24 is waived
with the reason given in the table.

M16 sets the reset value of the candidate flag ``det_corr_cand_s5`` of the
detector's correlator, which was waived until it was proven. The flag is
loaded at ``det_corr_stage[4]`` and read only at ``det_corr_stage[6]`` and
``det_corr_stage[8]``, so its reset value could reach an output only if a
stage bit were set before the first load. The eqy job
``dv/mutants/equiv/M16.eqy`` leaves both the flag and the stage shift
register unmatched, so that every partition that reads the flag carries the
whole stage register from its reset value; with the stage bits as free
partition inputs the proof fails in its base case. Both designs are reset by
simulation with the reset held over the simulated clock (``-rstlen 2``),
because a release before that edge leaves ``det_corr_stage[1]`` undefined.
The 35 partitions that carry the stage register need abc pdr. A copy in which
``det_corr_pre_valid`` reads the flag without its stage gate, in both
designs, failed the same job at that partition, which shows that the job can
fail. The job took 6 min 34 s with four eqy jobs, 8 min 42 s on one core,
and 9 min 7 s in the CI run on cc85f7a.

M32 drives the tail input of every lane below the last with ones instead of
zeros. A SISO lane reads its tail input only while a tail step runs, and the
lanes below the last have their tail enable tied low, so no tail step runs
there. The proof is made at ``erh_iter_engines`` in the default build
(``ENGINES = 8``, ``MAX_K = 6144``, ``LLR_WIDTH = 6``), with the lane memories
kept as flip-flops. Both designs are reset by simulation (``sim -w``) as for
M22. From an arbitrary start state the proof cannot close, because the tail
step registers of the lower lanes are then free and let the differing tail
input through. The tail registers of lanes 0 to 6 (``siso_tail_q``,
``tail_step`` and ``siso_tail_enable_q``) are left unmatched, so they are
proven together with the registers that read them. A tail step that is under
way when the induction starts needs four clocks to leave the step register,
so these partitions need more than the five clocks of the ``sat`` strategy,
and abc pdr proves them without a depth bound. Only register outputs, memory
words and ports are matched, and the names of all other wires are hidden in
both designs (``rename -hide``), because eqy otherwise cut even the
``engines2`` build into some 53,000 partitions. The job can fail: a copy with the tail enable of
lane 0 tied high in both designs, run by hand with the same job, failed at
three tail term registers of lane 0 (``terms_g_a``, ``terms_g_b`` and
``terms_g_ab``) in 9 min 42 s. The same job on the ``engines2`` build, which
was the scope of this proof before, passed in 5 min on one core and is no
longer run. ``prove.sh`` gives eqy four jobs (``EQUIV_JOBS``). In
``make equiv`` on 1d31cff, run beside two other jobs of two cores each, the
M32 job took 8 min 3 s. In the CI run on cc85f7a, beside the simulations, it
took 11 min 20 s, and the six proofs took 29 min 7 s in all. In a CI run on
c001960, beside the simulations, another CI run and other jobs, M22 (the plan
ring of the release) took 332 s, M32 24 min 54 s, and the six proofs 53 min
41 s in all.

Coverage
--------

Line and branch coverage of the RTL is measured with Verilator, because the
simulator counts none. ``make coverage`` runs ``dv/coverage.py`` over the
``unit`` and ``top`` tiers of ``dv/tests.list`` (``TIERS`` and ``ONLY``
select others, as for ``make test``, and ``COVERAGE_ARGS`` passes options
such as ``--jobs 2``). Every test is built with
``--binary --timing --assert --coverage-line --coverage-user`` and the control
file ``dv/coverage.vlt``. That file turns coverage off in the testbenches,
checkers, formal harnesses, macro models and the simulator's own library,
while the cover points of the checkers are kept. The constant tables and
lookups of ``rtl/include`` are fenced off in their own files (the generated
ones by ``model/gen_tables.py``), because Verilator applies a control file to
the first inclusion of a file only. Only ``rtl/units`` and ``rtl/common``
therefore carry line and branch points. Toggle coverage is
not collected. One model is built for each distinct file list, top module and
parameter set, and tests that differ only in their plusargs share it. The
prep commands of each test run first, from the repository root and with
``ERH_TEST_BUILD`` set, as in ``make test``. Each test then runs with
``+verilator+seed+1`` and writes its own data file.

A test passes when it prints ``TEST PASSED``, prints no ``TEST FAILED`` and
exits with 0. Only the data of passing tests are merged. A listed known issue
is run and judged as in ``make test`` (see Known issues). If it fails exactly as
listed, the coverage run does not fail and its data are left out. The last
line of the output is ``N passed, N failed`` over the tests.

``verilator_coverage`` merges the data files and writes the summaries. The
script reads the branch total from the tool's summary of all points
(``--report summary,hier``) and the cover points from its summary of the user
points alone (``--filter-type user``). The line figure is that of the RTL's
source lines, which lcov reports (``lcov --summary``) from the tool's lcov
data after keeping the files under ``rtl/`` (``lcov --extract``). The tool's
own line figure counts points per elaborated form of a module (see Lines and
branches) and is printed beside it. The script counts no points itself. The points
are those of the models the tests use, so every file in ``rtl/units`` and
``rtl/common`` must be in at least one of their file lists.

The outputs are placed in ``build/coverage``:

====================== =========================================================
file                   contents
====================== =========================================================
``report.txt``         the totals read from the tool, cover points and failures
``summary.txt``        the tool's summary and hierarchy report of all points
``cover.txt``          the same report for the cover points alone
``lines.txt``          lcov's summary of the RTL's source lines
``merged.dat``         the merged data file
``coverage.info``      the same data in lcov format (``--write-info``)
``rtl.info``           the lcov data of the files under ``rtl/``
``annotated/``         sources annotated by the tool, points never hit marked
                       (``--annotate-min 1``)
``logs/``              one log per test, prep commands included
``builds/``            one model folder per build, with its ``build.log``
====================== =========================================================

Lines and branches
~~~~~~~~~~~~~~~~~~

The tool counts coverage points, not source lines. Its line figure counts
the points of type ``line``, which Verilator 5.052 writes for statement
blocks, for every ``case`` item (``default`` included) and for the arms of
``if`` and ``else if`` chains. Its branch figure counts the points of type ``branch``,
which are the ``if`` and ``else`` arms of a plain ``if`` and both arms of
``?:``. A point belongs to one module as elaborated. Instances of that module
in one model share it, and the data of every test on a model with the same
hierarchy and parameters add up. A module elaborated with other parameter
values (``erh_iter`` in the ``ENGINES = 2`` build, for example) or under
another testbench has points of its own, and each of them must be hit in that
form. The tool's line figure is therefore lower than a count of source lines,
such as the ``DA`` records of ``coverage.info``, in which a line is covered
when any of its forms is hit. The goal is set on source lines, so lcov's
figure is the one compared with it. lcov's own branch figure is not used,
because the lcov data of Verilator 5.052 repeat each branch record once per
elaborated form and also carry the line blocks as branch records.

Note that only procedural code has points. A continuous ``assign`` has none
unless it contains ``?:``, and code in a generate branch that no build
elaborates has none either.

Cover points are counted wherever they are written, in the RTL, a testbench
or a bound checker. Every ``cover property``, and every copy of one in a
generate loop, is one user point of the tool.

Pass criteria
~~~~~~~~~~~~~

The coverage run fails (exit 1) if any of the following holds:

* a build fails, a test fails that is not a known issue, or a known issue
  fails other than as listed
* no data file is written, the data do not merge, or the tool's summary lacks
  a line, branch or user total or cannot be read
* lcov's figure of source lines or the tool's branch figure is below 90%, or
  lcov prints no line summary
* the tool reports other than the 27 cover points of the test plan, or a
  cover point is never hit
* a file in ``rtl/units`` or ``rtl/common`` is in no build

Exclusions
~~~~~~~~~~

Code that cannot be reached by design is left out in the RTL itself. It is
placed between ``/* verilator coverage_off */`` and
``/* verilator coverage_on */``, with the reason in a comment beside it, and
Verilator makes no point for it. Synthesis and the other tools read the
pragmas as comments. A hole that a test can reach is closed by a test, not by
an exclusion.

================================ ==================================== ==========================================
file                             excluded                             reason
================================ ==================================== ==========================================
``rtl/units/erh_iter.v``         ``default`` arm of ``iter_state``    seven named states in three bits, and only
                                                                      named states are ever assigned
``rtl/units/erh_snr_calc.v``     ``default`` arm of ``calc_mode``     three named states in two bits, and only
                                                                      named states are ever assigned
``rtl/units/erh_detect_floor.v`` constant function ``longest_burst``  evaluated during elaboration to set the
                                                                      localparam ``FREEZE_LENGTH``
================================ ==================================== ==========================================

Measured figures
~~~~~~~~~~~~~~~~

The figures below come from one run of ``make coverage`` within ``make ci``
over the ``unit`` and ``top`` tiers on c001960, whose RTL is that of the
release commit a1f95d2. 351 tests passed and none failed, and the 19 listed
known issues of these tiers failed as listed, so their data are left out.

=================== ================ ========== ======== ========
metric              covered / total  percent    target   result
=================== ================ ========== ======== ========
source lines (lcov) 6,592 / 6,655    99.1       90       met
line points         6,972 / 8,101    86.1       none     printed
branches            10,749 / 11,728  91.7       90       met
cover points        27 / 27          100        every    met
=================== ================ ========== ======== ========

All 27 cover points, which are placed in ``dv/checkers/erh_cover.sv``, were
hit.

Timing margin
-------------

The block must run at 360 MHz (2,777 ps) at the slow corner with 280 ps of
margin. ``make synth`` synthesizes the default build at 2,777 ps, and
``make synth-margin`` repeats it with the clock shortened to 2,497 ps. The
margin is judged by the layout estimate of ``make synth-margin``. Both runs
also time the netlist with ideal clocks, minimum cells and unbuffered fan-out,
before any repair. Synthesis recovers area on every path until the estimate
just meets the clock, so the ideal-clock report shows paths that the estimate
counts as met. Its late endpoints are where the RTL leaves layout repair the
most to do. Those of the demapper, the detector, the decoder and the output
unit were pipelined or restructured in the RTL as the unit chapters describe.

Both targets were run on the release commit (a1f95d2), after ``make pnr``
on the same machine.

========================================== ============================== ==============================
figure                                     ``make synth`` (2,777 ps)      ``make synth-margin`` (2,497 ps)
========================================== ============================== ==============================
cells                                      540,005                        548,575
registers                                  142,907                        142,907
slack of the layout estimate               6 ps                           3 ps
worst endpoint of the ideal-clock report   -670.2 ps (``erh_detect``)     -589.9 ps (``erh_sync``)
endpoints late at the run's clock          1,876                          2,993
endpoints late at 2,497 ps                 6,112                          2,993
========================================== ============================== ==============================

``make synth`` meets 2,777 ps by the layout estimate with 6 ps to spare,
and ``make synth-margin`` meets 2,497 ps with 3 ps, so the 280 ps margin is
met by the estimate. The estimate moves by tens of picoseconds from one RTL
change to the next, also outside the unit changed. In the ideal-clock report
of ``make synth-margin`` 811 endpoints of ``erh_plan`` are late at 2,497 ps
(worst -214.4 ps), on paths from PLAN_CONS through the ring compares of the
shadowed entries to the record writers. The ``plan`` layout run meets
2,777 ps with 323.8 ps at WC.

The late endpoints of the ``make synth`` report are listed by unit below,
those over 2,777 ps with their worst slack and those between 2,497 and
2,777 ps with their smallest slack at 2,777 ps. An endpoint is over 2,777 ps
when its arrival passes the required time that the clock uncertainty and the
setup time leave.

============== ============= =========== ================ ==============
unit           over 2,777 ps worst slack 2,497 to 2,777   least slack
============== ============= =========== ================ ==============
``erh_sync``   898           -659.6 ps   1,170            0.4 ps
``erh_snr``    424           -422.4 ps   567              0.3 ps
``erh_detect`` 285           -670.2 ps   460              0.7 ps
``erh_demap``  128           -336.4 ps   276              0.6 ps
``erh_iter``   120           -366.0 ps   1,646            1.6 ps
``erh_out``    18            -150.3 ps   1                270.8 ps
``erh_ingest`` 2             -27.1 ps    14               10.3 ps
``erh_plan``   1             -60.9 ps    102              38.7 ps
============== ============= =========== ================ ==============

The counts are readings of one netlist and not properties of a unit. Area
recovery spreads over the whole design, so a change in one unit moves the late
endpoints of the others.

Layout and netlist checks
-------------------------

``make pnr`` synthesizes the design for ASAP7, places and routes it with the
router under the OpenROAD flow scripts at the 2,777 ps clock, proves each
routed netlist equal to its RTL and runs the synthesized netlist of the default
build in the simulator. It is not part of ``make ci``. The tool commands are
kept in ``tools/``. The flow settings, the constraints, the layout scripts and
the list of runs are in ``syn/``.

Runs
~~~~

A layout run must stay under 40,000 synthesized cells. Every shipped build is
far above that, and so is a top with two engines and a 2,048-bit maximum
block, so the block is laid out unit by unit at the parameters of the default
build. A unit over the limit has one or more of its largest submodules laid
out first. The abstract of each (a LEF view and a timing model for each
corner) then stands in the unit as a hard block, and its GDS is merged into
the unit's. A hard block need not be a direct child of the run's top, and
several blocks of one run are joined by ``+`` in ``HARD_BLOCK_RUNS``. The runs
are listed in ``syn/runs.list``, and every unit of the block is the top of at
least one run. The hard blocks and the runs that hold them are listed first,
and the small units after them. Make starts the hard blocks first, but defers
a run that waits for its hard blocks until it has started every other run. The
cells are those of synthesis in the call of ``make pnr`` of Measured figures,
memory macros and hard blocks included, as the run's own cell statistics count
them. The figure of ``plan`` comes from the same synthesis step of that run
made again alone on the same commit, because the call's statistics of that
run were not kept:

================= ===================== ================================== ====== ===================================================
run               top                   parameters                         cells  note
================= ===================== ================================== ====== ===================================================
``siso``          ``erh_siso``          LLR_WIDTH=6, LANE_MAX=768          37,411 hard block of ``iter``
``iter``          ``erh_iter``          ENGINES=8, MAX_K=6144, LLR_WIDTH=6 30,610 holds eight ``siso``
``snr_calc``      ``erh_snr_calc``                                         13,336 hard block of ``snr``
``snr_erase``     ``erh_snr_erase``                                        13,319 hard block of ``snr``
``snr_known``     ``erh_snr_known``                                        7,745  hard block of ``snr``
``snr``           ``erh_snr``                                              37,336 holds ``snr_calc``, ``snr_erase`` and ``snr_known``
``sync_freq``     ``erh_sync_freq``                                        37,815 hard block of ``sync`` and ``sync_phase``
``sync_timing``   ``erh_sync_timing``                                      13,870 hard block of ``sync``
``sync``          ``erh_sync``                                             37,726 holds ``sync_timing`` and ``sync_freq``
``sync_phase``    ``erh_sync_phase``                                       20,517 holds ``sync_freq``
``detect_corr``   ``erh_detect_corr``                                      27,988 hard block of ``detect``
``detect``        ``erh_detect``                                           17,387 holds ``detect_corr``
``plan``          ``erh_plan``          ENGINES=8, MAX_K=6144, LLR_WIDTH=6 31,123
``demap``         ``erh_demap``         LLR_WIDTH=6                        32,329
``iter_stop``     ``erh_iter_stop``     ENGINES=8                          16,348
``out``           ``erh_out``           ENGINES=8, MAX_K=6144              7,358
``sync_release``  ``erh_sync_release``                                     7,885
``detect_floor``  ``erh_detect_floor``                                     7,427
``ingest``        ``erh_ingest``                                           3,075
``llrbuf``        ``erh_llrbuf``        ENGINES=8, MAX_K=6144, LLR_WIDTH=6 4,931
``detect_mf``     ``erh_detect_mf``                                        5,702
``detect_search`` ``erh_detect_search``                                    4,646
``sync_prepass``  ``erh_sync_prepass``                                     5,637
``iter_cap``      ``erh_iter_cap``                                         584
``qpp``           ``erh_qpp``           ENGINES=8, MAX_K=6144              808
``qpp_net_word``  ``erh_qpp_net``       ENGINES=8, WIDTH=9, INVERSE=1      589
``qpp_net_ext``   ``erh_qpp_net``       ENGINES=8, WIDTH=8, INVERSE=0      473
``qpp_net_llr``   ``erh_qpp_net``       ENGINES=8, WIDTH=6, INVERSE=0      435
================= ===================== ================================== ====== ===================================================

``make pnr-run RUN=name`` makes one run again and prints its summary line. It
remakes the hard blocks that the run holds only where their runs are missing.
Every run records the commit that it was made on, marked as uncommitted where
``rtl/``, ``syn/``, ``tools/`` or the Makefile differed from it, and the
summary counts such a run as a miss.

The three lane networks of the decoder are separate runs because ``erh_qpp``
computes the addresses only, and ``erh_iter`` instantiates the networks.
``erh_iter`` contains ``erh_iter_engines``, which holds the eight ``erh_siso``
engines as hard blocks, and the ``iter`` run lays out both. ``erh_detect``
holds its correlator. ``erh_snr`` holds its known-symbol statistics, its
calculator and its erasure stage. ``erh_sync`` holds its timing loop and the
frequency stage of its phase loop, and ``erh_sync_phase`` holds the same
frequency stage when it is laid out alone. The glue of ``erh_top`` itself (the
reset synchronizer and the wiring between the units) is not laid out, and
neither is a path that crosses a unit boundary. The unit's ports have the
input and output delays below instead.

Constraints
~~~~~~~~~~~

``syn/erh_top.sdc`` serves every run.

============================================ ===============================================
item                                         constraint
============================================ ===============================================
``clk``                                      2,777 ps period, 50 ps uncertainty
every input but ``clk``                      input delay 800 ps maximum, 50 ps minimum
every output                                 output delay 800 ps maximum, 50 ps minimum
``test_mode``                                false path, static during operation
reset pins of registers (recovery, removal)  untimed until placement, timed from then on
============================================ ===============================================

The reset exception is removed again by ``syn/reset_timing.tcl`` at the end of
the floorplan step. The reset net is one unbuffered net until placement
buffers it, so its timing before then would only mislead synthesis and the
floorplan repair.

A hard block is timed in its parent through the timing model of its own run,
and that run assumes the input and output delays above. Every input pin of a
hard block but ``rst_n`` therefore goes straight into a register inside the
block, and the setup of that register, counted from the clock pin of the
block, must fit in 800 ps. Every output pin leaves a register, and its clock
to output time must fit in 800 ps as well. Both are read from the timing model
of the block at the slow corner. A pin that needs more moves the miss into the
parent, where it shows as a path into or out of the block. ``rst_n`` comes
straight from the reset synchronizer of the top with no logic in the parent,
so the recovery time of the whole reset tree of the block is timed in the
parent against the rest of the period. Measured figures gives the largest
input setup and clock to output time of every hard block.

Flow settings
~~~~~~~~~~~~~

``syn/config.mk`` is the one flow configuration. The make call of each run
adds the top, the run name, the netlist and the settings of its line in
``syn/runs.list``.

====================== ====================================================================
setting                value
====================== ====================================================================
corners                optimization at WC (0.63 V, 100 C), sign-off at WC and BC (0.77 V, 25 C)
memory macros          ``fakeram7_256x32``, ``fakeram7_2048x39``, ``fakeram_256x64``,
                       ``fakeregfile_128x64``, with a 2 um placement halo
memory placement       two columns at the left and right core edges, pins facing the core,
                       rows 4 um short of the pin edge (``syn/macro_place.tcl``), for
                       ``erh_out``, ``erh_plan`` and ``erh_iter``, and the macro placer in
                       the other runs
hard block placement   the eight ``erh_siso`` blocks of ``erh_iter`` in two rows of four
                       between the memory columns, with channels of at least 15 um
                       (``syn/hard_block_place.tcl``), and the macro placer in the other
                       parents
core utilization       40 %, 12 % for ``erh_sync_release``, 30 % for ``erh_out``, 26 % for
                       ``erh_plan``, 28 % for ``erh_iter``
placement density      0.55
hold margin            10 ps
hold repair            up to 50 % added buffers after the clock tree (``syn/hold_repair.tcl``)
hard block             routed on M2 to M5 with the platform's block power grid and pins on M5
parent of a hard block M5 and M6 mesh of ``syn/pdn_hard_blocks.tcl``, M6 over the block
====================== ====================================================================

The flow's own hold repair stops at added buffers of 20 % of the instances,
which left short register paths of ``erh_iter_cap`` 15 ps short of hold at the
fast corner. ``erh_sync_release`` holds a ``fakeram7_2048x39`` macro, which is
166.6 um tall and does not fit the core of its few cells at 40 %, so the run
is at 12 %. ``erh_out`` left three spacing violations on M4 beside a macro pin
at 40 %, and so did ``erh_plan`` (six), so both runs were set to 30 % to give
the router more room. With the shadowed entries of its plan ring ``erh_plan``
again left such violations beside the pins of its right memory column, six at
30 %, three at 28 % and six at 27 %, and it routes clean at 26 %. ``erh_iter`` stopped in global routing at 40 % with the
channels between its ``siso`` blocks short of tracks. At 30 % the release RTL
left three violations on M4 at a pin of its extrinsic memory, and it routes
clean at 28 %.

Every signal pin of the memory macros is on one long edge, on M4. The macro
placer chooses among a few arrangements by wire length and timing, and a small
change of a unit's logic can move it from one to another. It has turned the
two ``fakeregfile_128x64`` macros of ``erh_out``, and those of ``erh_plan``,
pin edge to pin edge under 5 um apart, where the router left hundreds of
violations on M4, and the register files of ``erh_iter`` missed routing at
their pin edges in the same way.

``syn/macro_place.tcl`` therefore places the memories of these three runs
itself. The first half of them, in name order, is stacked at the left core
edge and mirrored so that the pins face right, and the rest at the right core
edge with the pins facing left. The rows stop 4 um short of each macro
(``MACRO_ROWS_HALO_X``), which keeps that strip in front of the pins for
wires. The pin edge is put a third of a track pitch inside an M5 track. With
an M5 track on the pin edge itself, the router's M4 under each via came within
spacing of the macro's power stripes, which left 1,898 violations on the right
column of ``erh_iter``. The script stops the run if a column is taller than
the core or a memory has a signal pin off its left edge.

The same script then calls ``syn/hard_block_place.tcl`` for the hard blocks,
because the macro placer had packed the eight engines of ``erh_iter`` so
closely that global routing ran out of tracks between them. The blocks are set
in ``HARD_BLOCK_ROWS`` rows (two) between the memory columns and the strips in
front of their pins, with equal channels between them and towards the core
edges, in lane order along a serpentine so that lanes i and i + 1 are
neighbours. Each origin is put on a common multiple of the M4 and M5 track
pitches, the site width and a pair of rows, so that the pins of the block meet
the tracks of the parent and the rails stay aligned. The script stops the run
if the blocks differ in size or a channel is narrower than
``HARD_BLOCK_CHANNEL`` (15 um).

Pass criteria
~~~~~~~~~~~~~

A run passes when every signal net is routed, the router leaves no
violation, no setup or hold slack is negative at either corner after
extraction, and the equivalence of its routed netlist is proven.
``syn/signoff.tcl`` writes the worst slack of each corner and the count of
unrouted nets at the end of the flow. ``syn/pnr_report.py`` reads these and
the flow's metrics and prints one line per run. A missing report, a missing
figure or a line it cannot read fails the target, as does any miss.

The routed netlist, without fill and tap cells, is proven equal to the RTL of
the run's top at the same parameters in two steps, and both must pass. Memory
macros and hard blocks are compared at their pins in each.

================================ ================================================================
step                             claim
================================ ================================================================
RTL against synthesized netlist  every output of the netlist matches the RTL for every power-up
                                 state of the netlist, with registers not paired one to one,
                                 because synthesis merges equal registers
synthesized against routed       register by register, every register and output equal
================================ ================================================================

Synthesis keeps each register in its RTL polarity, and the layout keeps every
register of the synthesized netlist. Each step has a wall budget of 7,200 s,
and a step that ends undecided fails the run.

Gate-level runs
~~~~~~~~~~~~~~~

The default build is synthesized once more for two runs in the simulator with
the ASAP7 cell models, with timing checks and delays off.
``dv/gate/erh_top_netlist_shell.sv`` gives the netlist the parameters of
``erh_top``, so the top-level testbench instantiates it unchanged. Its bound
checkers of internal units are left out, and the port checker is kept. The
SNR probe is compiled for its package, which the test code names. Its bind
finds no ``erh_snr`` in the flat netlist and is left out with a warning of the
simulator. ``make gate`` synthesizes again only when the RTL, its include
files, the constraints or the tool commands have changed, and runs the two
simulations side by side.

===================== ===========================================================================
run                   what is checked
===================== ===========================================================================
``tb_reset_x``        every register and memory starts unknown; reset is held for 16 clocks with
                      idle inputs and released for 400; the AXI handshake outputs,
                      ``m_axis_out_tvalid``, ``m_axis_out_tlast``, ``m_axis_out_tuser`` and
                      ``irq`` must be known from the third clock of reset on
``decode_k1024``      the top-level test of the same name, one burst decoded and its payload
                      compared with the transmitted one
===================== ===========================================================================

Measured figures
~~~~~~~~~~~~~~~~

The figures below come from one call of ``make pnr`` for the release commit
(a1f95d2), with three runs at a time (``PNR_JOBS=3``) and three threads each,
on a shared 8-core machine on which simulations and proofs also ran. The
call took 29 minutes, 26 of them for the layout runs. Each run records the
commit it was started on with no uncommitted change. Placed cells include buffers, tie,
tap and fill cells, and the area is that of the cells and macros. Slacks are
in picoseconds after extraction of the routed layout.

================= ======= ======= ====== ========== ======== ======== ======= ======= === ======== ===========
run               commit  placed  macros area (um2) setup WC setup BC hold WC hold BC DRC unrouted equivalence
================= ======= ======= ====== ========== ======== ======== ======= ======= === ======== ===========
``siso``          a1f95d2 55,893  0      7,128      1113.7   1619.5   68.5    5.3     0   0        pass
``iter``          a1f95d2 112,310 22     132,539    661.6    1320.1   52.9    4.6     0   0        pass
``snr_calc``      a1f95d2 20,559  0      2,450      151.3    1457.3   66.6    8.1     0   0        pass
``snr_erase``     a1f95d2 20,621  0      2,676      374.4    1590.8   75.5    9.8     0   0        pass
``snr_known``     a1f95d2 10,940  0      1,367      196.4    1488.7   72.5    9.1     0   0        pass
``snr``           a1f95d2 74,852  3      22,869     38.4     1058.5   66.3    9.1     0   0        pass
``sync_freq``     a1f95d2 56,721  0      7,532      260.6    1548.9   72.7    6.7     0   0        pass
``sync_timing``   a1f95d2 19,895  0      2,598      258.0    1522.0   71.4    8.3     0   0        pass
``sync``          a1f95d2 66,632  5      39,756     86.1     1064.6   74.2    8.8     0   0        pass
``sync_phase``    a1f95d2 35,082  1      20,206     89.1     1056.7   73.5    7.5     0   0        pass
``detect_corr``   a1f95d2 38,359  0      5,325      477.8    1600.3   67.3    7.2     0   0        pass
``detect``        a1f95d2 34,504  1      16,184     112.8    1069.6   70.1    8.2     0   0        pass
``plan``          a1f95d2 51,907  2      6,845      323.8    1194.3   71.4    6.6     0   0        pass
``demap``         a1f95d2 43,600  0      5,613      133.8    1119.6   71.0    6.7     0   0        pass
``iter_stop``     a1f95d2 18,851  0      2,337      584.8    1290.5   77.2    8.2     0   0        pass
``out``           a1f95d2 13,589  2      2,186      1122.0   1544.4   75.4    9.2     0   0        pass
``sync_release``  a1f95d2 18,819  1      5,321      1174.8   1607.2   59.9    7.1     0   0        pass
``detect_floor``  a1f95d2 10,646  0      1,330      100.4    1084.8   67.0    9.7     0   0        pass
``ingest``        a1f95d2 4,589   0      572        762.9    1365.6   52.1    8.0     0   0        pass
``llrbuf``        a1f95d2 37,260  144    53,131     318.0    1198.5   81.1    11.1    0   0        pass
``detect_mf``     a1f95d2 8,240   0      1,131      782.5    1466.8   74.6    9.3     0   0        pass
``detect_search`` a1f95d2 7,983   0      973        207.2    1107.3   46.0    9.2     0   0        pass
``sync_prepass``  a1f95d2 7,112   0      914        257.6    742.0    52.8    8.4     0   0        pass
``iter_cap``      a1f95d2 1,412   0      158        1606.3   1769.1   33.5    10.9    0   0        pass
``qpp``           a1f95d2 1,177   0      149        1459.7   1706.7   48.7    9.4     0   0        pass
``qpp_net_word``  a1f95d2 985     0      104        1606.2   1775.6   35.8    12.0    0   0        pass
``qpp_net_ext``   a1f95d2 746     0      84         1699.7   1820.5   45.4    15.4    0   0        pass
``qpp_net_llr``   a1f95d2 650     0      67         1690.2   1815.2   49.3    17.8    0   0        pass
================= ======= ======= ====== ========== ======== ======== ======= ======= === ======== ===========

Every run meets every check of Pass criteria, and the report of ``make pnr``
counts 28 of 28 runs as met. The smallest setup slack at WC is 38.4 ps
(``snr``) and the smallest hold slack at BC 4.6 ps (``iter``). The ``snr``
run times the outputs of its three hard blocks into their real loads.

The ``iter`` die is about 656 um wide at 28 % utilization. Hold repair added
28,443 buffers. After the clock tree the flow's own repair added 15,249 and
stopped at its buffer limit short of the hold margin, ``syn/hold_repair.tcl``
added 6,145, and the repair after global routing 7,049. These buffers make up
about a quarter of the placed cells. On the previous release most of them
were traced to the inputs of ``erh_iter``: the minimum input delay of 50 ps
counts from the ideal clock, while the clock tree reaches the unit's
registers 500 ps or more later at WC. This run was not traced again. Pass
criteria does not count the buffers, and they are listed in the known
issues.

The timing model that each hard-block run writes gives these largest figures
at the slow corner, in picoseconds from the clock pin of the block. A figure
is the largest entry of the pin's table over the clock slew and the load that
the model spans, and the figure of ``rst_n`` is given apart from the other
inputs.

=============== =============================== ==================================== =========
run             input setup                     clock to output                      ``rst_n``
=============== =============================== ==================================== =========
``siso``        337.9 (``iter_tail_enable``)    727.6 (``siso_beta_edge[56]``)       709.4
``snr_calc``    222.0 (``fin_const[1]``)        702.3 (``ref_scale[11]``)            900.6
``snr_erase``   269.2 (``snr_m4_power[13]``)    687.3 (``ers_dec_ptr[0]``)           463.9
``snr_known``   270.7 (``sync_sym_q[8]``)       651.7 (``snr_block_ci_b[14]``)       449.2
``sync_freq``   366.4 (``fq_pilot_faded``)      706.8 (``fq_job_pilot_start[23]``)   475.5
``sync_timing`` 285.5 (``tim_credit_count[0]``) 734.6 (``tim_read``)                 413.5
``detect_corr`` 355.6 (``cfg_det_energy[2]``)   683.0 (``det_corr_cand_window[1]``)  736.3
=============== =============================== ==================================== =========

Every input figure is under the 800 ps input delay, the largest being
366.4 ps (``fq_pilot_faded`` of ``sync_freq``), and every output figure is
under the 800 ps output delay, the largest being 734.6 ps (``tim_read`` of
``sync_timing``). Inside ``erh_snr_known`` logic reads kept copies of the
output registers, so each of those registers drives its pin alone.
The figure of ``rst_n`` is the recovery of the reset tree inside the
block, which the parent times against the rest of the period. Pins that a
block does not read, and outputs that synthesis ties to a constant, have no
arc in the model.

``make gate`` ran at the end of ``make pnr`` on the release commit, and was
made again alone on the same commit for the figures below, because the call's
logs were not kept. The default build synthesized to 612,842 cells, 142,907
of them registers. Both runs passed. Every control output was known in all
414 judged clocks, and ``decode_k1024`` decoded its burst to the transmitted
payload. Beside a CI run and other simulations on the shared machine, the
synthesis took 1,391 s and the two simulations 615 s. The call on 098eb86,
with less work beside it, took 86 s and 58 s.
