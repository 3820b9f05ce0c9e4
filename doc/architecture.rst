Architecture
============

Erhu-DEMOD receives one burst-mode carrier at two samples per symbol and
delivers decoded, CRC-checked payload with one report per planned aperture.
It runs on one clock, ``clk``, at 360 MHz. At the full input rate of 90 Msps
every unit ahead of the LLR banks has four clocks per sample and eight per
symbol, and it may share its multipliers over those clocks. The turbo decoder
and the synchronizer's catch-up run faster than line rate on purpose.

Units and data flow
-------------------

.. code-block:: text

   samples -> erh_ingest -> erh_detect --MF samples--> erh_sync -> erh_snr -> erh_demap -> erh_llrbuf
                  ^  ^          ^   |                     ^  |                                 |
                  |  +-AGC step-+   +--detections---------+  +--bank request-------------------+
                  |             |                                                              v
   AXI4-Lite <-> erh_plan <-----+-- outcomes (detect, sync, llrbuf)         erh_iter + erh_qpp + erh_siso x ENGINES
                  |                                                                            |
                  +--- report records in ring order ---> erh_out <--- hard decisions ----------+
                                                            |
                                                            +--> m_axis_out

============== ======================================================================= =======================
unit           function                                                                rate
============== ======================================================================= =======================
``erh_ingest`` input FIFO and overrun count, DC removal, AGC, saturation count,        1 sample / 4 clk
               sample-time counter, end of capture
``erh_plan``   AXI4-Lite registers, counters, interrupt, the plan ring, validation and host rate
               issue, outcome records, report release in ring order
``erh_detect`` matched filter, segmented differential UW correlator, noise floor,      1 sample / 4 clk
               running-maximum peak search in the armed aperture, lower bound
``erh_sync``   sample buffer, UW pre-pass, NCO, Farrow interpolator, Gardner loop,     up to 2 samples / 4 clk
               pilot-aided phase with a decision-directed loop, bank request
``erh_snr``    data-aided amplitude and noise, payload moments, Es/N0, fade flag,      1 symbol / 4 clk
               amplitude reference and LLR scale
``erh_demap``  max-log QPSK, 8PSK and 16APSK demapping, scaling, saturation            1 symbol / 4 clk
``erh_llrbuf`` three LLR banks in lane layout, depuncturing, bank ownership            1 position / clk
``erh_qpp``    QPP lane addresses and the lane network                                 1 word / clk
``erh_siso``   one sliding-window log-MAP engine, ``ENGINES`` instances in lockstep    1 step / clk
``erh_iter``   half-iteration schedule, iteration cap, clock gating, hand-over         per half-iteration
``erh_out``    payload buffer, CRC-24, report and payload packets                      1 beat / clk
============== ======================================================================= =======================

Shared modules sit in ``rtl/common``: ``erh_ram_1rw`` and ``erh_ram_1r1w``
(flip-flops up to 4,096 bits, ASAP7 macro tiles above), the flip-flop array
``erh_ram_flops`` that both wrappers use below that size, ``erh_clkgate``,
``erh_reset_sync`` and ``erh_fifo``. Shared constants sit in
``rtl/include``. Four of those files, the block-size table, the burst-length
table, the RRC taps and the CRC constants of the stopping rule, are generated
by ``model/gen_tables.py`` and say so in their first line.

Build parameters
----------------

============= ============= =========================================
parameter     values        meaning
============= ============= =========================================
``ENGINES``   2, 4, 8       log-MAP engines, and lanes of every bank
``MAX_K``     2048, 6144    largest information block in bits
``LLR_WIDTH`` 5, 6, 7       demapper output and LLR bank width
============= ============= =========================================

The default build is 8, 6144 and 6. Each of the other five builds changes one
parameter from the default. ``L = K / ENGINES`` is the lane length of a block,
and ``L_MAX = MAX_K / ENGINES`` sizes the lane memories.

Clock and reset
---------------

``rst_n`` is asynchronous and active low. ``erh_reset_sync`` releases it
synchronously, and every unit takes the synchronized reset. Because there is
one clock domain, a reset clears everything: the plan ring, the counters, the
banks and every burst in flight. No report is produced for an aperture that
was in flight. The clock in which each ready output rises after a reset is
given in the interface specification (section Reset).

