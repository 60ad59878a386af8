Formal proofs and mutants
=========================

The invariants that simulation misses most easily are proved with SymbiYosys on small
instances of the RTL: ordering in the FIFOs, exclusive grants and bounded waits in the
arbiters, the epoch counts of the walker fence, the translations the walker hands over
after an invalidation, the region accounting of the reorder buffers, the job table, the
tile credits between the score array and the softmax, and the record slot of the write
master. Each property is written once, as a concurrent assertion of one expression in a
checker module under ``rtl/checkers`` (``sk_*_prop_chk.sv``). The proof binds that checker
to the unit, and ``rtl/checkers/sk_prop_chk_bind.sv`` binds the same checker to every
instance of the full design, so the property also runs in Verilator with the top-level
tests and in ``make lint``. The walker checker is bound in ``rtl/checkers/sk_bind_mem.sv``
instead, so it also runs in the walker and fetch unit tests. The record slot proof is an
exception, described in its own section below.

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

Two harnesses also hold induction invariants. These are immediate assertions on the
internal state of the unit, and they make the properties provable by k-induction at a
small depth. They are proved along with the properties, so they add no assumption, but
they exist only in the proofs and have no counterpart in simulation.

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
       (round-robin) or (N-1)(2^WEIGHT_WIDTH-1) times (weighted). The weighted harness
       also proves that the turn holder (``holder``) is granted whenever it requests.
     - The harness advances only when someone requests.
   * - ``sk_bt_walker_fence`` (``sk_bt_walker_fence_prop_chk``)
     - Each epoch count equals the translations of that epoch that clients hold, so it
       never underflows or overflows. An invalidation completes once, only after the
       count of the epoch it left was zero, and the epoch is flipped only into an epoch
       whose earlier translations are all released.
     - Clients release only translations they hold, and hold fewer than 2^USE_COUNT_W.
   * - ``sk_bt_walker`` (``sk_bt_walker_prop_chk``)
     - No lookup decided after an invalidation applies is answered from a line read
       before it, whether it hits the cache or the fill buffer or waits for a walk, when
       the invalidation covers the sequence of the lookup. No such line is loaded into
       the fill buffer. A cache hit returns the word last installed in its way.
     - Nothing beyond the harness described below.
   * - ``sk_kv_fetch_rob`` (``sk_kv_fetch_rob_prop_chk``)
     - Never more than MAX_BURSTS regions, a region allocated only when free, and a region
       freed only after all its beats arrived and every beat was drained, each beat after
       its arrival.
     - The issue engine pushes only with space and a free region, bursts have 1 to 64
       beats, and beats return only for bursts in flight.
   * - ``sk_queue_table`` (``sk_queue_table_prop_chk``)
     - An entry is in use exactly from dispatch to the end of its record write. A
       completion is offered for a dispatched job exactly when the events of its kind have
       arrived, and it stays offered until its record starts, so every dispatched job is
       recorded at most once and its completion is never lost. The free entry offered is
       free. Every job holds its entry for at most 30 cycles when its neighbours keep to
       their bounds (bounded response).
     - Dispatch uses free entries, the record writer starts only completed entries and
       finishes only started ones. For the bounded response: the events of a job arrive
       within 16 cycles of dispatch, the record writer starts an offered completion within
       8 cycles and finishes a record within 4 cycles.
   * - ``sk_score_drain`` (``sk_score_drain_prop_chk``)
     - Credits plus tiles held by the softmax always equal the two tile credits, a tile
       starts only with a credit, and the count of pending tile starts matches the tile
       starts queued.
     - Pushes only with space, job ends carry no tile start, a tile start is pushed only
       while ``overwrite_ok`` holds, and the softmax returns only tiles it was given.
   * - ``sk_queue_record`` and ``sk_finalize_arb`` (harness)
     - The record client's ``aw_ready`` is high whenever reset is deasserted, its slot
       holds at most one AW, and the completion writer never offers an AW while the W beat
       of its previous record is open. The count of record AWs in the slot kept by
       ``sk_finalize_arb_chk`` equals the slot occupancy.
     - Nothing. The other clients and the AXI port are free, handshake rules included.

The walker checker follows where each translation comes from. A line read is marked as
removed when an invalidation of its sequence applies while the read is outstanding,
counting the cycle in which the bus takes it. The mark moves with the line into the fill
buffer, from there into the pipeline and into the cache word it is installed in, and an
invalidation also marks the fill buffer and every cached word of a sequence it covers.
The checker keeps a copy of every installed word. A hit or an answered commit must carry
no mark, and a cache hit must return the copy of its way. A translation decided in the
cycle an invalidation applies counts in the old epoch, so the mark is set at the end of
that cycle.

