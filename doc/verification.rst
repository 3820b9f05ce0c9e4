Verification
============

Every test is a SystemVerilog testbench listed in ``dv/tests.list`` with its
file list, top module, tier and plusargs. ``make test`` runs the ``unit`` and
``top`` tiers in the simulator, ``make long`` the ``long`` tier. A test passes
when it prints ``TEST PASSED`` and exits with 0. Expected values come from the
reference model in ``model/`` or from the transmitted payload and channel
truth, never from the design. A test that fails today stays in the list and is
named, with its reason, in ``dv/known_issues.list``. It still runs, and its
failure is reported without failing the run.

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
     - unit
   * - ``sync_*``
     - symbol stream, truncation boundary, drops, low SNR
     - unit, long
   * - ``snr_demap_*``
     - Es/N0 figures, LLRs against a float max-log, bit-exact chain against the model
     - unit, long
   * - ``siso_*``
     - one engine bit-exact against the model's half-iterations
     - unit
   * - ``iter_*``
     - decoding, hand-over and the cycle budget on every build
     - unit
   * - ``dec_*``
     - LLR banks and decoder bit-exact against the model for all 32 sizes, five rates and every build
     - unit, long
   * - ``qpp*``, ``llrbuf*``
     - interleaver addresses and lane network, depuncturing and bank states
     - unit
   * - ``plan_*``
     - entry store, start order and reserved register bits
     - unit
   * - ``top_*``
     - whole block: decoding, back-to-back bursts with backpressure, rejects, registers, resets, sample spacing, ``tlast``, drops, CRC failures, throughput, impairments
     - top, long

The cover points of the test plan are ``cover property`` statements in
``dv/checkers/erh_cover.sv``, bound to ``erh_top``: every outcome leaving the
block, every reject reason, all three banks busy, a drop, a truncation, an
input overrun and a saturated sample, a detection and a miss, output
backpressure, a decoder held at the hand-over, a decoder take and the
interrupt. ``make coverage`` requires every one of them to be hit.

Formal proofs
-------------

Two properties of the block are checked on the RTL with SymbiYosys: the
ownership of the LLR banks in ``erh_llrbuf`` and the order of the report
records in ``erh_plan_ring``. The first is proven for all time. The second is
proven to a bounded depth only. Each proof has a harness in ``formal/`` that
instantiates the unit, drives its inputs as free signals and constrains them
by the interface contract of the architecture specification. The properties
are immediate assertions, because the proof front end takes no concurrent
SVA. The same properties are written again as concurrent SVA in
``dv/checkers/erh_formal_props.sv``, which is bound to both units and checks
them in every simulation that includes it.

``make formal`` runs every task below. A task passes only when SymbiYosys
reports PASS. A failed, undecided or aborted task fails the target.

======================== ============== ============================ ============ ===========
task                     unit           method                       result       run time
======================== ============== ============================ ============ ===========
``llrbuf_own safety``    ``erh_llrbuf`` unbounded, abc pdr           PASS         16 s
``llrbuf_own progress``  ``erh_llrbuf`` unbounded, abc pdr           PASS         49 s
``llrbuf_own reach``     ``erh_llrbuf`` cover, depth 40              all reached  4 s
``plan_order order``     ``erh_plan``   bounded, 24 clocks           PASS         2 to 5 min
``plan_order reach``     ``erh_plan``   cover, depth 18              all reached  70 s
``plan_order induct``    ``erh_plan``   k-induction, depth 3         not closed   stopped
======================== ============== ============================ ============ ===========

``plan_order induct`` is not part of ``make formal``, because it did not finish
(see Report ordering).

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
bank are left free. Reads of an array with bank index 3 are undefined in the
RTL and are replaced by free values.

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
a reject and another outcome never name one entry in one clock   record writers
================================================================ ===========================

The proof is bounded to 24 clocks after reset. A record takes at least three
clocks to be released and taken, and an entry five clocks to be validated, so
the depth covers a handful of records and does not reach the wrap of the 7-bit
indices. The harness also holds helper assertions on the ring state, which
relate the release and issue indices, the validation pipeline, the arming
register and the outcome flags of every entry to the per-entry model. They
hold to the same depth. With them, k-induction of depth 3 (``plan_order
induct``) was still running after 5 minutes in the inductive step, and abc pdr
had not converged after 2 minutes, so the unbounded proof is open. The helper
assertions stay in the harness only, because they name registers inside the
ring.

