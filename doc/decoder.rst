Turbo decoder arithmetic
========================

The decoder is defined here to the bit, so that the reference model and the
RTL give the same extrinsic values, hard decisions and iteration counts. The
code itself is defined in the air interface specification.

Units and widths
----------------

Channel LLRs arrive with ``W = LLR_WIDTH`` bits and one LSB equal to half a
nat, positive for a zero bit, saturated to ``±(2^(W-1) - 1)``. Inside the
decoder every metric has one LSB equal to an eighth of a nat, so a channel LLR
``y`` enters as ``4y``. Extrinsic values are stored with ``W + 2`` bits in the
same eighth-nat unit, saturated to ``±(2^(W+1) - 1)``. State metrics are
integers. The RTL holds them modulo a power of two wide enough that every
difference it forms is exact, so the model may use unbounded integers.

Lane layout
-----------

With ``E = ENGINES`` and ``L = K / E``, trellis position ``p`` belongs to lane
``floor(p / L)`` at lane address ``p mod L``. Lane ``i`` decodes positions
``iL`` to ``iL + L - 1`` of the current half-iteration, and lane ``E - 1`` also
owns the three tail steps.

Half-iterations
---------------

Half-iterations are numbered from 0. An even half-iteration is decoder 1 in
natural order and an odd one is decoder 2 in interleaved order. For position
``k`` of the half-iteration:

============ ==================== ================ ================== =====================
kind         systematic ``ys``    parity ``yp``    a priori ``la``    result stored at
============ ==================== ================ ================== =====================
natural      ``Ls[k]``            ``Lp1[k]``       ``X[k]``           ``k``
interleaved  ``Ls[pi(k)]``        ``Lp2[k]``       ``X[pi(k)]``       ``pi(k)``
============ ==================== ================ ================== =====================

``X`` is the extrinsic memory in natural order. Half-iteration 0 reads
``la = 0`` for every position. The hard decision of an interleaved
half-iteration at step ``k`` belongs to natural position ``pi(k)``, so every
half-iteration leaves one decision per natural position.

Iteration cap
-------------

A block runs at most ``2 N`` half-iterations, where the cap ``N`` in full
iterations comes from the SNR-margin table. The margin of the block is formed
as a 17-bit signed value::

   M = ESN0 - MODCOD_THRESH[m]
   i = min(max(floor(M / 128) + 4, 0), 15)
   N = min(CAP, MARGIN_TABLE[i])

ESN0 is the Es/N0 estimate of the block's descriptor, the value its report
carries, and ``m`` is its MODCOD. Both ESN0 and MODCOD_THRESH are signed in
units of 1/256 dB, so each index step is 0.5 dB. Index 4 holds margins from 0
up to 0.5 dB, index 0 every margin below -1.5 dB and index 15 every margin from
5.5 dB up. CAP and the table entries are used as stored, which keeps them
between 1 and 16. The decoder samples CAP, STOP_ENABLE, MODCOD_THRESH and
MARGIN_TABLE when it takes the block.

Stopping rule
-------------

With STOP_ENABLE at 0 a block runs ``2 N`` half-iterations and delivers the
hard decisions of the last one. The report's iteration count is then ``2 N``.

With STOP_ENABLE at 1 the block is checked after every natural half-iteration
``n = 2, 4, ..., 2 N - 2``. It ends after half-iteration ``n`` when both of the
following hold:

1. The ``K`` hard decisions of half-iteration ``n`` pass the CRC of the air
   interface specification. The CRC-24 register, started at ``0xFFFFFF`` and
   run over all ``K`` decisions in natural order, ends at zero. This is the
   same as the register run over the first ``K - 24`` decisions being equal to
   the last 24.
2. The hard decision of half-iteration ``n`` equals that of half-iteration
   ``n - 1`` at every natural position.

A block that ends this way delivers the hard decisions of half-iteration
``n`` and reports ``n + 1`` half-iterations, so an early stop always gives an
odd count of at least 3. A block that is never stopped runs all ``2 N``
half-iterations as above. With ``N = 1`` no check takes place.

Trellis
-------

The constituent encoder has registers ``r1``, ``r2``, ``r3`` (``r1`` newest)
and state ``s = 4 r1 + 2 r2 + r3``. For input ``u`` the feedback is
``a = u xor r2 xor r3``, the parity is ``c = a xor r1 xor r3`` and the next
state has ``r1 = a``, ``r2 = r1``, ``r3 = r2``. Encoders start in state 0.

Branch metric
-------------

For a transition with input ``u`` and parity ``c``::

   g = (u == 0 ? 4 ys + la : 0) + (c == 0 ? 4 yp : 0)

Tail steps use the tail LLRs with ``la = 0``. Tail LLR ``j`` is the ``j``-th of
the 12 tail bits in transmission order: ``x, z`` of encoder 1 for its three
steps, then ``x, z`` of encoder 2.

Max-star
--------

::

   maxstar(a, b) = max(a, b) + T[min(floor(|a - b| / 4), 7)]
   T = {5, 3, 2, 1, 1, 0, 0, 0}

The table is ``round(8 ln(1 + exp(-(4i + 2) / 8)))``.

Recursions
----------

``alpha[k+1](s')`` is the max-star of ``alpha[k](s) + g`` over the two
transitions into ``s'``, and ``beta[k](s)`` the max-star of
``beta[k+1](s') + g`` over the two transitions out of ``s``. The known start
state is encoded as 0 for state 0 and ``-512`` for every other state. Equal
metrics are 0 for all states.

For each position the output is formed from the eight transitions with
``u = 0`` and the eight with ``u = 1``. With
``t[s] = alpha[k](s) + g(s, u) + beta[k+1](next(s, u))``::

   M(u) = maxstar(maxstar(maxstar(t0, t1), maxstar(t2, t3)),
                  maxstar(maxstar(t4, t5), maxstar(t6, t7)))
   llr = M(0) - M(1)
   e   = llr - 4 ys - la
   x   = sat(floor((EXT_SCALE * e + 8) / 16))
   hd  = (llr < 0)

``x`` goes to the extrinsic memory and ``hd`` beside it.

Windows and edge metrics
------------------------

Each lane splits its ``L`` positions into windows of 32 from its start. The
last window is shorter when ``L`` is not a multiple of 32.

The forward recursion runs across the whole lane. It starts at lane address 0
from:

* the known start state, on lane 0;
* equal metrics, on other lanes in half-iterations 0 and 1;
* otherwise, the ``alpha`` that lane ``i - 1`` reached at the end of its
  positions in the previous half-iteration of the same kind.

The backward recursion of a lane ends at lane address ``L`` with the lane's
end metrics:

* on lane ``E - 1``, the ``beta`` at position ``K`` obtained from the known end
  state 0 at ``K + 3`` through the three tail steps of this half-iteration's
  encoder;
* equal metrics, on other lanes in half-iterations 0 and 1;
* otherwise, the ``beta`` that lane ``i + 1`` reached at its lane address 0 in
  the previous half-iteration of the same kind.

For a window that ends at lane address ``b < L``, the ``beta[b]`` that starts
its backward pass comes from a warm-up recursion. The warm-up starts at
``e = min(b + 32, L)``, from the lane's end metrics when ``e = L`` and from
equal metrics otherwise, and runs backward to ``b``. A window that ends at
``L`` starts from the lane's end metrics directly.
