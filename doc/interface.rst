Interface
=========

Erhu-DEMOD is seen from outside through one sample input, one AXI4-Lite
register port, one output stream and an interrupt, all on one clock. The host
plans the apertures in which bursts are expected by writing entries into a
64-entry ring. The block searches every aperture in ring order and sends one
packet per committed entry on the output stream. The packet is a report,
followed by the decoded payload when the burst was decoded or failed its CRC.

Ports
-----

The top level is ``erh_top``. Every port is synchronous to ``clk`` except
``rst_n``.

========================== ===== ====== ==============================================================
port                       width dir    meaning
========================== ===== ====== ==============================================================
``clk``                    1     in     clock, 360 MHz
``rst_n``                  1     in     asynchronous reset, active low
``test_mode``              1     in     holds every clock gate open for scan and test, 0 in operation
``s_axis_sample_tvalid``   1     in     a sample is offered
``s_axis_sample_tready``   1     out    high whenever the block is out of reset
``s_axis_sample_tdata``    24    in     ``{Q[11:0], I[11:0]}``, two's complement
``s_axis_sample_tlast``    1     in     this sample ends the capture
``s_axil_awvalid``         1     in     write address valid
``s_axil_awready``         1     out    write address ready
``s_axil_awaddr``          12    in     byte address
``s_axil_awprot``          3     in     ignored
``s_axil_wvalid``          1     in     write data valid
``s_axil_wready``          1     out    write data ready
``s_axil_wdata``           32    in     write data
``s_axil_wstrb``           4     in     byte strobes
``s_axil_bvalid``          1     out    write response valid
``s_axil_bready``          1     in     write response ready
``s_axil_bresp``           2     out    OKAY (``00``) or SLVERR (``10``)
``s_axil_arvalid``         1     in     read address valid
``s_axil_arready``         1     out    read address ready
``s_axil_araddr``          12    in     byte address
``s_axil_arprot``          3     in     ignored
``s_axil_rvalid``          1     out    read data valid
``s_axil_rready``          1     in     read data ready
``s_axil_rdata``           32    out    read data
``s_axil_rresp``           2     out    OKAY (``00``) or SLVERR (``10``)
``m_axis_out_tvalid``      1     out    an output beat is valid
``m_axis_out_tready``      1     in     the sink takes the beat
``m_axis_out_tdata``       64    out    report or payload data
``m_axis_out_tkeep``       8     out    valid bytes of the beat
``m_axis_out_tlast``       1     out    last beat of a packet
``m_axis_out_tuser``       1     out    set on the four report beats, clear on payload beats
``irq``                    1     out    level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
========================== ===== ====== ==============================================================

Build parameters ``ENGINES``, ``MAX_K`` and ``LLR_WIDTH`` are described in the
architecture and can be read back from the BUILD register.

Sample input
------------

A sample is transferred in every clock in which ``s_axis_sample_tvalid`` and
``s_axis_sample_tready`` are both high. The source must keep its average rate
at or below one sample per four clocks, and it may deliver samples in
consecutive clocks. Transferred samples enter an 8-entry input FIFO. A sample
that finds the FIFO full is discarded and counted in CNT_OVERRUN, and it sets
the OVERRUN interrupt. Note that ``tready`` stays high in that case, so the
source never sees the overrun.

The sample time is the count of samples that entered the FIFO since reset,
modulo 2^32. The first sample after reset has time 0. A discarded sample does
not advance the sample time. Aperture starts and the UW times in the reports
use this count. SAMPLE_TIME reads the count of samples conditioned so far,
which is the time of the next sample to leave the FIFO.

``tlast`` marks the last sample of a capture. A burst whose filter tail has not
been received when ``tlast`` arrives is truncated, and an aperture still open
at ``tlast`` ends as not detected. Time continues across captures, and later
apertures work normally once samples resume. The ``tlast`` of a discarded
sample is lost with it.

A sample whose I or Q value is ``-2048`` or ``+2047`` increments
CNT_SATURATION once. Samples discarded by an overrun are not counted.

Front-end conditioning
~~~~~~~~~~~~~~~~~~~~~~

Each sample ``x`` (I and Q alike) passes DC removal and then the AGC gain.

DC removal keeps an estimate ``D`` per component, a signed integer of 28 bits
with 16 fraction bits, cleared by reset. Each sample takes ``s`` from
DC_CTRL.SHIFT as it is in force when the sample enters the front end, and uses
that value for its output and for its update. With ``s`` greater than zero the
output is ``y = sat12(x - floor(D / 2^16))`` and the estimate then becomes
``D + floor((x * 2^16 - D) / 2^s)``. With ``s = 0`` DC removal is bypassed,
``y = x`` and ``D`` is set to zero. Each update moves ``D`` toward
``x * 2^16`` without passing it, so ``D`` stays within the input range and
never wraps. A change of SHIFT between two nonzero values keeps ``D``, so the
estimate restarts from zero only after a reset or a sample taken with
``s = 0``.

DC removal is a first-order high-pass filter with its corner near
``fs / (2 pi 2^s)`` for the sample rate ``fs``. SHIFT 10 to 12 are the settings for traffic. From SHIFT 10
up, the loss of a burst at 2 samples per symbol stays below 0.1 dB for every
MODCOD at its decoding threshold plus 1 dB, and each step down below 10 about
doubles the distortion. The loss is measured with the estimate settled on a
constant offset (``make dc-loss``):

