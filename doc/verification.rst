Samarkand-PAE verification
==========================

Random mix
----------

The random mix test (``dv/tests/test_mix.py``, stimulus in ``dv/tb/sk_tb/mix.py``) drives the top level the way a busy driver would. Every descriptor is run through the reference model when it is announced, and every record, output row, LSE value, appended row and copied page is compared with the model bit for bit when the record arrives. At the end the whole bus memory is compared with the model's memory, and the AXI memory must be idle.

A run draws its stimulus from one seed. The seed comes from the ``+sk_seed`` plusarg that the runner passes, or from ``SK_MIX_SEED`` in the environment, and it is printed as the first line of the run. The run prints a line every ten steps and one per phase. The cycle watchdog of the testbench stops a run that makes no AXI progress for 50,000 cycles.

Setup
~~~~~

Each seed sets up the following:

- layouts that cover every head dimension the build allows and every page size, one FP8 layout and one more at random, with the eight slots spread over them (random group size, causal flag, window and scales),
- one or two sequences per layout, each bound to a home ring, with some full BF16 pages stored compressed,
- one sequence whose frame of one block answers every read with SLVERR,
- one sequence of more than eight blocks whose second block-table line answers every read with SLVERR,
- random descriptor ring sizes (8 to 32 entries), completion ring sizes (8 or 16 entries) and weighted round-robin weights (1 to 6).

Steps
~~~~~

A seed takes 60 random steps on the default build and 30 on the smallest build, where every job costs eight times more cycles. ``SK_MIX_STEPS`` or ``+sk_mix_steps`` overrides the count. Contexts start at up to 160 tokens and grow with appends.

.. list-table::
   :header-rows: 1

   * - Step
     - What it does
   * - attention
     - a job on a random sequence and slot, 1 to 64 rows: decode, appending new rows, a partial range, a single token, an empty range, a query before the range (every row masked on a causal slot), or a query anywhere
   * - copy, compress
     - a copy (sometimes partial) or a compress of a full page into a fresh frame
   * - migrate
     - a full page is copied or compressed to a new frame, its entry is rewritten, the sequence (or everything) is invalidated, and the old frame is freed, all while the sequence's jobs keep running
   * - tail migration
     - the same for the page that still receives new rows, with the sequence held back and the copy placed on its own ring, as the host procedures require
   * - invalidate
     - invalidate by sequence or invalidate all, with nothing remapped
   * - slot rewrite
     - every ring is paused, a few jobs are queued on the slot, the slot is committed with a new configuration of the same layout, and the rings resume
   * - pause, drain, abort
     - ring control on a random ring
   * - enable
     - CTRL.ENABLE is cleared for 300 to 4,000 cycles and set again
   * - fault
     - one bus error, of a kind from the table below
   * - memory
     - new read latency (1 to 400 cycles, with jitter that reorders bursts of different IDs) and new stall rates on AR, R, AW, W and B
   * - idle
     - nothing for 50 to 3,000 cycles


.. list-table::
   :header-rows: 1

   * - Fault
     - Where the SLVERR is placed
     - Expected record
   * - Q read
     - the Q rows of one decode or range job
     - bus error
   * - new rows read
     - the new rows of one appending job
     - bus error, then the step is run again
   * - descriptor read
     - the next descriptor of a ring, for one read
     - tag 0 and bus error
   * - KV read
     - every read of one block's frame for 1,000 to 20,000 cycles
     - bus error for jobs announced in that time that read the block
   * - output write, LSE write
     - the output rows or the LSE array of one job
     - bus error
   * - append write
     - the first append write into the page that receives one job's new rows
     - bus error, then the step is run again
   * - copy read, copy write
     - the first copy read of the source frame or the first copy write into the destination frame of one copy or compress
     - bus error
   * - record write
     - the write of the record one to three places ahead of CRING_TAIL
     - the job's own status, read from the W beat, and CRING_TAIL still moves on
   * - table line after invalidation
     - one block-table line of a sequence with no job open, on its first read after an invalidation of the sequence (or invalidate all)
     - bus error for the decode that reads the line, then success for a decode over the same line


The two error sequences also give bus error to every job that reads the failing block or needs an entry of the failing block-table line.

The table line fault runs in four steps, with every other job of the sequence held back. A decode reads the line into the block-table cache and completes. An invalidation is then announced on a random ring, and only after its record is the SLVERR armed, for one burst. A decode whose range starts in the line must then complete with bus error, because the invalidation removed the cached entries and the line must be read again. The mix checks that exactly one read of the line failed and that it was issued after the write response of the invalidation's record. A last decode over the same line must match the model, which shows that the failed read left no entry in the cache.

Phases
~~~~~~

Four phases run once per seed, each at a random step once no migration, table line fault, drain, abort or pause is open.

.. list-table::
   :header-rows: 1

   * - Phase
     - What it does and checks
   * - reset
     - A few jobs are announced, and the host stops reading records until one to three more have been written (or 6,000 cycles have passed). Up to 60 cycles later ``rst_n`` is asserted with jobs in flight, together with a reset of the AXI memory model, which drops every open burst. During reset the AXI VALID and READY outputs, PREADY and ``irq`` must be low. After reset every readable register must read its reset value and no AXI transaction may start. The records that the block wrote before the reset and the host had not yet read are then taken from the old completion ring and checked like any other (see Reset and the completion ring). The block is then programmed again (rings, completion ring, every slot at generation 1), and the appending steps that the reset cut short are run again.
   * - completion ring fill
     - The host stops reading records and announces short decodes (one or two query tokens over at most the last page) until the completion ring is full. CRING_TAIL must then stay put and no record write may start for 1,000 to 4,000 cycles. The host then reads one record at a time, and every job must still complete exactly once.
   * - abort replay
     - A batch of 6 to 12 decodes (one to four query tokens over at most the last two pages) is announced over the rings, and one ring is aborted while they run. Once the repeats of any appending step cut short by the abort have been announced, every batch job is run again with fresh output buffers and no abort. A job that completed in the first run must give the same status, outputs and LSE bit for bit. A job that was aborted must give exactly the status, outputs and LSE that the model gave for its first run.
   * - table line fault
     - The table line fault of the fault table is started once, so that every seed has one. It can also be drawn as a fault step.


Checks
~~~~~~

Expected statuses follow from the stimulus. A job still queued when its slot is rewritten (its ring index at or past HEAD while every ring is paused) must complete with stale slot. A job open on a ring when the ring is aborted may complete aborted or with the model's own status. A job reading a page whose entry changes from BF16 to compressed during a migration may complete with format mismatch. A job already open when a KV read fault starts may complete with bus error or with the model's status. An appending job that does not succeed is run again with the same rows before any later job of its sequence is announced, so the model and the block agree again.

An attention job without new rows that is aborted outside the abort replay phase is run again later, with its own Q and range and fresh output buffers, once its sequence has nothing held back. The replay is checked against the model, and when the slot has kept its generation, its status, outputs and LSE must equal the model's answer for the aborted run.

The cycles field counts from dispatch until the record is handed to the write master. Neither end can be seen on the ports, so the mix brackets both. Dispatch comes after the first R beat of the burst that carried the descriptor, and before the job's first Q request (ARVALID of the first read of its Q buffer). The hand-over comes after the last write response of the job's output, LSE and append writes, and before AWVALID of the record write. The field must therefore lie between the last write response less the Q request and the record's AWVALID less the descriptor beat. The interface specification gives no tolerance, and the mix allows 2 cycles at each end for where the block starts and stops counting (``CYCLES_SLACK``). A job without a Q read or without a write (a command, a rejected descriptor or a job aborted before dispatch) has only the upper bound, and it must report at least 1 unless it was aborted or its descriptor could not be read.

The AXI memory fails the test on a read of a freed frame that is accepted after the write response of the invalidation's record, or that is still returning data at that point. Every freed frame is also filled with NaN and infinity patterns, so a late read that slipped through would change an output.

The mix also checks that a paused ring's HEAD does not move, that a drained ring has completed every job announced before the request and none after it, the ring status bits after a drain and an abort, and that no ring's HEAD and no CYCLES count moves while CTRL.ENABLE is clear.

Reset and the completion ring
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The memory keeps what was written before the reset, and the reset of the interconnect drops every write still waiting for its response. A record whose write had its response before ``rst_n`` was asserted is therefore in the old completion ring, and the mix reads it there. Such a record must belong to a job open at the reset, must follow the last record read in ring order, and is compared with the model like any other, its cycles field included. A job whose record write had no response, or which wrote no record, is lost. It must never complete afterwards, and the mix counts it. Its outputs are left out of the final memory comparison, and an appending step among them is run again.