The walker proof (``dv/formal/sk_bt_walker.sby``) runs on the whole ``sk_bt_walker`` with
16 cache entries (four sets of four ways) and the package sizes otherwise. Its harness is
described in the translation fence models document, section Pipeline model and the RTL.
It has two tasks:

- ``translation`` binds the checker (``dv/formal/sk_bt_walker_prop_bind.sv``) and proves
  it by 1-induction (``smtbmc boolector``), with both clients asking and line reads that
  can fail with a bus error. The harness invariants state that the order FIFO of the walks
  is consistent and names distinct walks whose line reads have left, that the checker
  follows those reads in the same order and with the same sequences, that a marked read
  belongs to a stale walk, that a live fill buffer, a fill entry in the pipeline and every
  valid cached word carry no mark, that the RAM and the word compared in the hit stage
  equal the checker copy for every valid way, and that a lookup in the hit stage always
  finds a free walk.
- ``versions`` runs the harness without the checker and checks end to end, on the
  versions of the block table that the harness models, that every translation handed
  over in the current epoch is the fenced or the current version of its entry. The fetch
  client alone asks, and no line read fails. This check is bounded at depth 18 (``abc
  bmc3``). It needs the versions of the harness, so it has no simulation twin.

Three deliberate test bugs, each applied to a copy of the walker and not kept, were run
against the checker alone, with the harness invariants switched off, in a bounded run of
16 cycles (``smtbmc boolector``). Each was caught: keeping the fill buffer live across an
invalidation by ``assert_walker_hit_fresh`` at cycle 10, dropping the forwarding of an
installed word to the hit stage by ``assert_walker_hit_word`` at cycle 11, and not marking
as stale a walk whose read the bus takes in the cycle an invalidation applies by
``assert_walker_commit_fresh`` at cycle 8. These runs are not part of ``make formal``.

Record slot of the write master
-------------------------------

The record slot proof (``dv/formal/sk_record_aw.sby``) shows that the completion writer
never meets a full slot in the write master, as described in the microarchitecture
document, section Finalize and write master. It runs the real ``sk_queue_record`` and
``sk_finalize_arb`` at the package sizes. The other three write clients, the AXI port, the
ring configuration and the completions are free inputs. It has two tasks:

- ``writer`` connects the completion writer to the record client. It proves that
  ``aw_ready`` of the record client is high whenever reset is deasserted, that the slot
  holds at most one AW, and that the writer never offers an AW while the W beat of an
  earlier record is still open (an early AW).
- ``client`` replaces the writer by a free record client that keeps only the one-beat
  format. It proves that ``aw_ready`` stays high except from an early AW until every open
  W beat has been taken, which is the form checked in simulation. It also proves that at
  most six record W beats are open (two AWs in the slot and four in the order FIFO), so the
  3-bit count of open beats in the checker cannot wrap. A bound of five fails at step 11.

Both tasks prove that the count of record AWs in the slot kept by ``sk_finalize_arb_chk``,
which the cover point ``cover_record_aw_held`` uses, equals the occupancy of the slot's
register slice. Yosys cannot read that checker, because it uses implications and
``sk_handshake_chk``. The harness therefore holds a copy of the checker's count and of its
early AW tracking, and the properties are written in the harness. A change to either
piece of the checker must be copied into the harness.

One deliberate test bug was applied to a copy of ``sk_queue_record.sv`` in the build
folder and not kept. It lets the writer start a record while its W beat is still valid
(``writer_free`` without ``!record_wr.w_valid``). Task ``writer`` then fails by ``abc pdr``
on the never-early assertion, with a trace of 8 steps. A bounded run to depth 12
(``smtbmc yices``) fails first at step 6 on the same assertion, and with that assertion
removed, the always-ready and single-AW assertions fail at step 6. The simulation form of
the ready check cannot find this bug, because it excuses the early AW, and task ``client``
proves it for any record client. These runs are not part of ``make formal``.

Simulation twins
----------------

Every proved property except the version check of the walker and most of the record slot
proof also runs as a concurrent assertion in Verilator, because the checker that the proof
binds is bound to the design as well. The harness invariants of the reorder buffer and the
walker run only in their proofs.

