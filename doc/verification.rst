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

Hostile profile
~~~~~~~~~~~~~~~

The hostile profile runs the same mix with the operations that meet in the block pressed together. You select it with ``+sk_mix_profile=hostile`` or ``SK_MIX_PROFILE=hostile``. It keeps the setup, the phases and every check of the default profile, and it changes the step weights and the fault kinds as follows:

- one step in twelve commits a slot with the rings running, one in five is ring control, and one in 27 clears CTRL.ENABLE,
- migrations take one step in ten and invalidations one in eighteen, against one in fourteen and one in 37 in the default profile,
- one step in seven is a bus error, most of them placed on one random beat of a burst,
- idle steps are rare, and every step is followed by a gap of 0 to 400 cycles instead,
- the memory behaviour changes every 200 to 6,000 cycles, inside steps as well as between them.

A seed takes 60 steps on the default build and 30 on the smallest build.

.. list-table::
   :header-rows: 1

   * - Step
     - What it does
   * - slot commit
     - Up to three decodes, sometimes a compress and sometimes an append are announced on the slot, its shadow registers are written with gaps of up to 40 cycles, and 0 to 1,500 cycles later the slot is committed once or twice in a row with a new configuration of the same layout, while every ring keeps dispatching.
   * - control burst
     - One to four jobs are announced on a ring, and 1 to 600 cycles later the ring is paused, drained or aborted.
   * - enable
     - As in the default profile, and while CTRL.ENABLE is clear a slot may be committed under its queued jobs and a ring may be aborted.
   * - memory (also in the background)
     - As in the default profile, with ARREADY, AWREADY and WREADY stalls of up to 85%, RVALID and BVALID gaps of up to 80%, read data interleaved between IDs in about a third of the changes and returned in the order the bursts were accepted in a fifth.

.. list-table::
   :header-rows: 1

   * - Fault
     - Where the SLVERR is placed
     - Expected record
   * - Q read beat
     - one 64-byte line of the Q rows of one job
     - bus error, unless every row in the line is masked
   * - new rows read beat
     - one line of the new rows of one appending job
     - bus error, then the step is run again
   * - KV read beat
     - one line of the K or V plane of one block, for 1,000 to 20,000 cycles
     - bus error for jobs that read the line (a raw plane is read only for the lines that hold tokens of the range, a compressed plane whole)
   * - output write beat, LSE write beat
     - one line of the output rows or the LSE array of one job
     - bus error
   * - append write beat
     - the first append write that carries one random new row, K or V
     - bus error, then the step is run again
   * - copy read beat, copy write beat
     - one line of a plane that a copy or compress reads or writes, for one burst
     - bus error

A write fault fails the whole burst that carries the line, because BRESP covers a burst. The descriptor read, record write, table line and whole Q and KV faults of the default profile stay in, at lower rates.

A job that is open when its slot is committed may complete with stale slot or with the status and outputs that the model gave on the generation it named. The mix also brackets the commit by the cycles around its COMMIT write and checks the following:

- A job that ran on its old generation must have received the first R beat of its descriptor no later than 2 cycles after the COMMIT write ended.
- A job that failed with stale slot must not have read its Q, and its record's AWVALID must come after the commit.

A job still queued when its slot is committed with CTRL.ENABLE clear must complete with stale slot, as in the slot rewrite. A ring aborted with CTRL.ENABLE clear must complete every job it held within 40,000 cycles, before ENABLE is set again, and only its HEAD may move.

An appending job that may go stale holds back its sequence until its record, so that a repeat runs before any later job of the sequence. A commit is put off when such a job already has a later job of its sequence open.

A repeat of an appending step takes a random slot of its layout, so on an FP8 sequence it may store the rows with other scales than the step it repeats. The abort replay phase therefore leaves out a batch job on an FP8 sequence when a repeat on that sequence was announced between its two runs. Both runs are still compared with the model on their own. This holds in both profiles.

``make test`` runs hostile seeds 101 and 102 on the default build (``test_mix_hostile``). ``make regress PROFILE=hostile`` runs ``SEEDS`` seeds from ``FIRST_SEED`` on each build of ``REGRESS_BUILDS``, at three times the steps unless ``SK_REGRESS_SCALE`` says otherwise, as items named ``test_mix_regress[hostile-BUILD-seedN]``.

Running it
~~~~~~~~~~

CI runs seeds 1 and 2 on the default and the smallest build, four pytest items, and hostile seeds 101 and 102 on the default build. You run more seeds with ``make regress SEEDS=N``. It runs seeds 1 to N (``FIRST_SEED`` moves the start) on every build in ``REGRESS_BUILDS`` (both by default), two at a time, with three times the steps of a CI seed (``SK_REGRESS_SCALE`` sets another factor), and prints how many seeds passed and failed.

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

Cases where operations meet
---------------------------

The top-level files below drive operations into each other at the ports: slot commits against dispatch, ring control against every step of a job, fences against traffic, error responses on every client, the limits of the codec and of the arithmetic, and the limits of the descriptor and register fields. They were written from the interface specification and the arithmetic document alone. Every job is compared with the model bit for bit and must complete exactly once. Each file runs in ``make test`` on the default build and in ``make test-small`` on the smallest build, and its longest cases run only in ``make regress``.

Configuration race cases
~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/test_config_race.py`` races slot commits and CTRL.ENABLE against descriptor fetch and dispatch while the rings run. A job that names a generation may either fail with stale slot or run entirely with the configuration of that generation, so the model runs every such job at the configuration of the generation it names, and stale slot is the only other status accepted. The generations of a slot differ in group, scale, causal flag, window, head dimension, page size or FP8 scales, so that a job that takes the wrong configuration does not match the model.

A watch on the APB pins notes the cycle of every COMMIT and CTRL write. A job is dispatched after its descriptor beat and before its record write and, when it succeeds, before its first Q read. When the slot held only the named generation over that span, the job must succeed, and when the slot never held it, the job must be stale. Where an ordering rule of the interface specification holds a job back, the span starts at the end of the hold, so that the outcome is fixed.

.. list-table::
   :header-rows: 1

   * - Case
     - What it does and checks
   * - ``commits_under_dispatch``
     - Five rounds of 14 jobs on two rings name the current, the next or the previous generation of slot 0, and the slot is committed either 0 to 24 cycles after the first descriptor beat of the round or 120 to 900 cycles after the doorbells. GENERATION must read the count of commits.
   * - ``commits_on_several_slots``
     - The same rounds on five slots and all four rings, with BF16, FP8 and layout-changing series. Each slot starts at a generation of its own (1, 11, 21, 31 and 41), so that a comparison with another slot's GENERATION shows. The slots are committed back to back or each at its own cycle.
   * - ``commit_cycle_sweep``
     - With fixed read latency, slot 3 is committed once per round at -3 to 12 cycles from the descriptor beat of a job on ring 0 that names the next generation, with a job on ring 1 naming the current one and a compress naming the current one, which is often running when the commit lands. The generations alternate head dimension and page size. The case prints the outcome of the three jobs per offset, and each job must be stale or match the model at its own generation.
   * - ``double_commit_sweep``
     - The same sweep with two COMMIT writes in a row on slot 4, so that the middle generation is active for four cycles. Jobs on three rings name the middle, the last and the first generation, and each must be stale or match the model at its own generation. The two commits share one configuration, because no shadow write fits between them.
   * - ``commits_against_slot_checks``
     - Jobs of 2, 8 and 16 query tokens race commits of slot 2 between configurations that accept and reject them: G=4 (64 rows) against G=8 (128 rows), a reserved PAGE code, and D=128, which is above MAX_HEAD_DIM on the smallest build. A job must be stale, or be rejected or run exactly as at the generation it names, so that validation and the computation take one configuration.
   * - ``commit_under_running_job``
     - A 256-token job appends two rows, and the slot is committed 0 to 300 cycles after its Q read. B responses come 700 to 800 cycles late, so the jobs behind it on its sequence and ring, and two compress commands of another slot, are held until after the commit. The appending job must succeed with its own configuration, and every held job must succeed when it names the new generation and be stale otherwise. Rounds alternate between a BF16 slot that changes head dimension and page size and an FP8 slot that changes its scales and quantization factors, so that the appended rows show which factors were used.
   * - ``commit_behind_full_completion_ring``
     - The host stops taking records from a completion ring of four entries, so that dispatch stops with the job table full. Both slots are committed then, and the host takes the records again. Every job that HEAD had not passed after the commits must succeed when it names the new generation and be stale otherwise, although some of their descriptors were read before the commits.
   * - ``enable_toggles``
     - Two stale jobs and an unknown opcode announced with ENABLE clear must not complete until ENABLE is set, and ERR_INFO and ERR_TAG must then name the last of their records. ENABLE is then cleared and set again 3 to 8 cycles before and after a doorbell and a commit, and -6 to 7 cycles around the descriptor beat of a lone job, with fixed read latency. No descriptor read may be issued and no job fetched after the clear may read its Q while ENABLE is clear, and a job counts as dispatched only outside the clear intervals when its outcome is checked. CYCLES must equal the cycles with ENABLE set since COUNTER_CLEAR, within two cycles per CTRL write.
   * - ``shadow_writes_under_jobs``
     - Random words with random byte strobes go to the shadow registers of slot 6 while 40 jobs of slot 6 run, and slot 7 is committed about 250 times per round, also with a COMMIT write without strobes. Every job must match the model at the active configuration, slot 6 GENERATION must not move and its shadow must read back as written (CFG masked to its fields). A configuration built in the shadow one byte at a time is then committed and used, and a job of the old generation must be stale.
   * - ``generation_wrap``
     - Slot 5 is committed 65,535 times with back-to-back writes on the APB pins, each with exactly one wait state, so that GENERATION reads 0xFFFF. Jobs run at 0xFFFF, and the commit to 0 is raced against queued jobs that name 0xFFFF and 0, on a paused ring and on running rings. After the wrap, 0 must run with the new configuration and 0xFFFF must be stale. The case takes about 200,000 cycles, so it runs under ``make regress`` only.

The wrap case is collected only when ``SK_REGRESS_SEEDS`` is set above 0, as the mix regression items are. You can run it alone with ``SK_REGRESS_SEEDS=1 python3 -m pytest -q dv/tests/test_config_race.py -k regress``.

Ring control cases
~~~~~~~~~~~~~~~~~~