Running it
~~~~~~~~~~

CI runs seeds 1 and 2 on the default and the smallest build, four pytest items. You run more seeds with ``make regress SEEDS=N``. It runs seeds 1 to N (``FIRST_SEED`` moves the start) on every build in ``REGRESS_BUILDS`` (both by default), two at a time, with three times the steps of a CI seed (``SK_REGRESS_SCALE`` sets another factor), and prints how many seeds passed and failed.

Results
~~~~~~~

``make regress SEEDS=20 REGRESS_JOBS=3`` ran on f9fb424 on 2026-12-21 from 13:03 to 14:35 UTC, on the builds of ``make test-builds`` made just before. All 40 items passed in 4,896 s, on an 8-core machine shared with unit synthesis, a layout, the sweep, the mutant run and other simulations (load average 12 to 20).

.. list-table::
   :header-rows: 1

   * - Build
     - Steps per seed
     - Passed
     - Failed
     - Wall time per item
   * - default
     - 180
     - 20
     - none
     - 258 to 970 s
   * - smallest
     - 90
     - 20
     - none
     - 74 to 260 s

The run before it, ``make regress SEEDS=20 REGRESS_JOBS=3`` on 2026-12-21 from 08:50 to 10:26 UTC, was on the design RTL, checkers and testbench of 0d292bf, with the ``REGRESS_JOBS`` variable of 2572e0d added to the Makefile. The 40 items took 95 minutes, including the Verilator builds of both designs (11 minutes each, during which the other pytest workers waited for them), on an 8-core machine shared with synthesis, coverage and other simulation runs (load average 18 to 22). The wall time of an item is the simulator's real time from the cocotb summary.

.. list-table::
   :header-rows: 1

   * - Build
     - Steps per seed
     - Passed
     - Failed
     - Wall time per item
   * - default
     - 180
     - 18
     - seeds 16 and 19
     - 228 to 1,002 s
   * - smallest
     - 90
     - 18
     - seeds 9 and 18
     - 71 to 259 s


All four failures were faults of the testbench. In default seed 19 an abort cut short the repeats of two appending steps on an FP8 sequence while the repeats of two later steps still waited. The mix then ran the later repeats first, so their decodes read rows 139 to 148 before these were written again and gave NaN where the model had the rows. Since 5b8a3ab the repeats of a sequence run in position order. In smallest seed 9 the table line fault ran twice on line 0 of the same sequence, and the check of the second one took the failed read of the first for its own and reported it as issued before the invalidation's record. Since 8c015e2 the check looks only at the reads from the fault's own warming decode on. Both seeds pass on these fixes.

Default seed 16 and smallest seed 18 failed on a bound of the record's cycles field that the interface specification no longer gives. The specification was changed in 888890f while the regression ran, and it now ends the count when the completion writer hands the record to the write master, after the job's last write response, without the record's wait for the write channel. In both seeds the cycles field of an attention record was 15 and 5 cycles below the span from the job's Q request to its record's AWVALID, which the mix used as its lower bound. The bus trace (``SK_MIX_TRACE=1`` writes every AXI transaction of a run to ``bus_trace.txt`` in its run folder) shows the record's AW 29 and 19 cycles after the job's last write response, behind copy and append bursts, where records otherwise follow 7 cycles after it. Since 5f824b5 the lower bound ends at the job's last output, LSE or append write response. Both seeds pass on it. The directed case ``record_cycles_behind_other_writes`` in ``dv/tests/test_mix_cases.py`` runs twelve decodes while copies and appends keep the write port busy, checks every cycles field against the same bounds, and fails unless a record waited at least 20 cycles for its AW. It passed on the RTL of 0d292bf, where six records waited 71 to 124 cycles. It runs on the default build only, because on the smallest build the decodes finish after the other writes have gone (no record waited more than 18 cycles there).

Default seed 7, which stalled with ring 3 on the RTL of a61919e (below), passed with 147 descriptors in 152,107 cycles. Its stimulus differs from that run because the testbench has changed since. Its ring 3 holds the sequence whose second block-table line always fails, and the single-token job on it at ring index 5 completed with success. Default seeds 9 and 12 passed as well.

The failing items were run again on their own with the builds of the regression (``SK_KEEP_BUILD=1``) and the bus trace. Default seed 19 (189 descriptors) and smallest seed 9 (127 descriptors) passed with the fixes of 5b8a3ab and 8c015e2, and default seed 16 (172 descriptors) and smallest seed 18 (134 descriptors) passed with the lower bound of 5f824b5 as well. The four CI items passed with the fixes of 5b8a3ab and 8c015e2 on the same builds (``python3 -m pytest dv/tests/test_mix.py -k "test_mix and not regress" -n 3``, 289 s).

Main moved on to 6cd04ef during the run, with the fetch fix of 727dd84 among other RTL changes. On its RTL, with the testbench changes above, default seeds 7 (139 descriptors in 148,181 cycles), 16 (211 descriptors) and 19 (189 descriptors) passed, and so did ``record_cycles_behind_other_writes`` (longest record wait 124 cycles).

Not run: the 36 passing regression items on the testbench fixes, which change the stimulus only where repeats were out of order, and the smallest build on the RTL of 6cd04ef.

Earlier runs
~~~~~~~~~~~~

Every run below used the design RTL of a61919e with the bound checkers as they were before 2e953a8, which added the walker property checker, on 2026-12-21, except the last row of the first table, which used the RTL and checkers of 7859f00 with the walker fix of 9033c24. The machine was shared with other runs (load average 11 to 20 on 8 cores). CPU time is the user time of the pytest process and its simulator, which is about what an item takes on an idle machine.

.. list-table::
   :header-rows: 1

   * - Command
     - Testbench
     - Result
   * - ``python -m pytest dv/tests -k mix -n 2`` (the four CI items)
     - 56753cf
     - 3 passed, ``default-seed2`` failed on the table line fault (below), then listed as a known issue. 278 s of wall time and 272 s of CPU time for the four items
   * - ``make regress SEEDS=8`` (180 steps on the default build, 90 on the smallest)
     - ed62afd
     - 11 seeds passed, 5 failed: default seeds 3, 6 and 7, smallest seeds 4 and 7. 51.5 minutes in all, 383 to 816 s per default item and 116 to 297 s per smallest item
   * - the regression item of seed 7 at the CI length (``SK_REGRESS_SCALE=1``), default build
     - ed62afd
     - passed, 99 descriptors, 366 s of wall time and 179 s of CPU time
   * - the five failing regression items again, with ``SK_KEEP_BUILD=1`` on the same builds
     - 56753cf, with 8a2c077 for default seed 6 and 797bc40 for default seed 7
     - default seeds 3 and 6 and smallest seed 4 passed, default seed 7 and smallest seed 7 failed as before
   * - ``test_mix[small-seed1]``, ``test_mix[small-seed2]`` and the regression items of seeds 1, 2 and 7 on the smallest build
     - 7859f00
     - all 5 passed. Seed 7 now meets the table line fault with bus error. The CI items took 44 and 50 s of wall time on a less loaded machine


The CI items were also run one at a time on 5df0064 and ed62afd, which give the same descriptors and cycles as 56753cf, and took the following.

.. list-table::
   :header-rows: 1

   * - Item
     - Descriptors
     - Cycles
     - CPU time
     - Wall time
   * - ``default-seed1``
     - 82
     - 50,694
     - 102 s
     - 249 s
   * - ``default-seed2``
     - 92
     - 57,279
     - 125 s
     - 241 s
   * - ``small-seed1``
     - 67
     - 105,950
     - 60 s
     - 185 s
   * - ``small-seed2``
     - 72
     - 118,825
     - 67 s
     - 166 s


Every item is therefore near or below the aim of about 120 s on an idle machine. The step counts are unchanged. The completion ring fill and the abort replay use short decodes, which took the smallest build's seed 2 from 117 s to 67 s of CPU time with the added checks. The CPU time of the earlier testbench was not measured, so only the earlier wall times (177 to 931 s at a load average of about 35) can be compared.