The record slot proof binds no checker. Its ready check runs in simulation as
``assert_record_aw_ready`` in ``sk_finalize_arb_chk``, in the excused form of task
``client``. That checker is also bound in the finalize unit test, whose record client
offers early AWs on purpose (``finalize_record_contention``), so the unexcused check
would fail there. The count check and the properties of task ``writer`` run only in the
proof, because the checker has no port for the slot state and cannot tell the completion
writer from a testbench client. A record stall in the top-level tests still fails ``make
coverage``, because ``cover_record_aw_stall`` is listed in ``dv/coverage/unreachable.txt``
and the report fails on a listed point that is hit.

.. list-table::
   :header-rows: 1

   * - Proofs
     - Checker
     - Bound in
     - Runs in
   * - ``sk_fifo_*``
     - ``sk_fifo_prop_chk``
     - ``sk_prop_chk_bind.sv``
     - top-level tests, every ``sk_fifo`` and ``sk_fifo_ram``
   * - ``sk_comp_word_fifo_*``
     - ``sk_comp_word_fifo_prop_chk``
     - ``sk_prop_chk_bind.sv``
     - top-level tests
   * - ``sk_arb_*``
     - ``sk_arb_prop_chk``
     - ``sk_prop_chk_bind.sv``
     - top-level tests, every ``sk_rr_arb`` and ``sk_wrr_arb``
   * - ``sk_bt_walker_fence``
     - ``sk_bt_walker_fence_prop_chk``
     - ``sk_prop_chk_bind.sv``
     - top-level tests
   * - ``sk_bt_walker_translation``
     - ``sk_bt_walker_prop_chk``
     - ``sk_bind_mem.sv``
     - walker and fetch unit tests, top-level tests
   * - ``sk_bt_walker_versions``
     - harness only
     - none
     - not in simulation
   * - ``sk_kv_fetch_rob_*``
     - ``sk_kv_fetch_rob_prop_chk``
     - ``sk_prop_chk_bind.sv``
     - top-level tests
   * - ``sk_queue_table``
     - ``sk_queue_table_prop_chk``
     - ``sk_prop_chk_bind.sv``
     - top-level tests
   * - ``sk_record_aw_*``, ready check
     - ``sk_finalize_arb_chk``
     - ``sk_bind_final.sv``
     - finalize unit tests, top-level tests
   * - ``sk_record_aw_*``, count and ``writer`` checks
     - harness only
     - none
     - not in simulation
   * - ``sk_score_drain``
     - ``sk_score_drain_prop_chk``
     - ``sk_prop_chk_bind.sv``
     - top-level tests

The walker checker as landed in commit ``2e953a8`` (2026-12-21) passed in the walker and
fetch unit tests (``python3 -m pytest dv/units/walker dv/units/fetch``, both builds of
each), in the seven cases of ``dv/tests/test_invalidation.py``, the three cases of
``dv/tests/test_block_table_cache.py`` and seeds 1 and 2 of ``dv/tests/test_mix.py`` on the small
build, and in ``make lint``. The local ``.ci/run`` on ``a0bbca1`` (2026-12-21) later ran
``make test`` with it, and every default-build top-level case passed apart from the known
issue of ``dv/known_issues.txt``.

The record ready check as landed in commit ``27eb464`` (2026-12-21) passed in the finalize
unit tests (``python3 -m pytest dv/units/finalize``, both builds) and in ``make lint-point``
for the default and small builds. The control unit tests (``dv/units/ctrl``) also passed,
but they do not contain the write master, so the check does not run there. Counts added to
a copy of the checker showed that in the small finalize build the check was excused three
times, covering all 751 cycles in which the record client saw ``aw_ready`` low, and was
active in 27,825 cycles. On the small build, seeds 1 and 2 of ``test_mix`` and the
``bad_descriptors`` case of ``test_queues`` passed with the check. In the local
``.ci/run`` on ``737cd71`` the check fired in ``reset_release_on_clock_edge``, because it
was not held off on the sampled reset when the reset is released on a clock edge.
``a0bbca1`` holds it off, and the local ``.ci/run`` on ``a0bbca1`` then passed ``make
test`` (265 items passed and the one known issue failed as expected).

Results
-------

One full run of ``make formal`` is shown below. Every proof except the version check
of the walker is unbounded. The reorder buffer and the walker translation property are
proved by k-induction, the others by property-directed reachability (``abc pdr``).