``dv/tests/test_ring_control.py`` pauses, drains and aborts a ring while the job at its head is in each step of its life, and checks what the interface specification gives for that step (Descriptor rings, Failed and aborted jobs, Ordering). Most cases are built from rounds. In a round a head job and a job behind it are announced on one ring and bystanders on the others, the head job is held in one step by the memory model, the control is written, and the hold is released 300 cycles later. A job announced after the control is checked too.

Every job is compared with the model, and the case fails on a second record, on a JOBS_DONE count that differs from the descriptors announced, on ERR_INFO and ERR_TAG that do not name the last failing record in ring order, and on a ring that is not empty or still reads DRAINING or ABORTING at the end. The status an abort must give is taken from the bus log after the run. The abort takes effect at the clock edge that ends its APB write, and the distance to the job's last write response is counted in edges from that response's B handshake to this edge. The last write response is that of the job's outputs, LSE and new rows, all of which must have been issued:

.. list-table::
   :header-rows: 1

   * - Job at the abort
     - Required status
   * - A write not yet issued, or issued and not yet answered
     - aborted
   * - Last write response 16 or more edges before the abort, or the record offered on AW before the abort
     - the job's own status
   * - Last write response 0 to 15 edges before the abort
     - either

An aborted job must issue no transfer more than 16 cycles after the abort and none after its record, and its record must follow the last response of its KV reads, new-row reads, output writes and append writes. A pause must keep HEAD and every job not yet dispatched where they are. A drain must raise DRAINED only when every job announced before it has its record in the completion ring, and it must leave the ring paused with the job announced after it not started.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus and check
   * - ``control_of_queued_head``
     - The head job's descriptor read is held while the ring is paused, drained or aborted. Then, without a hold, the ring is paused 150 cycles after the doorbell and aborted 1 and 300 cycles after it, which falls before, during and after dispatch. Two jobs on a paused ring are aborted and must complete aborted, with their tags, while the ring stays paused. The case prints how many of the two were read ahead before the abort.
   * - ``abort_of_rejected_and_unreadable_descriptors``
     - An empty ring is drained and another aborted. A paused ring then holds an unknown opcode, a stale generation, a copy beyond half a frame, a descriptor whose read returns SLVERR and an attention job, and is aborted. The first three and the last must complete aborted, and the unreadable one with bus error and tag 0.
   * - ``repeated_requests_and_disabled_engine``
     - A second abort while the first is in progress must take the jobs announced between the two requests, and a second drain must move the recorded tail. With CTRL.ENABLE clear, an abort must still complete its queued jobs, and a drain must wait until ENABLE is set again. No descriptor of the aborted ring may be read before the abort, and none of the drained ring before ENABLE is set.
   * - ``control_of_hazard_held_head``
     - The head job reads a sequence whose appending job on ring 0 has its append B responses held, so the head job may not dispatch. After the release it must see the appended rows.
   * - ``control_during_control_reads``
     - The head job's table read, Q read or new-row read is held, which holds every control read behind it on ID 14. The record of an aborted job that appends rows must follow the return of its new-row read. A job of ring 0 on the same sequence joins the held table read of an aborted head job and must complete with success.
   * - ``control_with_kv_bursts_in_flight``
     - The head job's KV reads are held, then the ring is aborted without a hold 1 and 200 cycles after its first KV burst, while the bursts stream.
   * - ``control_during_softmax_and_value_work``
     - A 64-token job of 32 rows is caught after its last KV beat. A pause round measures the cycles from that beat to the first output write, and the ring is aborted at 0, 50%, 100% and 110% of that window.
   * - ``control_during_finalize_writes``
     - The head job's output writes are held at W for a pause, a drain and an abort, and at B for an abort.
   * - ``abort_swept_across_job_end``
     - The abort is swept in six steps from the first output write to past the record's response, as a pause round measured them.
   * - ``controls_at_random_moments``
     - A pause round measures the cycles from a doorbell to the record's response. Five rounds then pause, drain or abort a ring picked at random, at a moment picked at random in that span, from a fixed seed.
   * - ``control_with_record_waiting``
     - The head job's record waits with its W data held (pause, drain and abort), then with AWREADY held low (drain and abort). While AWREADY is low, the KV reads of the job behind it are held as well, so that its output writes cannot reach AW ahead of the record, and the case fails if another write waits at AW for 8 cycles.
   * - ``abort_with_records_waiting_for_ring_space``
     - The completion ring has four entries and is kept full. Eight jobs finish and wait for room, two more stay queued, and the ring is aborted. The eight must keep their own status and the two must complete aborted. A drain of jobs whose records have no room must not raise DRAINED until the host frees the ring.
   * - ``abort_of_invalidation_in_its_fence``
     - A job of ring 0 has its KV bursts held, and an invalidation of its sequence on ring 3 is dispatched, with an attention job behind it. Ring 3 is paused and aborted. The invalidation must not complete while the bursts are held, and must then complete with success and keep its fence (no KV burst issued before it may end after its record).
   * - ``control_on_two_rings_at_once``
     - Two rings with slowed KV reads get their controls in consecutive APB writes: abort and abort, drain and abort, pause and drain, pause and abort.
   * - ``abort_and_drain_together``
     - A draining ring is aborted, and an aborting ring is drained. Every job announced before the abort must complete aborted, a job announced between an abort and a drain must complete with success before DRAINED, and the job announced last must wait for PAUSE to clear.
   * - ``abort_with_copy_compress_and_invalidate``
     - A copy, a compress, an invalidate, a second copy and an attention job wait behind an append whose B responses are held, and then behind a copy whose reads are held. The ring is paused, HEAD is read and the ring is aborted. A dispatched command must complete with its own status and its data must match the model, and a queued one must complete aborted without a copy read or write.
   * - ``weights_rewritten_while_busy``
     - Every ring holds 32 single-page jobs (D=64, G=8) at the default memory timing, with weights 3, 1, 1 and 1, which are rewritten to 1, 0, 2 and 4 once 24 jobs have read their Q. The dispatch order is taken from the Q reads. Over two rounds before the rewrite (after six warm-up dispatches), and two rounds that start 12 dispatches after it, each ring's count must lie between one round less and one round more than its weight allows, and no ring may take more dispatches in a row than its weight. Every ring is then aborted, and a job that had not read its Q must complete aborted without an output write.

On 2026-12-21, with the RTL of a127af9 (three descriptors read ahead per ring) and the tests of c2554e5, ``SK_BUILD_DIR=build/sim python3 -m pytest -q dv/tests/test_ring_control.py dv/tests/test_queue_control.py dv/tests/test_cross_cases.py dv/tests/test_abort_cases.py -k small- -n 2`` passed all 46 items in 177 s of wall time, and the first three files with ``-k default-`` passed all 38 items in 203 s, on an 8-core machine shared with other runs. The ring control items took 109 s of item time on the smallest build and 177 s on the default build. In every abort of the first three files, a job with a write not yet issued or answered completed aborted, and a job whose last write response came 20 or more edges before the abort completed with its own status. One job fell inside the 16-edge window (the job behind the head job in ``abort_swept_across_job_end`` on the default build, 9 edges after its last response), and it completed with its own status because its record was already offered on AW. The window itself is swept by the abort cases and the dispatch rule cases. After the RTL of 1a5d744 (ring table, register and output store changes) was taken in, the same small-build command passed all 46 items again, in 263 s of wall time with the build, and the default-build command passed all 38 in 383 s with the build, with the same abort outcomes.

The first default run on this RTL stopped ``control_with_record_waiting`` on the cycle watchdog while AWREADY was held low, with no record offered on AW. With the KV reads of the job behind the head job held during that stage, the case passes on both builds, and its check for another write waiting at AW did not fire.

Descriptor read-ahead cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/test_read_ahead.py`` checks the read-ahead, HEAD, pause, drain and weighted round-robin rules of the interface specification (Descriptor rings) at the ports of ``sk_top``. Every job is compared with the model and must complete exactly once, and JOBS_DONE must equal the number of descriptors announced. At the end of every case the bus log must show each announced descriptor read exactly once, after its doorbell and in ring order, and no read of a ring slot that was not announced. Dispatch is taken from the first Q read of each job on the control read ID. This assumes that Q reads are issued in dispatch order, which the specification states only for an idle engine (DISPATCH_TO_Q).

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus and check
   * - ``weight_shares_single_page``
     - Every ring of 64 entries is kept at 24 announced BF16 decode jobs of one 16-token page (D=128, G=8) with 180-cycle read latency and reordering across IDs. The weights are 3, 1, 1 and 1, and then 1, 2, 4 and 8, written while every ring is backlogged. After eight dispatches are skipped at each start, 210 dispatches per weight set are counted. Each ring's share must lie within 5 points of its weight over the sum of the weights, no ring may take more dispatches in a row than its weight, and no ring may run out of announced descriptors.
   * - ``weight_shares_long_jobs``
     - The same with 1,024-token jobs and a backlog of 10 per ring. Every ring is aborted after the second window. This case runs in ``make regress`` only.
   * - ``round_robin_turns``
     - With descriptor reads answered after one cycle, every ring is paused and its heads are read ahead, PAUSE is cleared with CTRL.ENABLE clear, and ENABLE is set in one write. With weights 2, 3, 3 and 1 and 4, 1, 4 and 4 jobs, the first eight dispatches after reset must come from rings 0, 0, 1, 2, 2, 2, 3 and 0. Then ring 0 holds a descriptor with qtok 0, a job, a descriptor whose read returns SLVERR and a job, and ring 1 holds four jobs, both with weight 2. Ring 0 must dispatch one job per turn, because its rejected and unreadable heads take a dispatch of their turn.
   * - ``abort_with_descriptors_read_ahead``
     - A paused ring with six jobs, at most three of them read ahead, is aborted, and every job must complete aborted without a Q read while jobs announced after the abort wait for PAUSE. A ring with jobs dispatched on held pages and up to three more read ahead is aborted, and an abort is written with ENABLE clear over descriptors read ahead before ENABLE was cleared and descriptors announced after it. HEAD must then point past the recorded tail.
   * - ``drain_with_descriptors_read_ahead``
     - A drain is requested behind a head job whose KV reads are held, and five jobs are announced after it. DRAINED must follow the records of the three jobs up to the recorded tail, the ring must be left paused, and none of the five may read its Q before PAUSE is cleared, although they may be read ahead.
   * - ``pause_and_enable_hold_read_ahead``
     - A paused ring must read between one and three of its six descriptors ahead, keep HEAD at the first of them and dispatch none. With CTRL.ENABLE clear no descriptor read may start later than four cycles after the write, and nothing may dispatch. After ENABLE is set, dispatch must follow ring order. HEAD must move past a dispatched job whose KV reads are held, before its record, and STATUS.EMPTY must follow HEAD and TAIL.
   * - ``descriptor_read_error_among_others``
     - The third of five descriptors answers its read with SLVERR, once with the five announced together and once one at a time. It must complete with tag 0 and bus error and without a Q read, the other four must complete with success in ring order, and HEAD must end at TAIL.
   * - ``reads_below_tail_once``
     - Rings of 2, 4, 8 and 16 entries get one to three descriptors per doorbell until every ring has wrapped, sometimes with a repeated doorbell, with reads answered after one cycle so that a read beyond TAIL would show at once.
   * - ``base_and_size_change_on_empty_ring``
     - An empty ring is moved to a new BASE with 8 entries while HEAD is 3, and then to 4 entries while HEAD is 5. STATUS.EMPTY must stay set, the next descriptor must be read at the new BASE at HEAD mod 2^SIZE, and nothing may be read at the old BASE.
   * - ``generation_checked_at_dispatch``
     - Two descriptors are read ahead on a paused ring, and the slot is committed before PAUSE is cleared. The one that names the old generation must complete with stale slot, and the one that names the new generation with success.
   * - ``pause_and_drain_together``
     - PAUSE and DRAIN are written in one write and in two consecutive writes in either order, on a paused and on a running ring. With PAUSE set, nothing may dispatch, HEAD may not move and DRAINED may not rise. Every drain must end with PAUSE set and the job announced after it not started.
   * - ``drain_end_against_pause_write``
     - A write that clears PAUSE is swept over 14 cycles across the end of a drain, taken as the edge at which irq (DRAINED only) rises, and writes must end 0, 1 and 2 edges after it. A write that ends before that edge, at it or one edge later must leave PAUSE set, and a later one must clear it. STATUS is then read back to back across eight more drain ends, starting 0 to 7 cycles after the record's response. No read may show DRAINING and PAUSED both clear or both set, a read with DRAINING clear must return while irq is high, and a read with DRAINING set must begin its access phase before irq rises.