The proof does not show that a resolved entry is released within a bounded
time. The release competes with host accesses for the read port of the entry
store, so such a bound needs a contract on the host bus, which has not been
written.

Simulation copies
~~~~~~~~~~~~~~~~~

``dv/checkers/erh_formal_props.sv`` holds the properties above as concurrent
assertions and the interface contract as assumptions, which the simulator
checks like assertions. It leaves out the fair decoder, the progress bound and
the helper assertions of the ring. The checker is included by
``formal/llrbuf_props.f`` (the LLR buffer unit testbench) and
``formal/top_props.f`` (the top-level testbench).

Mutant equivalence
------------------

Two faults of the mutant table are not detected by their tests. Each is
compared with the original RTL by eqy at one build. The faulty copy is made
by ``dv/mutants/equiv/prove.sh`` under ``build/equiv/<id>``, and the script
fails unless eqy proves every partition equivalent.

==== ================================= ====================================== ==========================
id   fault                             compared at                            result
==== ================================= ====================================== ==========================
M10  generate loop over ``lane <=      ``erh_qpp``, default build             equivalent, 169 partitions
     ENGINES`` in ``erh_qpp``
M13  reset value of ``dep_wr_addr``    ``erh_llrbuf``, ``ENGINES = 2``,       not proven, 6 of 434
     all ones                          ``MAX_K = 256``, ``LLR_WIDTH = 5``     partitions fail
==== ================================= ====================================== ==========================

The extra lane of M10 reads and writes outside its vectors. The front end must
be told to accept those selects (``-Wno-index-oob``, ``-Wno-range-oob``), and
the lane has no load once they are dropped.

M13 is compared at ``erh_llrbuf``, the only reader of ``dep_wr_addr``, with
the lane memories as black boxes and both designs started from their reset
state. ``dep_wr_addr`` and ``dep_wr_valid`` are not matched between the two
designs, so that the address multiplexer of each bank is proven together with
both registers. eqy still fails the partition of the bank addresses, because
it starts the revised design from an arbitrary state. In that state
``dep_wr_valid`` can be set with different addresses, which the reset state
excludes. The fault is equivalent from reset, but eqy cannot show it, and it
is not waived.

Coverage
--------

Line and branch coverage of the RTL is measured with Verilator, because the
simulator counts none. ``make coverage`` runs ``dv/coverage.py`` over the
``unit`` and ``top`` tiers of ``dv/tests.list`` (``TIERS`` and ``ONLY``
select others, as for ``make test``). Every test is built with
``--binary --timing --assert --coverage-line --coverage-user``. Toggle
coverage is not collected. One model is built for each distinct file list,
top module and parameter set, and tests that differ only in their plusargs
share it. The prep commands of each test run first, from the repository root
and with ``ERH_TEST_BUILD`` set, as in ``make test``. Each test then runs with
``+verilator+seed+1`` and writes its own data file.

A test passes when it prints ``TEST PASSED``, prints no ``TEST FAILED`` and
exits with 0. Only the data of passing tests are merged. A test listed in
``dv/known_issues.list`` is run and reported, but its failure does not fail
the coverage run and its data are left out. The last line of the output is
``N passed, N failed`` over the tests.

The design top (``rtl/erh_top.f`` with ``rtl/macros.f``) is also built once
and run for zero time. Its counts are cleared before the merge, so it adds no
hits, but it lists every point of the RTL at the default parameters. A file
that no test reaches is therefore counted as uncovered instead of being left
out. This model is compiled without C++ optimization because it simulates
nothing.

The outputs are placed in ``build/coverage``:

====================== =========================================================
file                   contents
====================== =========================================================
``report.txt``         per-file figures, totals, cover points and failures
``merged.dat``         the merged Verilator data file
``coverage.info``      the same data in lcov format
``annotated/``         sources annotated by ``verilator_coverage``
``logs/``              one log per test, prep commands included
``builds/``            one model folder per build, with its ``build.log``
====================== =========================================================

Lines and branches
~~~~~~~~~~~~~~~~~~