===== ================ ================ ================ ==================
SHIFT QPSK 1/3, 1.4 dB QPSK 4/5, 7.6 dB 8PSK 4/5, 12 dB  16APSK 4/5, 14.2 dB
===== ================ ================ ================ ==================
8     0.03 dB          0.12 dB          0.41 dB          0.48 dB
9     0.02 dB          0.07 dB          0.19 dB          0.22 dB
10    0.01 dB          0.03 dB          0.07 dB          0.09 dB
11    below 0.01 dB    0.01 dB          0.02 dB          0.03 dB
12    below 0.01 dB    below 0.01 dB    0.01 dB          0.01 dB
===== ================ ================ ================ ==================

The estimate closes on a new offset by a factor ``e`` every ``2^s`` samples, so
a burst should begin at least ``4 * 2^s`` samples after DC removal is enabled
or the offset changes. SHIFT 13 to 15 lose less still but settle slowly.

The AGC gain ``G`` is unsigned with 8 fraction bits (256 is unity). The output
sample is ``z = sat12(floor((y * G + 128) / 256))``, where ``sat12`` limits to
``-2048`` and ``+2047``. While CTRL.AGC_ENABLE is 0 the gain follows
AGC_CTRL.GAIN_INIT. The detection and false-alarm figures hold with the noise
at the detector input at or above 25 LSB rms per component. With the AGC
disabled, GAIN_INIT must bring it there, because below that level the
threshold and the statistic are too coarse and false alarms rise (about one
noise aperture of 770 samples in five at 13 LSB rms). While CTRL.AGC_ENABLE
is 1 the gain starts from the value it holds and takes one step each time the
detector marks a sample as a noise-floor update, unless the AGC hold of that
sample is set. The step reaches the gain about 140 samples after the marked
sample, so the hold covers the 192 samples ahead of every planned START.

The hold of a marked sample ``t`` is set when an owned plan entry that the plan
has reached has a START from ``t + 1`` to ``t + 192``, that is
``(START - t) mod 2^32`` from 1 to 192. Every owned entry takes part, whether
it is armed, waiting while an earlier entry is searched, rejected and not yet
reported, or committed while CTRL.ENABLE is 0. The plan reaches the entries one
at a time in ring order, as it does for the planned occupancy. It passes an
entry when the detector's floor step is at a sample ``t`` with
``(t - START) mod 2^32`` below 2^31, or when the entry's report leaves, and it
then reads the next owned entry. A commit also starts a read when every owned
entry has been passed. A read takes up to 10 clocks when no other read of the
plan entries competes, and the hold is set for every marked sample whose query
is answered during the read, because the START being read is not known yet. An entry counts
from the end of its read until it is passed. An entry whose START is out of
time order therefore counts only once the entries before it have started.

The hold can only cover an entry that is committed before the floor step
reaches its lead. The host procedure therefore asks for a commit before
sample ``START - 192`` enters the block (section Host procedure).

The step uses ``m = |z_I| + |z_Q|`` of the most recent conditioned sample and
is ``G = G + floor((AGC_TARGET - m) / 2^AGC_CTRL.SHIFT)``, limited to 1 and
4095. With entries committed as the host procedure asks, the gain therefore
changes only outside the planned occupancy, and never inside a planned burst.
The step rounds toward minus infinity, so a level above AGC_TARGET always
lowers the gain, while a rise needs a level at least
``2^AGC_CTRL.SHIFT`` below it. With AGC_TARGET below ``2^AGC_CTRL.SHIFT`` the
gain can only fall. Because the step instant depends on the detector
pipeline, a run that must match the reference model bit for bit keeps the AGC
disabled. AGC_GAIN reads the gain in force.

Output stream
-------------

Every committed plan entry produces exactly one packet, and packets leave in
ring order. A packet starts with four report beats. Packets with outcome
decoded or CRC failed continue with the payload. Every beat follows the
AXI4-Stream rules: once ``m_axis_out_tvalid`` is high, the beat (``tdata``,
``tkeep``, ``tlast`` and ``tuser``) holds until it is taken. The block never
withdraws a beat. While ``m_axis_out_tvalid`` is low, ``tlast`` and ``tuser``
are low, from reset on, and ``tdata`` and ``tkeep`` are undefined.
Backpressure from the sink can stop the decoder, but it never
stops the sample input. Detections, drops and rejects that complete while
earlier packets wait are held in the ring and leave in order.

Report beats
~~~~~~~~~~~~

Report beats carry ``tuser[0] = 1`` and ``tkeep = 0xFF``. Unused bits are zero.