.. list-table::
   :header-rows: 1

   * - Proof
     - Size
     - Kind
     - Result
     - Time
   * - ``sk_arb_rr_n3``
     - ``sk_rr_arb``, N=3
     - unbounded, pdr
     - pass
     - 1 s
   * - ``sk_arb_rr_n4``
     - ``sk_rr_arb``, N=4
     - unbounded, pdr
     - pass
     - 1 s
   * - ``sk_arb_wrr_n3_w2``
     - ``sk_wrr_arb``, N=3, WEIGHT_WIDTH=2
     - unbounded, pdr
     - pass
     - 1 s
   * - ``sk_arb_wrr_n4_w3``
     - ``sk_wrr_arb``, N=4, WEIGHT_WIDTH=3
     - unbounded, pdr
     - pass
     - 3 s
   * - ``sk_bt_walker_translation``
     - ``sk_bt_walker``, 16 entries
     - unbounded, k-induction at depth 1
     - pass
     - 68 s
   * - ``sk_bt_walker_versions``
     - ``sk_bt_walker``, 16 entries
     - bounded, depth 18
     - pass
     - 94 s
   * - ``sk_bt_walker_fence``
     - ``sk_bt_walker_fence``
     - unbounded, pdr
     - pass
     - 3 s
   * - ``sk_comp_word_fifo_depth4_view2``
     - ``sk_comp_word_fifo``, DEPTH=4, VIEW=2
     - unbounded, pdr
     - pass
     - 3 s
   * - ``sk_comp_word_fifo_depth8_view4``
     - ``sk_comp_word_fifo``, DEPTH=8, VIEW=4
     - unbounded, pdr
     - pass
     - 14 s
   * - ``sk_fifo_flop_depth3``
     - ``sk_fifo``, DEPTH=3
     - unbounded, pdr
     - pass
     - 1 s
   * - ``sk_fifo_flop_depth4``
     - ``sk_fifo``, DEPTH=4
     - unbounded, pdr
     - pass
     - 2 s
   * - ``sk_fifo_ram_depth4``
     - ``sk_fifo_ram``, DEPTH=4
     - unbounded, pdr
     - pass
     - 3 s
   * - ``sk_fifo_ram_depth5``
     - ``sk_fifo_ram``, DEPTH=5
     - unbounded, pdr
     - pass
     - 5 s
   * - ``sk_kv_fetch_rob_max_bursts2``
     - ``sk_kv_fetch_rob``, MAX_BURSTS=2
     - unbounded, k-induction at depth 4
     - pass
     - 2 s
   * - ``sk_kv_fetch_rob_max_bursts4``
     - ``sk_kv_fetch_rob``, MAX_BURSTS=4
     - unbounded, k-induction at depth 4
     - pass
     - 5 s
   * - ``sk_kv_fetch_rob_max_bursts8``
     - ``sk_kv_fetch_rob``, MAX_BURSTS=8
     - unbounded, k-induction at depth 4
     - pass
     - 22 s
   * - ``sk_queue_table``
     - ``sk_queue_table``, 8 jobs, 30-cycle response
     - unbounded, pdr
     - pass
     - 25 s
   * - ``sk_record_aw_writer``
     - ``sk_queue_record`` and ``sk_finalize_arb``, 8 jobs
     - unbounded, pdr
     - pass
     - 8 s
   * - ``sk_record_aw_client``
     - ``sk_finalize_arb``, free record client
     - unbounded, pdr
     - pass
     - 36 s
   * - ``sk_score_drain``
     - ``sk_score_drain``, 2 credits
     - unbounded, pdr
     - pass
     - 19 s

The times are from ``make formal FORMAL_JOBS=2`` on commit ``157f2e6`` (2026-12-21), which
passed all 20 proofs in 168 s. The machine was shared with other runs at a load of about
18 to 20 on eight cores. A run on commit ``27eb464``, before the bound on the open record
count was added, passed all 20 proofs in 193 s at a similar load. Before the record slot
proof existed, the same command passed the other 18 proofs in 297 s on commit ``105bdc7``
at a similar load and in 149 s on commit ``66d9f39`` at a lower load. The reorder buffer
proof with two regions, which took between 206 s and 920 s by ``abc pdr`` on earlier
commits, now takes a few seconds.

The local ``.ci/run`` passed all 20 proofs on ``737cd71`` in 93 s and on ``a0bbca1`` in
104 s (2026-12-21), with ``make formal`` running beside ``make test`` on a shared machine.

Sizes and limits
----------------

- The FIFOs are proved at depths 3 to 5 and 3 bits of data, the word FIFO at depth 4 with
  a view of 2 and at depth 8 with a view of 4. The arbiters are proved for three and four
  requesters.
