LLR banks and QPP lanes
=======================

``erh_llrbuf`` holds three LLR banks between the demapper and the turbo
decoder. ``erh_qpp`` generates the interleaved lane addresses for the decoder,
and ``erh_qpp_net`` permutes the lanes of a memory word. The unit interfaces
are given in the architecture specification (section Unit interfaces).

Bank organization
-----------------

Every bank is stored in the lane layout of the turbo decoder arithmetic
specification. Trellis position ``p`` of a ``K``-bit block is placed in lane
``floor(p / L)`` at address ``p mod L``, with ``L = K / ENGINES``. Each lane of
each bank has its own systematic memory and its own parity memory, so that a
position is written to one lane without a write mask.

=================== ==================== ===============================================
storage             per bank             contents
=================== ==================== ===============================================
systematic memory   ENGINES x L_MAX x W  ``Ls[p]``
parity memory       ENGINES x L_MAX x 2W ``Lp1[p]`` in the low half, ``Lp2[p]`` in the high half
tail registers      12 x W               tail LLRs in transmission order
descriptor register 66 bits              burst descriptor of the last symbol
=================== ==================== ===============================================

Each memory is one ``erh_ram_1rw``. In the default build a lane memory of 768
words maps to three macro rows, so the three banks use 144 macros.

Write path
----------

The write path is placed in ``erh_llrbuf_depunct``. A payload symbol is loaded
into a four-entry serializer, which hands on one LLR per clock. Because a symbol
carries at most four LLRs and arrives at most once every four clocks, the
serializer is empty when the next symbol arrives, and the write path keeps up
with one trellis position per clock at rate 4/5.

Each LLR is classified by counters that follow the coded-bit order of the air
interface specification (section Puncturing and coded-bit order). A phase
counter runs from 0 to ``P - 1``. Parity 1 is expected at phase 0 and parity 2
at phase ``P / 2``. Lane and address counters advance by one position, and the
address wraps at ``L`` into the next lane. When a position is complete its
systematic and parity LLRs are written in one clock, and every punctured parity
is written as zero. After position ``K - 1`` the next 12 LLRs go to the tail
registers, and the remaining LLRs of the last symbol are padding and are
discarded.

The first symbol of a burst sets the bank and ring index from ``demap_desc``
and looks up ``K`` and ``P`` from the size and MODCOD fields. The write path
therefore follows the bank named in the stream, while ``erh_sync`` may already
hold a bank for the next burst.

Bank states
-----------

A bank is in one of four states (``ERH_BANK_*``). Every transition is guarded
by the state it leaves, so a handshake aimed at a bank in another state is
ignored.

=========== =========== ===============================================================
from        to          cause
=========== =========== ===============================================================
FREE        FILLING     ``sync_bank_req``, lowest-numbered FREE bank
FILLING     FULL        last LLR of the last symbol written, ``llr_res_truncated = 0``
FILLING     FREE        ``demap_llr_abort``, ``llr_res_truncated = 1``
FULL        DECODING    ``iter_take`` while the bank is presented on ``llr_full_bank``
DECODING    FREE        ``iter_release`` with ``iter_release_bank``
=========== =========== ===============================================================

FULL banks are queued in fill order, and ``llr_full_*`` presents the oldest
one together with its descriptor. The descriptor is the one that came with the
last symbol, so Es/N0 and the fade flag are final. If no bank is FREE, the
request is answered with ``llr_bank_ok = 0`` and no state changes.

An abort during a burst flushes the serializer and frees the bank that the
burst was filling. An abort that comes before the first payload symbol of its
burst frees the bank named in ``demap_desc``, which must carry the bank and
ring index with the abort pulse. When an abort result and a FULL result fall
in the same clock, the abort result is delayed by one clock.

Read port
---------

The systematic and parity memories take separate addresses
(``iter_rd_sys_addr``, ``iter_rd_par_addr``), because an interleaved
half-iteration reads systematic LLRs at ``pi(t) mod L`` and parity 2 at ``t``.
Every lane of the bank is read at the same address. A read is enabled only
while the addressed bank is DECODING, so a bank that is being written is never
read.