==== ======= ============== ==================================================================
beat bits    field          content
==== ======= ============== ==================================================================
0    31:0    START          aperture start, from entry word 0
0    47:32   APLEN          aperture length, from entry word 1
0    63:48   TERMINAL       terminal ID, from entry word 3
1    15:0    KBITS          block size in bits, from entry word 2
1    19:16   MODCOD         MODCOD index, from entry word 2
1    25:20   SLOT           ring index of the entry, 0 to 63
1    28:26   OUTCOME        outcome code
1    32:29   REASON         reject reason, 0 unless the outcome is rejected
1    33      CRC_OK         1 for decoded, 0 otherwise
1    34      FADE           fade flag of the burst, from the SNR estimator
1    35      ESN0_REF       1 when ESN0 took the detector's noise reference, 0 when it fell back
1    47:40   ITERATIONS     half-iterations run by the decoder
1    63:48   ESN0           Es/N0 estimate, signed, in units of 1/256 dB
2    31:0    UW_TIME        sample time of the detected UW start
2    63:32   METRIC         detection statistic at the peak
3    15:0    FREQ           frequency offset, signed, 65,536 equals the symbol rate
3    31:16   TIMING         timing offset, signed, 4,096 equals one sample
==== ======= ============== ==================================================================

The fields are filled as follows:

* START, APLEN, TERMINAL, KBITS, MODCOD and SLOT always hold the entry as
  committed.
* UW_TIME and METRIC are set for the outcomes decoded, CRC failed, truncated
  and dropped, and are zero for not detected and rejected.
* FADE, ESN0_REF, ITERATIONS, ESN0, FREQ and TIMING are set for decoded and
  CRC failed and are zero otherwise.

ESN0_REF tells the host which estimate ESN0 holds. It is 1 when ESN0 is the
floor-aided estimate at its full weight (``u = 16`` in "SNR estimator and
demapper", section Floor-aided estimate), and 0 when the estimate fell back to
the data-aided, moment and decision figures or blends them with a partial
weight. It is 0 for every burst while SNR_REF.ENABLE is clear, for bursts whose
first symbol arrived before the detector's noise reference held eight block
means (after a reset, or after the detector emptied the reference on an AGC
gain change), when the reference noise rounds to zero (``SN = 0``), and once
the reference's age has run past AGE_FULL. The Es/N0 targets of the
specification apply to reports with ESN0_REF set. Reports with ESN0_REF clear
carry the fallback estimate, whose figures are given in the verification
chapter.

The SNR unit takes the detector's reference, its age and its readiness when
the burst's first symbol reaches it, which follows the detection by a number
of clocks that depends on the synchronizer's work (the pre-pass, a frequency
hold and the catch-up). A step of the reference's age, the arrival of its
eighth block mean or an AGC restart that falls between the detection and that
clock can therefore go either way, and ESN0_REF and ESN0 of that burst may
take either value.

UW_TIME is the detector's candidate, the earlier of the two samples around the
centre of the first UW symbol. The synchronizer's estimate of that centre is
``UW_TIME + TIMING / 4096`` samples, so TIMING normally lies between 0 and 4,096.
FREQ is the frequency offset estimated from the UW, before any frequency
choice over the pilot blocks.

Outcomes
~~~~~~~~

===== ================ =================================================================
code  outcome          meaning
===== ================ =================================================================
0     decoded          the burst was decoded and its CRC-24 holds
1     CRC failed       the burst was decoded and its CRC-24 fails
2     not detected     no UW was found in the aperture
3     truncated        the capture ended before the burst and its filter tail were received
4     dropped          the burst was detected while every LLR bank was busy
5     rejected         the entry failed validation and was never armed
===== ================ =================================================================

Code 7 is used inside the block for a burst held in an LLR bank and never
appears in a report.

Payload beats
~~~~~~~~~~~~~

Decoded and CRC-failed packets continue with ``K - 24`` payload bits in
``K / 64`` beats with ``tuser[0] = 0``. Payload bit ``j`` is ``d[j]`` of the
air interface and is placed in payload beat ``floor(j / 64)`` at bit
``j mod 64``. Because ``K`` is a multiple of 64, the last beat carries 40 bits,
``tkeep`` is ``0x1F`` on it and bits 63:40 are zero. Every other payload beat
has ``tkeep = 0xFF``. A CRC-failed payload carries the decoder's hard decisions
as they are.

``tlast`` is set on the last beat of each packet, which is report beat 3 for a
packet without payload.

Register map
------------

Registers are 32 bits wide at word-aligned byte addresses. Address bits 1:0
are ignored. Bits not listed read as zero and ignore writes.

The access types are:

* RO, read only. A write is ignored and answered OKAY.
* RW, read and write. Bytes whose ``wstrb`` bit is clear keep their value.
* W1C, a written 1 clears the bit, in strobed bytes only.
* WC, a counter. Any write clears it to zero, whatever its data and strobes.

Every address not in the map answers SLVERR, and a read of it returns zero.