- The fence proof takes the package sizes (one epoch bit, 8-bit counts, two clients).
- The reorder buffer is proved with two, four and eight regions (MAX_BURSTS of 2, 4 and
  8, the last being the default build) and bursts of 1 to 64 beats. The bank RAMs are cut,
  so their read data is free, because no proved property depends on it. The proof is by
  k-induction at depth 4 (``smtbmc yices``). The harness adds invariants that make the
  properties inductive, as immediate assertions on the internal state: the item FIFO
  pointers agree with its count, the bursts queued in the item FIFO map one to one and in
  order onto the busy regions from ``drain_region`` and carry the beat counts of their
  regions, a busy region is in flight exactly while beats are missing, and the drain
  position lies below the burst length and the beats arrived. These invariants are proved
  along with the properties.
- The job table is proved at its full size of eight entries. The bounded response is
  written as a safety property with an age counter per entry. The checker also marks a
  job whose events, record start or record end took longer than the bounds above, and
  the property excuses a marked job. The proof assumes that no job is marked
  (``FAIR=1``), so it shows that the counter of a job with punctual neighbours never
  passes 29 (16 + 8 + 4 + 1) while the job holds its entry, which it therefore holds for
  at most 30 cycles. In simulation the real neighbours are slower, so the property is
  checked there only for jobs they served within the bounds. That the other units deliver
  the events at all is left to the top-level tests.
- The tile credit proof shortens the drain delay to 2 cycles, because the credits do not
  depend on it.
- The record slot proof takes the package sizes (eight jobs, four write clients and a
  4-entry order FIFO in the write master). It assumes nothing but reset in the first cycle.
- The walker translation property is proved unbounded on 16 cache entries. The version
  check of task ``versions`` is bounded, at depth 18 from reset. Each further step roughly
  doubles its run time (a run towards depth 24 had reached depth 17 after three minutes on
  a loaded machine and was stopped). Property-directed reachability (``abc pdr``) on the
  version check had not converged after 20 minutes and was stopped.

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

A row belongs to the unit whose folder holds its file. Every unit and the arithmetic cells
must hold at least eight rows and at least two of each class. ``draw --per-unit 8`` and
``draw --per-class 2`` add rows until they do. Rows 113 and 116 were drawn in the value
array, and their lines now sit in ``rtl/score/sk_tile_fill.sv``, which both arrays share,
so they count for the score array.

Each mutant runs against the unit test in its row. A survivor then runs against the
top-level selection, seeds 1 and 2 of ``test_mix`` on the small build
(``dv/tests/test_mix.py``), which builds ``sk_top`` from the mutated copy. A row whose
equivalence proof holds without conditions skips that step, because that mutant cannot be
killed. Its waiver starts with ``Equivalent.``, and any other wording marks a proof that
holds only under the conditions it states, whose row runs the selection. A selection that
does not build or times out fails the run. A survivor of both needs a killing test or an
equivalence proof, and at most two are waived with a reason. An equivalence proof cited in
a row is run by every mutant run, and a proof that fails fails the run. A survivor that
has neither yet carries ``known issue:`` and its reason in its waiver column, so it is
reported on every run without failing it.

An equivalence proof reads the design and the mutated copy with Yosys and matches their
nets by name (``equiv_make``), or hands both to eqy. Nets that the mutant changes are
listed in a blacklist, and an observer module bound into the unit keeps the invariant
that links them to the outputs as a matched net (for example the sign of a nonzero sum),
so that ``equiv_induct`` can prove it. Submodules and RAMs that are the same on both sides
are cut out as shared free signals. The comment at the top of each proof states what it
compares and why. Run a proof alone with ``python3 scripts/mutants.py run --only <id>``,
which also reruns the row's test.

``make mutants`` runs in CI the rows whose recorded run times fit a budget of
``MUTANT_BUDGET`` seconds per job at ``MUTANT_JOBS`` jobs, quickest first, together with
every cited equivalence proof. ``make mutants MUTANT_BUDGET=`` runs every row and sends
unit-test survivors to the top-level selection.

Fault rows
----------