Ordering and ownership
----------------------

Plan entries are issued to the detector in ring order, one armed aperture at a
time. Up to three validated entries wait in ``erh_plan`` behind the armed one,
so that the next entry is offered from the clock after a take. The detector
resolves every armed entry, detected or not, in issue order.
A detected burst is handed to ``erh_sync``, which asks ``erh_llrbuf`` for a bank
at the burst start. The answer is a bank in FILLING state or a drop. A filled
bank becomes FULL, and the decoder takes FULL banks in fill order. After the
hard decisions of a block have been copied into ``erh_out`` the decoder returns
its bank to FREE. A truncated burst returns its FILLING bank to FREE at once.

``erh_plan`` keeps one outcome record per ring entry. It is written by the
detector (not detected, or detected with the UW time and metric), by the
synchronizer (dropped) and by the LLR buffer (banked, or truncated), and by the
plan itself at issue (rejected). An entry is resolved when its record holds a
final outcome or BANKED. The plan hands records to ``erh_out`` strictly in ring
order as they resolve. For a BANKED record ``erh_out`` waits for the next block
from the decoder, which is the same burst because banks are decoded in fill
order and filled in ring order. ``erh_out`` then sets the outcome to decoded or
CRC failed. An entry stays owned by the block until the consumer index
advances past it, after its report's last beat has left.

Nothing ahead of the LLR banks ever waits. The synchronizer, the SNR unit, the
demapper and the bank write port accept a symbol every four clocks with no
ready signal. Output backpressure stops ``erh_out``, which can stop the decoder
at the hand-over, which holds its bank.

Unit interfaces
---------------

Every unit takes ``clk`` and the synchronized ``rst_n``. Pulses are one clock
wide. A field named in ``rtl/include/erh_defs.vh`` is used through its
localparam. Signals are named ``<source unit>_<name>``.

A module that is laid out as a hard block (``erh_detect_corr``, ``erh_siso``,
``erh_snr_known``, ``erh_snr_calc``, ``erh_snr_erase``, ``erh_sync_timing``
and ``erh_sync_freq``) takes every input but the clock and the reset straight into
a register, and drives every output straight from a register. The parent of
the block is then timed against the port budgets of the one constraint file,
whatever the inside of the block needs, and the block's own run times the rest
of each path. The reset comes from the reset synchronizer of the top with no
logic in the parent, so its recovery is timed in the parent. Registering a pin
delays the work of the block by a clock. The chapters of the units give the
latencies that result.

Every signal between two units also leaves a register, so that the unit by
unit layout times every path but the wire between the units. Three exceptions
remain, each short:

======================================= ====================================================
signal                                  reason
======================================= ====================================================
``plan_arm_valid`` (plan to detector)   an and-or of five register bits. A register would
                                        need the next values of CTRL.ENABLE and of the late
                                        check, or would move the arm by a clock
``out_hd_ready`` (output to decoder)    the state of the payload buffer's halves; the
                                        decoder registers it as it enters
``llr_full_valid``, ``llr_full_desc``,  the head of the bank queue and the read data of the
``llr_rd_*`` (LLR buffer to decoder)    bank memories through the bank select; the decoder
                                        registers them as they enter
======================================= ====================================================

Ingest to detector
~~~~~~~~~~~~~~~~~~

====================== ===== ================================================================
signal                 width meaning
====================== ===== ================================================================
``ing_valid``          1     one conditioned sample, at most one every four clocks
``ing_i``, ``ing_q``   12    sample after DC removal and AGC, saturated
``ing_time``           32    sample time, the count of accepted input samples before this one
``ing_last``           1     this sample carried ``tlast`` and ends the capture
``det_agc_step``       1     pulse from the detector: the sample it just took was a floor-update
                             sample, and the AGC may take one step
====================== ===== ================================================================

Plan to detector
~~~~~~~~~~~~~~~~

