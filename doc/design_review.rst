Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked concrete cases through it (operations that meet on the same state, full queues, errors and resets in mid-operation) and recomputed its budgets. A second reading of the plan against the requirements added the cases 10 to 14. A reading of the interface specification against the design after release 1.0 added the cases 15 to 22, which are gaps in the specification that a host or a testbench could not decide, and each was settled by a sentence of the specification. Each row gives the failing case, its severity, the fix or the reason for none, and the test or run that covers it. Every covering test runs in ``make test``, except the Murphi models (``make model``), the synthesis timing (``make synth-units``) and ``test_read_ahead.weight_shares_long_jobs`` (``make regress``), which run outside it. A covering test that fails is listed in ``dv/known_issues.txt`` and in the known issues of the README.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Decode on a growing sequence with 16-token pages: a walk for block 62 reads the line of blocks 56 to 63 and caches block 63 while it is still unallocated. When the host allocates block 63 later, the next job hits the cached invalid entry and fails. A reused sequence ID hits the old entries and reads freed pages.
     - high
     - A walk installs only valid entries, and a lookup answered by an invalid entry walks once more before the job fails. The host rules for changed or freed entries, moved tables and reused sequence IDs are in the specification (Host procedures).
     - Top tests ``test_append.growing_sequence`` and ``test_invalidation.sequence_reuse_and_table_move``; walker unit test ``rewalk_on_invalid`` and ``t6_walk_across_allocation``.
   * - 2
     - With one shared forward buffer, a job aborted or failed before its decoders reach its new row never releases it, so the other context waits forever. New rows outside ``[start, end)`` have the same effect, and ``start == end`` underflows the block walk.
     - high
     - A forward buffer per context, released when the job ends however it ends. New rows outside the range, or more than 16, are a bad descriptor. An empty range completes with every row masked and no fetch.
     - Top tests ``test_queue_control.failures_with_new_rows`` and ``abort_with_bursts_in_flight``, ``test_queues.bad_descriptors`` (new rows outside the range), ``test_ranges.empty_range``.
   * - 3
     - A hit read from the cache RAM at cycle t leaves at t+2 with the new epoch after an invalidation at t+1, so it is never counted. A walk whose last beat returned at t fills at t+1 after the clear and installs a stale entry.
     - high
     - The hit decision samples valid bits and epoch in one stage and counts the translation there. A walk is in flight until its fill is written, and an invalidation marks every unfilled walk stale.
     - Walker pipeline Murphi model (``make model``); walker unit tests ``inval_against_hit``, ``inval_against_fill`` and ``t3_lookup_meets_fill_write``; top tests ``test_invalidation.invalidation_meets_walk`` and ``test_block_table_cache.fill_cut_by_invalidation``.
   * - 4
     - Translations fetched ahead: counted from hand-over, an aborted job never uses them and the fence hangs. Counted from the first burst, a translation held 4,000 cycles (D=256, 64 rows, 64-token pages) is used after the fence completed. A fence that waits for held translations takes about 2,400 cycles, too slow for one migration per 1,024 cycles.
     - high
     - Translations are counted from hand-over and released at the last returned beat or write response, or at job end. At an epoch flip, held and unused old-epoch translations are released and requested again, so a fence waits only for issued bursts.
     - Fence message Murphi model (``make model``); top tests ``test_invalidation.migrations_with_held_translations`` and ``abort_during_fence``, ``test_migration.migrate_under_running_jobs`` and ``test_migration.migration_target``; fetch unit tests ``flip_between_planes`` and ``random_flips``.
   * - 5
     - Migrating a page that still receives appends: the copy reads rows 992 to 1003, a job then writes row 1004 through its old translation, the host rewrites the entry and invalidates, and the next job reads the new page without row 1004.
     - high
     - Host procedure: such a page is migrated only with that sequence's jobs held back until the invalidation completes. Copy and compress wait at dispatch for the append writes of every job dispatched before them.
     - Top tests ``test_migration.tail_page_migration`` and ``test_migration.migration_target``.
   * - 6
     - Rounding the exact FP64 output to BF16 alone exceeds a per-row relative L2 error of 2^-9 on about 1% of rows at D=128 and 5% at D=64, and a tie case reaches 2^-8.
     - high
     - The target is kept and measured as the requirements state it, with the worst row and the share of rows above it reported, and the miss is a known issue. P keeps 16 significant bits so the engine's own error stays small, and a second check bounds it against the FP64 result rounded to BF16.
     - Top tests ``test_targets.accuracy_d64_gaussian`` to ``accuracy_d256_outlier``, one per head dimension and data kind (Gaussian and outlier-channel data).
   * - 7
     - Short decode jobs (128 tokens, D=128, G=8): a context held until the record's write response leaves about 800 idle cycles between jobs, and a hazard keyed on the sequence alone serializes its KV heads.
     - medium
     - A context is freed once finalize has read O, m and l. The hazard is keyed on sequence, layer and KV head.
     - Top test ``test_targets.utilization_short_contexts`` (128-token contexts).
   * - 8
     - Softmax at D=64, G=8: a tile needs 128 p and 8 alpha exp2 (34 cycles on four units) while the single score tile buffer is held about 52 cycles, so the score array stalls about 20 cycles a tile.
     - medium
     - Double-buffered score tile and one extra exp2 unit for alpha.
     - Top test ``test_targets.utilization_head_dim_64``; arrays unit test ``throughput``.
   * - 9
     - Compressed decoder: the request decision, a 32-way prefix count, the word multiplexer, the insertion shift and the merge in one cycle take about 2.8 ns, and every plane start needs 96 words in two steps.
     - medium
     - Requests are decided a step ahead with the worst-case code length so the routing is registered, the Rice parameter uses sums from two steps back, and the word FIFO holds at least eight beats and fills across plane boundaries.
     - Codec unit test ``decode_pages_back_to_back`` (compressed planes back to back, no output bubble) and the decoder's synthesis timing (``make synth-units``); top test ``test_formats.compressed_decode``.
   * - 10
     - A job is aborted, or fails, while its append write to page 7 waits for its write response. Releasing every translation at abort lets the invalidation complete, the host gives page 7 to another sequence, and the delayed write then overwrites that sequence's new row.
     - high
     - On job end, failure or abort only translations with no issued transaction are released. The others stay counted until their last read beat or write response.
     - Top test ``test_queue_control.abort_with_held_append``; append unit test ``append_fence_flip``; fence message Murphi model.
   * - 11
     - After a block-table move, a running job still holding the old table address walks it after the invalidation completed, fetches the freed page and installs the old translation under the sequence's tag for later jobs.
     - high
     - Host procedure: a table move or a reuse of a sequence ID waits until every queued or running job with the old address or ID has completed, and only then invalidates. Entries changed in place can still be remapped while jobs run.
     - Top test ``test_invalidation.sequence_reuse_and_table_move`` follows the procedure. The engine cannot detect a violation, so no test shows the failure itself.
   * - 12
     - A copy placed behind an appending job starts while that job's new-row read is still outstanding, because it waited only for append writes already issued, and so copies the page without the new row.
     - high
     - A copy or compress command waits until every job dispatched before it has its append writes acknowledged, whether or not they were issued.
     - Top tests ``test_ordering.copy_after_slow_append`` and ``test_migration.copy_after_appending_job``.
   * - 13
     - A job's context is freed while its append write waits for backpressure. The next job on the same sequence, layer and KV head finds no matching context and reads the page before the row is written.
     - high
     - The hazard is checked against the job table, which keeps every appending job's sequence, layer and KV head until its last append write response, not against the contexts.
     - Top tests ``test_append.append_response_held_after_attention`` and ``test_ordering.hazard_with_held_append_data``.
   * - 14
     - A reset in mid-traffic leaves up to 512 read beats and a cut write burst owed by the interconnect. New reads reuse the IDs and take old beats as their data, and the interconnect takes the next write's data as the rest of the old burst.
     - high
     - The specification requires the attached AXI path to be reset together with the engine. To reset the engine alone, you clear CTRL.ENABLE, wait for STATUS.IDLE and then reset.
     - Top test ``test_memory.reset_in_mid_traffic`` (memory path reset with the engine) and ``test_queue_control.disable_lets_dispatched_jobs_finish``; STATUS.IDLE port tracking in the queue manager unit test ``idle_and_job_kill`` and the top test ``test_registers.status_bits``.
   * - 15
     - Failed attention jobs and commands were to stop before any burst whose address was not yet accepted. A burst whose AWVALID or ARVALID is already raised cannot be withdrawn under AXI4, so with AWREADY held low across the error response the rule could not be met.
     - medium
     - The stop rule counts from the address offered (VALID raised), and a write burst whose address was offered gets all its data beats. The next command never sees beats of the failed one.
     - Top tests ``test_command_errors.errors_with_ready_held`` and ``copy_read_errors``, ``copy_write_errors``, ``compress_read_errors``, ``compress_write_errors``; ``test_bus_errors.output_and_lse_write_errors``.
   * - 16
     - An abort that arrives in the same cycle as, or just after, the last write response of a job cannot be told apart from one that arrives just before it, because the response passes through registered stages. The required status of such a job was undefined.
     - medium
     - A job whose last write response came at least 16 cycles before the abort keeps its own status, either status is allowed within those 16 cycles, and the abort arrives at the edge that ends its APB transfer.
     - Top tests ``test_abort_cases.abort_swept_after_last_response``, ``abort_swept_after_last_append_response`` and ``abort_just_before_last_response``.
   * - 17
     - A lost record (a record write with an error response) was reported only through ERR_INFO and ERR_TAG, and the host could not tell which completion-ring slot held no valid record or on which ring the job was.
     - medium
     - ERR_TAG carries the ring index in bits 31 to 16, ERR_SLOT gives the completion-ring slot of the last lost record, and RECORDS_LOST counts them. ERR_INFO holds status 8 with the record's own status.
     - Top tests ``test_record_errors.lost_records_on_ring_0`` to ``lost_records_on_ring_3``; queue manager unit test of the record writer in ``test_ctrl.py::test_record``.
   * - 18
     - A SIZE change on an empty ring whose HEAD is at or above the new 2^SIZE left the ring index arithmetic undefined, so the ring could read as not empty or read a descriptor outside the ring.
     - medium
     - HEAD and TAIL are compared and used modulo 2^SIZE, so an empty ring stays empty, and its next descriptor is read at HEAD mod 2^SIZE.
     - Top test ``test_read_ahead.base_and_size_change_on_empty_ring``.
   * - 19
     - The read-ahead depth did not say whether it counted the descriptor at HEAD, and reading ahead stopped while CTRL.ENABLE was clear, so an abort on a disabled engine could not complete descriptors that were announced but not yet read.
     - low
     - DESC_AHEAD counts the descriptor at HEAD, and read-ahead goes on while CTRL.ENABLE is clear for the descriptors an abort must complete.
     - Top tests ``test_read_ahead.abort_with_descriptors_read_ahead`` and ``pause_and_enable_hold_read_ahead``.
   * - 20
     - The weighted share promise could not hold for descriptors that wait on a same-sequence hazard or that are rejected, and it did not say whether a rejected descriptor uses up a turn.
     - low
     - A descriptor completed at HEAD without dispatch counts as a dispatch of its ring, and the share is promised for independent attention descriptors only.
     - Top tests ``test_read_ahead.weight_shares_single_page`` and ``weight_shares_long_jobs``.
   * - 21
     - A drain that ends in the same cycle as a CTRL write clearing PAUSE left PAUSE undefined, so a descriptor announced after the drain could start.
     - low
     - The end of a drain sets PAUSE even when a CTRL write clears it in the same cycle.
     - Top tests ``test_read_ahead.drain_end_against_pause_write`` and ``pause_and_drain_together``.
   * - 22
     - The rule that a commit in cycle t is seen by dispatches from cycle t+1 named no cycle that a host or a testbench can see, so whether a job racing a commit must be stale could not be checked.
     - low
     - A commit takes effect at the edge that ends its APB transfer. The Q read of a job on an idle engine follows its dispatch edge by DISPATCH_TO_Q = 9 cycles, so the dispatch edge can be placed from the ports. The Q rows of every row are read unless the job fails or is aborted first.
     - Top tests ``test_dispatch_rules.commit_edge`` and ``query_reads_of_masked_rows``, ``test_read_ahead.generation_checked_at_dispatch``.