========= ================= ====== ============== =================================================
address   register          access reset          content
========= ================= ====== ============== =================================================
``0x000`` ID                RO     ``0x45524844`` block identifier
``0x004`` BUILD             RO     build          build parameters
``0x008`` CTRL              RW     ``0x00000000`` enable bits
``0x00C`` STATUS            RO     live           bank states and activity
``0x010`` IRQ_STATUS        W1C    ``0x00000000`` interrupt causes
``0x014`` IRQ_ENABLE        RW     ``0x00000000`` interrupt mask, bit for bit
``0x018`` PLAN_PROD         RW     ``0x00000000`` producer index, bits 6:0
``0x01C`` PLAN_CONS         RO     ``0x00000000`` consumer index, bits 6:0
``0x020`` AGC_TARGET        RW     ``0x00000200`` AGC target for ``|z_I| + |z_Q|``, bits 15:0
``0x024`` AGC_CTRL          RW     ``0x01000008`` SHIFT in bits 3:0, GAIN_INIT in bits 27:16
``0x028`` DC_CTRL           RW     ``0x00000000`` SHIFT in bits 3:0, 0 bypasses DC removal
``0x030`` FLOOR_INIT        RW     ``0x00010000`` noise floor after reset, bits 23:0
``0x034`` DET_K             RW     ``0x00001F80`` threshold factor in bits 15:0, unsigned with 8 fraction bits
``0x038`` FLOOR_CTRL        RW     ``0x0000000B`` SHIFT in bits 3:0, floor averaging constant
``0x03C`` FLOOR_GATE        RW     ``0x00000020`` gate factor, bits 7:0, 4 fraction bits
``0x040`` DET_ENERGY        RW     ``0x0000000C`` energy factor, bits 7:0, 8 fraction bits
``0x044`` FADE_LEVEL        RW     ``0x18708040`` pilot fade level and fade flag settings, fields below
``0x048`` RING_RATIO        RW     ``0x0000005B`` 16APSK ``R2 / R1``, bits 7:0, 5 fraction bits
``0x04C`` EXT_SCALE         RW     ``0x00000010`` extrinsic scale in sixteenths, bits 4:0
``0x050`` ITER_CAP          RW     ``0x00000108`` CAP in bits 4:0, STOP_ENABLE in bit 8
``0x054`` SYNC_TIMING       RW     ``0x0000120A`` timing loop shifts, bits 12:8 and 4:0
``0x058`` SYNC_PHASE        RW     ``0x00000C06`` phase loop shifts, bits 12:8 and 4:0
``0x060`` FREQ_PILOTS0      RW     ``0x00044444`` held pilot blocks of MODCODs 0 to 7, 4 bits each
``0x064`` FREQ_PILOTS1      RW     ``0x00000000`` held pilot blocks of MODCODs 8 to 11, bits 15:0
``0x068`` SNR_REF           RW     ``0x0DE36400`` floor-aided Es/N0 and fade erasure, fields below
``0x080`` MODCOD_THRESH     RW     ``0x00000000`` 12 words, bits 15:0 each
``0x0C0`` MARGIN_TABLE      RW     ``0x00000008`` 16 words, iteration cap in bits 4:0 each
``0x100`` CNT_OVERRUN       WC     ``0x00000000`` samples discarded at a full input FIFO
``0x104`` CNT_SATURATION    WC     ``0x00000000`` samples at an ADC rail
``0x108`` CNT_DETECTED      WC     ``0x00000000`` apertures in which a UW was detected
``0x10C`` CNT_NOT_DETECTED  WC     ``0x00000000`` reports with outcome not detected
``0x110`` CNT_DECODED       WC     ``0x00000000`` reports with outcome decoded
``0x114`` CNT_CRC_FAILED    WC     ``0x00000000`` reports with outcome CRC failed
``0x118`` CNT_TRUNCATED     WC     ``0x00000000`` reports with outcome truncated
``0x11C`` CNT_DROPPED       WC     ``0x00000000`` reports with outcome dropped
``0x120`` CNT_REJECTED      WC     ``0x00000000`` reports with outcome rejected
``0x140`` SAMPLE_TIME       RO     ``0x00000000`` samples conditioned since reset
``0x144`` FLOOR             RO     live           current noise floor, bits 23:0
``0x148`` AGC_GAIN          RO     ``0x00000100`` AGC gain in force, bits 11:0
``0x400`` PLAN entries      RW     ``0x00000000`` 64 entries of four words
========= ================= ====== ============== =================================================

Counters are 32 bits wide and wrap at 2^32. CNT_DETECTED increments one clock
after the detector resolves an aperture as detected. An outcome counter
increments one clock after PLAN_CONS advances for the report, and CNT_OVERRUN
and CNT_SATURATION two clocks after the transfer of the sample.

Identification and status
~~~~~~~~~~~~~~~~~~~~~~~~~

===== ============ ======================================================
bits  BUILD field  content
===== ============ ======================================================
7:0   ENGINES      log-MAP engines (2, 4 or 8)
15:8  MAX_K        largest block size divided by 64 (32 or 96)
19:16 LLR_WIDTH    LLR width in bits (5, 6 or 7)
===== ============ ======================================================

===== ============ ======================================================
bits  STATUS field content
===== ============ ======================================================
5:0   BANK_STATE   state of LLR bank ``b`` in bits ``2b+1:2b``: 0 free,
                   1 filling, 2 full, 3 decoding
8     ARMED        an entry is armed at the detector
9     DECODING     the decoder is running a block
10    RING_EMPTY   PLAN_CONS equals PLAN_PROD
22:16 PENDING      committed entries not yet reported, 0 to 64
===== ============ ======================================================

Control
~~~~~~~

===== ============ ======================================================
bits  CTRL field   content
===== ============ ======================================================
0     ENABLE       1 lets the block validate and arm plan entries
1     AGC_ENABLE   1 lets the AGC loop adapt
===== ============ ======================================================