The specification does not give the number of dispatches over which a share is taken. The cases count 210, because in a window shorter than about 160 dispatches the partial last round of a ring with weight 8 can move its share by more than 5 points. ``round_robin_turns`` compares only the first eight dispatches with a fixed order, because the specification does not say whether a ring keeps its turn while the job table is full.

The read-ahead limit of three descriptors is checked only on paused rings and behind held jobs, where the number read ahead can be counted from the bus log. The rule that a completed descriptor counts as one dispatch is checked for rejected and unreadable descriptors, not for aborted ones, because an abort completes every descriptor up to its tail.

The long-job share case simulates about two million cycles on the default build, so it is collected only when ``SK_REGRESS_SEEDS`` is set, as ``test_read_ahead_regress[BUILD-weight_shares_long_jobs]`` with a wall-clock limit of four hours. On the smallest build both share cases run at D=64, the largest head dimension that build allows.

``SK_BUILD_DIR=build/sim SK_BUILD_JOBS=2 python3 -m pytest -q dv/tests/test_read_ahead.py -k small- -n 1`` passed 10 of the 11 items that ``make test`` collects on the smallest build, on 93f85d3 on 2026-12-21, and ``-k default-`` with ``-n 2`` passed the same 10 on the default build. ``drain_end_against_pause_write`` failed on both builds there. In the second STATUS poll, a read that returned at the edge at which irq rose showed 0x8, so DRAINING had cleared one edge before PAUSE was set and DRAINED was raised. The register bank now shows DRAINING until the edge that sets PAUSE (mutant row 150), and the case passed on the smallest build on daa769d and in the runs of ``make test`` that the README lists. The writes of the PAUSE sweep ended 1 edge before to 12 edges after the drain end, and each one left PAUSE as required. The run times below are from ``pytest --durations``, on an 8-core machine shared with other simulations and a synthesis run (load average 4 to 9).

.. list-table::
   :header-rows: 1

   * - Case
     - Default build
     - Smallest build
   * - ``weight_shares_single_page``
     - 98 s
     - 70 s
   * - ``weight_shares_long_jobs`` (``make regress``)
     - 1,199 s
     - 1,620 s
   * - ``round_robin_turns``
     - 6 s
     - 5 s
   * - ``abort_with_descriptors_read_ahead``
     - 167 s
     - 7 s
   * - ``drain_with_descriptors_read_ahead``
     - 5 s
     - 4 s
   * - ``pause_and_enable_hold_read_ahead``
     - 6 s
     - 5 s
   * - ``descriptor_read_error_among_others``
     - 4 s
     - 3 s
   * - ``reads_below_tail_once``
     - 6 s
     - 6 s
   * - ``base_and_size_change_on_empty_ring``
     - 7 s
     - 5 s
   * - ``generation_checked_at_dispatch``
     - 3 s
     - 3 s
   * - ``pause_and_drain_together``
     - 13 s
     - 8 s
   * - ``drain_end_against_pause_write``
     - 29 s, failed before the fix
     - 15 s, failed before the fix

Every share measured equals the weight over the sum of the weights, and the dispatch order repeats one round of the weights (for example 012300 for weights 3, 1, 1 and 1). No ring took more dispatches in a row than its weight, and no ring ran out of announced descriptors.

.. list-table::
   :header-rows: 1

   * - Jobs
     - Build
     - Weights
     - Dispatches per ring in 210
     - Shares
   * - 16 tokens
     - default
     - 3, 1, 1, 1
     - 105, 35, 35, 35
     - 50.0%, 16.7%, 16.7%, 16.7%
   * - 16 tokens
     - default
     - 1, 2, 4, 8
     - 14, 28, 56, 112
     - 6.7%, 13.3%, 26.7%, 53.3%
   * - 16 tokens
     - smallest
     - 3, 1, 1, 1
     - 105, 35, 35, 35
     - 50.0%, 16.7%, 16.7%, 16.7%
   * - 16 tokens
     - smallest
     - 1, 2, 4, 8
     - 14, 28, 56, 112
     - 6.7%, 13.3%, 26.7%, 53.3%
   * - 1,024 tokens
     - default
     - 3, 1, 1, 1
     - 105, 35, 35, 35
     - 50.0%, 16.7%, 16.7%, 16.7%
   * - 1,024 tokens
     - default
     - 1, 2, 4, 8
     - 14, 28, 56, 112
     - 6.7%, 13.3%, 26.7%, 53.3%
   * - 1,024 tokens
     - smallest
     - 3, 1, 1, 1
     - 105, 35, 35, 35
     - 50.0%, 16.7%, 16.7%, 16.7%
   * - 1,024 tokens
     - smallest
     - 1, 2, 4, 8
     - 14, 28, 56, 112
     - 6.7%, 13.3%, 26.7%, 53.3%

The 16-token shares come from the ``make test`` runs above. The 1,024-token shares on the default build come from ``SK_REGRESS_SEEDS=1 SK_REGRESS_BUILDS=default SK_BUILD_DIR=build/sim SK_BUILD_JOBS=2 python3 -m pytest -q dv/tests/test_read_ahead.py -k default-weight_shares_long -n 1`` on 93f85d3, which simulated 1.8 million cycles before the abort. On the smallest build they come from ``SK_BUILD_DIR=build/sim SK_BUILD_JOBS=2 SK_SIM_TIMEOUT=5400 python3 -m pytest -q dv/tests/test_read_ahead.py -k small-weight_shares_long -n 1``, which simulated 7.1 million cycles. That run took the case from ``make test`` before it moved to ``make regress``, with the same stimulus and window.

``weights_rewritten_while_busy`` passed on both builds (12 s default, 9 s smallest) and ``weighted_rings`` of ``test_queues.py`` passed on both (169 s default, 14 s smallest). The weights case dispatched 012300 before the rewrite and 3333012233330122 after it on the smallest build.

Dispatch rule cases
~~~~~~~~~~~~~~~~~~~

Seven rules of the interface specification decide how a control written over APB meets the work of a ring: the abort of a job whose output writes are in flight, the meaning of HEAD, the edge at which a CTRL write takes PAUSE and DRAIN, the edge at which a drain ends, a drain on a paused ring, the edge from which a commit is seen by a dispatch, and the Q reads of fully masked rows. ``dv/tests/test_dispatch_rules.py`` holds one case for each rule, and the table below also names the cases of other files that check the same rule under other stimulus.

Where a rule is stated at a clock edge, the case drives the APB transfer on the pins so that it ends at a chosen edge, and a watch on the pins confirms that edge. Edges are counted as the memory model counts cycles, so a handshake logged at cycle n completes at edge n + 1, and ``irq`` seen high in cycle n was raised by edge n. These cases run with fixed read latency and without stalls, and each run starts from reset, so that it repeats every edge of the reference run up to the control write.

A register read that ends at edge R returns the state of one of its two access-phase cycles, that is the state left by edge R - 2 or by edge R - 1. The specification does not say which. ``drain_end_edges`` therefore takes the lag from IRQ_STATUS against ``irq``, which rises at the edge that raises DRAINED, and requires the same lag of RING_CTRL and RING_STATUS. Both builds give a lag of 2, so a read reports the state left by the edge two before the one that ends it.