Rows 127 to 132, 140 to 142 and 147 to 153 are not drawn. Each puts back, as a one-line change, a design fault that a case found and that was then fixed, so that a case is shown to catch it. Their operator reads ``restore fault``, and they are deliberate test bugs like the drawn rows. Each ran alone with ``python3 scripts/mutants.py run --only <id>`` and was killed by the test in its row, in the time in its ``seconds`` column.

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - Row
     - Fault put back
     - Case that checks the fix
   * - 127
     - A cancelled control read still reaches AR (fetch unit case ``cancelled_query_reads``).
     - ``test_bus_errors.query_and_new_row_errors``
   * - 128
     - Finalize keeps writing a job whose own write failed (``head_error`` tied low; finalize unit case ``finalize_write_error_stop``).
     - ``test_bus_errors.output_and_lse_write_errors``
   * - 129
     - A drain on a paused ring ends while PAUSE is set (queue manager unit case ``abort_with_drain_waiting_on_paused_ring``).
     - ``test_cross_cases.abort_of_paused_ring_with_drain_waiting``
   * - 130
     - A lost record sets ERR_INFO to bus error in place of status 8 with its own status (record writer unit cases).
     - ``test_record_errors.lost_records_on_ring_0``
   * - 131
     - A failed copy or compress command goes on issuing copy bursts (append unit test).
     - ``test_command_errors.copy_read_errors``
   * - 132
     - Each ring reads one descriptor ahead, so weighted round-robin falls back to plain round-robin for single-page jobs (queue manager unit cases ``read_ahead_pause_and_enable``, ``read_ahead_abort``, ``read_ahead_read_error``, ``read_ahead_drain_tail``).
     - ``test_read_ahead.weight_shares_single_page``
   * - 140
     - The write arbiter keeps the held output addresses of a killed job and offers them once AWREADY returns (finalize unit cases).
     - ``test_abort_write_hold.hold_before_first_output_burst``
   * - 141
     - The output writer loads the AW address and length on every issue, also for a burst that is not handed to the arbiter (finalize unit cases).
     - the finalize unit case for held addresses
   * - 142
     - Held output addresses are cancelled for a kill but not for the job's own write error (finalize unit case).
     - the finalize unit case for a write error with addresses held
   * - 147
     - A release of the context stops its Q load (Q store unit test).
     - ``test_dispatch_rules.query_reads_of_masked_rows``
   * - 148
     - A Q error of a killed load still reaches the job table (Q store unit test).
     - the Q store unit test
   * - 149
     - A late Q error of an empty-range job changes the status of the job that has taken its table entry (record writer unit case ``late_query_error``).
     - the record writer unit case
   * - 150
     - DRAINING clears one edge before PAUSE is set and DRAINED is raised (record writer unit case ``drain_end_edge``).
     - ``test_read_ahead.drain_end_against_pause_write``, ``test_dispatch_rules.drain_end_edges``
   * - 151
     - Another ring is granted while the turn holder's next head is in its checks, so a descriptor completed at HEAD without dispatch ends its ring's turn (queue manager unit case ``turn_kept_after_rejected_head``).
     - ``test_dispatch_rules.turn_kept_after_rejected_head``
   * - 152
     - The append engine keeps a kill only while it runs the job, so a job killed and released while its append waits behind the other context's append still reads and writes its new rows (append unit case ``kill_while_queued``).
     - ``test_append_cases.abort_of_a_queued_append``
   * - 153
     - Commands, invalidations and rejected heads are granted while an attention job is handed to its context, so a ring whose next attention head is dispatchable loses its turn (no unit case).
     - ``test_read_ahead.round_robin_turns``


Mutant results
--------------

The table holds 126 rows, 110 drawn and 16 fault rows. Every row ran on the RTL and tests
of ``680f41a`` on 2026-12-23 from 01:20 to 01:39 UTC with
``python3 scripts/mutants.py run --jobs 6 --top``, which is ``make mutants MUTANT_BUDGET=
MUTANT_JOBS=6``, and the run passed. 119 rows are killed, 7 are proved equivalent, none
survives and none is waived. Each killed row failed the test cited in its row. The 7
proved rows passed their tests, and their cited proofs passed. Row 80, whose proof holds
only under a condition, also ran the top-level selection and survived it. The machine was
shared with a run of ``.ci/run`` on two cores, so the run took about 40% more test time
than the rows' recorded times. The ``seconds`` column keeps the recorded times, the last
run of each row alone or at two jobs, because CI picks its share by them.