While ENABLE is 0 no entry is read for validation, no new entry is offered to
the detector, no entry is rejected as late, no waiting or shadowed entry is
resolved because its aperture has passed, and no shadowed entry is read again
(section Late entries). The one exception is an entry that the armed entry
shadows in the clock in which its group is resolved, which is resolved in the
next clock whatever ENABLE holds. Committed entries wait, and entries that
have passed validation keep their places. An entry read before
ENABLE fell finishes its checks, and its report can leave if it is rejected.
An entry that has been offered to the detector and still heads the queue
when ENABLE falls is offered again whenever it is not late, so it is armed
once the detector is ready, and an armed entry runs to its outcome. The other units run
whatever the value of ENABLE.

EXT_SCALE takes bits 7:0 of the written data, and values above 16 are stored
as 16. The reset value of 16 passes extrinsics unscaled. The decoder carries
the log-MAP correction, so a smaller value only damps the exchange between the
two decoders, and at 8 iterations 11 cost about 0.6 dB at 16APSK 3/4 with
K = 6,144. SYNC_TIMING and SYNC_PHASE hold the proportional shift in bits 4:0 and
the integral shift in bits 12:8 of the timing and phase loops. A larger shift
gives a smaller gain. The other bits are reserved and read as zero.

FREQ_PILOTS0 and FREQ_PILOTS1 hold, for each MODCOD ``m``, the number of pilot
blocks the synchronizer holds before it chooses the burst's frequency, in bits
``4(m mod 8)+3:4(m mod 8)`` of FREQ_PILOTS0 for ``m`` below 8 and of
FREQ_PILOTS1 otherwise. Zero starts the phase loop from the UW estimate, and
values above 4 act as 4. The field is stored and read back as written. The
choice is described in the synchronizer specification (section Frequency
choice).
FADE_LEVEL holds the level below which the synchronizer and the SNR estimator
leave a pilot block out of their estimates, and the settings of the fade
flag. The flag is raised by the SNR estimator alone (SNR estimator and
demapper specification, section Fade flag). FADE sets the report's FADE
field. It takes bits 29:0 of the written data. The levels are unsigned with
8 fraction bits.

======== ============= ===========================================================
bits     field         content
======== ============= ===========================================================
7:0      LEVEL         pilot power, as a fraction of the UW's, below which a pilot
                       block takes no part in the estimates (reset 64)
15:8     PILOT         pilot power below which a pilot block is low for the flag
                       (reset 128)
23:16    WINDOW_LEVEL  payload power less the noise, as a fraction of the UW's
                       symbol power, below which the payload beside a low pilot
                       block confirms the fade (reset 112)
29:24    WINDOW        payload symbols on each side of the pilot block, half the
                       length of the windows on one side only, 0 takes a low
                       pilot block alone (reset 24)
======== ============= ===========================================================

SNR_REF controls the floor-aided part of the Es/N0 estimate and the fade
erasure (SNR estimator and demapper specification, sections Floor-aided
estimate and Fade erasure). It takes bits 27:0 of the written data. ERASE and
the two margins are taken when a burst's UW has been measured, the other
fields after its last symbol.

======== ============== ==============================================================
bits     field          content
======== ============== ==============================================================
11:0     AGE_FULL       reference age, in units of 1,024 floor steps, up to which the
                        floor-aided figure has its full weight (reset 1,024)
15:12    AGE_SHIFT      the weight falls by 1/16 every ``2^AGE_SHIFT`` units beyond
                        AGE_FULL (reset 6)
16       ENABLE         1 uses the floor-aided figure (reset 1)
17       ERASE          1 erases payload symbols in a deep fade, 0 demaps every
                        symbol (reset 1)
22:18    NOISE_MARGIN   ``zn`` in eighths, the erasure threshold's distance above the
                        noise-only window power in its standard deviations (reset 24)
27:23    SIGNAL_MARGIN  ``zs`` in eighths, the erasure threshold's distance below the
                        signal-plus-noise window power in its standard deviations
                        (reset 27)
======== ============== ==============================================================

ITER_CAP, MODCOD_THRESH and MARGIN_TABLE set the number of iterations the
turbo decoder runs on a block. The rule is defined in the turbo decoder
arithmetic specification (sections Iteration cap and Stopping rule).

============== ====== =============================================================
register       bits   content
============== ====== =============================================================
ITER_CAP       4:0    CAP, the largest number of full iterations of any block
ITER_CAP       8      STOP_ENABLE, 1 lets a block end early by the stopping rule
MODCOD_THRESH  15:0   word ``m`` at ``0x080 + 4 m``, Es/N0 threshold of MODCOD ``m``,
                      signed, in units of 1/256 dB
MARGIN_TABLE   4:0    word ``i`` at ``0x0C0 + 4 i``, cap in full iterations for
                      margin index ``i``
============== ====== =============================================================

ITER_CAP takes bits 8:0 of the written data. CAP and every MARGIN_TABLE word
are taken from bits 7:0 of the written data, and values 0 and above 16 are
stored as 1 and 16. MODCOD_THRESH takes bits 15:0.

Interrupts
~~~~~~~~~~