.. list-table::
   :header-rows: 1

   * - Rule (interface specification)
     - Case
     - File
     - Stimulus and check
   * - Abort: a job is aborted when the abort request arrives before its last write response, and keeps its own status when that response came at least 16 cycles earlier (Registers, descriptor rings)
     - ``abort_edge_after_last_response``
     - ``test_dispatch_rules.py``
     - A run without an abort gives the edge of the job's last output or LSE response. Runs from reset then end an abort write at every edge from 2 before to 17 after that edge. Before the response the job must be aborted, from 16 edges after it the job must succeed, and in between either status is accepted. The last response must fall on the same edge in every run.
   * - \
     - ``abort_with_every_output_issued``, ``abort_just_before_last_response``, ``abort_swept_after_last_response``, ``abort_swept_after_last_append_response``
     - ``test_abort_cases.py``
     - The same rule with random write timing, for output, LSE and append writes.
   * - \
     - ``abort_between_grant_and_dispatch``
     - ``test_abort_cases.py``
     - An idle engine with fixed 4-cycle memory runs one job (D=64, G=2, P=16) on ring 0, and the ABORT write of ring 0 ends 4 to 24 edges after the TAIL write, so that it meets the job before its grant, between the grant and its dispatch into the output store, and after that. The job must complete once with a status the rule allows, offer no read or write more than 16 edges after the abort, and a job on each context after it must match the model.
   * - HEAD: the oldest descriptor not yet dispatched or completed. Reading ahead never moves it, and it moves by one at dispatch or at a completion without dispatch (Registers, descriptor rings)
     - ``head_at_each_step``
     - ``test_dispatch_rules.py``
     - HEAD and STATUS.EMPTY are read while one job's descriptor read is held, while the descriptor is read ahead on a paused ring, while the job heads the running ring but is held by an append of its sequence whose B responses are held, after its Q read with its output responses held, and after its record. HEAD must stay at the job's index until the Q read and be one past it from then on. A descriptor with start above end must hold HEAD while its ring is paused and move it when it completes.
   * - \
     - ``pause_and_enable_hold_read_ahead``, ``abort_with_descriptors_read_ahead``, ``drain_with_descriptors_read_ahead``
     - ``test_read_ahead.py``
     - HEAD with several descriptors read ahead on paused, disabled, aborted and drained rings.
   * - PAUSE and DRAIN: a CTRL write takes PAUSE as written and DRAIN at the edge that ends its APB transfer, so a dispatch at that edge or later follows the written PAUSE (Registers, descriptor rings). DISPATCH_TO_Q = 9 (Registers, configuration slots)
     - ``pause_write_edge``
     - ``test_dispatch_rules.py``
     - A run without a CTRL write gives the dispatch edge, 9 edges before the edge that first samples the job's Q read on an otherwise idle engine. Runs from reset then set PAUSE by a write that ends at every edge within 2 of the dispatch edge and clear it 400 edges later. A write ending at or before the dispatch edge must hold the job until the clearing write and dispatch it at that write's edge, and a later write must leave the Q read on its reference edge. Further runs set PAUSE before the doorbell and clear it by a write ending at every edge from 2 before to 3 after the dispatch edge, and the job must be dispatched at the later of the write's edge and the dispatch edge.
   * - End of a drain: DRAINING clears, PAUSE sets and DRAINED[q] is raised at one edge, and a CTRL write clearing PAUSE that ends at that edge or the next leaves PAUSE set (Registers, descriptor rings)
     - ``drain_end_edges``
     - ``test_dispatch_rules.py``
     - One job is announced and drained at fixed edges after reset, with ``irq`` enabled for DRAINED of its ring alone, and a reference run gives the edge at which ``irq`` rises. Nine runs then read RING_STATUS, RING_CTRL and IRQ_STATUS back to back, starting one edge later in each run, so that every register is read by a transfer ending at every edge from 4 before to 5 after the ``irq`` edge. DRAINING (RING_STATUS and RING_CTRL bit 1), PAUSE (bit 0 of both) and DRAINED must each change exactly once and all in the same read, 1 or 2 edges after the ``irq`` edge. Seven more runs clear PAUSE by a write ending at every edge from 2 before to 4 after the ``irq`` edge. PAUSE must read 1 after the drain when the write ends at most one edge after the ``irq`` edge and 0 otherwise. The ``irq`` edge must be the same in every run.
   * - Drain on a paused ring: a drain on a ring with PAUSE set dispatches nothing and ends only in a cycle with PAUSE clear (Registers, descriptor rings)
     - ``pause_and_drain_edges``
     - ``test_dispatch_rules.py``
     - CTRL writes end at set edges: PAUSE and DRAIN in one write, and DRAIN then PAUSE and PAUSE then DRAIN (PAUSE kept set) 3, 4 and 6 edges apart. The ring holds one descriptor read ahead, two descriptors announced by a TAIL write three edges before, or none. While PAUSE is set, STATUS must show PAUSED and DRAINING, DRAINED must stay clear and HEAD must not move, also after every job dispatched before PAUSE has completed. After PAUSE is cleared, the drain must end with every job up to the recorded tail completed and PAUSE set again, and a job announced after the request must not start until PAUSE is cleared once more.
   * - \
     - ``pause_and_drain_together``, ``drain_end_against_pause_write``
     - ``test_read_ahead.py``
     - The same orders with register writes back to back, and a write that clears PAUSE swept over 14 edges around the end of a drain. PAUSE must read 1 when the write ends before the edge that raises DRAINED, at it or one edge later.
   * - Commit edge: a commit takes effect at the edge that ends its APB transfer, and a dispatch at that edge or earlier uses the old generation. DISPATCH_TO_Q = 9 (Registers, configuration slots)
     - ``commit_edge``
     - ``test_dispatch_rules.py``
     - A run without a commit gives the edge that first samples the job's Q read. Runs from reset then end a COMMIT at every edge within 4 of the dispatch edge (that edge minus 9), with a new configuration that differs in group, page, masks and scale. A commit before the dispatch edge must give stale slot, and a commit at or after it must leave the job on the old configuration, checked against the model. A second setup with another latency and ring checks the two edges around its own dispatch edge.
   * - \
     - ``commit_cycle_sweep``
     - ``test_config_race.py``
     - Commits swept around the descriptor beat, with jobs naming the current and the next generation.
   * - \
     - ``generation_checked_at_dispatch``
     - ``test_read_ahead.py``
     - A commit between the read-ahead and the dispatch of two descriptors decides their generation check.
   * - Q reads: every row 0 to R - 1 of a job that passes validation is read, fully masked rows and empty ranges included, and nothing else of the Q area (Query, output, LSE and new rows)
     - ``query_reads_of_masked_rows``
     - ``test_dispatch_rules.py``
     - Six jobs pass validation: causal and windowed jobs with some or all query tokens fully masked, an empty range of 64 rows, and 64 rows without a masked row. Masked rows and the area past row R - 1 hold NaN and infinity patterns. Every line of rows 0 to R - 1 must be read, no other line of the area, and masked rows must hold +0 outputs and an LSE of 0xFF800000. Jobs rejected for start above end or a stale generation must read nothing, and an empty-range job whose Q load waits behind a held ARREADY must still read every row.

The specification does not say how soon a drain of an empty ring ends. ``pause_and_drain_edges`` therefore accepts an empty ring whose drain ended before the PAUSE write that followed the DRAIN write.

``SK_BUILD_DIR=build/sim python3 -m pytest -q dv/tests/test_dispatch_rules.py -k default- -n 2`` and the same command with ``-k small-`` passed all fourteen items (the seven cases on both shipped builds) on the RTL of main 8943a5a on 2026-12-22. On the RTL of a127af9, before the fix in the register bank, DRAINING (RING_STATUS and RING_CTRL bit 1) changed one read earlier than PAUSE and DRAINED on both builds, so ``drain_end_edges`` failed there. The machine had 8 cores and was shared with other simulations and a synthesis, so the times below, taken from the cocotb report without the build, vary with the load.

.. list-table::
   :header-rows: 1

   * - Case
     - Default build
     - Smallest build
     - Outcome on both builds
   * - ``commit_edge``
     - 29 s
     - 13 s
     - stale slot for a commit up to 10 edges before the Q edge, the old configuration from 9 edges before it on, so the dispatch edge is exactly 9 edges before the Q edge
   * - ``abort_edge_after_last_response``
     - 50 s
     - 35 s
     - aborted up to 2 edges after the last write response, success from 3 edges after it on
   * - ``pause_write_edge``
     - 27 s
     - 13 s
     - a PAUSE write ending up to the dispatch edge held the job until the clearing write, which dispatched it at its own edge, and a write ending one or two edges later left the Q read on its reference edge. A clearing write dispatched the job at the later of its edge and the dispatch edge.
   * - ``drain_end_edges``
     - 28 s
     - 18 s
     - DRAINING, PAUSE and DRAINED changed in the read ending 2 edges after the ``irq`` edge. PAUSE stayed set for clearing writes ending from 2 before to 1 after that edge and was cleared from 2 after it on.
   * - ``pause_and_drain_edges``
     - 41 s
     - 20 s
     - every round as required. The empty ring drained before a PAUSE write 3, 4 or 6 edges later ended its drain before PAUSE arrived, and the job read ahead was dispatched before the PAUSE write in every DRAIN then PAUSE round.
   * - ``query_reads_of_masked_rows``
     - 12 s
     - 8 s
     - every Q line of rows 0 to R - 1 read, none outside, none for the rejected jobs
   * - ``head_at_each_step``
     - 3 s
     - 2 s
     - HEAD as required at every step

Fences under load
~~~~~~~~~~~~~~~~~

The cases of ``dv/tests/test_fence_load.py`` run invalidations while jobs, copies and appends keep the ports busy. They follow the host procedures of the interface specification (Translation and the invalidation fence). A block is copied to a new frame, its entry is rewritten, the sequence (or everything) is invalidated, and the old frame is filled with NaN and infinity patterns only after the invalidation's record. Every job is checked against the model and must complete exactly once. Every invalidation is checked on the bus log. No KV read or append write issued before its descriptor beat may end after its record write, and no transaction may touch a freed frame from the record write on.