========================== ===== ============================================================
signal                     width meaning
========================== ===== ============================================================
``plan_arm_valid``         1     a validated entry is waiting to be armed
``det_arm_ready``          1     the detector takes it in this cycle
``plan_arm_slot``          6     ring index
``plan_arm_start``         32    aperture start
``plan_arm_length``        16    aperture length in samples, 1 to the specification's limit
``plan_arm_modcod``        4     MODCOD index
``plan_arm_size``          5     block-size index
``plan_arm_burst_len``     16    burst length in samples, from the burst-length table
``det_res_valid``          1     pulse, the armed entry is resolved
``det_res_slot``           6     its ring index
``det_res_detected``       1     detected
``det_res_uw_time``        32    sample time of the UW start
``det_res_metric``         32    peak statistic
``det_bound``              32    lower bound on the next UW start
``det_bound_valid``        1     the bound is in force
``det_search_time``        32    earliest UW start whose statistic is not yet produced
``det_floor_time``         32    time of the sample the floor may learn from, with
``det_floor_time_valid``   1     a pulse per sample
``plan_occupied``          1     that sample lies inside a planned occupancy, two clocks after
                                 the pulse
``plan_agc_hold``          1     the START of the entry reached by the occupancy scan lies 1 to
                                 192 samples after that sample, or the scan is reading the
                                 next entry, two clocks after the pulse
``det_floor``              24    current noise floor, for the status register
========================== ===== ============================================================

Detector to synchronizer
~~~~~~~~~~~~~~~~~~~~~~~~

========================== ===== ============================================================
signal                     width meaning
========================== ===== ============================================================
``det_mf_valid``           1     one matched-filter sample, at most one every four clocks
``det_mf_i``, ``det_mf_q`` 12    matched-filter output
``det_mf_time``            32    sample time that this output belongs to, delay removed
``det_mf_last``            1     the input sample at ``det_mf_time`` ended the capture
``det_burst_valid``        1     pulse, a detected burst
``det_burst_slot``         6     ring index
``det_burst_uw_time``      32    sample time of the UW start candidate
``det_burst_stat_early``   32    statistic one sample before the peak
``det_burst_stat_peak``    32    statistic at the peak
``det_burst_stat_late``    32    statistic one sample after the peak
``det_burst_phase``        12    ``arg D`` at the peak, a full turn is 4,096
``det_burst_modcod``       4     MODCOD index
``det_burst_size``         5     block-size index
``det_burst_len``          16    burst length in samples
========================== ===== ============================================================

The synchronizer queues up to four descriptors, and the detector never waits.
It also takes ``ing_valid``, ``ing_last`` and ``ing_time`` from the ingest
unit, so that it learns of a capture end when the last sample arrives and not
when the matched filter has produced its output for it. That output needs the
next capture's samples, and a report must never wait for them. The
synchronizer does not use ``det_mf_last``.

Synchronizer to LLR buffer and plan
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====================== ===== ================================================================
signal                 width meaning
====================== ===== ================================================================
``sync_bank_req``      1     pulse at a burst start
``llr_bank_ack``       1     pulse one clock after the request
``llr_bank_ok``        1     with the ack, a bank was given and is now FILLING
``llr_bank_id``        2     with the ack, the bank
``sync_drop_valid``    1     pulse, the burst in ``sync_drop_slot`` was dropped
``sync_drop_slot``     6     ring index
====================== ===== ================================================================

Symbol stream
~~~~~~~~~~~~~

The synchronizer sends the UW, then for every pilot block the pilot symbols
followed by the payload segment before them, then the payload after the last
pilot. The SNR unit forwards the stream to the demapper with its estimates, and
the demapper drops UW and pilots. The same shape is used on both links, with
prefix ``sync_`` or ``snr_``.

====================== ============= ===========================================================
signal                 width         meaning
====================== ============= ===========================================================
``*_sym_valid``        1             one symbol, at most one every four clocks
``*_sym_i``, ``_q``    12            phase-corrected symbol
``*_sym_kind``         2             UW, pilot or payload
``*_sym_first``        1             first symbol of a burst
``*_sym_last``         1             last symbol of a burst
``*_sym_abort``        1             pulse without valid, the burst was truncated and ends here
``*_desc``             66            burst descriptor, valid from first to last
``snr_amp_ref``        12            amplitude reference, with payload symbols
``snr_llr_scale``      12            LLR scale, with payload symbols
``snr_sym_erase``      1             the payload symbol lies in a deep fade, its LLRs are zero
====================== ============= ===========================================================