==== ============ =====================================================================
bit  cause        set when
==== ============ =====================================================================
0    REPORT       the last beat of any packet leaves
1    OVERRUN      a sample is discarded at the full input FIFO
2    DROPPED      the last beat of a packet with outcome dropped leaves
3    REJECTED     the last beat of a packet with outcome rejected leaves
4    CRC_FAILED   the last beat of a packet with outcome CRC failed leaves
5    RING_EMPTY   PLAN_CONS advances to equal PLAN_PROD
==== ============ =====================================================================

PLAN_CONS advances, and REPORT, DROPPED, REJECTED, CRC_FAILED and RING_EMPTY
are set, one clock after the transfer of the packet's last beat. IRQ_STATUS
bits are set by their cause whatever IRQ_ENABLE holds. ``irq`` is high while
any bit is set in both IRQ_STATUS and IRQ_ENABLE.

Plan ring
---------

The plan is a ring of 64 entries at ``0x400 + 16 n`` for entry ``n``. PLAN_PROD
and PLAN_CONS are 7-bit indices. Bits 5:0 give the entry and bit 6 is a wrap
bit, so the ring holds ``(PLAN_PROD - PLAN_CONS) mod 128`` committed entries,
from 0 to 64. An entry is committed when PLAN_PROD moves past it, and it is
owned by the block from that write until PLAN_CONS advances past it, after the
last beat of its report has left (section Interrupts). An entry that is not
owned is free.

Entry words
~~~~~~~~~~~

====== ======= ========== ==============================================
offset bits    field      content
====== ======= ========== ==============================================
0x0    31:0    START      aperture start, a sample time
0x4    15:0    APLEN      aperture length in samples, 1 to 2,048
0x8    15:0    KBITS      information block size ``K`` in bits
0x8    19:16   MODCOD     MODCOD index
0xC    15:0    TERMINAL   terminal ID, returned in the report
====== ======= ========== ==============================================

The aperture holds the sample times at which the first UW sample may arrive,
from START to ``START + APLEN - 1``. A UW whose first symbol is centred
after ``START + APLEN`` is left to the next entry when that entry's
aperture starts at ``START + APLEN``, and a UW
centred within a small fraction of a sample of ``START + APLEN`` can go to
either entry (Detector specification, section Aperture search). A UW
centred less than one sample before START may still be taken, with UW_TIME
equal to START and a negative TIMING, unless an entry whose aperture ends at
START takes it first. Entry words can be read at any time.

Host procedure
~~~~~~~~~~~~~~

The host writes the four words of one or more free entries, then writes
PLAN_PROD with the index one past the last of them. It learns of reports from
the output stream and may read PLAN_CONS or take the REPORT interrupt to find
free entries. Entries must be committed in aperture order, before the detector
has passed their start. An entry committed before sample ``START - 192``
enters the block is offered to the detector before candidate START is
evaluated, within the limit given in section Late entries, and the AGC gain
stays constant over its burst (section Front-end conditioning). A later entry is
searched from the clock in which it is offered, so its first candidates can be
missed, and the AGC may already have stepped on its first samples.

Refused writes
~~~~~~~~~~~~~~

A refused write answers SLVERR and changes nothing.

* A write to a word of an owned entry is refused. Ownership is judged in the
  clock in which the write is performed. An entry stays owned until PLAN_CONS
  advances, so a write whose AW and W are both taken no later than its
  report's last beat is refused.
* A write to PLAN_PROD is refused unless
  ``(PLAN_PROD - PLAN_CONS) mod 128 <= (new - PLAN_CONS) mod 128 <= 64``. This
  refuses a write that would overfill the ring or move the index backwards. A
  write of the current value is accepted and changes nothing. A write with
  ``wstrb[0]`` clear is ignored and answered OKAY.

Validation
~~~~~~~~~~

While ENABLE is 1 the block takes committed entries in ring order and checks
each one before it arms it at the detector. The first failing check names the
reason:

====== ================= =============================================================
reason name              the entry is rejected when
====== ================= =============================================================
1      MODCOD            MODCOD is 12 or above
2      SIZE_UNLISTED     KBITS is not one of the 32 listed block sizes
3      SIZE_ABOVE_MAX    KBITS is above the build's MAX_K
4      APLEN_ZERO        APLEN is 0
5      APLEN_LONG        APLEN is above 2,048
6      ORDER             START is not later than the reference start
7      LATE              the aperture can no longer be searched
====== ================= =============================================================

A rejected entry is never armed and takes no detector time. Its report leaves
in ring order with outcome rejected.

Start order
~~~~~~~~~~~

Sample times are compared modulo 2^32. Time ``a`` is later than ``b`` when
``(a - b) mod 2^32`` lies between 1 and 2^31 - 1. The reference start is the
START of the latest entry that passed the checks 1 to 6, including an entry
that is then rejected as late. It is valid from then until reset, or until the
detector's search time reaches the reference start plus 2^30, modulo 2^32. In
normal operation that is 2^30 samples (about 12 s at 90 Msps) after the search
time has passed the reference start. The search time advances by one per
sample, so a reference start that already lies 2^30 to 2^31 - 1 samples behind
the search time when its entry passes stays valid until the search time has
gone round to it again. While the reference start is not valid, rule 6 does
not apply. A long gap between passes therefore never rejects a valid entry.

Late entries
~~~~~~~~~~~~