Of the five regression failures, three were faults of the testbench. An append write error armed on a page that an earlier open job still appended into took that job's write (default seed 3). A replay of an aborted job was compared with the model's first answer when the replay itself had been made stale by a slot rewrite (smallest seed 4). Both are fixed in 56753cf, and both seeds pass on it (the five failing items run again with ``SK_KEEP_BUILD=1`` on the same builds). In default seed 6 the replays of three aborted jobs on an FP8 sequence differed from the model's answer for their first run, while each matched the model at its replay. A repeated append can quantize its rows with the scales of another slot, which changes the stored rows, so since 8a2c077 a replay on an FP8 sequence is compared with the model at its replay only. Seed 6 passes on that change.

The other two are faults of the design. In ``default-seed2`` (CI) and in regression seed 7 on the smallest build, the decode of the table line fault completed with success. The engine read the line, got SLVERR, read it again and used the second answer, while the interface specification makes an error response an error of the job. An invalidation of another sequence had marked the walk stale while its line read was in flight, and a stale walk was walked again whatever its response.

9033c24 fixes the walker, and ``default-seed2`` passes on it, so it is no longer listed in ``dv/known_issues.txt``. The other seeds that met the fault gave bus error as specified. On the RTL of a61919e with the testbench of 797bc40, smallest seed 7 still fails on the table line fault.

In regression seed 7 on the default build the engine stopped dispatching attention jobs at about cycle 105,000. No AXI transaction was open. The cycle watchdog stopped the run at cycle 156,032 with CTRL.ENABLE set, STATUS.IDLE clear and ring 3 at HEAD 6 and TAIL 11 with STATUS 0. Since 797bc40 the watchdog message gives CTRL, STATUS, CRING_TAIL and every ring's HEAD, TAIL and STATUS, read after 20,000 cycles without AXI progress.

The fault is in the issue engines of the fetch unit (``sk_kv_fetch_issue``). The check step of a failed or killed job went to the job end without passing the job's slots in the translation table, and an empty job passes none either. A leftover slot was skipped only by the next job that did not own it. The owner of a slot is told by its context and one generation bit, which repeats every second job of the context.

In seed 7 a job of context 1 failed with bus error on the block-table line that always answers SLVERR. An empty job of context 1 and an empty job of context 0 followed. The next job of context 1 (descriptor 1 of ring 1) then took the failed slot for its own and waited for a usable translation for ever. Both planes stopped there, so descriptor 5 of ring 3, dispatched into context 0 behind it, never ran either. The watchdog message then listed only four open jobs, which is why it named ring 3 alone. Since f21928f it names every open job and gives their number.

With the testbench of 0d292bf the item stalls in the same place on the RTL of a61919e and of 2e953a8, and it passes on the RTL of 9033c24 and of 0d292bf. The fetch unit is the same in all four. The walker fix of 9033c24 removes one table line read at cycle 58,741, and the run then takes another path that does not meet the fault.

34d2d34 makes the check step of a dead job pass every slot of its context before the job end. The same generation bit let a slot whose translation answer was still out when its job ended come alive again for a later job of the context, and an error answer then failed that job. 727dd84 keeps such a slot dead until it is allocated again (fetch unit case ``late_error_answer_of_dead_job``, not reproduced at the top level).

``test_stall_cases.py`` (``failed_translation_then_empty_job``) and the fetch unit case ``failed_slot_after_empty_job`` hang on the RTL of a61919e and of 0d292bf and pass on 34d2d34. Regression seed 7 on the default build passes on 34d2d34 and on 727dd84 (147 descriptors in 152,186 cycles, 141 matched the model, no mismatch).

Earlier runs of the testbench of 2fea556 and 93bf249 found two faults of the testbench (a migration copy retried before the repeat of the append that an abort had cut short, and a poison fill of a frame with an append into it still open), a third one in the handling of a one-shot append write error across the reset (fixed in 8ab4399), and the design fault in the ring's abort walk fixed in a5396d3, which left STATUS.ABORTING set after every job of the abort had completed.

Parameter sweeps
----------------

Each sweep point moves one parameter away from the default build:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Points (default)
   * - LANES
     - 64, 128, 256 (512)
   * - MAX_HEAD_DIM
     - 64, 128 (256)
   * - MAX_BURSTS
     - 1, 2, 4 (8)
   * - BTC_ENTRIES
     - 16, 64 (256)


``make lint`` and ``make elab`` check every point with the same tools and waivers as the shipped builds, and in the same parallel run, ``SWEEP_JOBS`` (6) builds at a time. One point takes about 55 s of CPU time in Verilator lint and slang and 85 s in Yosys, with a peak of 1.8 GB. ``make sweep`` runs outside CI. It builds every point and runs one selection of jobs on it: a decode at each head dimension the build allows, causal and windowed prefill with new rows, decode steps that append one row, FP8 reads and appends, decode over compressed pages, and a page migration with its invalidation while decode jobs run. Memory latency is kept at 24 to 56 cycles, so that all ten points can be simulated in one run. Every job is checked against the model, and a digest of each job's status, masked rows, outputs and LSE must equal the default build's. A decode above the point's MAX_HEAD_DIM is the only job a point may leave out. ``SWEEP_SELECT`` passes a pytest ``-k`` expression to run some points only (for example ``SWEEP_SELECT=l64_`` for LANES=64), and ``SWEEP_SIM_JOBS`` (2) sets how many run at once.

Sweep results
~~~~~~~~~~~~~

The table gives the last ``make sweep`` result of every point. A point passes when every job matches the model and its digest equals the default build's.

.. list-table::
   :header-rows: 1

   * - Point
     - Result
     - RTL commit, date
   * - LANES=64, LANES=128, LANES=256, MAX_BURSTS=1, MAX_BURSTS=2, MAX_BURSTS=4, BTC_ENTRIES=16, BTC_ENTRIES=64
     - bit-identical to the default build and the model on all 20 jobs
     - f9fb424, 2026-12-21
   * - MAX_HEAD_DIM=128
     - bit-identical on its 19 jobs, the D=256 decode left out as the build allows
     - f9fb424, 2026-12-21
   * - MAX_HEAD_DIM=64
     - bit-identical on its 18 jobs, the D=128 and D=256 decodes left out as the build allows
     - f9fb424, 2026-12-21

``make sweep SWEEP_SIM_JOBS=2`` ran on f9fb424 from 13:22 to 14:42 UTC and passed all ten points in 4,757 s, each point's build included, on an 8-core machine shared with unit synthesis, a layout, the regression and the mutant run (load average 8 to 20). A point took 444 s (LANES=64) to 1,395 s (MAX_HEAD_DIM=128) of wall time. The run before it, on 22af40f, took 62 minutes and also passed every point.

The smallest build (LANES=64, MAX_HEAD_DIM=64, MAX_BURSTS=1, BTC_ENTRIES=16) runs sixteen top-level cases in every ``make test`` and all of them in ``make test-small``. LANES=512, MAX_HEAD_DIM=256, MAX_BURSTS=8 and BTC_ENTRIES=256 are the default build.

Smallest-build runs
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Command
     - Commit, date
     - Result
     - Duration
   * - ``make test-small PYTEST_ARGS="-n 2 --dist loadgroup"``
     - f9fb424, 2026-12-21
     - 69 passed, none failed (67 top-level cases and mix seeds 1 and 2, all on the smallest build)
     - 1,309 s of pytest (12:56 to 13:18 UTC), after the build of 115 s
   * - ``make test-small TEST_JOBS=3``
     - 0d292bf, 2026-12-21
     - 67 passed, none failed (65 top-level cases and mix seeds 1 and 2, all on the smallest build)
     - 9,768 s (2 hours 43 minutes), of which 38 minutes for the build

The run on f9fb424 shared an 8-core machine with unit synthesis, a layout and other simulations, at a load of 10 to 17. The cases added after f9fb424 (``test_append_cases.py``, ``test_feature_cases.py`` and ``test_order_cases.py``) are not in it. The run on 0d292bf had nice 10 on an 8-core machine loaded to about 18 by other runs, so each simulation got about 4% of a core. It used 30 minutes of CPU time in all, build included, and at most 0.49 GB of memory. The item times that pytest reports are therefore not comparable with ``dv/durations.txt``.

Coverage
--------

``make coverage`` measures how much of the design the top-level suite reaches. It builds the designs named in ``COVERAGE_BUILDS`` again with ``SK_COVERAGE=1``, which makes the runner add ``--coverage-line --coverage-toggle --coverage-user`` to the Verilator options and place the models in folders of their own (names ending in ``_cov`` under ``build/coverage/sim``). The normal builds and their run times are not affected. The target then runs every test of ``dv/tests`` on these models, the mix with its CI seeds included, with ``COVERAGE_JOBS`` (3) pytest workers. At the end of every simulation Verilator writes ``coverage.dat`` and the testbench writes ``sk_bins.json`` into the run folder.

