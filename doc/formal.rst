Formal proofs and mutants
=========================

The invariants that simulation misses most easily are proved with SymbiYosys on small
instances of the RTL: ordering in the FIFOs, exclusive grants and bounded waits in the
arbiters, the epoch counts of the walker fence, the region accounting of the reorder
buffers, the job table and the tile credits between the score array and the softmax. Each
property is written once, as a concurrent assertion of one expression in a checker module
under ``rtl/checkers`` (``sk_*_prop_chk.sv``). The proof binds that checker to the unit,
and ``rtl/checkers/sk_prop_chk_bind.sv`` binds the same checker to every instance of the
full design, so the property also runs in Verilator with the top-level tests and in
``make lint``.

Running the proofs
------------------

Run ``make formal`` at the top of the repository. It runs every ``dv/formal/*.sby`` file
and task through ``dv/formal/run_formal.py``, four at a time (``FORMAL_JOBS``), and places
the SymbiYosys work folders in ``build/formal``. The run fails on any result other than a
pass: a failed, undecided or timed-out proof, a proof whose model holds no assertion, and
a missing tool all count as failures. A failing proof prints the assertion and leaves its
counterexample trace in its work folder.

A proof harness (``dv/formal/sk_*_formal.sv``) instantiates the unit, starts it in reset
and leaves every other input free. Rules that the unit relies on from its neighbours are
written as ``assume property`` in the same checker, so they constrain the proof and are
checked as assertions in simulation, where the real neighbours drive them. A few harness
assumptions only keep the state small, and they are listed below.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Unit and checker
     - Proved
     - Relied on from the neighbours
   * - ``sk_fifo`` and ``sk_fifo_ram`` (``sk_fifo_prop_chk``)
     - Count within DEPTH, no push into a full FIFO without a pop, no valid output when
       empty, and order: a pushed entry chosen freely stays held until it reaches the head
       and leaves with its own data.
     - Nothing.
   * - ``sk_comp_word_fifo`` (``sk_comp_word_fifo_prop_chk``)
     - Count within DEPTH, no push when full, and order as above for the beat that the
       view shows at the followed position.
     - The decoder pops no more beats than are held.
   * - ``sk_rr_arb`` and ``sk_wrr_arb`` (``sk_arb_prop_chk``)
     - At most one grant, grants only to requesters, a grant whenever someone requests,
       a matching index, and a steady requester passed over at most N-1 times
       (round-robin) or (N-1)(2^WEIGHT_WIDTH-1) times (weighted).
     - The harness advances only when someone requests.
   * - ``sk_bt_walker_fence`` (``sk_bt_walker_fence_prop_chk``)
     - Each epoch count equals the translations of that epoch that clients hold, so it
       never underflows or overflows. An invalidation completes once, only after the
       count of the epoch it left was zero, and the epoch is flipped only into an epoch
       whose earlier translations are all released.
     - Clients release only translations they hold, and hold fewer than 2^USE_COUNT_W.
   * - ``sk_kv_fetch_rob`` (``sk_kv_fetch_rob_prop_chk``)
     - Never more than MAX_BURSTS regions, a region allocated only when free, and a region
       freed only after all its beats arrived and every beat was drained, each beat after
       its arrival.
     - The issue engine pushes only with space and a free region, bursts have 1 to 64
       beats, and beats return only for bursts in flight.
   * - ``sk_queue_table`` (``sk_queue_table_prop_chk``)
     - An entry is in use exactly from dispatch to the end of its record write. A
       completion is offered only for a dispatched job whose record has not started, and
       stays offered until its record starts, so every dispatched job is recorded at most
       once and its completion is never lost. The free entry offered is free.
     - Dispatch uses free entries, the record writer starts only completed entries and
       finishes only started ones.
   * - ``sk_score_drain`` (``sk_score_drain_prop_chk``)
     - Credits plus tiles held by the softmax always equal the two tile credits, a tile
       starts only with a credit, and the count of pending tile starts matches the tile
       starts queued.
     - Pushes only with space, job ends carry no tile start, a tile start is pushed only
       while ``overwrite_ok`` holds, and the softmax returns only tiles it was given.

The walker translation proof (``dv/formal/sk_bt_walker.sby``) runs on the whole
``sk_bt_walker`` and is described in the translation fence models document, section
Pipeline model and the RTL.

Results
-------

The last full run of ``make formal`` is shown below. Every proof except the walker
translation proof is unbounded, by property-directed reachability (``abc pdr``).

.. list-table::
   :header-rows: 1

   * - Proof
     - Size
     - Kind
     - Result
     - Time
   * - ``sk_arb_rr_n3``
     - ``sk_rr_arb``, N=3
     - unbounded
     - pass
     - 2 s
   * - ``sk_arb_rr_n4``
     - ``sk_rr_arb``, N=4
     - unbounded
     - pass
     - 2 s
   * - ``sk_arb_wrr_n3_w2``
     - ``sk_wrr_arb``, N=3, WEIGHT_WIDTH=2
     - unbounded
     - pass
     - 2 s
   * - ``sk_arb_wrr_n4_w3``
     - ``sk_wrr_arb``, N=4, WEIGHT_WIDTH=3
     - unbounded
     - pass
     - 3 s
   * - ``sk_bt_walker``
     - ``sk_bt_walker``, 16 entries
     - bounded, depth 18
     - pass
     - 146 s
   * - ``sk_bt_walker_fence``
     - ``sk_bt_walker_fence``
     - unbounded
     - pass
     - 4 s
   * - ``sk_comp_word_fifo_depth4_view2``
     - ``sk_comp_word_fifo``, DEPTH=4, VIEW=2
     - unbounded
     - pass
     - 3 s
   * - ``sk_comp_word_fifo_depth8_view4``
     - ``sk_comp_word_fifo``, DEPTH=8, VIEW=4
     - unbounded
     - pass
     - 25 s
   * - ``sk_fifo_flop_depth3``
     - ``sk_fifo``, DEPTH=3
     - unbounded
     - pass
     - 2 s
   * - ``sk_fifo_flop_depth4``
     - ``sk_fifo``, DEPTH=4
     - unbounded
     - pass
     - 4 s
   * - ``sk_fifo_ram_depth4``
     - ``sk_fifo_ram``, DEPTH=4
     - unbounded
     - pass
     - 6 s
   * - ``sk_fifo_ram_depth5``
     - ``sk_fifo_ram``, DEPTH=5
     - unbounded
     - pass
     - 12 s
   * - ``sk_kv_fetch_rob``
     - ``sk_kv_fetch_rob``, MAX_BURSTS=2
     - unbounded
     - pass
     - 221 s
   * - ``sk_queue_table``
     - ``sk_queue_table``, 8 jobs
     - unbounded
     - pass
     - 7 s
   * - ``sk_score_drain``
     - ``sk_score_drain``, 2 credits
     - unbounded
     - pass
     - 57 s

The proofs ran one at a time on an eight-core machine that other jobs shared, in 487 s
in all. ``make formal`` runs four at a time, so the reorder buffer proof sets its run
time. Its last full run, on four cores that mutant runs shared, passed all 15 proofs in
442 s (7 min 23 s).

Sizes and limits
----------------

- The FIFOs are proved at depths 3 to 5 and 3 bits of data, the word FIFO at depth 4 with
  a view of 2 and at depth 8 with a view of 4. The arbiters are proved for three and four
  requesters.
- The fence proof takes the package sizes (one epoch bit, 8-bit counts, two clients).
- The reorder buffer is proved with two regions (MAX_BURSTS of 2) and bursts of at most
  three beats. The bank RAMs are cut, so their read data is free, because no proved
  property depends on it. A run with three regions did not finish within 14 minutes and
  is not part of ``make formal``.
- The job table is proved at its full size of eight entries. Its proof covers the rule
  that a job is recorded at most once and that a completion is not lost. That every job
  reaches completion depends on the events of the other units and is left to the
  top-level tests.
- The tile credit proof shortens the drain delay to 2 cycles, because the credits do not
  depend on it.
- The walker translation proof is bounded, at depth 18 from reset.

Mutants
-------

The mutant table ``dv/mutants/mutants.csv`` holds one-line faults drawn by
``scripts/mutants.py`` on lines of the RTL units and the arithmetic cells. These are
deliberate test bugs. The script applies each one to a copy of ``rtl/`` under
``build/mutants`` and never to ``rtl/`` itself.

The draw orders every candidate line of every unit with ``shuf`` driven by a fixed seed,
skips declarations, reset branches and the generated constant tables, classifies each line
as control (state machines, handshakes, counters, credits) or datapath, and applies one
operator from a fixed list chosen by a seeded draw per line: swap ``==`` and ``!=``, swap
``<`` and ``<=``, swap ``&&`` and ``||``, swap +1 and -1, invert a condition, swap
``1'b1`` and ``1'b0``, drop a term of ``&`` or ``|``, and shift an index by one. The table
is committed before any run. A row leaves it only if it does not build or its line is gone
(``dv/mutants/pruned.csv`` keeps those), and later draws only add rows.

Each mutant runs against the unit test in its row. A survivor then runs against the
top-level selection (``test_small_build[small]`` in ``dv/tests/test_small_build.py``).
A survivor of both needs a killing test or an equivalence proof, and at most two are
waived with a reason. An equivalence proof cited in a row is run by every mutant run, and
a proof that fails fails the run. A survivor that has neither yet carries ``known issue:``
and its reason in its waiver column, so it is reported on every run without failing it.

``make mutants`` runs in CI the rows whose recorded run times fit a budget of
``MUTANT_BUDGET`` seconds per job at ``MUTANT_JOBS`` jobs, quickest first, together with
every cited equivalence proof. ``make mutants MUTANT_BUDGET=`` runs every row and sends
unit-test survivors to the top-level selection.

Mutant results
--------------

The table below sums up the last result of every row by unit. The rows drawn on
2026-12-20 ran against their unit tests that day, on main from commit ``dd15f87`` (the
draw) on, and their lines follow the moves made on main since. Of the 30 earlier rows,
rows 1, 26 and 36 were run again that day (row 26 is killed, rows 1 and 36 survive and
their proofs pass), and the other 27 keep the result of their earlier run. The top-level
selection was not run for any survivor, because the small top-level build did not finish
compiling on the shared machine within the day.

.. list-table::
   :header-rows: 1

   * - Unit
     - Rows
     - Killed
     - Equivalent
     - Survived
   * - append
     - 8
     - 8
     - 0
     - 0
   * - arith
     - 8
     - 6
     - 1
     - 1
   * - decoder
     - 8
     - 6
     - 2
     - 0
   * - fetch
     - 8
     - 6
     - 0
     - 2
   * - finalize
     - 8
     - 7
     - 0
     - 1
   * - qo
     - 8
     - 5
     - 0
     - 3
   * - queue
     - 8
     - 8
     - 0
     - 0
   * - regs
     - 8
     - 7
     - 1
     - 0
   * - score
     - 8
     - 7
     - 0
     - 1
   * - softmax
     - 8
     - 7
     - 0
     - 1
   * - value
     - 8
     - 8
     - 0
     - 0
   * - walker
     - 8
     - 8
     - 0
     - 0
   * - all
     - 96
     - 83
     - 4
     - 9

Two of the killing tests were added for this run: ``reset_outputs`` in
``dv/units/arrays/test_arrays.py`` kills row 71, and ``done_ready_in_reset`` in
``dv/units/finalize/test_finalize.py`` kills row 79. Row 54 is killed by the
``l512_d256`` build of the query store test, because only that build runs contexts of
different head dimensions.

Four survivors are proved equivalent, and none is waived:

.. list-table::
   :header-rows: 1

   * - Row
     - Proof
     - Reason
   * - 1
     - ``dv/mutants/route_error_reset.ys``
     - The reset value of ``route_error`` is never read.
   * - 36
     - ``dv/mutants/event_loop_bound.eqy``
     - The extra loop pass only reads and writes outside the counter array.
   * - 55
     - ``dv/mutants/log2_special_slice.eqy``
     - The cast to the special-case type drops the two extra bits.
   * - 67
     - ``dv/mutants/drain_pops_bound.ys``
     - The clamp writes the value ``drain_pops`` already holds.

Known issues
------------

- Mutants 69, 80, 90, 94, 96, 98, 100, 109 and 119 survive their unit tests and have
  no killing test or proof yet. Their rows carry ``known issue:`` and the reason, and the
  owners of the units were told which cases the tests miss.
- The top-level selection did not run for any survivor (see above).
- The reorder buffer is proved only with two regions.
- The walker translation proof is bounded at depth 18 and has no simulation twin, because
  its check needs the versions of the block table that the harness models.
- The job table proof does not show that every job completes, only that it completes at
  most once and that a completion is not lost.
