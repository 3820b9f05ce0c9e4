Decoder core
============

The decoder core is ``erh_iter``. It holds one bank of the LLR buffer while it
decodes, runs ``ENGINES`` instances of ``erh_siso`` in lockstep, and copies the
final hard decisions into ``erh_out`` before it returns the bank. The arithmetic
that every engine reproduces is defined in the turbo decoder arithmetic
specification. This page describes how the RTL schedules that arithmetic.

The engines are instantiated in ``erh_iter_engines`` together with the
registers and networks that drive their pins, the edge metric registers and
the return stage. ``erh_iter`` contains that module, the block sequence, the
issue and read stages, the extrinsic memory, the tag ring, the write-back, the
stop check, the hand-over and the engine clock gate.

Block sequence
--------------

Every input of the core but ``clk``, ``rst_n`` and ``test_mode`` goes straight
into a register, and only the registered copy reaches any logic. The core waits
in idle until the registered ``llr_full_valid`` is high. It then pulses
``iter_take`` and latches the bank, the descriptor, EXT_SCALE, CAP and
STOP_ENABLE, the MODCOD_THRESH word of the block's MODCOD and all 16
MARGIN_TABLE words, all from the copies registered in the same clock as the
valid. A block is therefore taken two clocks after ``llr_full_valid`` rises. It
looks up ``K`` for the descriptor's size index in the block-size table, and the
lane length is ``L = K / ENGINES``. Three registered steps after the take form
the margin, the table index and the cap ``N``, long before the first
half-iteration ends. CAP and the table words are clamped to 1 to 16 once more
on the way in.

Each half-iteration starts in the clock after the previous one wrote its last
word to the extrinsic memory, so a read can never overtake a pending write.
The decision to end the block is taken in one place, when a half-iteration has
written its last word:

* After half-iteration ``2 N - 1`` the block ends with ``2 N`` half-iterations.
* After a natural half-iteration ``n >= 2`` with STOP_ENABLE set, the core
  waits in the check state for the stop result. A pass ends the block with
  ``n + 1`` half-iterations, and a failure starts half-iteration ``n + 1``.
* After every other half-iteration the next one starts at once.

At the end the core waits for the registered ``out_hd_ready`` and reads the
extrinsic memory from lane address 0 to ``L - 1``, one word per clock without
a stall. The decisions are registered once more before they leave, so every
hand-over output comes from a register. Bit ``i`` of ``iter_hd_bits`` is the
hard decision stored in lane ``i``, which is that of the last half-iteration
run. The last word carries ``iter_hd_last``, the
descriptor and the count of half-iterations. One clock after the last word the
core pulses ``iter_release`` for its bank and returns to idle.

Stop check
----------

``erh_iter_stop`` forms the stop result during every natural half-iteration
from the write-back stream, so that no pass over the memory is needed.

The agreement check uses the tag ring. Its entry for a step is written in the
read stage and carries, besides the address and banks, the ``ENGINES`` hard
decisions read together with the a priori values. In natural order these are
the decisions of the previous half-iteration at the step's natural positions.
At write-back every lane's new decision is compared with its entry, and any
difference sets a flag that the next half-iteration clears.

For the CRC every lane gathers the decisions of one window in a 32-bit
register, bit ``a mod 32`` for lane address ``a``. The engine returns a window
in reverse order, so the decision at ``a mod 32 = 0`` completes it. The register
is then folded into the lane's own CRC state with one 32-bit parallel update
and cleared. The first fold of a half-iteration starts from zero. A short last
window of ``r`` positions folds with ``32 - r`` trailing zeros, which
multiplies every lane's state by the same ``x^(32 - r)``.

The lane states ``C_i`` are then combined in a tree of ``log2 ENGINES``
registered levels. Level ``j`` joins neighbouring groups as
``x^(L 2^j) C_left + C_right`` modulo the CRC polynomial, with the left group
holding the lower lanes. The root equals ``x^P`` times the register that a
serial CRC with zero start would reach, where
``P = 32 ceil(L / 32) - L``. The CRC therefore passes when the root equals
``x^(K + P) 0xFFFFFF`` modulo the polynomial, which one more clock compares.
The shift matrices and the start values are constants per block
size in ``erh_stopcrc.vh``, which ``model/gen_tables.py`` generates.