``COVERAGE_BUILDS`` holds names known to ``dv/tb/sk_tb/runner.py``, ``small lanes64`` unless you set it. ``lanes64`` is the sweep point LANES=64 with every other parameter at the default (MAX_HEAD_DIM=256, MAX_BURSTS=8, BTC_ENTRIES=256). It accepts every head dimension, and its instrumented model compiles in about 11 minutes, where the instrumented default build does not compile in reasonable time. A job at LANES=64 takes about eight times the cycles it takes at the default build. ``default`` can still be named (``COVERAGE_BUILDS="default small"``). ``lanes64`` is known to the runner only under ``SK_COVERAGE=1``, so ``make test`` and CI never build it.

The target passes the list to pytest as ``SK_CASE_BUILDS``, from which ``sim_cases`` in the runner makes the items of every top-level file, and it deselects the items of a shipped build that is not in the list (``not default-``). ``test_mix.py`` knows the shipped builds only, so the mix CI seeds (1 and 2) of a coverage-only build come from ``test_coverage_mix`` in ``dv/tests/test_coverage_cases.py``. That file defines its pytest items only under ``SK_COVERAGE=1``, so ``make test`` collects none of them.

``dv/coverage/merge.py`` merges the data of every run with ``verilator_coverage --write``, sums the testbench bins over the runs, and writes annotated sources to ``build/coverage/annotated``, where every line with a missed point is marked. ``dv/coverage/report.py`` then prints the report and keeps a copy in ``build/coverage/report.txt``. It has these sections:

- the testbench bins with their hit counts, and every bin not hit by name,
- the cover points of the checkers, summed over both builds, and every point not hit by name,
- line, branch and toggle coverage of every RTL source, with the totals and every source under 90% of its lines,
- the same per folder of ``rtl``, and the excluded sources with their reasons,
- the summary of ``verilator_coverage`` over every source, exclusions included.

The target fails when a simulation leaves no data, when a data line cannot be parsed, or when a section would be empty. It also fails when a test fails, but prints the report first. Tests listed in ``dv/known_issues.txt`` are strict expected failures there as well.

A bin or cover point that no build can reach is listed in ``dv/coverage/unreachable.txt`` with its reason. The report prints it as "cannot be hit" with that reason instead of "not hit", and it fails when such a point is hit after all or when the list names a point that the data does not have.

Bins
~~~~

Events inside a unit are ``cover property`` statements in its bound checker. Events that the host can see are counted by ``dv/tb/sk_tb/coverage.py``, which samples every descriptor when the host places it in a ring, every record when the host reads it, and every slot commit. Verilator's ``get_coverage()`` returns 0 for covergroups, so the counts are read from the data file, and the checkers use plain ``cover property`` statements only. Note that Verilator gives every iteration of a generate loop, and every instance of a checker, one shared point. Cover points that must be told apart are therefore written out one by one, and a star in a reported name (``u_decoder_*``) stands for the instances whose counts were added.

.. list-table::
   :header-rows: 1

   * - Bins
     - Where
     - Sampled when
   * - job shape: format (BF16, FP8, compressed) x head dimension x page size
     - ``coverage.py``
     - an attention descriptor is placed. A job counts as compressed if any block of its range is stored compressed.
   * - group size and query tokens at 1, 2 to 15, and 16
     - ``coverage.py``
     - an attention descriptor is placed
   * - ranges: start and end inside a page, several pages with a partial final page, a single token, an empty range
     - ``coverage.py``
     - an attention descriptor is placed
   * - masks: causal, window, both, a range starting after token 0, and a row whose every score is masked
     - ``coverage.py``
     - a descriptor is placed, or a record with a nonzero masked-row field is read
   * - every completion status and every command kind, an unknown opcode included
     - ``coverage.py``
     - a record is read, or a descriptor is placed
   * - appends in BF16 and FP8, and a slot committed while a job that names it is queued
     - ``coverage.py``
     - a descriptor is placed, or a slot is committed
   * - pause, drain and abort of a ring with jobs queued, with jobs running, and with jobs running while KV bursts are out
     - ``sk_top_cover_chk``
     - every cycle. Pause counts on its rising edge, drain and abort on their request pulse.
   * - all 16 read IDs used on a port, every KV ID (0 to MAX_BURSTS - 1) and the port's side ID used on a port, every reorder region holding a burst in flight, a full reorder buffer
     - ``sk_kv_fetch_chk``
     - every cycle, counting the IDs used since reset
   * - walker hit, miss, merge, four walks in flight, a re-walk after an invalid entry, a walk answered stale after an invalidation, an invalidation that clears a fill in progress, an epoch flip with translations still held
     - ``sk_bt_walker_chk``
     - every cycle
   * - escape code, Rice parameters 0 to 7, halving of the running sum, and a plane command arriving with the word FIFO empty
     - ``sk_comp_decoder_chk`` (codes of lane 0)
     - every decode step
   * - compress that keeps the compressed planes, and compress that falls back to raw planes
     - ``sk_append_copy_copy_chk``
     - the result is reported
   * - AW and W backpressure on each write client (output, record, append, copy)
     - ``sk_finalize_arb_chk``
     - every cycle
   * - a record waiting on a full completion ring
     - ``sk_queue_record_chk``
     - every cycle

Directed cases
~~~~~~~~~~~~~~

Some bins are too narrow in time for the functional tests and the mix to reach by chance. The cases below aim at them. Each one checks its jobs against the model like every other test, and where the ports can show that the corner was produced, it fails if the bus log does not show it.