The descriptor holds the ring index, MODCOD, size index, bank, frequency and
timing offsets, Es/N0 and the fade flag. Es/N0 and the fade flag are final on
the last symbol.

Demapper to LLR buffer
~~~~~~~~~~~~~~~~~~~~~~

======================= ============ ==========================================================
signal                  width        meaning
======================= ============ ==========================================================
``demap_llr_valid``     1            the LLRs of one payload symbol, at most one every four clocks
``demap_llr_data``      4 LLR_WIDTH  coded bit j of the symbol at ``[j*LLR_WIDTH +: LLR_WIDTH]``
``demap_llr_count``     3            bits in this symbol, 2, 3 or 4
``demap_llr_first``     1            first payload symbol of a burst
``demap_llr_last``      1            last payload symbol of a burst
``demap_llr_abort``     1            pulse, the burst was truncated
``demap_desc``          66           burst descriptor, latched with the last symbol
``llr_res_valid``       1            pulse to the plan, a burst left FILLING
``llr_res_slot``        6            ring index
``llr_res_truncated``   1            1 truncated and its bank is FREE, 0 banked and FULL
======================= ============ ==========================================================

LLR buffer to decoder
~~~~~~~~~~~~~~~~~~~~~

======================== ================ =========================================================
signal                   width            meaning
======================== ================ =========================================================
``llr_full_valid``       1                the oldest FULL bank is waiting
``llr_full_bank``        2                that bank
``llr_full_desc``        66               its descriptor
``iter_take``            1                pulse, the bank becomes DECODING
``iter_rd_bank``         2                bank to read
``iter_rd_sys_addr``     log2 L_MAX       lane address of the systematic read
``iter_rd_par_addr``     log2 L_MAX       lane address of the parity read
``llr_rd_sys``           ENGINES x W      one LLR per lane, one clock after the address
``llr_rd_par1``          ENGINES x W      parity 1 per lane, one clock after the address
``llr_rd_par2``          ENGINES x W      parity 2 per lane, one clock after the address
``llr_tail``             12 x W           tail LLRs of the bank being read, in coded-bit order
``iter_release``         1                pulse, the bank in ``iter_release_bank`` is FREE
``iter_release_bank``    2                that bank
``llr_bank_state``       3 x 2            state of every bank, for the status register
======================== ================ =========================================================

Decoder to output
~~~~~~~~~~~~~~~~~

====================== ============= ===========================================================
signal                 width         meaning
====================== ============= ===========================================================
``out_hd_ready``       1             a payload-buffer half is free, the copy may start
``iter_hd_valid``      1             one lane word of hard decisions, one per clock once started
``iter_hd_addr``       log2 L_MAX    lane address
``iter_hd_bits``       ENGINES       bit i is position ``i*L + addr``
``iter_hd_last``       1             last word of the block
``iter_hd_desc``       66            descriptor, with the last word
``iter_hd_iterations`` 8             half-iterations used, with the last word
====================== ============= ===========================================================

A copy starts only while ``out_hd_ready`` is high, and it then runs to its last
word without a stall.

Plan to output
~~~~~~~~~~~~~~

====================== ===== ================================================================
signal                 width meaning
====================== ===== ================================================================
``plan_rec_valid``     1     the record at the ring head is resolved
``out_rec_ready``      1     high while the output is idle, and a record offered then is taken
``plan_rec``           161   record fields, positions in ``erh_defs.vh``
``out_done_valid``     1     pulse, a packet's last beat has left
``out_done_slot``      6     its ring index
``out_done_outcome``   3     its final outcome, for the counters
====================== ===== ================================================================

Configuration and counters
~~~~~~~~~~~~~~~~~~~~~~~~~~