The detector publishes its search time (the earliest UW start whose statistic
it has not yet produced, or a candidate it holds for the next entry) and a
lower bound on the next UW start. The bound is the previous detected UW start
plus that burst's length, or the end of the previous aperture when nothing was
detected. When a capture ends while the bound lies beyond its last sample, the
bound moves back to the first sample of the next capture, because a burst cut
short by ``tlast`` occupies none of the samples after it. An entry is late, and
rejected with reason 7, when the search time is later than its START and
either no bound is in force or the search time is also later than the bound.
This is the rule that the later of START and the bound has passed, with both
times compared against the search time. A bound stops being in force when the
search time is later than it by 2^30 samples or more. The rule is judged on the
search time and the bound of the previous clock, so an entry whose START the
search time passed in that clock can still be armed. An entry must reach
validation, and must be armed or resolved, less than 2^31 samples (about
23 s at 90 Msps) after its START, because an older START reads as a future
one. The host must therefore not hold ENABLE at 0 that long while entries
wait.

Checks 1 to 6 are made ahead of the detector. An entry that passes them is
shadowed when its aperture ends no later than that of the entry it follows,
which is the last waiting entry that is not resolved in that clock, or the
armed entry (or the one taken in that clock) when none waits. Its aperture
then lies inside the earlier one, which is searched first. A shadowed entry
takes no place and is resolved with the entry it follows. An entry passes its
checks in the fourth clock after its read. In the clock in which the armed
entry's result reaches the plan, an entry that passes while none waits follows
the entry taken in that clock, and no entry when none is taken. The other entries that pass wait in ring order behind the
armed entry, three at most, so the aperture ends of the waiting entries rise
along the queue. The plan reads the next committed entry for its checks in
any clock in which fewer than three entries either wait or are under check
and may still pass. An entry under check counts from the clock after its
read. If it fails a check it stops counting in the third clock after its
read, and if it is shadowed in the fifth. Otherwise it counts until it is
armed, rejected as late or resolved with its aperture passed. The checks
therefore take in up to one entry per clock. They read the entry words ahead
of host reads and of the reads that build reports. Every host write of an
entry word takes the entry words for two clocks, and a read for the planned
occupancy that has waited two clocks goes ahead of the checks.

An entry that passes the checks and is not late is offered to the detector from
the fifth clock after its read when no entry waits ahead of it, which for an
entry committed into an idle plan is the sixth clock after its PLAN_PROD write
is performed. Otherwise the first waiting entry is offered from the clock after
the armed entry is taken, unless it is late. An offered entry stays offered
until it is taken, turns late or is resolved because its aperture has passed.
A passed entry waits from the fifth clock after its read, and an entry counts
as armed from the clock after the detector takes it up to and including the
clock in which its result reaches the plan (``det_res_valid``). While entries
shadowed by the entry last taken or rejected as late are neither resolved nor
dropped, the first waiting entry is neither offered nor rejected as late.

A waiting entry whose aperture has passed, because the search time is not
before ``START + APLEN``, can no longer yield a candidate. The plan resolves
it as not detected without arming it, in any clock in which ENABLE is 1, the
search time of the previous clock is not before ``START + APLEN``, and either
an entry is armed or the waiting entry is not late. The bound is not consulted
while an entry is armed, because the waiting entry's aperture then lies inside
the armed entry's search or under the burst it detects. Every waiting entry
that meets this rule is resolved in the same clock, with the entries shadowed
by it, and the entries behind it move up in ring order, so the first waiting
entry whose aperture has not passed is offered in the next clock unless it is
late. The entries shadowed by the armed entry are resolved by the same rule
applied to the armed entry's ``START + APLEN``, all in one clock. An entry
that the armed entry shadows in that clock is resolved in the next. The
reports of resolved entries have outcome not detected with UW_TIME and METRIC
zero. An entry whose aperture has passed therefore takes no detector time.

The armed entry can leave before its aperture has passed: it detects a burst,
a capture end resolves it, or it is resolved while ENABLE is 0. An entry
rejected as late at the head leaves in the same way. The entries shadowed by
such an entry are then read again, together with the waiting entries and those
under check. From the clock after it leaves, in the first clock with ENABLE 1
and no entry armed in which they cannot be resolved, the plan drops all of
them and reads again from the entry after the one that left. An entry read
again that passed its checks before is not checked again, and one already
resolved, or whose report has begun to leave, takes its read and is passed over
and counts as an entry that fails a check, so the reads take one clock per
entry and the first entry read again is offered from the sixth clock after the
drop. A detection before the aperture's end is declared 128
candidates after its UW at the earliest, its bound lies at least 294 samples
beyond the UW, and after a capture end the search waits for the samples of the
next capture, so after either the entries read again are offered before their
first candidate arrives. After a late rejection, or once ENABLE returns, an
entry read again whose START the search time is about to reach can miss the
candidates of its first two samples.

The detector can therefore arm the next entry in the clock after the current
entry resolves, or in the third clock after it when entries that the current
entry shadows are resolved with its result, and no candidate is lost however
short the current aperture is and whatever entries nested inside earlier
apertures lie ahead, within one limit of the checks. In a run of apertures of
one sample each, the checks keep ahead of the detector while at most one
rejected entry lies between consecutive entries of the run and no entry word
is written while the run is checked. An entry that starts where an earlier
aperture ends, at sample ``e``, with no entry between the two covering ``e``,
is offered before candidate ``e`` arrives, because the entries between the two
are shadowed or resolved and keep no place. They are resolved at the latest in
the second clock after candidate ``e - 1``.