.. list-table::
   :header-rows: 1

   * - Case
     - Bin
     - Stimulus and port check
   * - ``test_block_table_cache.py`` ``four_walks_in_flight``
     - four walks in flight
     - Two cold jobs of two sequences, each across the boundary between table lines 0 and 1, with the line reads slowed by 300 cycles. Four line reads must be in flight at once.
   * - ``test_block_table_cache.py`` ``rewalk_of_invalid_entry``
     - a re-walk after an invalid entry
     - A job walks line 1 of a table with its read slowed by 300 cycles. 40, 80 or 120 cycles later a second job looks up an invalid entry of the same line and must complete with invalid translation. A read of line 1 must be issued after an earlier one returned.
   * - ``test_block_table_cache.py`` ``fill_cut_by_invalidation``
     - an invalidation that clears a fill in progress, a walk answered stale, an epoch flip with translations held
     - A cold job walks a full line while a second job waits for hits on another line. The descriptor of an invalidation of the cold sequence is held until 0 to 14 cycles after the line returns, in steps of 2. The fence of every invalidation is checked on the bus log.
   * - ``test_queue_control.py`` ``pause_and_drain_with_bursts_in_flight``
     - pause and drain of a ring with jobs queued, running and holding bursts
     - A 300-token job and two more are queued on ring 1, and PAUSE, then DRAIN, is written once a KV burst of the ring's sequence is in flight. HEAD must stay put while the ring is paused, and every job announced before the drain must have its record before DRAINED is raised.
   * - ``test_memory.py`` ``write_stalls_on_every_client``
     - AW and W backpressure on each write client, except the AW stall of the record and the copy client (see Coverage results)
     - Outputs, records, appends and copies run against an AW port that stalls 90% of the cycles and a W port that stalls 60%. AW is then blocked for 4,000 cycles while six descriptors with an unknown opcode are rejected and every ring announces a decode, an append across a page boundary and a copy. Every write ID must appear on the port.
   * - ``test_memory.py`` ``copy_aw_stall``
     - AW backpressure on the copy client
     - A copy of 33 K and 33 V lines (bursts of 32, 1, 32 and 1 beats) runs while AWREADY is held low until 2,000 cycles after its doorbell, once alone and once behind the record AW of a rejected descriptor. The AW that leads the port must wait through the block, and the four copy bursts must be accepted after the release.
   * - ``test_coverage_cases.py`` ``every_job_shape``
     - every job shape that the build accepts (27 at ``lanes64``, 9 at ``small``)
     - One two-token job per format, head dimension and page size, over a range from token 3 to five tokens past the first page, eight slots at a time. A compressed job has its first block stored compressed by the model's encoder and its second block raw. Runs under ``make coverage`` only.
   * - ``test_coverage_cases.py`` ``ring_size_codes``
     - the ring SIZE codes 0 (two entries) and above 16 (2^16 entries) in ``sk_regs``
     - Ring 0 is given the SIZE code 0 and ring 1 the code 20 before the engine is enabled. Five jobs go through ring 0, so that it wraps twice, with a job on ring 1 after each. Runs under ``make coverage`` only.
   * - ``test_coverage_cases.py`` ``extreme_operands``
     - FP32 sums that overflow to infinity and that fall below the normal range (``sk_fp32_add``), and a BF16 product with an infinite operand (``sk_bf16_mul``)
     - Three decode jobs over 20 tokens at D=64. Token 3 holds K elements of 1.5e19, whose products with a query of 1.5e19 are finite but whose sums are not. Token 7 holds 2^-60 and 2^-60 (1 + 2^-7) in its first two elements, which cancel to 2^-127 against the query (2^-60, -2^-60). The third query has +infinity in element 5. Runs under ``make coverage`` only.
   * - ``test_append_cases.py`` ``flip_during_row_writes``
     - the set-aside translation of the append row writer (``split`` and ``aside`` in ``sk_append_copy_rows``), which has no cover point
     - A job appends 16 rows at D=64 that cross a 4 KiB boundary, so that one page takes four row bursts. An invalidation of its sequence is announced behind it, and its descriptor beat is held until 0 to 11 cycles after the job's last new-row beat, one round per offset, with fixed memory latencies. A round counts when some row bursts are accepted before the first table line read after the descriptor beat and the others only after that read returns. At least one round must count, and its offset is run once more with a migration of another block of the sequence and invalidate all. Every row burst accepted before that line read returned must have its write response before the invalidation's record.
   * - ``test_append_cases.py`` ``abort_while_writer_waits_for_translation``
     - a stop while the row writer waits for a held translation
     - The same rounds, with every table line read after the job's first lookups held and the job's ring aborted 50 cycles after the new line read is issued. The job must complete aborted, and ERR_INFO, ERR_TAG and the ERROR interrupt must name it. No row write may be offered after the hold ends, and the invalidation must complete while the line read is still held. The step is then run again on the aborted ring and read back. The sweep stops after two rounds in which the abort met the writer between row writes.
   * - ``test_append_cases.py`` ``table_line_error_for_append``
     - a bus error in the answer to an append's translation
     - Every read of the table line that holds the entry of the new rows answers SLVERR, for a cold page that the job also reads. Then every read answers DECERR, for the first block of a cold line behind a warm line whose pages are slowed by 600 cycles, to keep the fetch at the first blocks while the append looks its page up. The job must complete with bus error and write no row, ERR_INFO, ERR_TAG and the ERROR interrupt must name it, and its record must follow all its data transfers. The step run again with the line readable must match the model.
   * - ``test_order_cases.py`` ``doorbell_steps_over_valid_descriptors`` and ``doorbell_steps_over_bad_descriptors``
     - none, the doorbell rule of the interface specification (Ordering, Doorbell against prefetch)
     - The rings have 2, 4, 8 and 16 entries, and every slot that no doorbell announces holds a decoy. In the first case a decoy is an attention descriptor that would succeed, with a tag of its own. In the second it is random words with an unknown opcode. A slot gets its decoy back once its record is in. 39 descriptors (decodes over 40 tokens at D=64 and invalidations by sequence) are announced in TAIL steps of one to three on rings picked at random, 5 to 60 or 200 to 600 cycles apart, and TAIL is now and then written again unchanged. Every ring wraps at least once, and reads are answered after one cycle. A watch on the pins checks every AR request in its first VALID cycle. No slot from TAIL, as last written on the APB port, up to the oldest descriptor without a record may be read, and descriptor reads must use read port 0 and ID 14. Every descriptor must be read after it was placed, no record may carry a decoy tag and JOBS_DONE must equal the count.
   * - ``test_order_cases.py`` ``completion_ring_slow_head``
     - none, the completion ring rule of the interface specification (Ordering, Completion ring full)
     - 14 decodes are queued on two rings for a completion ring of four entries, with reads answered after one cycle. Once the ring holds three records, the host takes one record at a time, 400 cycles apart. The ring must be full again before each take while three or more jobs are left, and no more jobs than the records written plus the eight job-table entries may have read their Q. A watch on the pins checks every record AW. It must go to the next slot in order and may start only while fewer than three records are left that the host has not freed with CRING_HEAD. ``completion_ring_full`` in ``test_queues.py`` keeps CRING_HEAD at 0 and then frees the whole ring at once, so it does not move the head one slot at a time or wrap the ring.

The three append cases compare their rows, records and following jobs with the model, and take the statuses from the interface specification (Failed and aborted jobs, Translation and the invalidation fence). The memory model answers every error with SLVERR, so the DECERR round changes the response code on read port 0 while it runs. On both shipped builds the flip fell between row writes at offsets 0 to 4. The two K bursts were accepted, the next line read of the sequence followed 16 cycles after the descriptor beat, and the two V bursts waited for its return. The invalidation's record came after the K responses and before the V responses. The row writer therefore sets a partly used translation aside and looks the page up again, as the fetch does and as Microarchitecture (Translation counting and the fence) describes.

``python3 -m pytest -q dv/tests/test_append_cases.py -n 2`` passed all six items (the three cases on both shipped builds) on the RTL of f9fb424 on 2026-12-21, in 75 s of wall time on a machine shared with other runs.

Feature cases
~~~~~~~~~~~~~

``dv/tests/test_feature_cases.py`` checks four features of the specification at the ports, where before only the unit tests checked them. Every case compares its jobs with the model, and it compares what the bus log and the counters show with the figures of the specification, never with values taken from the design.