Each point in the data file carries a type (``t``), a kind (``o``), its first
line (``l``), a column (``n``), the source lines it stands for (``S``) and an
instance (``h``). Points with the same file, line, column, type and kind are
taken as one point, and their counts are summed over instances, tests and
build parameters. A point is hit when that sum is not zero.

* A source line is counted when a ``line`` or ``branch`` point names it in
  ``l`` or ``S``. It is covered when one of those points is hit. These are the
  ``DA`` lines of ``coverage.info``.
* A branch is one arm of a decision. Verilator 5.052 writes ``if`` and
  ``else`` arms and both arms of ``?:`` as ``branch`` points (kinds ``if``,
  ``else``, ``cond_then``, ``cond_else``). It writes the arms of ``if`` and
  ``else if`` chains as ``line`` points of kind ``elsif``, ``if`` or ``else``,
  and every ``case`` item, ``default`` included, as a ``line`` point of kind
  ``case``. All of these count as branches. A ``line`` point of kind
  ``block`` counts as lines only.

Note that only procedural code has points. A continuous ``assign`` has none
unless it contains ``?:``, so a module of instances and assignments shows
"no points". Code in a generate branch that no build elaborates has no points
either. The lcov branch records (``BRDA``) are kept per instance and grouped
by line, so their summary differs from the branch figure, which is given only
in ``report.txt``.

The figures cover ``rtl/units`` and ``rtl/common``. Testbenches, checkers,
the include files (the generated tables among them) and the macro models in
``rtl/macros`` are not counted. A point of an unknown type or kind, or a line
of the data file that cannot be read, stops the run.

Cover points are counted wherever they are written, in the RTL, a testbench
or a bound checker. Every ``cover property`` and every covergroup bin is one point,
summed over instances like the code points.

Pass criteria
~~~~~~~~~~~~~

The coverage run fails (exit 1) if any of the following holds:

* a build fails, or a test fails that is not a known issue
* line or branch coverage over the counted files is below 90%
* a cover point is never hit, or the data contain no cover point at all
* an exclusion matches no point, or an excluded point is hit
* a file in ``rtl/units`` or ``rtl/common`` is in no build

Exclusions
~~~~~~~~~~

``dv/coverage_exclusions.txt`` lists code that cannot be reached by design,
one entry per line. An entry gives the file, then either the lines (``N`` or
``N-M``) or a regular expression between slashes that is matched against the
first line of each point (``\s`` stands for a blank), optionally ``@kind`` to
take one arm only, and then the reason. The chosen points leave both the line
and the branch figures. A hole that a test can reach is closed by a test, not
by an exclusion.

================================ ==================================== ==========================================
file                             excluded                             reason
================================ ==================================== ==========================================
``rtl/units/erh_iter.v``         ``default`` arm of ``iter_state``    six named states in three bits, and only
                                                                      named states are ever assigned
``rtl/units/erh_snr_calc.v``     ``default`` arm of ``calc_mode``     three named states in two bits, and only
                                                                      named states are ever assigned
``rtl/units/erh_detect_floor.v`` constant function ``longest_burst``  evaluated during elaboration to set the
                                                                      localparam ``FREEZE_LENGTH``
================================ ==================================== ==========================================

Measured figures
~~~~~~~~~~~~~~~~

The figures below come from one run of ``dv/coverage.py`` over the ``unit``
and ``top`` tiers, with 146 tests passed and none failed, and the run passed.
From empty build folders the same run took 11 minutes on 8 cores that other
jobs shared, most of it in the C++ compiles of 41 models. It has not been
timed on 2 cores.

======== ================ ==========
metric   covered / total  percent
======== ================ ==========
lines    4,338 / 4,401    98.6
branches 1,929 / 1,995    96.7
======== ================ ==========

Three files are below the target in one of the figures:

================================ =========== =============
file                             lines (%)   branches (%)
================================ =========== =============
``rtl/units/erh_ingest.v``       93.2        78.3
``rtl/units/erh_sync_farrow.v``  95.2        60.0
``rtl/units/erh_sync_timing.v``  96.9        89.4
================================ =========== =============

All 24 cover points, which are placed in ``dv/checkers/erh_cover.sv``, were
hit.