The late rejection of the first waiting entry waits until the armed entry has
resolved and its new bound is in force, and is made in the clock after the
result reaches the plan (``det_res_valid``). Consecutive late entries are
rejected one per clock, and the next waiting entry is offered from the clock
after each rejection. An entry that is not late against the bound in force
before a result is not late after it either. A result only moves the bound
forward, and a capture end moves it back no further than the sample after the
capture's last sample, which the search time has not reached.

Planned occupancy
~~~~~~~~~~~~~~~~~

The noise floor never learns from a sample inside the planned occupancy of a
committed entry. The occupancy of an entry runs from START to
``START + APLEN + B + 41``, exclusive, where ``B`` is the burst length in
samples of its MODCOD and block size (the largest burst length of the table
when either is invalid) and 41 covers the filter tail and the matched filter.
An entry counts from its commit. Once the floor has reached its START, the
entry covers its whole occupancy whatever its outcome, also after its report
has left, because a truncated or dropped burst can still be on the air. An
entry whose report leaves before the floor reaches its START covers nothing.
Occupancies are scanned in ring order, so an entry whose start is out of time
order covers its samples only once the entries before it have started.

Reset
-----

The block has one clock domain and one reset. While ``rst_n`` is low,
``s_axis_sample_tready``, ``s_axil_awready``, ``s_axil_wready``,
``s_axil_arready``, ``s_axil_bvalid``, ``s_axil_rvalid`` and
``m_axis_out_tvalid`` are low. The ready outputs rise after the third rising
edge of ``clk`` that follows the rise of ``rst_n``, so the first transfer is
taken at the fourth. A reset clears the plan ring (PLAN_PROD and
PLAN_CONS to 0 and the entry words to 0), every register to its reset value,
the counters, the interrupt status, the input FIFO, the LLR banks and every
burst in flight. No report is produced for an entry that was committed before
the reset. An output packet or an AXI4-Lite transaction in progress is cut
short, so the host and the sink must be reset with ``rst_n``.

AXI4-Lite behaviour
-------------------

The write address and write data channels are accepted independently and in
either order. The block holds one write at a time. The write is performed in
the clock after the later of its AW and W transfers, and ``bvalid`` rises at
the end of that clock. No further address or data is taken until the response
has been accepted. Reads are likewise taken one at a time, and ``rvalid``
follows ``arready`` by at least one clock. A read and a write presented
together both complete, in any order. A read of a register that a write
changes in the same clock may return either value.

A written value is in force from the clock after the write is performed. A read
returns the state at the end of the clock before the read is performed, so a
read in the clock of an update by the block returns the value before the
update.

Concurrent events
-----------------

============================================= ================================================================
event                                         result
============================================= ================================================================
write to an owned entry                       refused with SLVERR, the entry is unchanged
PLAN_PROD write that overfills the ring       refused with SLVERR, PLAN_PROD is unchanged
PLAN_PROD write in the clock PLAN_CONS moves  judged against PLAN_CONS before it moves
counter read in the clock it increments       returns the value before the increment
counter clear in the clock it increments      the counter holds 1
IRQ_STATUS clear in the clock its cause fires the bit stays set
AW and AR presented together                  both complete, order free
write address and data                        accepted in either order
============================================= ================================================================

Registers may be changed while traffic runs. They take effect as follows:

================================================================= =================================================
registers                                                         take effect
================================================================= =================================================
CTRL, IRQ_ENABLE                                                  in the next clock
AGC_TARGET, AGC_CTRL, DC_CTRL                                     from the next sample into the front end, and
                                                                  with the AGC off, the gain and AGC_GAIN follow
                                                                  GAIN_INIT from the clock after it is in force
FLOOR_INIT                                                        until the first floor update after reset
DET_K, FLOOR_CTRL, FLOOR_GATE, DET_ENERGY                         from the next sample at the detector
SYNC_TIMING, SYNC_PHASE, RING_RATIO, FREQ_PILOTS                  from the next burst start at the synchronizer
FADE_LEVEL                                                        from the next UW, in each unit that reads it
SNR_REF                                                           from the next UW or burst end at the SNR unit
EXT_SCALE, ITER_CAP, MODCOD_THRESH, MARGIN_TABLE                  from the next block taken by the decoder
================================================================= =================================================

A change never applies to part of a burst or of a block. The floor follows
FLOOR_INIT from reset until its first update, so FLOOR_INIT must be written
before samples arrive. A later write has no effect until the next reset.

FADE_LEVEL is taken once a burst by each of its two readers, when that unit
has the burst's UW. The synchronizer takes LEVEL when its UW estimate is
done, before it tracks the first symbol after the UW. The SNR unit takes all
four fields in one clock, five clocks after the last UW symbol enters it.
The synchronizer releases the UW only after its estimate, so the SNR unit
always takes the register later. A write between the two events applies to
the SNR unit's tests of the burst under way and to the synchronizer's from
the next burst.