A memory may answer a read with the data from before another master's write when the read was accepted first. Several cases model this for block-table lines. When the test rewrites an entry, every line read of that line that has not returned data yet is answered with the line as it stood before the rewrite, so a walk in flight brings back the old entry. The cases that do this print how many line reads were answered so.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus and check
   * - ``invalidations_back_to_back``
     - Two rounds, each with three moved blocks of four loaded sequences and a retired table whose sequence ID is reused. Seven invalidations, by sequence and all, are announced at once on rings 2 and 3, and the job on the new table is placed behind the invalidation of its ID on the same ring. In the second round every KV read is slowed by 800 cycles, so that the fences overlap. FENCE_LAST must not exceed the longest window of the batch, and FENCE_MAX must never fall.
   * - ``job_right_behind_invalidation``
     - A 512-token table is cached, and its sequence ID is then given a new table with other data. The invalidation (by sequence or all) and a job on the new table are announced with one doorbell on the same ring, on an idle engine and beside an 8-row job. The job must give the model's outputs for the new table.
   * - ``drain_with_fences_open``
     - Three invalidations are announced on ring 2 while slow jobs run on rings 0 and 1, and a drain of ring 2 is requested at once. DRAINED[2] must not be seen before the record writes of the three invalidations.
   * - ``invalidation_across_lookahead``
     - Six overlapping jobs of one 640-token sequence are queued on one ring, so that the fetch runs ahead across page and job boundaries, and its table line reads are slowed by 400 cycles. Seven blocks ahead of the fetch are moved one at a time at random gaps, some with invalidate all. The job after the moves must read every new frame.
   * - ``invalidation_under_slow_appends``
     - A job appends 16 rows across a page boundary while its write responses are slowed by 1,500 cycles, or its W data or B responses are held for 1,200 cycles. Another block of the sequence is moved and invalidated while the row writes are open, and at least one of them must be open at the descriptor beat. The sequence is then read back.
   * - ``fence_with_many_bursts_open``
     - Two jobs append 16 rows each at the largest head dimension of the build, with KV reads slowed by 600 cycles and write responses by 1,500 cycles. An invalidation (all, then by sequence) arrives while the append writes and KV reads are open, and its record must follow all of them.
   * - ``stale_walk_cut_by_invalidation``
     - A cold job and a second job on the same line walk a table line whose read is slowed by 400 cycles. The entry of one block is rewritten under the walk, which returns the old entry. The invalidation's descriptor beat is held until 0 to 20 cycles after the line data. The job after the fence must read the new frame and never the freed one.
   * - ``growth_under_stale_walk``
     - A sequence grows into block 6 while a slow walk of its line is in flight, and that walk returns the line with block 6 still invalid. A job that needs block 6 is announced 0 to 200 cycles later and must succeed, because a lookup answered by an invalid entry reads the line once more.
   * - ``walk_error_behind_invalidation``
     - The line read of a cold job answers SLVERR, and an invalidation (of the same sequence, another one or all) has its descriptor beat 0 to 4 cycles after the error. The job must complete with bus error, and a job after it must walk the line again and succeed.
   * - ``sequence_fence_across_heads``
     - One sequence has tables for five layer and KV head pairs, beside two other sequences that share some of these pairs. Blocks are moved under load and invalidated by sequence or all. After the record, no old frame of any layer or head of the invalidated sequence may be read.
   * - ``format_remap_between_jobs``
     - Two blocks of one sequence go from BF16 to compressed (by the compress command), to FP8 and back to BF16, each step by the host procedure. The jobs over compressed and restored BF16 pages must give outputs bit-identical to the first job, the BF16 job over FP8 pages must fail with format mismatch, and FP8 jobs over the FP8 blocks alone must match the model.
   * - ``format_remap_during_job``
     - A long job reads 64-token pages with KV reads slowed by 300 cycles, and one block is changed and invalidated in each round. A block three ahead of the fetch goes to FP8, the block being read goes from BF16 to compressed, a compressed block being read is moved one line longer, and a compressed block being read is moved unchanged while only the K reads are slowed, so that the V plane runs ahead. The job may complete with the model's outputs or with format mismatch, except after the unchanged move, which must succeed.
   * - ``entry_freed_during_job``
     - The entry of a block three ahead of the fetch, or of the block being read, is rewritten as invalid on BF16 and compressed pages. The job may complete with the model's outputs or with invalid translation, and the job after it must fail with invalid translation.
   * - ``migration_in_decode_target_run``
     - The decode run of the utilization target (D=128, G=8, 16-token pages, eight sequences on two rings) runs without migration, then with one page in four and one page in two migrated on a third ring, four at a time. Outputs must be bit-identical to the run without migration. Utilization, the decode span and the fence latency are printed as FIGURE lines. ``make test`` runs 160-token contexts. ``make regress`` adds the 1,024-token contexts of the target as ``test_fence_load_regress`` on the default build.

Bus error and memory timing cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/test_bus_errors.py`` answers one beat of each AXI client with an error response, and it runs jobs against read latencies and channel holds far outside the default memory timing. Every job is checked against the model and must complete exactly once. The statuses come from the interface specification (Status codes, Failed and aborted jobs and Ordering).

The error cases share one procedure. A subject job is first run without an error, and its bursts on the bus log give the first beat of the client's first burst, a middle beat of a middle burst and the last beat of the last burst. The same descriptor is then announced again with a new tag, once per position, while a 96-token decode of another sequence runs on ring 1 in the other context. The middle position runs alone. The memory model answers the chosen beat of the first burst that reaches it with SLVERR or DECERR. A read burst fails only on that beat, which carries 0xA5 in every byte instead of the memory's data, and a write burst fails as a whole. The two responses alternate between positions and clients, and with ``+sk_bus_cross=1`` every position gets both. The following is required for every trial:

- The failing burst must have the shape seen in the clean run and carry the error on the intended beat, or else the case was not produced.
- The job must complete with bus error, ERR_INFO, ERR_TAG and the ERROR interrupt must name it, and the decode on ring 1 must succeed and match the model bit for bit.
- No burst of the failed job may be offered more than 64 cycles after the failing burst ended, or after the job's record. The 64 cycles cover requests that the job had prepared before the response arrived, because the specification gives no figure.
- Every KV read, new-row read and write of the job must have ended before its record is issued.
- After the last position, the job must run again without an error and succeed. After the table line errors this run takes no invalidation, so a line installed from a failed read would show.

The error trials run with 40 to 64 cycles of read latency and 8 to 32 cycles of write response latency to keep them short.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus and check
   * - ``descriptor_and_table_line_errors``
     - Three decodes are announced with one doorbell, and the read of the first, the second or the third descriptor fails. That descriptor must complete with tag 0 and bus error at its own ring index, and the other two must succeed. Then the three block-table lines of a 282-token decode fail in turn, with the sequence invalidated before each run so that its lines are read again.
   * - ``query_and_new_row_errors``
     - A step with 48 query rows and 12 new rows that cross a page boundary loses a beat of its Q rows, then of its new rows.
   * - ``kv_read_errors``
     - A decode over 282 tokens loses a beat of its K plane on read port 0, then of its V plane on read port 1.
   * - ``output_and_lse_write_errors``
     - The step of ``query_and_new_row_errors`` gets an error response to one of its output bursts, then to its LSE burst.
   * - ``append_write_errors``
     - The same step gets an error response to one of its row bursts. The appended rows are read back afterwards.
   * - ``errors_with_slow_bursts_in_flight``
     - The first K beat of the decode fails while every other KV burst of the job is answered 2,000 cycles later. Then the first row burst of the step gets DECERR while the responses to its other row bursts come 2,000 cycles later. The record must wait for all of them.
   * - ``copy_and_compress_errors``
     - A copy of a whole BF16 page loses a beat of a copy read (read port 1, ID 15), then gets an error response to a copy write (ID 3). A compress of the same page follows with the same two errors. Every copy write must have its response before the record. The case logs how many copy bursts follow the error, and ``test_command_errors.py`` (Command error cases) checks them against the stop rule that the specification now gives for commands. Both raw planes of the destination frame count as unspecified after a failed command.
   * - ``record_write_errors``
     - Three jobs complete together, and the write of the first, the second or the third record gets an error response. Exactly one record write must fail, CRING_TAIL must still pass it, and the host takes the record from the beat that was sent, which must match the model. Four more jobs must then complete.
   * - ``read_latency_extremes``
     - A decode and an appending step on every ring and a page copy run with every read answered one cycle after its address. Then the same traffic on two rings runs with latencies spread over 1 to 2,000 cycles, and the longest latency on read port 0 must reach 1,000 cycles.
   * - ``channel_holds``
     - The same traffic runs three times. RVALID is held low for 5,000 cycles while both read ports have bursts open, then WREADY while the engine offers write data, then BVALID while writes wait for responses. No handshake may occur on the held channel, and every record must follow the responses of its job's output and LSE writes.
   * - ``interleaved_beats_every_id``
     - The same traffic over 240-token sequences runs with 150 to 250 cycles of read latency, and every read beat comes from another burst than the one before whenever another burst is ready. On read port 0 the KV IDs and ID 14, and on read port 1 the KV IDs and ID 15, must each take part in the interleaving, with a burst broken up by another ID or with a beat that breaks up another burst.

``make regress`` also collects ``test_bus_errors_cross_regress``, which runs the seven error cases that alternate the responses with both responses at every position.

``python3 -m pytest -q dv/tests/test_bus_errors.py -n 2`` ran the 22 items (11 cases on both shipped builds) on the RTL of 66ac9bf on 2026-12-21, in 574 s of wall time on a machine loaded to 14 to 18 by other runs. The cases simulated 13,000 to 26,000 cycles on the default build and 14,000 to 70,000 on the smallest build. Three items failed, because a failed job went on issuing requests. After an error on the first beat of the first Q or new-row burst, the job still issued the control reads it had handed to the read channel, 100 to 480 cycles after the failing burst. After an error response to an output or LSE burst, the job still wrote the rest of its output, up to 1,500 cycles later. The read channel now drops a cancelled context's requests that have not reached AR, and finalize stops offering a job's bursts once one of its own writes fails. Errors on K, V, table line and row writes stopped the job's requests within the allowance before these fixes, and every record followed the job's last data transfer. The engine reads one descriptor and one table line per burst, so for these clients the three positions are three single-beat bursts. A record is one beat, and the LSE of 48 rows is one burst of three beats. A failed copy or compress goes on with up to four copy bursts after the error, which the specification does not forbid.

Command error cases
~~~~~~~~~~~~~~~~~~~

A copy or compress command that meets an error response must stop by the rule that the interface specification gives for it (Failed and aborted jobs, Ordering). ``dv/tests/test_command_errors.py`` checks this rule with one failing read beat or write burst per trial. A clean run of the command first gives its bursts on the bus log (copy reads on read port 1 with ID 15, copy writes with ID 3). The command is then announced again on ring 0 with a new destination frame, once a 1,024-token attention job on ring 1 has started its KV reads, so that the other context runs across the error. The memory model answers one beat of the chosen read burst with SLVERR or DECERR and 0xA5 in every byte, or it answers the chosen write burst as a whole.

The error goes on the first beat of the first burst, a middle beat of the middle burst, or the last beat of the burst three quarters of the way through the command, and on a write the whole burst fails. The last beat of the last burst has a case of its own. A compress that falls back to raw planes reads and writes every line twice, so its error is armed only after the earlier bursts over the same line have been accepted.

A trial fails when any of the following is seen:

- the error lands on another burst or beat than the clean run gave, in which case the trial was not produced,
- a read or write address of the command is offered (VALID raised) more than 64 cycles after the error handshake, which is the failing read beat or the B response,
- an accepted write burst lacks W beats or its response, or a read burst lacks its last beat,
- the command does not complete exactly once, with bus error and its own tag, or its record is offered before the last response of its bursts,
- ERR_INFO, ERR_TAG or the ERROR interrupt do not name the command,
- the attention job does not run across the error (first KV read before it, record after it), or it differs from the model in any bit,
- the next short copy (40 K and 24 V lines) or, after a compress, the next compress of the same source, fails or differs from the model.

