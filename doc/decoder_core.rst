Decoder core
============

The decoder core is ``erh_iter``. It holds one bank of the LLR buffer while it
decodes, runs ``ENGINES`` instances of ``erh_siso`` in lockstep, and copies the
final hard decisions into ``erh_out`` before it returns the bank. The arithmetic
that every engine reproduces is defined in the turbo decoder arithmetic
specification. This page describes how the RTL schedules that arithmetic.

Block sequence
--------------

The core waits in idle until ``llr_full_valid`` is high. It then pulses
``iter_take``, latches the bank, the descriptor, EXT_SCALE and ITER_CAP, and
looks up ``K`` for the descriptor's size index in the block-size table. The
lane length is ``L = K / ENGINES``. The block then runs ``2 N``
half-iterations back to back, where ``N`` is ITER_CAP. A value of 0 is taken
as 1 and a value above 16 as 16. Each half-iteration starts in the clock after
the previous one wrote its last word to the extrinsic memory, so a read can
never overtake a pending write.

After the last half-iteration the core waits for ``out_hd_ready`` and reads the
extrinsic memory from lane address 0 to ``L - 1``, one word per clock without a
stall. Bit ``i`` of ``iter_hd_bits`` is the hard decision stored in lane ``i``.
The last word carries ``iter_hd_last``, the descriptor and the count of
half-iterations. One clock after the last word the core pulses
``iter_release`` for its bank and returns to idle.

The decision to end the block is taken in one place, when a half-iteration has
written its last word. It compares the half-iteration count with ``2 N``, and an
early stopping rule can be added there without changing the schedule.

Half-iteration pipeline
-----------------------

A half-iteration issues one lane address per clock. In natural order the
address is a counter ``t``. In interleaved order ``erh_qpp`` is started once and
stepped ``L - 1`` times, and every ``qpp_valid`` beat issues its common address
and its bank field for every lane. Both orders then use the same pipeline.

============ ==================================================================
stage        operation
============ ==================================================================
issue        address registers drive the systematic read, the parity read at
             ``t`` and the extrinsic read, and the step's address and banks are
             written to the tag ring at ``t mod 256``
read         bank and extrinsic data arrive, and the parity of the
             half-iteration's encoder is selected
network      ``erh_qpp_net`` moves the systematic and extrinsic words to their
             engines (identity selects in natural order)
engine       one position per engine per clock
tag          the tag ring is read at the output's lane address
write-back   the inverse network places every lane at its bank, and the word is
             written at the tagged address
============ ==================================================================

Half-iteration 0 reads no extrinsic memory and feeds ``la = 0``. Every
interleaved step must hit distinct banks, which the lane-network property of
the interleaver guarantees. The tag ring is needed because the engines return
positions out of order, up to 140 clocks after their issue.

Edge metrics are kept in flip-flops, one set per lane and per kind of
half-iteration. Lane ``i`` stores the ``alpha`` it reached at lane address
``L`` and the ``beta`` it reached at lane address 0. Lane ``i`` starts from the
``alpha`` of lane ``i - 1`` and ends on the ``beta`` of lane ``i + 1`` taken
two half-iterations earlier. Lane 0 starts from the known state, the last lane
ends on its own tail metrics, and every other start or end uses equal metrics
in half-iterations 0 and 1. An engine samples its start and end metrics when
its first position arrives, because its neighbours overwrite the stored sets
while the half-iteration runs.

The engine clocks come from one ``erh_clkgate``. The enable is set when a
half-iteration starts and cleared after its last write-back, and ``test_mode``
opens the gate.

Engine schedule
---------------

An engine takes the positions of its lane in natural lane order, one per clock,
and returns the extrinsic value and hard decision of every position with its
lane address. Each lane is split into windows of 32 positions from address 0,
and the last window holds the remaining 1 to 32 positions. Time is divided into
periods of 32 clocks from the arrival of position 0. Three recursion units run
in parallel.

============ ===================== ==============================================
unit         window in period p    start metrics
============ ===================== ==============================================
forward      ``p - 2``             lane start metrics at address 0, then its own
warm-up      ``p - 1``, reversed   lane end metrics for the last window, equal
                                   metrics otherwise