The CI share of ``make mutants`` (35 rows at ``MUTANT_BUDGET=240`` on three jobs, all
killed, and all 7 cited proofs passing) ran in the local ``.ci/run`` on the same commit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Drawn rows
     - Fault rows
     - Killed
     - Equivalent
     - Survived
   * - append
     - 10
     - 2
     - 12
     - 0
     - 0
   * - arith
     - 9
     - 0
     - 7
     - 2
     - 0
   * - decoder
     - 10
     - 0
     - 8
     - 2
     - 0
   * - fetch
     - 11
     - 1
     - 11
     - 1
     - 0
   * - finalize
     - 10
     - 4
     - 14
     - 0
     - 0
   * - qo
     - 8
     - 2
     - 10
     - 0
     - 0
   * - queue
     - 9
     - 6
     - 14
     - 1
     - 0
   * - regs
     - 9
     - 1
     - 9
     - 1
     - 0
   * - score
     - 10
     - 0
     - 10
     - 0
     - 0
   * - softmax
     - 8
     - 0
     - 8
     - 0
     - 0
   * - value
     - 8
     - 0
     - 8
     - 0
     - 0
   * - walker
     - 8
     - 0
     - 8
     - 0
     - 0
   * - all
     - 110
     - 16
     - 119
     - 7
     - 0

The arithmetic cells hold a single control row (126), because the only other control
lines that an operator changes (``sk_fp32_add_tree.sv`` lines 58 and 61) shift an index
out of range and do not build (rows 124 and 127, pruned).

Top-level selection
~~~~~~~~~~~~~~~~~~~

A row that survives its unit test runs seeds 1 and 2 of ``test_mix`` on the small build,
unless its proof holds without conditions. The rows below reached the selection, each
against the unit test that it had survived, two rows at a time with one compile job per
build (``SK_BUILD_JOBS=1``). Each time includes the ``sk_top`` build from the mutated copy.

.. list-table::
   :header-rows: 1

   * - Row
     - RTL
     - Unit test survived
     - Seeds 1 and 2 of ``test_mix``, small build
     - Time
   * - 80
     - ``192ac4d``
     - ``test_fetch[bursts3]``
     - survived
     - 228 s
   * - 15
     - ``07b651e``
     - ``test_queue_mgr``
     - survived
     - 248 s
   * - 18
     - ``07b651e``
     - ``test_append_copy[d64]``
     - survived
     - 245 s
   * - 20
     - ``07b651e``
     - ``test_page_decoder[d64]``
     - survived
     - 234 s
   * - 29
     - ``07b651e``
     - ``test_fetch[bursts3]``
     - did not build
     - 20 s
   * - 90
     - ``93fceef``
     - ``test_arrays[l64_d64-random_jobs]``
     - survived
     - 837 s
   * - 94
     - ``93fceef``
     - ``test_qo_store[l64_d64]`` without ``read_valid_in_reset``
     - survived
     - 827 s
   * - 119
     - ``93fceef``
     - ``test_arrays[l64_d64-random_jobs]``
     - survived
     - 877 s
   * - 123
     - ``93fceef``
     - ``test_arrays[l64_d64-random_jobs]``
     - survived
     - 845 s

Row 29 builds in the fetch unit bench, but ``sk_top`` stops on ``UNUSEDSIGNAL`` for bit 1
of ``control_req_ready``, because the mutant leaves that bit unread and ``-Wall`` makes the
warning an error. The selection therefore did not test it. It stays in the table because
its unit test builds, and a unit case now kills it. Row 15 is proved equivalent. Rows 18
and 20 change a port of their unit, ``append_busy`` early and ``beat_ready`` during reset,
which the random mix does not observe in its results. Rows 90, 94, 119 and 123 change no
port of their units, as described below. Unit cases kill all six.

Killing tests
~~~~~~~~~~~~~

These tests kill rows that survived an earlier run:

.. list-table::
   :header-rows: 1

   * - Row
     - Test case
     - Fault it finds
   * - 18
     - ``check_fence`` of the bench in ``dv/units/append/test_append_copy.py``, in every case
     - ``append_busy`` falls while the append of its context is still in flight.
   * - 20
     - ``no_transfer_in_reset`` in ``dv/units/decoder/test_page_decoder_reset.py``
     - ``beat_ready`` is high during reset.
   * - 29
     - ``line_and_query_reads`` in ``dv/units/fetch/test_fetch.py``
     - Block-table line reads see the ready of the query client.
   * - 54
     - ``l512_d256`` build of ``test_qo_store``
     - Only that build runs contexts of different head dimensions.
   * - 71
     - ``reset_outputs`` in ``dv/units/arrays/test_arrays.py``
     - A store write leaves the arrays during reset.
   * - 79
     - ``done_ready_in_reset`` in ``dv/units/finalize/test_finalize.py``
     - The done handshake is ready during reset.
   * - 90
     - ``reset_fill_flags`` in ``dv/units/arrays/test_arrays.py``
     - A tile buffer is marked complete after reset.
   * - 94
     - ``read_valid_in_reset`` in ``dv/units/qo/test_qo_store.py``
     - An output bank read is in flight during reset.
   * - 96
     - ``query_and_descriptor_reads`` in ``dv/units/fetch/test_fetch.py``
     - Query reads see the ready of another control client.
   * - 98
     - ``finalize_record_contention`` in ``dv/units/finalize/test_finalize.py``
     - Output bursts see the AW ready of the record client.
   * - 100
     - ``repeated_load_errors`` in ``dv/units/qo/test_qo_store.py``
     - A second failing beat of one load reports a second error.
   * - 109
     - ``tracked_reads_bound`` in ``dv/units/qo/test_qo_store.py``, ``l512_d256`` build
     - The query store requests more reads than it tracks.
   * - 119, 123
     - ``reset_bank_reads`` in ``dv/units/arrays/test_arrays.py``
     - A score or V bank read is in flight during reset.