The last check shows that no later destination holds a beat of the failed command. The model completes a failed command with bus error and treats its whole destination frame as unspecified, and the bus memory is compared with the model's at the end of every case. Note that the interface specification gives no values for word 3 of a failed compress record (result_format, k_lines and v_lines), so the cases do not check that word.

The copy moves both planes of a frame (512 lines each). The compress slot has D=128 (64 on the smallest build), G=1 and P=64, and its source holds normally distributed BF16 values. The fallback source holds random bit patterns without NaN or infinity, which no Rice stream shortens.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus and check
   * - ``copy_read_errors``
     - Six trials on copy reads, one per position and response, then a clean copy.
   * - ``copy_write_errors``
     - The same on copy writes.
   * - ``compress_read_errors``
     - The same on compress reads.
   * - ``compress_write_errors``
     - The same on compress writes.
   * - ``errors_on_the_last_transfer``
     - The last read beat and the last write response of a copy and of a compress, where nothing is left to stop. The responses alternate.
   * - ``errors_with_ready_held``
     - AWREADY is held low from the address handshake of the failing burst until 200 cycles after its response, on the first copy write. ARREADY of read port 1 is held the same way on a middle compress read, in the V plane.
   * - ``compress_fallback_errors``
     - A compress that falls back to raw planes fails at each position of its reads and of its writes, in the compressed pass and in the raw pass. The responses alternate.
   * - ``copy_after_raw_fallback``
     - A short copy follows a clean compress that fell back to raw planes, and then one whose first read failed.

The interface specification gives the same stop rule for an aborted attention job, and ``dv/tests/test_abort_write_hold.py`` checks it while the job's writes wait for AWREADY. The job on ring 0 has 64 rows (8 query tokens, G=8) over 48 tokens with D=256 (64 on the smallest build), and a 160-token decode of another sequence runs on ring 1 in the other context. A clean run of the same job gives the order of its write bursts, which is the LSE burst and then the output bursts on both builds. The write port model then holds AWREADY low as soon as the job has had a set number of addresses accepted, so that the hold starts on the LSE burst (``hold_on_lse_burst``), before the first output burst (``hold_before_first_output_burst``) or between two output bursts (``hold_between_output_bursts``). The ring is aborted 40 cycles after the job's next address is offered, and AWREADY is released 300 cycles after the abort. The job must complete aborted, and its offered address must stay offered through the hold. It may offer no other write address more than 16 cycles after the abort, as in the ring control cases, and none after its record. Every burst it issued must have all its data beats and its response before the record. In ``hold_across_kv_read_error`` AWREADY is held from the job's start, the first beat of its K plane fails with SLVERR, and the ring is aborted 100 cycles after that beat. That job failed before the abort, so it must keep bus error and offer no write address later than 64 cycles after the error. In every case the decode on ring 1 must match the model bit for bit, and a job announced on ring 0 after the abort must succeed.

Both files were run on the RTL of a127af9 on 2026-12-21 with ``SK_BUILD_JOBS=2 python3 -m pytest -q <file> -k "small-" -n 2``, and with ``-k "default-"`` for the default build, on an 8-core machine shared with other runs (load average 10 to 12). The times are the simulator's real time from the cocotb summary.

.. list-table::
   :header-rows: 1

   * - Case
     - Smallest build
     - Default build
   * - ``copy_read_errors``
     - passed, 57 s
     - passed, 35 s
   * - ``copy_write_errors``
     - passed, 61 s
     - passed, 36 s
   * - ``compress_read_errors``
     - passed, 50 s
     - passed, 63 s
   * - ``compress_write_errors``
     - passed, 52 s
     - passed, 44 s
   * - ``errors_on_the_last_transfer``
     - passed, 52 s
     - passed, 39 s
   * - ``errors_with_ready_held``
     - passed, 19 s
     - passed, 18 s
   * - ``compress_fallback_errors``
     - passed, 54 s
     - passed, 69 s
   * - ``copy_after_raw_fallback``
     - passed, 17 s
     - passed, 16 s
   * - ``hold_on_lse_burst``
     - passed, 20 s
     - passed, 18 s
   * - ``hold_before_first_output_burst``
     - passed, 18 s
     - failed, 21 s
   * - ``hold_between_output_bursts``
     - passed, 21 s
     - failed, 19 s
   * - ``hold_across_kv_read_error``
     - passed, 7 s
     - passed, 8 s

In the 37 command error trials of each build, the default build offered no copy address after the error handshake, and the smallest build offered one, 3 cycles after it. The record was offered 11 to 448 cycles after the error on the smallest build and 11 to 723 cycles on the default build. In the write-hold cases the engine sent the data beats of the held burst ahead of its address, 44 cycles before the abort, which AXI allows. On the default build the two failing cases held a 24-beat output burst that ends at a 4 KiB boundary. Once it was accepted, the engine offered the 40-beat burst that continues the same output past the boundary, 301 cycles after the abort, although its address had not been offered when the abort arrived. On the smallest build the held burst was the job's last write in both cases. The aborted job's record came 600 to 2,000 cycles after the abort, and its cycles field was within 4% of the clean run's, so the abort did not shorten the rest of the job's work.

The same runs were repeated on the RTL of 8943a5a, which changes the queue, register and Q store units. All twelve smallest-build items passed, and the four write-hold cases on the default build gave the same results. The two failing default-build cases are listed in ``dv/known_issues.txt`` until the output writer stops the remainder of a split burst. With the hold moved one burst later, onto the 40-beat second part of a split output burst, the default build offered nothing of the job after the abort.

Codec and arithmetic limits
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/test_codec_limits.py`` drives compressed pages and the datapath to the edges of the page formats and of the arithmetic. Every job is compared with the model, and every descriptor must complete exactly once with the status that the interface specification gives. Where the specification or Arithmetic fixes a result outright (a masked row, a NaN row, a single token of weight 1.0, a flush or an overflow), the case also checks that result by hand, so that the model cannot hide a shared mistake.

Streams that the model's encoder would not make are built in the test file from the rules of the interface specification (Compressed BF16): the Rice parameter from the running sums, the word order of the lanes and the padding. ``test_stream_rules`` checks, without a simulator, that these streams equal the encoder's for canonical codes and that the model decodes the others back to the original planes.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus and check
   * - ``escape_on_every_element``
     - A block of each sequence holds K and V planes in which every element of every lane takes the 24-bit escape code, at D=64, P=16 and at the largest head dimension of the build with P=64 (1.5 times the raw plane, with lines exactly full). The entry gives the stream's own line count, one line less in K, one line more, and on the smaller page also one line less in V and 4,095 lines (half frames of 256 KiB). Short planes must fail with decode error and the others succeed, for a job over the whole sequence, a job inside the block and a job past it. The bus log must show every line of a successful plane read and no line read past the entry's count.
   * - ``rice_parameter_limits``
     - Planes from the encoder in which every exponent delta is zero (the parameter stays at 0 from step 4), exponents jump by 4 to 7 and back (escapes and 16-bit codes at parameter 0), exponents alternate 128 apart (the parameter stays at 7), and planes of +0 and -0 (the parameter starts at 7 and decays). Each plane is also given with ones after the last code of every lane and in the padding, and with escapes forced in some lanes so that lanes take words at very different rates. The entry gives the exact count, one line more and one line less, and for the zero-delta planes also 3 lines. Short planes must fail with decode error.
   * - ``compress_special_values``
     - Five blocks at D=64 and D=128 hold NaN payloads, infinities, subnormals, both zeros, the largest finite values, exponents alternating 1 and 254, 0 and 128, 0 and 255, and every pattern with exponent 0 or 255. The compress command must write the encoder's stream bit for bit into frames marked with 0xA5, or the raw planes where a stream is longer, with the format and line counts in the record. The same queries are run over the raw and the compressed pages, and the outputs and LSE must be bit-identical.
   * - ``compress_length_boundary``
     - Planes whose streams take exactly the raw plane length and one line more, in K, in V and in both, at D=128, P=32 and on the largest page of the build. A stream of the raw length must stay compressed and a longer one must fall back to BF16 with 2PD/64 lines in the record. An FP8 slot of the same shape must give the same records, because compress reads BF16 planes. Every page is then decoded.
   * - ``decode_with_interleaved_reads``
     - Blocks of escape codes, mixed lanes, zero deltas and canonical codes are decoded while read data interleaves across IDs, read port 0 answers after 40 to 200 cycles and read port 1 after 100 to 250 cycles with 30% RVALID gaps and 20% ARREADY stalls. Jobs on all rings overlap with jobs over a second sequence whose V plane is one line short in one block, which must fail with decode error, and on the larger page with two compress commands.
   * - ``fp8_limits``
     - FP8 slots with a score factor that overflows, one that rounds below the normal range, subnormal K and V scales, an infinite K scale with a NaN V scale, and unit scales, over codes at ±448, the smallest subnormals, -0 and NaN codes on a token that one job masks. Each slot appends values that saturate, overflow, flush or are NaN, with inverse scales of 2^127, -1, 2^-126, a subnormal and NaN. With a NaN inverse scale every stored code must be 0x7F, and with a subnormal one every code must be 0x7F for an infinity or NaN and a zero of the value's sign otherwise. Rows before the range must stay masked whatever the scales.
   * - ``score_overflow``
     - Score factors of 0.18, 2^120 log2(e), 0, -1.44, NaN and infinity, with queries of 2^60 against K rows of ±2^100, and V of the largest finite values. A row whose only token scores minus infinity must be flagged masked with +0 outputs and an LSE of 0xFF800000. A single token must give its V row, 16 equal weights over the largest values must give infinities, and columns of equal weights over ±2^-126, ±1 and -0 must give -0 or +0 where the mean flushes, -2^-126 where it stays normal, and +0 where it cancels or sums -0. An infinite O meeting a later tile maximum 64 higher must stay infinite, and 256 higher (alpha of +0) must turn NaN.
   * - ``single_unmasked_token``
     - Causal slots with a window of one token, over BF16, compressed and FP8 pages, and one-token ranges. Every row sees one token, so its output must be that token's V row, with subnormals and -0 as +0 and NaN as 0x7FC0. Tokens whose K is all -0 score -0 against positive queries, and their LSE must be +0, because log2(1.0) is +0. FP8 V codes of ±1.0 with V scales 0x7F7F8000 and 0x7F7F7FFF must give ±infinity (a tie that carries out of the exponent) and 0x7F7F or 0xFF7F.
   * - ``special_operands``
     - A sequence and a copy that adds NaN and infinity in K and V, with query rows that hold NaN, infinity, +0, -0 and subnormals. A NaN query row must give 0x7FC0 outputs and an LSE of 0x7FC00000. Rows of zeros and subnormals must give equal results. Ranges that mask the special tokens must give the clean sequence's results, outside the V columns they reach.
   * - ``masked_row_lse``
     - Empty ranges inside a block and past compressed blocks, causal rows before the range, a window over tokens that score minus infinity, FP8 scores that overflow to minus infinity, and NaN and infinite queries in masked rows. masked_rows must equal the mask the rules give, and every masked row must write +0 outputs and an LSE of 0xFF800000.