.. list-table::
   :header-rows: 1

   * - Case
     - Builds
     - Stimulus and check
   * - ``two_resident_contexts``
     - both
     - Two decodes of 256 tokens and one of 64 tokens, of three sequences and without new rows, are queued on one ring before the engine is enabled. The second job must read its Q before the first job's last KV beat, and it must issue its first KV burst before the first job's output AW is offered. The third job must read its Q only after one of the two has taken its last KV beat, because it waits for a free context.
   * - ``outstanding_kv_bursts``
     - default
     - Two decodes of 512 tokens (D=128, 16-token pages, one 64-beat burst per plane) and a copy run against a memory with 400 to 600 cycles of read latency, which never stalls AR and returns bursts of different IDs out of order. On each port the number of open KV bursts (from the AR handshake to the last R beat) must reach MAX_BURSTS, read from PARAMS, and never exceed it. Every AR ID must be a KV ID below MAX_BURSTS or the side ID of the port (14 on port 0, 15 on port 1), every KV ID must be used, no KV ID may have two bursts open, and at least one burst must return ahead of an earlier one.
   * - ``block_table_cache_ways_and_entries``
     - both
     - One sequence has BTC_ENTRIES valid blocks (read from PARAMS), four in every set. One single-token job per table line must give one miss each and no hit, and a decode over all the blocks must then give BTC_ENTRIES hits and no miss. After an invalidate all, eight sequences with one valid entry each, all in one set, are read one job at a time. The first four give 4 misses and then 4 hits, the other four give 4 misses and then 4 hits, and the first four then give 4 misses again, because four evictions have displaced them.
   * - ``page_decode_rate``
     - default
     - A decode of 2,048 tokens at D=128 with 16-token pages and one row group (8 rows) runs alone for each of BF16, FP8 and compressed BF16 (planes from the model's encoder). The memory answers every burst at once, in AR order, and the write port has no backpressure. The rate of each port is taken over pages 72 to 120, once the ROB is full, as the elements of those pages divided by the cycles between their first beats. It must lie within 1% of 32 elements per cycle. Compressed pages may fall to 32 x 64/65, which allows the extra cycle of a compressed plane.


The cache counts rest on the set index and the replacement rule. When the case was written the interface specification gave neither, and the case took both from the microarchitecture document (section Block-table walker): the set index is the XOR of the low bits of block, layer, KV head and sequence, and a set fills a free way first and otherwise evicts its round-robin victim. Since bd19115 the interface specification (Translation and the invalidation fence) states both, and that a lookup which joins a line read in flight counts as a miss. The expected counts hold for every way the round-robin can start at, and no lookup of the case meets a walk of its own line.

The smallest build has MAX_BURSTS=1, so each read port has one KV burst open at a time. Its port rate is bounded by the turnaround of that burst rather than by the decoder, and no reordering across KV IDs can occur. ``outstanding_kv_bursts`` and ``page_decode_rate`` therefore run on the default build only.

``make test`` runs a case on the smallest build only when ``SMALL_BUILD_CASES`` in ``dv/tests/conftest.py`` names it. It names ``block_table_cache_ways_and_entries`` (BTC_ENTRIES=16) and not ``two_resident_contexts``, which on the smallest build runs in ``make test-small``.

``SK_BUILD_DIR=build/sim python3 -m pytest -q dv/tests/test_feature_cases.py -n 2`` ran on 2026-12-21 with the test file of 0c3160c, on the RTL, testbench and model of f9fb424. All six items passed, none failed, in 190 s of wall time and 151 s of CPU time on an 8-core machine shared with other runs (load average about 18). The wall time of an item below is the simulator's real time from the cocotb summary. Run one after the other in a single pytest process, the two longest items took 84 s of wall time and 77 s of CPU time together. The same command with ``SK_SEED=2`` and ``SK_SEED=3``, which change the memory's latency jitter and reordering, passed all six items as well (133 s and 149 s of wall time), with the same counts and decode rates and 16 to 25 of 64 bursts per port returned ahead of an earlier one.

.. list-table::
   :header-rows: 1

   * - Case
     - Build
     - Simulated cycles
     - Wall time
     - Figures
   * - ``two_resident_contexts``
     - default
     - 3,697
     - 18 s
     - the second job's Q read 1,328 cycles before the first job's last KV beat, the third job's Q read 447 cycles after the earlier last KV beat of the two
   * - ``two_resident_contexts``
     - smallest
     - 8,759
     - 12 s
     - 3,496 and 267 cycles
   * - ``outstanding_kv_bursts``
     - default
     - 7,808
     - 37 s
     - at most 8 KV bursts open on each port, 64 KV bursts per port, 20 of them returned ahead of an earlier burst
   * - ``block_table_cache_ways_and_entries``
     - default
     - 22,702
     - 114 s
     - every count as expected, 256 hits over 256 blocks
   * - ``block_table_cache_ways_and_entries``
     - smallest
     - 11,223
     - 15 s
     - every count as expected, 16 hits over 16 blocks
   * - ``page_decode_rate``
     - default
     - 26,098
     - 57 s
     - elements per cycle on ports 0 and 1: BF16 31.94 and 32.00, FP8 32.00 and 32.00, compressed 32.00 and 32.00 (0.998, 1.000, 0.500, 0.500, 0.781 and 0.780 R beats per cycle)

The order cases take the rules from the interface specification (Ordering) and check every record and write against the model. ``python3 -m pytest -q dv/tests/test_order_cases.py -n 2`` passed all six items (the three cases on both shipped builds) on the RTL of f9fb424 and the testbench of 55b3dd2 on 2026-12-21, in 143 s of wall time on a machine shared with other runs (load average 16 on 8 cores). On the default build the cases simulated 7,000 to 9,700 cycles in 44 to 64 s. The engine issued one descriptor read per descriptor, on read port 0 with ID 14, 3 cycles after the TAIL write that announced it at the earliest, and it never read a slot that TAIL had not passed. Every record went to the next slot of the completion ring, never into a slot that the host had not freed. To show that the watches can fail, a copy of the file that lowers the watched TAIL and the record limit by one was run on the smallest build, and both watches then reported reads and record writes from the first steps.

Last run
~~~~~~~~

The figures below come from a run on 2026-12-21 on the RTL and checkers of 0d292bf, with the testbench of 0d292bf and the coverage changes that add ``lanes64``, ``test_coverage_cases.py`` and ``merge.py --only`` (``ring_size_codes`` and ``extreme_operands`` were added while the run went on). The RTL has changed since (the fetch fixes of 34d2d34 and 727dd84 among others), and the run was not repeated on it. ``copy_aw_stall`` in ``test_memory.py``, ``failed_translation_then_empty_job`` in ``test_stall_cases.py`` and ``record_cycles_behind_other_writes`` in ``test_mix_cases.py`` came after the run and are not in it. The last one runs on the default build only, so ``make coverage`` runs it only when ``COVERAGE_BUILDS`` names ``default``. The steps of ``make coverage`` were taken one at a time, so that the order of the items could be chosen and the run could stop at a fixed time:

.. code-block:: sh

   export SK_COVERAGE=1 SK_BUILD_DIR=$PWD/build/coverage/sim
   SK_BUILD_JOBS=3 python3 dv/tb/sk_tb/runner.py lanes64 &
   SK_BUILD_JOBS=1 python3 dv/tb/sk_tb/runner.py small
   SK_CASE_BUILDS="small lanes64" SK_BUILD_JOBS=1 python3 -m pytest -q -p no:cacheprovider NODE   # one per item, four at a time
   python3 dv/coverage/merge.py --builds build/coverage/sim --out build/coverage
   python3 dv/coverage/report.py build/coverage

Both instrumented models were built at once, on a machine shared with synthesis and other simulations at a load average of 15 to 21 on 8 cores. ``lanes64`` took 647 s at three jobs and ``small`` 681 s at one job. The items ran from 09:01 to 11:20 UTC, at most four at a time, in this order: ``every_job_shape`` and the mix seeds at ``lanes64``, the four longest ``lanes64`` items, the seven small cases that the run before left out, the small cases that CI keeps, the other ``lanes64`` items from the shortest, and then the other small items from the shortest until 11:20. An instrumented item took 7 to 13 times as long as the same item of the plain default build takes in ``dv/durations.txt``, at either build, so ``make coverage`` stays outside CI.

117 items completed, all passing: 69 simulations at ``lanes64`` (every top-level case but one, the three directed cases of ``test_coverage_cases.py`` and mix seeds 1 and 2), 41 at ``small`` (the three directed cases, the seven cases left out last time, the small cases that CI keeps, mix seeds 1 and 2 and 19 other cases) and the 7 tests that run without a simulator. The long measurements ran at ``lanes64`` as well: ``accuracy_against_fp64`` in 1,458 s, ``chunked_prefill`` in 1,828 s, ``migration_target`` in 817 s and ``utilization_target`` in 441 s. Their targets belong to the default build, so at this build they report their figures only. Merging the 110 runs took 190 s, and the run took 2 hours 33 minutes from the start of the builds to the report.

30 items did not run, because they could not have finished by 11:20. ``growing_sequence`` at ``lanes64`` was left out for the same case at ``small``, which was shorter, so every top-level case of the testbench of the run ran on at least one build. These 29 small cases did not run, and each of them ran at ``lanes64``: ``abort_during_fence``, ``accuracy_against_fp64``, ``back_to_back_on_one_sequence``, ``changed_entry_seen_by_next_job``, ``compress_and_use``, ``compress_command``, ``compressed_truncated``, ``decode_long_context``, ``disable_lets_dispatched_jobs_finish``, ``drain_ring``, ``failures_with_new_rows``, ``fill_cut_by_invalidation``, ``format_mismatch``, ``four_walks_in_flight``, ``fp8_decode_and_prefill``, ``heavy_backpressure``, ``pause_and_drain_with_bursts_in_flight``, ``pause_ring``, ``ranges_inside_pages``, ``reset_release_on_clock_edge``, ``rewalk_of_invalid_entry``, ``rows_straddling_a_page_boundary``, ``sequence_reuse_and_table_move``, ``status_bits``, ``tail_page_migration``, ``utilization_head_dim_64``, ``utilization_short_contexts``, ``weighted_rings``, ``write_stalls_on_every_client``. The default build was not part of the run.

The figures are those of both builds merged.

.. list-table::
   :header-rows: 1

   * - Folder
     - Lines
     - Branches
     - Toggles
   * - ``rtl/append``
     - 93.1% (285/306)
     - 93.2%
     - 90.6%
   * - ``rtl/arith``
     - 98.5% (530/538)
     - 94.4%
     - 98.5%
   * - ``rtl/common``
     - 99.4% (316/318)
     - 97.6%
     - 94.8%
   * - ``rtl/decoder``
     - 94.8% (199/210)
     - 94.4%
     - 94.8%
   * - ``rtl/fetch``
     - 98.9% (175/177)
     - 95.1%
     - 87.9%
   * - ``rtl/finalize``
     - 100% (116/116)
     - 99.1%
     - 94.5%
   * - ``rtl/if``
     - no lines
     - no branches
     - 86.0%
   * - ``rtl/qo``
     - 97.4% (74/76)
     - 98.4%
     - 96.7%
   * - ``rtl/queue``
     - 99.2% (130/131)
     - 99.0%
     - 75.4%
   * - ``rtl/ram``
     - 36.7% (22/60)
     - 73.3%
     - 97.8%
   * - ``rtl/regs``
     - 97.8% (176/180)
     - 95.6%
     - 95.6%
   * - ``rtl/score``
     - 100% (77/77)
     - 97.0%
     - 94.6%
   * - ``rtl/softmax``
     - 100% (60/60)
     - 98.9%
     - 98.3%
   * - ``rtl/top``
     - no lines
     - no branches
     - 82.6%
   * - ``rtl/value``
     - 100% (62/62)
     - 99.1%
     - 96.6%
   * - ``rtl/walker``
     - 100% (91/91)
     - 98.6%
     - 79.7%
   * - all RTL
     - 96.3% (2,313/2,402)
     - 95.5% (3,150/3,298)
     - 91.7% (128,406/140,062)

Each build on its own gave these totals. ``small`` leaves out the 29 cases above, so its figures are lower bounds.

.. list-table::
   :header-rows: 1

   * - Build
     - Items
     - Lines
     - Branches
     - Toggles
     - Testbench bins
     - Cover points
   * - ``lanes64``
     - 69
     - 97.2% (1,890/1,944)
     - 96.1% (2,477/2,578)
     - 91.8% (98,993/107,836)
     - 60 of 60
     - 43 of 45
   * - ``small``
     - 41
     - 96.8% (1,878/1,940)
     - 95.2% (2,434/2,558)
     - 91.1% (95,731/105,098)
     - 41 of 60
     - 33 of 45

At ``small`` the 17 shapes at head dimension 128 and 256 are rejected (one rejected BF16 shape at D=128 and P=16 is still counted when it is placed), and the statuses decode error and format mismatch and ten cover points were reached only by cases that did not run there.

Every one of the 60 testbench bins was hit, the 27 job shapes included: ``every_job_shape`` and the other cases at ``lanes64`` reached the shapes at head dimension 128 and 256. Of the 47 checker cover points, 43 were hit and two cannot be hit (the every-ID points, see ``dv/coverage/unreachable.txt``). The AW stalls of the output and append clients were hit, by ``write_stalls_on_every_client`` at ``lanes64``. The two not hit are the AW stalls of the record client and of the copy client. The record client's stall cannot be hit, because the completion writer starts a record only after the previous record's W beat was taken, which needs that AW out of its arbiter slot, so the slot never fills. This is proved by ``sk_record_aw_writer`` (``doc/formal.rst``), and the point is listed in ``dv/coverage/unreachable.txt``. The copy client's stall needs three bursts of at most 66 beats together in its slot and buffer, which only a copy whose planes end in a short burst gives. ``copy_aw_stall`` does this and was added after the run. Run on its own on an instrumented smallest build of 7202e7b, it hit the copy stall point 3,078 times.

Line coverage
~~~~~~~~~~~~~

Line and branch coverage are counted per source file of ``rtl``, which holds one module. The checkers and the behavioural models of the RAM macros are excluded, each with its reason in ``dv/coverage/exclusions.txt``. A module built with other parameters at the other build has points of its own, so the merged totals count the points of both builds. The requirement is 90% of the lines and branches of the RTL. These sources reached less than 90% of their lines in the last run:

.. list-table::
   :header-rows: 1

   * - Source
     - Lines
     - Reason
   * - ``sk_ram_1r1w.sv``, ``sk_ram_sp.sv``
     - 38.5%, 33.3%
     - The missed lines are the constant function ``pick_shape``, which chooses the macro shape during elaboration and never runs in simulation.
   * - ``sk_log2.sv``, ``sk_recip.sv``
     - 76.9%, 85.7%
     - The missed lines handle zero, subnormal, infinite and (for log2) negative inputs and inputs below 1. The engine calls both with the row sum ``l``, which is at least 1 when it is finite, because the row maximum gets the weight 1.0, and is NaN when a score is NaN. The NaN lines were hit. The other inputs cannot come from the engine, so these lines cannot be reached at the top level.
   * - ``sk_append_copy_wdata.sv``
     - 69.2%
     - Every missed line is an early ``return`` of the function ``stored_code``, which Verilator counts as never taken (see below). The function was entered 190 million times, and ``fp8_appends`` stores normal, saturated, NaN, zero and subnormal FP8 codes, which it checks against the model and by hand.
   * - ``sk_append_copy_rows.sv``
     - 89.5% (92.6% at ``lanes64``, 86.4% at ``small``, where ``failures_with_new_rows`` did not run)
     - Three paths of the append row writer were not reached in that run. The largest is the set-aside translation (``split``, ``aside``), taken when the walker epoch flips while an append holds a page translation that has issued some of its row writes and has more to write, which needs an invalidation of the appending sequence to land inside that window. The others are a stop while the writer waits for a held translation, and a bus error in the answer to an append's translation. The cases of ``dv/tests/test_append_cases.py`` (see Directed cases) came after the run and reach all three. Run alone on an instrumented smallest build of the RTL of f9fb424, the flip and abort cases toggled ``split``, ``aside``, ``aside_want`` and ``release_aside``, and the line error case did not. The line error case toggled ``error_due`` of the row writer and ``rsp_bus_error`` of the translation answers, and the other two did not. ``stop`` toggled in the abort and line error cases only. The three cases alone reached 74 of the 81 line points of the source. The whole suite has not been run under ``make coverage`` with them.

Verilator 5.052 counts an early ``return`` inside a function as never taken, even when it is. ``dv/coverage/return_in_function.sv`` shows it: built with ``verilator --binary --coverage-line`` and run, it takes all three returns of ``size_code`` (the ring SIZE decoding of ``sk_regs``), and ``verilator_coverage --annotate`` still marks both early returns with a count of 0. ``ring_size_codes`` in ``dv/tests/test_coverage_cases.py`` writes the SIZE codes 0 and 20 and wraps a ring of two entries, so the early returns of ``size_code`` are taken in the design too.

Lint and elaboration
--------------------

``make lint`` runs Verilator (``--lint-only -Wall``) and slang (``-Werror``) on the common cells at the parameter corners listed in the Makefile, then on both shipped builds and every sweep point with the bound checkers. Every waiver in ``scripts/lint_waivers.vlt`` carries its reason.

``make elab`` reads the design with Yosys ``read_slang`` in two ways. The flat read covers both shipped builds and every sweep point. After ``proc`` it lists the latches, and each must be named with a reason in ``scripts/latch_waivers.txt``, which lists none. ``check -assert`` then fails on a combinational loop, an undriven net or a net with more than one driver. The second read keeps the hierarchy (``--keep-hierarchy``), as the synthesis flow does, and runs ``check -assert`` on the two shipped builds.

The second read is needed because a modport output that a module never drives has no driver in the flat netlist. With the hierarchy kept it is an output port of that module, and it meets the real driver in the parent. ``dispatch.job_kill`` before a61919e was such a signal. ``sk_queue_dispatch`` took it through the ``source`` modport without driving it, and the job table in ``sk_queue_mgr`` drove it. Simulation, lint and the flat read all passed that RTL, and the synthesis flow's ``check -assert`` reported it after 3.5 hours.

``make elab`` runs ``SWEEP_JOBS`` reads at a time, the two reads of the default build first because they take longest. Logs are kept in ``build/elab`` and ``build/elab/hierarchy``. When a read fails, the Yosys warnings and errors are printed with the failure. You can run one read alone with ``make elab-point POINT=hierarchy:small`` (or ``default``, a shipped build name, or a sweep point such as ``LANES=64``).

Lint and elaboration results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs were made on 2026-12-21 on an 8-core machine shared with synthesis, simulation and proof runs, at a load average of 11 to 25. CPU time is the user and system time of the whole make command, and the Makefile is that of 243e4ba (its lint part equals that of 93fceef).

.. list-table::
   :header-rows: 1

   * - Command
     - RTL commit
     - Result
     - CPU time
     - Peak memory
   * - ``make lint SWEEP_JOBS=1``
     - 93fceef
     - passed, 33 cell cases, 2 builds and 10 sweep points
     - 680 s
     - 0.90 GB
   * - ``make lint SWEEP_JOBS=2``
     - bfe5eaf
     - passed, the same cases with the walker translation checker added
     - 607 s
     - 0.90 GB
   * - ``make elab SWEEP_JOBS=2``
     - 93fceef
     - passed, 2 builds flat and with the hierarchy kept, 10 sweep points, in 2,202 s of wall time
     - 1,770 s
     - 3.26 GB
   * - ``make elab-point POINT=hierarchy:default``
     - 93fceef
     - passed, 3,829 modules
     - 172 s
     - 1.14 GB
   * - ``make elab-point POINT=hierarchy:small``
     - 93fceef
     - passed, 1,306 modules
     - 84 s
     - 0.79 GB
   * - ``make elab-point POINT=hierarchy:default``
     - d290b15, before a61919e
     - failed, 8 problems (``dispatch.job_kill[0]`` to ``[7]`` driven by the job table in ``sk_queue_mgr`` and by ``u_dispatch``)
     - 166 s
     - 1.14 GB
   * - ``make elab-point POINT=hierarchy:small``
     - d290b15, before a61919e
     - failed, the same 8 problems
     - 87 s
     - 0.81 GB

Gate-level simulation
---------------------

``make gls`` simulates the netlist that ``make synth`` writes for the smallest build in Icarus Verilog, with the ASAP7 cell models of the platform (``$FLOW_HOME/platforms/asap7/verilog/stdcell``), and fails on an X on a control output, on a failing case, on a missing netlist and on a tool error. It is not part of CI. ``GLS_NETLIST`` names another netlist, ``GLS_STEPS`` selects the steps (``reset``, ``test`` or both) and ``GLS_MEMORY_LIMIT`` (6 GB) is the memory at which the runner stops a simulator. The runner is ``dv/gls/run_gls.py`` and writes into ``build/gls``.

The platform's macro models cannot be used. The two fakeram shapes of the smallest build (128x64 and 64x256) have only empty black-box modules, the other fakeram models OR the write data into the word and drive X on ``rd_out`` while ``ce_in`` is low, two of the three fakeregfile models have the ports of the single-port RAM, and the third does not compile. ``dv/gls/sk_gls_macros.v`` holds the models used instead. A fakeram writes the whole word, returns the old word in a write cycle and holds ``rd_out`` between reads. A fakeregfile writes the bits selected by ``wmask_in``, and a read of the word written in the same cycle returns the old word. An unknown enable, or an unknown address in a write, turns the whole array to X, and every word starts at X.

Reset from X
~~~~~~~~~~~~

Icarus needs about 9 kB per cell to compile a netlist, so the whole smallest build (1.75 million cells) does not fit the memory limit. The reset step therefore first cuts the netlist down with ``dv/gls/cone.py`` to the sequential cone of influence of the control outputs and PRDATA, that is every cell and macro from which they can be reached in any number of cycles. The cells are kept unchanged, so these outputs take exactly the values of the whole netlist. Every other output is left undriven. ``cone_report.txt`` gives the size of the cone of each output by unit.

The bench ``dv/gls/sk_gls_reset_tb.v`` starts every flop and RAM word at X, with every input known, AXI ready inputs high and valid inputs low. It holds ``rst_n`` low for 1 cycle and then for 16 cycles in a second run, because the interface sets no minimum and the testbench uses 16. In the first cycle with ``rst_n`` high it starts an APB read, then reads ID, PARAMS, STATUS, CTRL, IRQ_STATUS, the STATUS of ring 0 and an unmapped address, each with one wait state and the reset value of the interface specification. It checks the control outputs in every cycle from the first clock edge in reset to 200 cycles after the release, and prints every output that is X or at a wrong value.

.. list-table::
   :header-rows: 1

   * - Control output
     - In reset, from the first edge
     - First cycle with ``rst_n`` high
     - Later, without a job
   * - ``axi_r0_arvalid``, ``axi_r1_arvalid``, ``axi_w_awvalid``, ``axi_w_wvalid``
     - 0
     - 0
     - 0
   * - ``axi_r0_rready``, ``axi_r1_rready``, ``axi_w_bready``
     - 0
     - 0 or 1
     - 1
   * - ``apb_pready``
     - 0
     - 0 or 1
     - APB timing
   * - ``apb_pslverr``
     - 0 or 1
     - 0 or 1
     - as the access requires
   * - ``irq``
     - 0
     - 0
     - 0

The ready outputs may still be low in the first cycle with ``rst_n`` high, because the flops leave their reset state only at the first edge that samples ``rst_n`` high. The other outputs carry data, and AXI and APB allow them to be X while their VALID, or PREADY, is low. The bench fails on an X on a channel while it is valid and counts the cycles with X while it is idle. Only PRDATA is in the cone, so the address and W channel outputs are undriven in this run and their counts say nothing about the netlist.

Top-level case
~~~~~~~~~~~~~~

The test step runs one case of ``dv/tests`` through cocotb in Icarus, with the expected values of the reference model as on the RTL. By default it is ``access_in_first_cycle_after_reset`` of ``dv/tests/test_registers.py``, on the cone of the reset step. The case resets the block for 2, 3 and 17 cycles with a doorbell write in the first cycle after each release, and compares every register with the register file of the model. It observes only PRDATA, PREADY, PSLVERR, ``irq`` and the VALID and READY outputs, which are all in the cone. A VALID that rose would make the memory model read the undriven address outputs, which fails the case.

The runner passes ``+sk_x_start=1``, so that ``TopEnv`` holds the AXI handshake inputs low and starts the memory models one cycle later than on the RTL. On the netlist every output is X until the first clock edge in reset, and the models would fail on their first sample.

``GLS_CASE`` and ``GLS_CASE_NETLIST=full`` run another case on the whole netlist, for example ``test_attention_smoke.decode_and_masked_rows``, which needs every data output. At the 9 kB per cell of the cone its compile would need about 16 GB, and ``GLS_MEMORY_LIMIT`` stops it on a 24 GB machine shared with other runs. Verilator cannot take the netlist either, because the platform models its flops with UDP tables, and the replacement models of the flow cover only ``DFFHQNx1`` to ``DFFHQNx3`` while the netlist uses ``DFFHQx4``.

Gate-level results
~~~~~~~~~~~~~~~~~~

The netlist is that of ``make synth SYNTH_TOP_PARAMS='LANES=64 MAX_HEAD_DIM=64 MAX_BURSTS=1 BTC_ENTRIES=16'`` on the RTL of f9fb424, with 1,754,667 cells and 130 macros. Its cone has 595,174 cells and 34 macros. The Rice decoders of both planes make up 370,772 cells of it, because the number of words they take depends on the data, while RREADY and BREADY come straight from one flop each. The runs shared an 8-core machine with a load of 12 to 17.

.. list-table::
   :header-rows: 1

   * - Command
     - Commit
     - Result
     - Time
     - Peak memory
   * - ``make gls``
     - f0babe7
     - passed. The reset check passed with ``rst_n`` low for 1 and for 16 cycles. No control output was X or at a wrong value from the first cycle with ``rst_n`` high, and every register read returned its reset value with one wait state. ``access_in_first_cycle_after_reset`` passed on the cone in 501 cycles, as on the RTL.
     - 783 s
     - 5.38 GB (compile of the cone), 1.96 GB (reset bench, 4.9 to 6.0 cycles/s), 2.6 GB (case, 4.3 cycles/s)
   * - ``make gls``, with ``decode_and_masked_rows`` on the whole netlist as the case
     - fa7c4d4
     - failed. The reset check passed as above. The case did not run, because the runner stopped Icarus at 6.1 GB, 76 s into its compile of the whole netlist.
     - 717 s
     - 6.1 GB (stopped)
   * - ``python3 -m pytest dv/tests/test_registers.py -k "access_in_first_cycle_after_reset and small"``
     - 700368c
     - passed on the RTL in 501 cycles
     - 9 s
     - 0.07 GB
   * - ``python3 -m pytest dv/tests/test_attention_smoke.py -k "decode_and_masked_rows and small"``
     - f9fb424
     - passed on the RTL in 5,027 cycles
     - 287 s with the Verilator build
     - 0.45 GB

Before the first clock edge in reset every control output is X, as a synchronous reset gives. At 4 cycles/s the 5,027 cycles of the decode case would take more than 20 minutes on the cone alone, and the whole netlist is three times larger.

Continuous integration
----------------------

``.ci/run`` installs the packages, checks that Verilator, slang, Yosys and Verible are on the path, and runs ``make lint``, ``make elab``, ``make formal``, ``make mutants`` and ``make test``. The split of the cores between ``make test`` and the other four checks is given in the README (CI run time). Each of the other checks writes its log to ``build/ci`` and leaves a pass mark there when it passes. A check without the mark is counted as failed, whether it failed or its run was cut short, and the logs and the summary are printed in both cases. The test items are counted from the JUnit report of ``make test``, so a missing report is counted as a failure as well. The last line gives the number of passed and failed items, with every failed check other than ``make test`` counted as one more failure.