``erh_plan`` holds every register and drives it to the units as ``cfg_*``
levels. The counters sit in ``erh_plan`` too and are incremented by pulses
(``ing_overrun_inc``, ``ing_saturation_inc``) or by the outcomes above.

========================= ===== ========== =================================================
signal                    width to         register field
========================= ===== ========== =================================================
``cfg_enable``            1     plan       CTRL.ENABLE, issue entries
``cfg_agc_enable``        1     ingest     CTRL.AGC_ENABLE
``cfg_agc_target``        16    ingest     AGC_TARGET
``cfg_agc_shift``         4     ingest     AGC_CTRL.SHIFT
``cfg_agc_gain_init``     12    ingest     AGC_CTRL.GAIN_INIT
``cfg_dc_shift``          4     ingest     DC_CTRL.SHIFT
``cfg_floor_init``        24    detect     FLOOR_INIT
``cfg_det_k``             16    detect     DET_K, unsigned with 8 fraction bits
``cfg_floor_shift``       4     detect     FLOOR_CTRL.SHIFT
``cfg_floor_gate``        8     detect     FLOOR_GATE, unsigned with 4 fraction bits
``cfg_det_energy``        8     detect     DET_ENERGY, unsigned with 8 fraction bits
``cfg_sync_timing``       16    sync       SYNC_TIMING, loop gains
``cfg_sync_phase``        16    sync       SYNC_PHASE, loop gains
``cfg_fade_level``        8     sync, snr  FADE_LEVEL.LEVEL, unsigned with 8 fraction bits
``cfg_fade_flag``         22    snr        FADE_LEVEL bits 29:8, the fade flag settings
``cfg_ring_ratio``        8     snr, demap RING_RATIO, unsigned with 5 fraction bits
``cfg_ext_scale``         5     iter       EXT_SCALE, 0 to 16 sixteenths
``cfg_iter_cap``          5     iter       ITER_CAP, full iterations, 1 to 16
``cfg_iter_stop``         1     iter       ITER_CAP bit 8, STOP_ENABLE
``cfg_modcod_thresh``     192   iter       MODCOD_THRESH, word m in bits 16m + 15 to 16m
``cfg_margin_table``      80    iter       MARGIN_TABLE, entry i in bits 5i + 4 to 5i, 1 to 16
========================= ===== ========== =================================================

Memories
--------

============================ ============== =================================== =======
memory                       owner          organization                        wrapper
============================ ============== =================================== =======
input FIFO                   ``erh_ingest`` 8 x 25 bits                         flops
sample buffer                ``erh_sync``   4,096 x 24 bits                     1rw
symbol buffer                ``erh_sync``   264 x 24 bits                       1rw
LLR banks, systematic        ``erh_llrbuf`` 3 x ENGINES x (L_MAX x W)           1rw
LLR banks, parity            ``erh_llrbuf`` 3 x ENGINES x (L_MAX x 2W)          1rw
extrinsic and hard decisions ``erh_iter``   L_MAX x ENGINES x (W + 3)           1r1w
edge metrics                 ``erh_iter``   per lane, two kinds                 flops
payload buffer               ``erh_out``    2 x MAX_K bits in 64-bit lane words 1r1w
plan entries                 ``erh_plan``   64 x 84 bits                        1r1w
outcome records              ``erh_plan``   64 entries                          flops
============================ ============== =================================== =======

Budgets
-------

The target burst is 16APSK 3/4 with K = 6,144. It carries 8,192 + 12 coded
bits in 2,051 payload symbols with 8 pilot blocks and the 64-symbol UW, 2,179
symbols in all. With an 8-symbol guard a burst arrives every 48.6 us at
45 Msym/s.

================================= ============================================================
item                              budget
================================= ============================================================
half-iteration, 8 engines         768 cycles plus at most 150 cycles of pipeline
8 iterations plus the hand-over   16 x 918 + 768 = 15,456 cycles, 42.9 us
last symbol to last byte          sync lag, the last held segment (2.9 us), decoding (42.9 us)
                                  and about 100 output beats, about 48 us against 60 us
ACS recursion                     one clock: add, compare, table, add
================================= ============================================================