Latencies
---------

===================================================== =======================================
event in cycle ``c``                                  result
===================================================== =======================================
``sync_bank_req``                                     ``llr_bank_ack`` and FILLING in ``c + 1``
last symbol with ``m`` LLRs (``demap_llr_last``)      FULL, ``llr_res_valid`` in ``c + m + 2``
``demap_llr_abort``                                   FREE, ``llr_res_valid`` in ``c + 2``, or
                                                      ``c + 3`` next to a FULL result
``iter_take``                                         DECODING in ``c + 1``
``iter_release``                                      FREE in ``c + 1``
read address and ``iter_rd_bank``                     ``llr_rd_*`` and ``llr_tail`` in ``c + 1``
===================================================== =======================================

The decoder may present read addresses from the clock after ``iter_take``.

QPP lane addresses
------------------

``erh_qpp`` produces, for step ``t`` of an interleaved half-iteration, the
common lane address ``pi(t) mod L`` and, for every lane ``i``, the bank
``floor(pi(iL + t) / L)``. Values modulo ``K`` are held in mixed radix as a
bank digit and an address digit, ``v = bank L + address``. Addition modulo
``K`` is then an address addition with compare-and-subtract of ``L``, whose
carry goes into the bank digit, and the bank digit wraps modulo ``ENGINES``
by its width.

The generator follows the recursion

::

   pi(x + 1) = pi(x) + g(x)
   g(x + 1)  = g(x) + 2 f2
   g(0)      = f1 + f2

on every lane at once. Because ``L`` divides ``K``, ``pi(iL + t) mod L`` and
``g(iL + t) mod L`` are the same on every lane. One address recursion
therefore serves all lanes, and each lane keeps only its two bank digits.
Block sizes are multiples of 64, so ``L`` is a multiple of ``ENGINES`` and the
lanes start from ``pi(iL) = (i f1 mod ENGINES) L`` and
``g(iL) = g(0) + (2 i f2 mod ENGINES) L``.

A start runs a sequence of ten clocks. It looks up ``K``, ``f1`` and ``f2``,
forms ``f1 + f2`` and ``2 f2`` modulo ``K``, and converts both to mixed radix
by up to seven subtractions of ``L``. No divider is used, and the only
products are the lane offsets, which are sums of constants.

Start and step commands are delayed by the same shift register, so every
result arrives a fixed ``QPP_LATENCY`` of 12 clocks after its command.

=========================== ================================================================
rule                        value
=========================== ================================================================
``qpp_start`` to ``t = 0``  12 clocks
``qpp_step`` to its result  12 clocks, steps may come every clock from the clock after a start
``qpp_step`` with a start   dropped
start spacing               at least 12 clocks
``qpp_size``                sampled with ``qpp_start``
outputs between results     held
after reset                 address 0, lane ``i`` in bank ``i``
=========================== ================================================================

Lane network
------------

``erh_qpp_net`` has one register stage. The forward network gathers
``out[i] = in[sel[i]]`` and is used to read an extrinsic or systematic word in
interleaved order, with ``sel`` taken from ``qpp_lane_bank``. The inverse
network scatters ``out[sel[i]] = in[i]`` for the write-back, with the same
selects delayed to match. The inverse is correct only when the selects are a
permutation, which every ``qpp_lane_bank`` value is.

Verification
------------

================ ======================================================================
testbench        checks
================ ======================================================================
``tb_qpp``       every size up to ``MAX_K``, address and bank of every lane against
                 ``(f1 x + f2 x^2) mod K``, distinct banks per step, each address once
                 per lane length, result timing, restarts in flight, network round trip
``tb_llrbuf``    every rate and MODCOD, positions, punctured zeros and tail read back
                 through the read port, grant, refusal, fill order, aborts, an abort
                 in every clock around the end of the previous burst
================ ======================================================================

The bound checkers assert that every bank state change has its handshake,
that only a FILLING bank is written, that FULL banks are taken in fill order,
that every bank taken is released by the end of the run, and that the QPP
banks are distinct and the addresses unique within a lane length.