No case found a design fault. ``python3 -m pytest -q dv/tests/test_codec_limits.py -n 2`` passed all 23 items (the ten cases on both shipped builds and the three stream checks) with the test file of 39d608c on 2026-12-21, in 671 s of wall time and 464 s of CPU time on an 8-core machine shared with other runs (load average about 15). The ten default-build items took 238 s of CPU time together. The wall times below are the simulator's real time from the cocotb summary under that load. The CPU time of the default-build items was about 40% of the sum of their wall times. ``decode_with_interleaved_reads`` and ``escape_on_every_element`` also passed with ``SK_SEED=2`` and ``SK_SEED=3``, which change the memory's latencies and reordering.

.. list-table::
   :header-rows: 1

   * - Case
     - Default cycles
     - Default wall time
     - Smallest cycles
     - Smallest wall time
   * - ``escape_on_every_element``
     - 26,127
     - 108 s
     - 57,020
     - 57 s
   * - ``rice_parameter_limits``
     - 17,879
     - 84 s
     - 55,867
     - 77 s
   * - ``compress_special_values``
     - 17,611
     - 82 s
     - 20,497
     - 24 s
   * - ``compress_length_boundary``
     - 24,015
     - 90 s
     - 37,141
     - 49 s
   * - ``decode_with_interleaved_reads``
     - 17,226
     - 77 s
     - 47,040
     - 58 s
   * - ``fp8_limits``
     - 17,472
     - 67 s
     - 42,575
     - 48 s
   * - ``score_overflow``
     - 12,598
     - 47 s
     - 25,123
     - 31 s
   * - ``single_unmasked_token``
     - 16,289
     - 70 s
     - 52,507
     - 66 s
   * - ``special_operands``
     - 6,395
     - 23 s
     - 12,886
     - 11 s
   * - ``masked_row_lse``
     - 11,304
     - 45 s
     - 31,381
     - 40 s

Shapes and limits
~~~~~~~~~~~~~~~~~

The cases in ``dv/tests/test_shape_limits.py`` drive jobs at the edges of what the descriptor fields, the slot registers and the ring registers allow. Every job is run through the reference model when it is announced, and its record, outputs, LSE and appended rows are compared with the model bit for bit. At the end every job must have exactly one record and the whole bus memory must match the model's. Each case prints one line per phase. On the smallest build the head dimension drops to 64 (``head_dim_for_build``), and every other shape stays the same.

.. list-table::
   :header-rows: 1

   * - Case
     - What it does and checks
   * - ``sixty_four_rows_across_pages``
     - Runs 64-row jobs (G=16 with 4 query tokens) and 16-row jobs (G=1 with 16 query tokens) at D=256 on 64-token pages. The causal edge, the window edge or both cross the page edges at 64, 128, 192 and 256, and some rows see no token. Two appends of 16 rows straddle a page edge and are read back by a later job on the same ring.
   * - ``odd_groups_and_row_counts``
     - Uses groups of 3, 5, 7, 13 and 15, which give 7 to 63 rows, with causal masks, windows of 1, 7 and 20 tokens and every page size. One append covers its whole range, so the job sees only its own new rows, and a 64-row job appends 16 rows across a page edge.
   * - ``range_edges_within_a_page``
     - Moves the start over every row of a page on 16- and 64-token pages, and the end over every row of a 16-token page and every other row of a 64-token page. Single-token ranges sit on both sides of the page edges for all three page sizes, once seen by a causal query and once masked by it.
   * - ``long_context``
     - Reads a 4,096-token context at D=64 with two jobs of 4 rows. One is causal from the last two tokens (G=2), and the other has 4 query tokens and a window that covers a third of the context.
   * - ``longest_context``
     - Runs the same two jobs with 16 rows each (G=8 and 16 query tokens) over 16,384 tokens at D=128. This case runs only in ``make regress``.
   * - ``positions_near_the_top_of_the_field``
     - Places ranges just below the last logical block of the 32-bit position space (P=16 and P=64). Query positions run past 2^32, a window of 2^32 - 1 is used, and an append ends at the last block. The block-table entries lie beyond a carry into address bit 32, and blocks whose low bits match are read in between. An append that would pass 2^32 and a start above the end must be rejected with bad descriptor.
   * - ``last_block_of_the_field``
     - Reads ranges that end at 0xFFFFFFFF, in the block that holds token 2^32 - 1 (both page sizes), and appends the rows up to 2^32 - 2.
   * - ``fields_at_their_maxima``
     - Interleaves five contexts whose sequence (0xFFFF), layer (0xFF) and KV head (0xFF) differ only in their top bit, so they share every cache set, using tags 0, 1, 0xFFFE and 0xFFFF, slot 7 and ring 3. It then moves block 0 of sequence 0xFFFF and invalidates that sequence. After that every context is read again and the old frame is poisoned. A failing job with tag 0xFFFF must leave ERR_INFO at 0x304 and ERR_TAG at 0xFFFF.
   * - ``addresses_at_the_top``
     - Sets KV_BASE to 0xFFFF000000000000 and gives a context frame 0xFFFFFFFF as its last page, so its V plane ends at 2^64, then appends into that page. Descriptor ring 0 is moved so that its last entry ends at 2^64 and is carried over its wrap. The LSE, the output rows, the Q rows, the new rows and a block-table line are each placed at 2^64 in turn.
   * - ``frame_shift_at_its_maximum``
     - Sets FRAME_SHIFT to 63 with KV_BASE 0, so the two frames sit at 0 and 2^63 and each V plane lies 2^62 above its K plane. It reads across both frames and appends into the second.
   * - ``smallest_rings``
     - Runs 48 attention and invalidation descriptors on four rings of two entries (ring 1 with SIZE 0, which acts as 1) and a completion ring of two entries. Ring indices must alternate between 0 and 1. HEAD, CRING_TAIL and JOBS_DONE must match the host at the end.
   * - ``largest_rings``
     - Places 600 short descriptors and one attention job on each of two rings of 65,536 entries (ring 1 with SIZE 31, which acts as 16), with a completion ring of 65,536. HEAD and CRING_TAIL are checked at the end.
   * - ``largest_rings_wrap``
     - Pushes 65,836 short descriptors and nine attention jobs through a ring of 65,536 entries and a completion ring of the same size, so both 16-bit indices wrap. This case runs only in ``make regress``.


The short descriptors of the ring cases carry unknown opcodes (bad descriptor) or invalidate all. They are read with a latency of 2 cycles, so thousands of them pass in a few hundred thousand cycles. ``make regress`` collects the two long cases (``test_shape_limits_regress``) once per build in ``REGRESS_BUILDS`` whenever ``SEEDS`` is above 0.

On the RTL of 66ac9bf two cases stopped on checker assertions, and both were faults of the checkers, not of the design. The page decoder checker formed the end of the last logical block in 32 bits, so ``last_block_of_the_field`` stopped when the first job read the block that ends at 2^32. The write-response checker of the finalize arbiter compared two 16-bit counts that wrap, so ``largest_rings_wrap`` stopped near the 65,536th record. Both checkers compare exactly now, and ``last_block_of_the_field`` passes on both builds with its outputs equal to the model's.

Cross cases
~~~~~~~~~~~

``dv/tests/test_cross_cases.py`` combines ring control, slot commits, decode errors and bus errors at the top level, where the earlier cases took them one at a time. Every job is compared with the model, and every descriptor must complete exactly once with the status that the specification gives for the stimulus. A dispatched attention job of an aborted ring follows the rule of the ring control cases above, unless it fails on its own, in which case it may complete with its own status. Every case runs on both builds.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus and check
   * - ``commits_against_abort_drain_and_pause``
     - Slot 1 cycles through three configurations while ring 2 is paused, toggled, drained and aborted. Jobs held by PAUSE across a commit must complete with stale slot. Jobs that race a commit must run with the configuration of the generation they name or complete with stale slot, and stale slot only when a commit fell between their doorbell and their record. Jobs announced after a drain request or an abort wait for PAUSE to clear, and jobs still queued when the ring was paused and then aborted must complete aborted, not stale.
   * - ``abort_of_rejected_descriptors_with_engine_disabled``
     - With CTRL.ENABLE clear, ring 1 holds a stale attention job, a stale compress, an unknown opcode, a copy above half a frame, a valid job, a copy and an invalidation. None may complete until the ring is aborted, and then all must complete aborted while ENABLE is still clear. Jobs announced after the abort wait for ENABLE. No descriptor may be read before the abort, and none announced after it before ENABLE is set.
   * - ``abort_of_paused_ring_with_drain_waiting``
     - Three jobs are queued on a paused ring, a drain is requested, and the ring is aborted while the drain waits. The jobs must complete aborted, and DRAINED must not be raised while PAUSE is still set.
   * - ``abort_over_unreadable_descriptor``
     - Three descriptors are placed on a paused ring with every read of the middle one answered with SLVERR, and the ring is aborted. The outer two must complete aborted, and the middle one with bus error and tag 0.
   * - ``compress_against_commit_and_abort``
     - Compress commands naming the old and the new generation of a slot are held by PAUSE across a commit that changes the page size. They must complete with stale slot or compress with the new configuration. Compresses queued on a paused ring, one of them stale, must complete aborted when the ring is aborted.
   * - ``drain_requested_while_aborting``
     - Three slow jobs are aborted, one job is announced, and a drain is requested while ABORTING still reads 1. The aborted jobs and the job announced between the two requests must have their records before DRAINED, the latter with success, and a job announced after the drain request must wait for PAUSE to clear.
   * - ``decode_error_against_abort_and_invalidation``
     - A decode reads a compressed block whose V plane is one line short, with the reads past the first 4 KiB of each plane slowed. Once the V plane is read in part, its ring is aborted, its sequence is invalidated, both, or the entry is made whole and the sequence invalidated. The job must complete once with decode error, aborted where its ring was aborted, and decode error or format mismatch where its entry was rewritten. Every invalidation must pass the fence check, and the other context and the jobs behind must match the model.
   * - ``drain_abort_and_fence_on_busy_rings``
     - An invalidation waits on its fence behind slow KV reads when its ring is aborted, and must still complete with success after the fence. On the ring of the slow jobs, a drain and then an abort are requested. A job announced between the two must complete aborted, DRAINED must be raised, and a job announced after the abort must wait for PAUSE to clear.
   * - ``finished_jobs_behind_full_completion_ring_against_abort``
     - A decode error, a copy with a read error and a successful decode finish while the four-entry completion ring is full, and their ring is then aborted. Each must complete with its own status, because its work had finished when the abort arrived.
   * - ``decode_error_in_appending_step``
     - A step that appends four rows over a compressed block with a short V plane runs beside an appending job of the other context, once with its ring aborted and once alone. It must complete aborted or with decode error, and the other context must match the model. After the entry is repaired and the sequence invalidated, the step runs again and a read back over the appended rows must match the model.
   * - ``drain_behind_full_completion_ring``
     - A success, a decode error and a stale job are drained on ring 2 while the completion ring is full. DRAINED must not be raised and DRAINING must stay set while no record can be written, and once the host reads the ring, every job before the drain must have its record before DRAINED.
   * - ``error_registers_for_decode_and_record_errors``
     - Records with every kind of status are written one or two at a time, and IRQ_STATUS, ``irq``, ERR_INFO, ERR_TAG, JOBS_DONE and JOBS_FAILED are read after each. A success leaves ERR_INFO and ERR_TAG alone, the last failing record in ring order sets them, and masking ERROR drops ``irq`` while the status bit stays set. Record writes that get SLVERR, for a decode error and for a success, must still advance CRING_TAIL. The registers they change are printed but not checked, because the specification does not cover them.
   * - ``record_write_errors_on_small_completion_ring``
     - Ten jobs, some with decode error, complete through a four-entry completion ring whose slots 1 and 2 answer one record write each with SLVERR. Every job must complete once, two records must come from failed writes, and CRING_TAIL must end at the host's head.
   * - ``failed_copies_among_other_jobs``
     - A copy fails on a read between an appending step and a compress on the same ring, a copy fails on a write while its write responses are held and its ring is aborted, and a compress fails on a read. Each must complete once with bus error (the aborted copy too, because a dispatched copy keeps its own status), and its record must follow its last write response. The jobs around it, and new copies, compresses and decodes on every ring, must match the model.