============== ================================================================
clock          stop check step
============== ================================================================
write-back     new and stored decisions compared, window register filled
fold           window folded into the lane state
tree           one clock per level
compare        root against the start value's contribution, flag of disagreement
============== ================================================================

The result is ready 5 clocks after the last write-back with 8 engines (one
clock less for every halving of ``ENGINES``). Only a checked half-iteration
waits for it, so the wait adds 5 clocks to at most ``N - 1`` half-iterations
of a block.

Half-iteration pipeline
-----------------------

A half-iteration issues one lane address per clock. In natural order the
address is a counter ``t``. In interleaved order ``erh_qpp`` is started once and
stepped ``L - 1`` times, and every ``qpp_valid`` beat issues its common address
and its bank field for every lane. Both orders then use the same pipeline.

============ ==================================================================
stage        operation
============ ==================================================================
issue        address registers drive the systematic and parity reads of the
             bank at ``t``
read         the bank is read, and the extrinsic read is issued at the step's
             address
receive      bank data arrive in the input registers and extrinsic data from
             the memory, and the step's address, banks and stored hard
             decisions are written to the tag ring at ``t mod 256``
network      ``erh_qpp_net`` moves the systematic and extrinsic words to their
             engines (identity selects in natural order), and the parity of
             the half-iteration's encoder is selected, each into the register
             that drives the engine pin
engine       input registers, then one position per engine per clock
return       every engine output is registered
tag          the tag ring is read at the output's lane address
write-back   the inverse network places every lane at its bank, and the word is
             written at the tagged address
============ ==================================================================

Half-iteration 0 reads no extrinsic memory, and the receive stage replaces the
extrinsic words by zero, which feeds ``la = 0``. Every interleaved step must
hit distinct banks, which the lane-network property of the interleaver
guarantees. The tag ring is needed because the engines return positions out
of order, up to about 145 clocks after their issue.

Lane ``i`` starts from the ``alpha`` that lane ``i - 1`` reached at lane
address ``L`` and ends on the ``beta`` that lane ``i + 1`` reached at lane
address 0, both taken two half-iterations earlier. Lane 0 starts from the
known state, the last lane ends on its own tail metrics, and every other start
or end uses equal metrics in half-iterations 0 and 1. The edge metrics are
kept in two sets of flip-flops for each lane boundary and direction. The start
set drives the engine pin, and the kept set holds the metrics of the other
kind of half-iteration. Both are set to equal metrics when a block is taken,
and they are swapped when a half-iteration starts. The engines sample the start
set with their first position, so the new edge metrics of the running
half-iteration are written into it when they arrive. Only the last lane
receives the tail LLRs, and the other lanes' tail pins are tied to zero.

The engine clocks come from one ``erh_clkgate`` in ``erh_iter``. Its enable
is a register of the core, set when a half-iteration starts and cleared after
its last write-back, and ``test_mode`` opens the gate. The engine has no
enable pin of its own. The gate holds the enable in a latch that is open while
``clk`` is low, so the gated clock rises with ``clk`` and the engines take the
values that the registers of the core held before that edge. The synthesis
lint keeps ``erh_clkgate`` as a black box and cannot see the latch, so it
warns that the enable clocks a block that reads registers of the same edge.
With the gate's own model in view the lint gives no such warning, and the
bound checker of the decoder fails when the gated edge is moved after the
register updates of its edge.

Engine boundary
---------------

Each engine is laid out alone and stands in ``erh_iter_engines`` as a hard
block, so every pin of ``erh_siso`` but ``clk`` and ``rst_n`` is registered
inside it. Each input pin goes straight into a flip-flop, and the engine acts
on the registered copy one clock after the pin. The outputs ``siso_out_*`` leave the
last registers of the extrinsic pipeline. The edge metrics are summed with
their max-star corrections and registered before they leave, so that
``siso_alpha_edge_valid`` and ``siso_beta_edge_valid`` rise two clocks after
the step that reached the edge. On the side of ``erh_iter_engines`` every
engine input is driven by a register and every engine output is taken into one.