Rows 90, 94, 119 and 123 reset a flag to one. Row 90 marks a tile buffer complete until
its first tile opens, and the arrays read that flag only for a buffer that holds a tile.
Rows 94, 119 and 123 raise a read valid in reset, which loads the unreset word after the
banks once, and every read loads that word again before its reader takes it. None of the
four therefore changes a port of the arrays or the store, and their killing cases read the
flags themselves. Rows 90, 94 and 119 were proved equivalent at those ports under
conditions before these cases were added, and those proofs were removed with them.

Equivalent rows
~~~~~~~~~~~~~~~

The proved rows and their proofs are listed below. None is waived.

.. list-table::
   :header-rows: 1

   * - Row
     - Proof
     - Reason
   * - 1
     - ``dv/mutants/route_error_reset.ys``
     - The reset value of ``route_error`` is never read.
   * - 15
     - ``dv/mutants/ctx_held_reset.ys``
     - The reset value of ``ctx_held`` is never read, because the job table reads it only
       for an entry in use, and the allocation that sets ``in_use`` also writes it.
   * - 36
     - ``dv/mutants/event_loop_bound.eqy``
     - The extra loop pass only reads and writes outside the counter array.
   * - 55
     - ``dv/mutants/log2_special_slice.eqy``
     - The cast to the special-case type drops the two extra bits.
   * - 67
     - ``dv/mutants/drain_pops_bound.ys``
     - The clamp writes the value ``drain_pops`` already holds.
   * - 69
     - ``dv/mutants/add_swap_tie.ys``
     - Equal exponents change only the first-stage sign of an exact cancellation, and a
       zero result takes its sign from both operands.
   * - 80
     - ``dv/mutants/xlat_loop_bound.ys``
     - The extra loop pass reads one past the context arrays, which no simulator reads
       as one.

Row 80 is the one proof that holds under a condition, and the condition is inherent to
the mutant. Its extra loop pass reads bit ``CONTEXTS`` of ``present``, which does not
exist. Verilator reads it as zero. Under 4-state rules it reads as X, and an ``if`` on X
does not take its branch, so no simulation can find a job there and no test can kill the
mutant. A synthesis tool may take the X as one, and then the pass can pick a job that is
not present. The proof therefore sets undefined bits to zero. With ``setundef -one`` instead (Yosys,
RTL of ``93fceef``, 2026-12-21), the same proof fails on ``found`` and ``found_ctx``.

Known issues
------------

- On a heavily loaded machine the proof of mutant row 1 ran past the former 900 s limit,
  so ``make mutants`` failed there. The limit is now 2,400 s per proof. In the CI run of
  ``make mutants`` on the tree of ``b629e9e`` without the walker property checker, on a
  machine loaded to about 20 on 8 cores, the proof took 1,720 s of it, so a heavier load
  can still make it time out.
- The version check of the walker proof is bounded at depth 18 and has no simulation
  twin, because it needs the versions of the block table that the harness models. The
  translation property that it checks end to end is proved unbounded, and its checker runs
  in simulation.
- The record slot proof checks copies of the count and the early AW tracking of
  ``sk_finalize_arb_chk``, not the checker itself. In simulation only the excused ready
  check runs, so a completion writer that offers early AWs is found by the proof and by a
  hit of ``cover_record_aw_stall`` in ``make coverage``, but by no assertion.
- The bounded response of the job table holds for the stated bounds on its neighbours.
  That the other units deliver the events of every job is shown only by the top-level
  tests.