On the RTL before 6b84302, ``abort_of_paused_ring_with_drain_waiting`` failed on both builds, because the ring raised DRAINED[3] while it was still paused once the abort had completed the drain's descriptors. The drain now ends only after PAUSE is cleared, as the interface specification states.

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

The smallest build (LANES=64, MAX_HEAD_DIM=64, MAX_BURSTS=1, BTC_ENTRIES=16) runs twenty-four top-level cases in every ``make test`` and all of them in ``make test-small``. LANES=512, MAX_HEAD_DIM=256, MAX_BURSTS=8 and BTC_ENTRIES=256 are the default build.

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
   * - ``test_block_table_cache.py`` ``reinstall_into_a_full_set``
     - two installs into one full set in consecutive cycles (smallest build)
     - The table line of sequence 5 holds valid entries for blocks 0 and 4, which share a set when the cache has four sets. Sequences 69, 133 and 197, whose block 0 maps to the same set, run one job each and evict block 0 of sequence 5, and a job on that block then reads the line again. Single-block jobs then look up both blocks and the other sequences. BTC_HITS, BTC_MISSES and the line reads of every step must match the placement rule of the interface specification. On the default build the two blocks fall into different sets, and the case checks the counts alone.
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

The bench ``dv/gls/sk_gls_reset_tb.v`` starts every flop and RAM word at X, with every input known, AXI ready inputs high and valid inputs low. It holds ``rst_n`` low for 1 cycle and then for 16 cycles in a second run, because the interface sets no minimum and the testbench uses 16. In the first cycle with ``rst_n`` high it starts an APB read, then reads ID, PARAMS, STATUS, CTRL, IRQ_STATUS, the STATUS of ring 0, ERR_SLOT and the unmapped word at 0x034, each with one wait state and the reset value of the interface specification. It checks the control outputs in every cycle from the first clock edge in reset to 200 cycles after the release, and prints every output that is X or at a wrong value.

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

In the case every flop and RAM word starts at X, as in the reset step. ``GLS_RAM_RANDOM=1`` fills every RAM word with a random word at time 0 instead. ``GLS_FLOP_RANDOM=1`` compiles the netlist with ``dv/gls/sk_gls_flops.v`` in place of the plain flops of the platform (``DFFHQNx1`` to ``DFFHQNx3``, ``DFFHQx4``, ``DFFLQNx1`` to ``DFFLQNx3`` and ``DFFLQx4``), so that every flop starts at a random bit, as in silicon and in the RTL simulations. These models do not sample the clock edge at time 0, where the clock leaves X. The reset step always keeps the platform models, because it must show that reset alone clears the control outputs.

You should set ``GLS_FLOP_RANDOM=1`` for a case on the whole netlist. A flop without reset can stay at X after the design loads it, because synthesis folds the load enable into the logic of D, and D can then be a function of both Q and its inverse that the cell models evaluate to X while Q is X. The burst address of ``sk_kv_fetch_issue`` (``address``, the ``ar_addr`` flops of the netlist) is an example. In ``decode_bf16_and_compressed`` its bits 29, 51 and 56 kept X through their first load in ``ISSUE_ADDRESS``, and the memory model failed on the first KV burst of plane 0 with X on ``axi_r0_araddr``. The RTL puts ``address`` on AR only in ``ISSUE_BURST``, which is entered only from that load, so its start value does not matter.

Gate-level results
~~~~~~~~~~~~~~~~~~

The first three rows ran on 2027-01-04, each on the netlist that ``make synth SYNTH_TOP_PARAMS='LANES=64 MAX_HEAD_DIM=64 MAX_BURSTS=1 BTC_ENTRIES=16'`` wrote on its own commit. The older rows are of the netlist of the RTL of f9fb424, with 1,754,667 cells and 130 macros. Its cone has 595,174 cells and 34 macros. The Rice decoders of both planes make up 370,772 cells of it, because the number of words they take depends on the data, while RREADY and BREADY come straight from one flop each. The runs shared an 8-core machine with a load of 12 to 17.

.. list-table::
   :header-rows: 1

   * - Command
     - Commit
     - Result
     - Time
     - Peak memory
   * - ``make gls`` on the netlist of the final RTL
     - b7c9e9d
     - passed on 1,795,297 cells, cone of 609,488 cells and 34 macros: the reset check with ``rst_n`` low for 1 and 16 cycles and ``access_in_first_cycle_after_reset`` in 507 cycles
     - 484 s
     - 5.50 GB
   * - ``make gls``
     - c73276f
     - passed on a netlist of 1,795,308 cells whose cone has 609,494 cells and 34 macros. The reset check passed with ``rst_n`` low for 1 and for 16 cycles, with ERR_SLOT read as 0 and the word at 0x034 answered with PSLVERR. ``access_in_first_cycle_after_reset`` passed on the cone in 507 cycles. The run of d0b6873 had failed, because its bench still took 0x030, now ERR_SLOT, for an unmapped word
     - 533 s
     - 5.50 GB (compile of the cone)
   * - ``make gls``
     - 3ebbf89
     - passed as on c73276f, on the netlist of a RAM wrapper that drove the regfile write mask from the write enable
     - 565 s
     - 5.49 GB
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
   * - ``make gls GLS_STEPS=test GLS_CASE=test_gate_level.decode_bf16_and_compressed GLS_CASE_NETLIST=full GLS_MEMORY_LIMIT=20 GLS_FLOP_RANDOM=1``
     - d142b5d
     - passed on the whole netlist of the RTL of 66ac9bf in 1,541 cycles. The record and the bus memory matched the model. Without ``GLS_FLOP_RANDOM=1`` the case fails at cycle 533 with X on bits 29, 51 and 56 of ``axi_r0_araddr``.
     - 778 s (155 s compile, 619 s case at 2.5 cycles/s)
     - 14.64 GB (compile), 6.37 GB (case)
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

The decode case for the whole netlist is ``test_gate_level.py`` (``decode_bf16_and_compressed``): one decode step over three blocks of 16 tokens at D=64 and G=2, a BF16 block, a compressed block and a partly filled BF16 block, which reads both ports, writes the output rows, the LSE and the record, and takes 1,541 cycles on the RTL. The netlist for these runs was synthesized again on 66ac9bf (RTL of f9fb424) with the same result as above (1,754,667 cells, 902.2 ps setup slack at WC, 2,539 s in the synthesis step and 46 minutes in all, 7.75 GB at its peak).

.. list-table::
   :header-rows: 1

   * - Command
     - Commit
     - Result
     - Time
     - Peak memory
   * - ``make gls GLS_STEPS=test GLS_CASE=test_gate_level.decode_bf16_and_compressed GLS_CASE_NETLIST=full GLS_MEMORY_LIMIT=20``
     - 0d7604c
     - failed at cycle 533. The first KV read of the job carries X on ARADDR bits 56, 51 and 29 while ARVALID is high (the known bits give 0x41694000, a frame address). Every earlier read and the register accesses were known.
     - 323 s compile, 537 s case
     - 15.05 GB (compile)
   * - the same with ``GLS_RAM_RANDOM=1``
     - 0279f50
     - failed in the same way on the same bits, so the X does not come from RAM contents
     - 1,000 s compile, 1,411 s case (0.4 cycles/s)
     - 15.05 GB

Before the first clock edge in reset every control output is X, as a synchronous reset gives. At 4 cycles/s the 5,027 cycles of the decode case would take more than 20 minutes on the cone alone, and the whole netlist is three times larger.

Continuous integration
----------------------

``.ci/run`` installs the packages, checks that Verilator, slang, Yosys and Verible are on the path, and runs ``make lint``, ``make elab``, ``make formal``, ``make mutants`` and ``make test``. The split of the cores between ``make test`` and the other four checks is given in the README (CI run time). Each of the other checks writes its log to ``build/ci`` and leaves a pass mark there when it passes. A check without the mark is counted as failed, whether it failed or its run was cut short, and the logs and the summary are printed in both cases. The test items are counted from the JUnit report of ``make test``, so a missing report is counted as a failure as well. The last line gives the number of passed and failed items, with every failed check other than ``make test`` counted as one more failure.