Engine schedule
---------------

An engine takes the positions of its lane in natural lane order, one per clock,
and returns the extrinsic value and hard decision of every position with its
lane address. Each lane is split into windows of 32 positions from address 0,
and the last window holds the remaining 1 to 32 positions. Time is divided into
periods of 32 clocks from the arrival of position 0 in the input registers.
Three recursion units run in parallel.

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

Each recursion takes one trellis step per clock. State metrics are
``LLR_WIDTH + 8`` bits wide and wrap. Only differences are compared, and they
stay far below half the range. Branch terms ``A = 4 ys + la`` and ``B = 4 yp``
and their sums and differences are registered one clock ahead of the step. The
two branches that meet in a state always differ in both input and parity
bit, so the difference of their branch metrics is always one of these
precomputed terms.

A metric register holds the chosen candidate and, beside it, the 3-bit
max-star correction of that step. The next step adds the correction inside its
candidate sums and its compare, so the loop is one adder tree with one carry
network, the sign of the difference, and the table in parallel with the
select. Both candidate sums are kept whole ahead of the select, because
synthesis otherwise selects the operands and adds after the select, which puts
a second carry chain behind the compare. The sum of candidate and correction
is formed only where a metric leaves the recursion: the alpha stack, the edge
metrics and the extrinsic sums. It equals the metric of a max-star with the
correction added after the select, bit for bit.

The extrinsic pipeline after the backward step takes 10 clocks: the transition
sums, three levels of max-star in two clocks each (difference and table, then
select and correction), the LLR with the extrinsic difference, the EXT_SCALE
product, and rounding with saturation.

Memories
--------

================== ======== ============================================ =======
memory             owner    organization                                 wrapper
================== ======== ============================================ =======
input buffers      engine   2 x 128 x (3 LLR_WIDTH + 2)                  1r1w
alpha stack        engine   32 x 8 (LLR_WIDTH + 8)                       1r1w
branch-term stack  engine   32 x (2 LLR_WIDTH + 5)                       1r1w
extrinsic memory   core     L_MAX x ENGINES (LLR_WIDTH + 3)              1r1w
tag ring           core     256 x (log2 L_MAX + ENGINES log2 ENGINES     1r1w
                            + ENGINES)
edge metrics       core     2 kinds x 2 x (ENGINES - 1) lanes            flops
================== ======== ============================================ =======

The input buffers hold four windows, one copy for the forward unit and one for
the warm-up unit.

Cycle counts
------------

The last extrinsic output of an engine leaves ``L + 110`` clocks after its
first input at the pins. A half-iteration, counted from its start to its last
write-back, takes ``L + 118`` clocks in natural order and ``L + 129`` in
interleaved order, where the interleaver adds its latency of 12 clocks. The
bound checker fails a half-iteration longer than ``L + 150`` clocks.

The half-iteration lengths above are printed by ``iter_budget``. The
following counts were measured in the simulator (``make test``, tests
``iter_budget``, ``iter_budget_stop`` and ``iter_short``) from ``iter_take`` to
``iter_release`` with ``out_hd_ready`` high, on blocks that are never stopped.
With STOP_ENABLE set every natural half-iteration from the third on waits for
its stop result.

========= ======= ========== =========== ============= ================
K         ENGINES iterations STOP_ENABLE cycles        budget
========= ======= ========== =========== ============= ================
6,144     8       8          0           15,052        17,496
6,144     8       8          1           15,087        17,496
320       8       3          0           1,031
========= ======= ========== =========== ============= ================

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

Every input is registered in the engine and every output leaves a register.
Metrics are carried modulo ``2^(W + 8)``. A testbench compares them with the
model's unbounded values modulo the same power of two.