backward     ``p - 3``, reversed   lane end metrics for the last window, the
                                   warm-up result of window ``p - 2`` otherwise
============ ===================== ==============================================

The forward unit runs continuously across the lane. Its metrics and branch
terms for every position are pushed on a one-window stack, and the backward
unit pops them in reverse order while it forms the extrinsic output. The
stack changes direction with every window, so the backward unit frees each
entry one clock before the forward unit writes the next window into it. The
last entry of a window is written in the same clock in which it is read, and a
bypass register supplies it. On the last lane the backward unit runs the three
tail steps from the known end state in clocks 2 to 4, long before it is needed.

Each recursion is one add, compare, table and add per clock. State metrics are
``LLR_WIDTH + 8`` bits wide and wrap. Only differences are compared, and they
stay far below half the range. Branch terms ``A = 4 ys + la`` and ``B = 4 yp``
and their sums and differences are registered one clock ahead of the step. The
two branches that meet in a state always differ in both input and parity
bit, so the difference of their branch metrics is always one of these
precomputed terms. The extrinsic pipeline after the backward step takes 7
clocks: the transition sums, three levels of max-star, the LLR with the
extrinsic difference, the EXT_SCALE product, and rounding with saturation.

Memories
--------

================== ======== ============================================ =======
memory             owner    organization                                 wrapper
================== ======== ============================================ =======
input buffers      engine   2 x 128 x (3 LLR_WIDTH + 2)                  1r1w
alpha stack        engine   32 x 8 (LLR_WIDTH + 8)                       1r1w
branch-term stack  engine   32 x (2 LLR_WIDTH + 5)                       1r1w
extrinsic memory   core     L_MAX x ENGINES (LLR_WIDTH + 3)              1r1w
tag ring           core     256 x (log2 L_MAX + ENGINES log2 ENGINES)    1r1w
edge metrics       core     2 kinds x 2 x (ENGINES - 1) lanes            flops
================== ======== ============================================ =======

The input buffers hold four windows, one copy for the forward unit and one for
the warm-up unit.

Cycle counts
------------

The last extrinsic output of an engine leaves ``L + 106`` clocks after its
first input. A half-iteration, counted from its start to its last write-back,
takes ``L + 112`` clocks in natural order and ``L + 123`` in interleaved order,
where the interleaver adds its latency of 12 clocks. The bound checker fails a
half-iteration longer than ``L + 150`` clocks.

The following counts were measured in the simulator from ``iter_take`` to
``iter_release`` with ``out_hd_ready`` high.

========= ======= ========== ============= ================
K         ENGINES iterations cycles        budget
========= ======= ========== ============= ================
6,144     8       8          14,955        17,496
320       8       3          994
========= ======= ========== ============= ================

Engine ports
------------

========================= ================ ===================================================
signal                    width            meaning
========================= ================ ===================================================
``iter_start``            1                first position of a half-iteration
``iter_length``           log2 (L_MAX+1)   ``L``, held
``iter_alpha_init``       8 (W + 8)        lane start metrics, sampled with ``iter_start``
``iter_beta_init``        8 (W + 8)        lane end metrics, sampled with ``iter_start``
``iter_tail_enable``      1                the lane ends on the tail, held
``iter_tail``             6 W              tail LLRs of this encoder, ``x, z`` per step, held
``iter_ext_scale``        5                EXT_SCALE, sampled with ``iter_start``
``iter_in_valid``         1                one position, on ``L`` consecutive clocks
``iter_in_sys``           W                systematic LLR
``iter_in_par``           W                parity LLR
``iter_in_apriori``       W + 2            a priori value
``siso_out_valid``        1                one result
``siso_out_addr``         log2 L_MAX       its lane address
``siso_out_ext``          W + 2            scaled and saturated extrinsic value
``siso_out_hd``           1                hard decision
``siso_out_last``         1                last result of the half-iteration
``siso_alpha_edge_valid`` 1                ``siso_alpha_edge`` holds the alpha at address ``L``
``siso_beta_edge_valid``  1                ``siso_beta_edge`` holds the beta at address 0
========================= ================ ===================================================

Metrics are carried modulo ``2^(W + 8)``. A testbench compares them with the
model's unbounded values modulo the same power of two.
