Samarkand-PAE microarchitecture
===============================

Samarkand-PAE is built from eleven units in one clock domain. A job enters through the queue manager, which reads its descriptor from a ring in memory, and it leaves as output rows, a log-sum-exp array and a completion record, all written by the finalize unit. In between, the K plane and the V plane of each page travel in two parallel streams, one per AXI read port. The K stream feeds the score array and the online softmax, the V stream feeds the value array, and the two meet again where the value array combines the softmax weights with the V tile. Two job contexts let the next job load its queries and start its fetch while the current one is still streaming.

This document describes the design as the RTL in ``rtl/`` implements it. What you see at the ports and in memory is specified in the Samarkand-PAE interface specification, and the arithmetic is defined bit for bit in Arithmetic. Neither is repeated here. The units connect through the SystemVerilog interfaces in ``rtl/if`` and the shared types of ``sk_pkg``, and only ``sk_top`` has flat ports.

::

  APB4 ==> sk_regs ==> irq
              | cfg
              v
          sk_queue_mgr <------------ EV_* from fetch, decoders, store, append, finalize
           |   |   |   |
           |   |   |   +-- record_wr ---------------------------------> write arbiter
           |   |   +-- inval ----> sk_bt_walker <-- xlat_fetch, xlat_append
           |   +-- cmd ----------> sk_append_copy -- append_wr, copy_wr -> write arbiter
           |                          | fwd_k, fwd_v to the decoders
           +-- dispatch --> sk_qo_store: contexts 0 and 1 (job, Q, O, m, l),
                                         ctx to every unit

  read clients desc_rd, line_rd, q_rd, new_rd, copy_rd --> sk_kv_fetch

  AXI R0 <==> sk_kv_fetch port 0: K bursts, ROB 0, control reads (ID 14)
                 | beat_k
                 v
          sk_page_decoder K --elem_k--> sk_score_array --score--> sk_softmax
                                        (Q on q)                  (m, l on ml)
                                                                      | prow
  AXI R1 <==> sk_kv_fetch port 1: V bursts, ROB 1, copy reads (ID 15) |
                 | beat_v                                             |
                 v                                                    v
          sk_page_decoder V --elem_v-----------------------------> sk_value_array
                                                             (O on o, read-modify-write)
                                                                      | done
                                                                      v
  AXI W  <== write arbiter <=================================== sk_finalize
             ID 0 output and LSE, 1 records,               (O, m, l on o_final,
             2 appended rows, 3 copy output                 ml_final)

Every interface named in the diagram is listed under Internal interfaces. The write arbiter is part of ``sk_finalize``.

Units
-----

Each unit lives in its own folder under ``rtl/``, is split into modules named ``sk_<unit>_<part>`` where it grows large, and lists its files in compile order in its ``.f`` file. Common cells (FIFOs, register slices, arbiters, delay lines, the RAM wrappers) are in ``rtl/common`` and ``rtl/ram``, and the arithmetic cells in ``rtl/arith``. The assertions of each unit sit in bound checker modules in ``rtl/checkers``.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Unit
     - Job
     - Main structures
   * - ``sk_regs``
     - APB4 register bank, configuration slots, counters, interrupt
     - shadow and active slot registers, ring and completion-ring registers, nine event counters
   * - ``sk_queue_mgr``
     - descriptor prefetch and checks, weighted round-robin dispatch, job table, kill, drain and abort, completion records
     - one descriptor buffer per ring, 8-entry job table, record order FIFO
   * - ``sk_bt_walker``
     - block-table cache, walks, translation counting and the invalidation fence
     - 4-way tag and data RAMs, valid bits and sequence tags in flops, 4 walks, two 8-entry answer queues, per-epoch counts
   * - ``sk_kv_fetch``
     - translation look-ahead, KV burst issue on both read ports, reorder buffers, control and copy read channels
     - 16-slot translation table, two issue engines, two ROBs of ``MAX_BURSTS`` regions, two 128-beat side buffers
   * - ``sk_page_decoder``
     - plane beats to 32-element token slices, FP8 conversion, forwarded-row substitution, range zeroing
     - 8-beat word FIFO, two-stage output path, 4-beat output FIFO
   * - ``sk_qo_store``
     - two job contexts with job snapshot, Q, O, m and l, context ownership, Q load
     - Q RAM and two O banks per context, m and l in flops
   * - ``sk_score_array``
     - Q times K per slice, score accumulation, scale and masks
     - double K tile buffer, Q shadow, ``ROWS_PAR`` rows of 32 multipliers and a 32-input tree
   * - ``sk_softmax``
     - tile maxima, exp2 of scores and of the rescale factor, P rows, running sum update
     - double score tile in ``ROWS_PAR`` banks, ``ROWS_PAR/2`` exp2 pipelines for P plus one for alpha
   * - ``sk_value_array``
     - P times V, O rescale and accumulate
     - double V tile in 16 transposing banks, P group shadow, ``ROWS_PAR`` x 2 trees of 16 products
   * - ``sk_finalize``
     - reciprocal, normalization, BF16 rounding, LSE, output writes, the AXI write master
     - per-context factor and LSE registers, 128-beat write buffer, 4-client write arbiter
   * - ``sk_append_copy``
     - new rows into their pages and the forward buffers, page copy, page compress
     - forward buffer per context and plane, page writer, copy reader and writer, Rice encoder

Parameters
----------

The four build parameters are set on ``sk_top`` and passed to the units that depend on them. ``ROWS_PAR = LANES/64`` is the number of query rows an array pass handles, and a job's R rows are processed as ``ceil(R/ROWS_PAR)`` row groups.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Parameter
     - What it scales
   * - ``LANES``
     - Rows per pass in the score array (``ROWS_PAR`` x 32 multipliers) and the value array (``ROWS_PAR`` x 2 dims x 16 tokens), the exp2 pipelines of the softmax (``ROWS_PAR/2``, at least one), the width of an O word (``ROWS_PAR`` x 2 FP32) and the rows the finalize normalizer handles per O read.
   * - ``MAX_HEAD_DIM``
     - Depth of the Q RAM, the O banks, the K and V tile buffers and the forward buffers. The queue manager rejects a descriptor whose slot selects a larger head dimension.
   * - ``MAX_BURSTS``
     - Regions per ROB, so the KV bursts in flight per port, the ROB depth and the KV read IDs in use (0 to ``MAX_BURSTS`` - 1).
   * - ``BTC_ENTRIES``
     - Sets of the block-table cache (``BTC_ENTRIES/4``), so the depth of the way RAMs and the number of valid and sequence-tag flops.

Everything else is fixed by ``sk_pkg`` and the unit packages: 2 contexts, 8 job-table entries, 4 rings, 16-token tiles, 32-dim slices, 64-byte beats, 16 fetch translation slots and 4 walks.

Internal interfaces
-------------------

The valid and data outputs of every interface come from registers or RAM outputs at the sender. A valid and ready pair means a transfer in each cycle in which both are high. Where the table says pulse, the receiver must take the transfer in the cycle it is offered.

.. list-table::
   :header-rows: 1
   :widths: 14 20 22 44

   * - Interface
     - Instances
     - From, to
     - Flow control and content
   * - ``sk_cfg_if``
     - ``cfg``
     - regs to queue manager, fetch, append
     - levels for enable, frame base and shift, ring registers, active slots and generations, and the drain and abort pulses
   * - ``sk_stat_if``
     - ``stat``
     - queue manager, fetch, walker, finalize to regs
     - ring heads and states, completion tail, record and failure pulses, counter events, fence latency
   * - ``sk_dispatch_if``
     - ``dispatch``
     - queue manager to store
     - valid and ready for one ``sk_job_t`` into a context, ``free`` and ``kill`` levels per context
   * - ``sk_ctx_if``
     - ``ctx_bus``
     - store to every unit
     - per context ``valid``, ``q_ready``, ``kill`` and the job, ``release_valid`` pulse from finalize, ``append_busy`` levels from append
   * - ``sk_cmd_if``
     - ``cmd``
     - queue manager to append
     - valid and ready for one copy or compress command
   * - ``sk_inval_if``
     - ``inval``
     - queue manager to walker
     - valid and ready for one invalidation, ``done_valid`` pulse with the job
   * - ``sk_event_if``
     - ``ev_fetch``, ``ev_decoder0``, ``ev_decoder1``, ``ev_store``, ``ev_append``, ``ev_finalize``
     - units to queue manager
     - pulse with job, kind, status and data
   * - ``sk_rd_if``
     - ``desc_rd``, ``line_rd``, ``q_rd``, ``new_rd``, ``copy_rd``
     - clients to fetch
     - request valid and ready (address, beats), response valid and ready in request order with last and error
   * - ``sk_wr_if``
     - ``record_wr``, ``append_wr``, ``copy_wr``
     - clients to finalize
     - AW and W valid and ready, ``b_valid`` pulse with error in AW order. The copy client and the output writer inside ``sk_finalize`` use the modports ``cancel_client`` and ``cancel_server``, which add the ``aw_cancel`` level and the ``aw_drop`` and ``aw_offer`` pulses
   * - ``sk_xlat_if``
     - ``xlat_fetch``, ``xlat_append``
     - fetch and append to walker
     - request valid and ready, answer pulse in request order (entry, epoch, invalid, bus error), release pulse with epoch, walker epoch level
   * - ``sk_beat_if``
     - ``beat_k``, ``beat_v``
     - fetch to decoders
     - valid and ready, one plane beat with its ``sk_plane_t``, sop, eop, job_end
   * - ``sk_fwd_if``
     - ``fwd_k``, ``fwd_v``
     - decoder reads append
     - read enable, data the next cycle, ``ready`` level per context
   * - ``sk_elem_if``
     - ``elem_k``, ``elem_v``
     - decoders to arrays
     - valid and ready, one token slice of 32 BF16 with its tag, job_end
   * - ``sk_qrd_if``
     - ``q_port``
     - score array reads store
     - read enable, one row slice two cycles later
   * - ``sk_score_if``
     - ``score_bus``
     - score array to softmax
     - valid only, one token of one row group, tile credits returned by the ``tile_release`` pulse
   * - ``sk_ml_if``
     - ``ml_softmax``, ``ml_final``
     - softmax reads and writes store, finalize reads store
     - read enable with data the next cycle, write enable
   * - ``sk_prow_if``
     - ``prow``
     - softmax to value array
     - valid and ready, 16 P values of one row with alpha and ``o_zero``, job_end
   * - ``sk_orw_if``
     - ``o_value``, ``o_final``
     - value array reads and writes store, finalize reads store
     - read enable with the word two cycles later, write enable
   * - ``sk_done_if``
     - ``done``
     - value array to finalize
     - valid and ready, the context whose O is complete

Normal operation
----------------

This section follows one attention job from its descriptor to its record. The unit sections below give the structures, latencies and hazards.

Dispatch
~~~~~~~~

Each ring of the queue manager reads up to three descriptors ahead, its HEAD included. Three cycles after a descriptor reaches the head of the ring's read-ahead FIFO, its checks are complete (opcode, fields, slot codes, slot generation, the same-sequence hazard) and the ring offers it. The weighted round-robin picks among the rings whose head can take its resources: a free job-table entry for any descriptor, plus a free context for an attention job, an idle ``cmd`` for copy and compress, an idle ``inval`` for an invalidation. The winner takes the lowest free job-table entry, whose index becomes the job id. For an attention job the dispatch register builds ``sk_job_t`` from the descriptor and the slot fields registered with its checks, computes ``score_c`` with one FP32 multiply for FP8 slots, and raises ``dispatch.valid`` four cycles after the grant.

Q load
~~~~~~

``sk_qo_store`` accepts the job into the chosen context, clears its m and contribution flags, raises ``ctx[c].valid`` and starts the Q load on ``q_rd``. The load reads R x D BF16 in reads of at most 64 beats that stop at 4 KiB, with up to eight reads outstanding, and writes one row slice per beat into the context's Q RAM. When the last read has returned, ``ctx[c].q_ready`` rises.

Translation look-ahead
~~~~~~~~~~~~~~~~~~~~~~

The fetch unit sees the rising ``valid`` and derives the job's block range ``start/P`` to ``(end-1)/P`` a cycle later. Jobs are taken in dispatch order. The translation walker of the fetch unit allocates one slot of its 16-slot table per block and asks ``sk_bt_walker`` for the oldest slot that needs a translation, so translations run up to 16 blocks ahead of the bursts and cross from one job into the next.

Fetch and reorder
~~~~~~~~~~~~~~~~~

Two issue engines, one per plane, walk the translation table. For each block the engine builds the plane address from the frame base, the page and the plane offset, and issues bursts of at most 64 beats that stop at 4 KiB, K on port 0 and V on port 1. A raw plane is read only for the beats that hold tokens of ``[start, end)``. Each burst takes a ROB region at issue, its AXI ID is the region number, and the ROB drains regions in issue order, one beat per cycle, onto ``beat_k`` or ``beat_v``. After the last plane of the job each engine queues a job-end item, which leaves the ROB as one ``job_end`` beat.

Decoding
~~~~~~~~

Each decoder turns its beats into ``sk_elem_if`` beats, one 32-element token slice per cycle, token-major and in whole 16-token tiles. Tokens of the first and last tile that lie outside ``[start, end)`` are emitted as +0 with ``out_of_range`` set, without any beat behind them. Tokens at the new-row positions ``qpos0`` to ``qpos0 + new_rows - 1`` take their data from the context's forward buffer instead of the plane beat, once the append engine has raised ``fwd.ready[c]``. The ``job_end`` beat is passed on as one element beat.

Score, softmax and value
~~~~~~~~~~~~~~~~~~~~~~~~

The score array writes each K tile into one half of its tile buffer and reads it slice-major against the row group's Q slice. After the last slice of a row group it scales and masks the 16 accumulated scores and sends them on ``score_bus``, group after group. The softmax stores the scores, forms the tile maximum per row, reads the running maximum and computes alpha and the 16 P values of each row, and sends one ``prow`` beat per row. It updates l through ``ml_softmax``. The value array collects a group of ``ROWS_PAR`` P rows, reads two dims of all 16 V tokens per cycle from its transposed tile buffer, forms the tile sums and updates O in the store through ``o_value``. When ``job_end`` has arrived on both ``prow`` and ``elem_v`` and the last O write is done, it sends the context on ``done``.

The three stages are balanced per row group. For head dimension D the score array spends D/2 cycles on a group (16 tokens for each of D/32 slices), the value array D/2 cycles (one dim pair per cycle), and the softmax 32 cycles (16 when ``LANES`` is 64). A tile needs D/2 beats of a BF16 plane, or D/4 of an FP8 plane, on each port. With D = 128 and R <= ``ROWS_PAR``, each array therefore takes one beat per cycle from its port. More rows make the job compute-bound. At D = 64 the softmax needs the same 32 cycles per group as the arrays.

Finalize and completion
~~~~~~~~~~~~~~~~~~~~~~~

``sk_finalize`` reads m, l and the contribution flag of each row, computes the scale factor and the LSE, writes the LSE beats into its write buffer, then reads O word by word, scales, rounds and assembles output beats. As soon as its last O word is read it pulses ``ctx.release_valid``, and the store frees the context for the next dispatch. The LSE burst and the output bursts go to AXI with ID 0, and after the last B response the unit sends ``EV_OUTPUT_DONE`` with the masked-row mask. The queue manager writes the 32-byte record once the job has ``EV_OUTPUT_DONE`` and, for a job with new rows, ``EV_APPEND_DONE``. The record's B response frees the job-table entry, advances the completion tail and raises the interrupt.

Register bank
-------------

``sk_regs`` decodes APB in the access phase and answers each access after one wait state, because PREADY, PSLVERR and PRDATA are registered from the access. Each configuration slot is an ``sk_regs_slot`` with a shadow copy that the host writes and an active copy with its 16-bit generation. A COMMIT write copies the shadow to the active copy and increments the generation at the edge that ends its first access cycle, one edge before the transfer ends, for the reason given under Queue manager. The active copies and generations drive ``cfg`` directly. ``sk_regs_counters`` holds nine 32-bit event counters (cycles while enabled, R beats per port, W beats, records, failed records, cache hits and misses, lost records) and the last and largest fence latency. ERR_INFO and ERR_TAG take the fields of every record that raises ERROR, and ERR_SLOT takes the completion-ring slot of every lost record. The interrupt status takes new events in the same cycle as a W1C write and keeps them, and ``irq`` is registered from the next status and enable. A drain that finishes sets PAUSE in the register bank, winning over a host write in the same cycle. The ring clears its draining flag one edge before the bank takes the drained pulse, so RING_CTRL and RING_STATUS show DRAINING while either is set, and DRAINING, PAUSE and DRAINED change at one edge. Every register offset is a constant of ``sk_pkg``. The C header ``sk_regs.h`` and the testbench host repeat them, and a control unit test checks that the three agree.

Queue manager
-------------

``sk_queue_mgr`` contains four ``sk_queue_ring`` instances, the shared descriptor reader ``sk_queue_fetch``, the arbiter ``sk_queue_dispatch``, the job table ``sk_queue_table`` and the record writer ``sk_queue_record``.

Each ring keeps a read pointer ahead of HEAD and a read-ahead FIFO of DESC_AHEAD = 3 entries, each a descriptor beat with its read-error bit. The FIFO output is the descriptor at HEAD, and a grant pops it. A 2-bit count holds the descriptors read or in flight and not yet dispatched or completed, the one at HEAD included. The ring requests a read while this count is below DESC_AHEAD and below the distance from HEAD to TAIL, and, with CTRL.ENABLE clear, only while it is also below the distance from HEAD to an abort's recorded tail. Every such limit is a distance from HEAD modulo the ring size, so it holds across the wrap and after a SIZE change on an empty ring. The read address is registered from BASE and the read pointer, so a ring skips the cycle after each issue. ``sk_queue_fetch`` owns one request register that the rings share round-robin, reads one beat per descriptor on ``desc_rd`` and returns the responses in order through a 12-entry ring-number FIFO, one entry for every read that four rings can have in flight. Response space needs no check, because a ring issues a read only with its FIFO entry counted.

The FIFOs are flops, 4 x 3 x 513 = 6,156 bits. With their pointers and flags (8 per ring) and the read pointer, count and issue flag of each ring (19), the read-ahead holds 6,264 flops, 4,200 more than the single descriptor buffer per ring that it replaces (516 flops with its state). DESC_AHEAD was sized on the default build with all four rings backlogged and 180-cycle memory that reorders across IDs. The table gives the worst ring's distance from its weighted share, in percentage points, over the dispatches made while every ring still had descriptors announced, 224 or more per weight set for the 16-token runs and 210 for the 1,024-token run.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Jobs and weights
     - 2
     - 3
     - 4
   * - BF16, D = 128, G = 8, 16 tokens, weights 3,1,1,1
     - 0.4
     - 0.4
     - 0.4
   * - the same, weights 1,2,4,8
     - 0.2
     - 0.2
     - 0.2
   * - FP8, D = 64, G = 1, 16 tokens, weights 1,2,4,8
     - 0.2
     - 0.2
     - not run
   * - FP8, D = 64, G = 1, empty range, weights 3,1,1,1 and 1,2,4,8
     - 0.4 and 0.2
     - 0.4 and 0.2
     - not run
   * - BF16, D = 128, G = 8, 1,024 tokens, weights 3,1,1,1 and 1,2,4,8
     - not run
     - 0.0 and 0.0
     - not run

The 1,024-token figure is from the case ``weight_shares_long_jobs``, which counts 210 dispatches per weight set and runs in ``make regress`` (``SK_REGRESS_SEEDS=1 SK_REGRESS_BUILDS=default python3 -m pytest -q dv/tests/test_read_ahead.py -k "default-weight_shares_long"``), on 93f85d3. Its window is whole rounds of the weighted round-robin, so every ring took exactly its share. ``weight_shares_single_page`` in ``make test`` measured the 16-token BF16 rows at DESC_AHEAD = 3 again over 210 dispatches per weight set and also gave exactly the weighted shares. The 224-dispatch windows of the other rows, the DESC_AHEAD = 2 and 4 columns and the FP8 rows come from sizing runs made while the read-ahead was designed, which no test case in the repository reproduces.

With one descriptor per ring, as before, the same 16-token runs dispatch in plain round-robin. Two are enough in every run, but only just: with empty-range jobs the two contexts take a dispatch about every 99 cycles, and a refill takes about 180 cycles from the request to an offered head, so the second descriptor arrives with about 20 cycles to spare. A refill that waits behind a long Q read on the in-order control ID, or a higher read latency for the descriptor than for the Q reads, would lose the ring its turn. Three give one whole dispatch interval of margin, and four add flops without changing any figure.

The checks of the descriptor at the FIFO output take two registered stages, and they restart whenever the output changes or an abort arrives. The first registers the descriptor-only checks (opcode, qtok, range, new rows against qpos0, alignment, copy line counts against half a frame). The second adds the slot checks (slot codes, head dimension against ``MAX_HEAD_DIM``, ``G*qtok <= 64``, new rows inside the range, generation) and the hazard check against the job table, and registers the result as the offered head. The second stage also registers the descriptor's slot fields (202 bits), and a grant takes them from there together with the checked status. The second stage is loaded in every cycle, also while an offered head waits for a context, a job-table entry or its turn, so a grant uses the slot and generation of the cycle before it however long the head has waited. The register bank updates a committed slot at the edge that ends the first access cycle of the COMMIT transfer, one edge before the transfer ends, so a grant at the edge that ends the transfer still uses the old slot and a grant at any later edge the new one. An abort request reaches the rings and the job table through one more register for the same reason: a grant at the edge that ends the ABORT transfer dispatches normally, and the abort applies from the next cycle. A rejected descriptor (bad descriptor, stale slot, unreadable descriptor, aborted) is dispatched as a reject that takes a job-table entry and completes at once.

``sk_queue_dispatch`` runs ``sk_wrr_arb`` over the rings whose head is offered and whose resources are free. It leaves one idle cycle after a grant, which lets the ring checks see the new table entry. A ring offers its next head three cycles after its grant, one cycle later than the dispatcher could grant again. To let the ring keep its turn, the dispatcher grants nothing while the ring that ``sk_wrr_arb`` reports as the turn holder raises ``checking``. A ring raises ``checking`` while a head is in its two check stages and the ring could then offer it (CTRL.ENABLE set and PAUSE clear, or the head inside an abort's range, and not stopped by a drain). A turn holder with an empty FIFO raises no ``checking``, so another ring can be granted and take the turn. ``checking`` is also low in the cycle of an abort request, which restarts the checks, so a wait lasts at most two cycles. Only one attention dispatch is in flight at a time, and a context stays reserved from its grant until the store shows it taken. No head of any kind is granted during that hand-over, because a command, an invalidation or a rejected head granted then would end the turn of a ring whose next attention head waits only for the hand-over. Commands and invalidations leave through registered ``cmd`` and ``inval`` requests.

The job table holds per entry the kind, the record fields, the completion flags (output, append, copy, invalidation), the sequence key and the context. An entry is complete when its kind's events have arrived. The six event sources are sampled together in each cycle, and within a cycle the earlier source in the order fetch, decoder 0, decoder 1, append, finalize, store wins a first error. Each entry counts its cycles from the grant, which gives the record's cycle count. The status of an entry is frozen once its record write starts, so the record and the error registers always report the same status.

An abort request reaches the table at the edge that ends its APB transfer. It kills every attention job of its ring that is not yet complete and sets its status to aborted, unless the job has already failed. A job whose completion events have all arrived keeps its own status. The events trail the last write response on AXI. Finalize sends ``EV_OUTPUT_DONE`` 3 cycles after the last output or LSE response. The append engine sends ``EV_APPEND_DONE`` 7 cycles after the last new-row response when it releases one translation then, and 2 cycles later for each further translation it releases, so at most 13 cycles after it. A job whose last response came within these cycles before the abort is therefore reported aborted, which the 16-cycle window of the interface allows.

``sk_queue_record`` picks a complete entry round-robin whenever its AW and W registers are empty and the completion ring is not full. The record goes out as one beat with strobes on the 32-byte half its address selects. Records wait for their B responses in an 8-entry FIFO in issue order. The entry is read in the cycle of its B response and freed at the end of it. The completion tail advances and ``record_written`` pulses for every response. For a record with a failed status or an error response, ``job_failed`` pulses once with the tag, ring index, queue and status, which is 8 (record lost) for an error response. In that case ``lost_status`` carries the record's own status, and the register bank shows it in ERR_INFO[23:16]. ``record_lost`` then pulses with the completion tail before its advance, which is the slot of the lost record (ERR_SLOT), and counts in RECORDS_LOST.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Step
     - Cycles
   * - descriptor beat to ring offer, FIFO empty
     - 3 (FIFO register, two check stages)
   * - grant to the next offer of the same ring, FIFO not empty
     - 3 (two check stages after the pop)
   * - grant to next grant
     - at least 2
   * - grant to ``dispatch.valid``
     - 4 (entry and dispatch registers, 2-cycle FP32 multiply, valid register)
   * - grant to the Q read on AR of port 0, engine otherwise idle
     - 9 (edge that takes the grant to the first edge that samples ARVALID high)
   * - complete entry to record AW
     - 1

Block-table walker
------------------

``sk_bt_walker`` serves the fetch and append clients through one register slice each and a round-robin arbiter that takes one lookup per cycle. A lookup is admitted only while a walk slot is sure to be free should it miss.

The lookup pipeline has two stages. In L0 the set index is formed as the XOR of the low bits of block, layer, KV head and sequence, and the four way RAMs are read. Each way RAM word holds the layer, KV head and block tag and the translation. In L1 the hit is decided against the valid bits and sequence tags, which are flops, and against the walker epoch of that cycle, and the translation is counted in that epoch there. L1 also hits in the line still being installed (below). The answer is written into the client's 8-entry answer queue, which hands answers back in request order. A hit reaches ``rsp_valid`` four cycles after the walker accepts the request.

A miss merges into a walk of the same line or starts one of four walks. Walks send their line reads in order on ``line_rd`` and commit the returning lines in the same order. At the commit the walk answers all its waiting lookups. A waiter answered with an invalid entry is walked again when its walk's line read had already left at the time of the lookup, and the second invalid answer is final. A bus error answers all waiters with ``rsp_bus_error``. The valid entries of a committed line are installed one per cycle in cycles without a lookup, preferring a free way and otherwise the set's round-robin victim. Until the next invalidation, lookups of that line are answered from the held line and do not wait for the install. The next line commits only after the install has finished. An installed word is forwarded to an L0 read of its set in the same cycle, because the RAM returns the old word.

The fence part (``sk_bt_walker_fence``) takes one invalidation at a time. It is described under Translation counting and the fence.

KV fetch
--------

``sk_kv_fetch`` is split into the job tracker ``sk_kv_fetch_jobs``, the translation table ``sk_kv_fetch_xlat``, one ``sk_kv_fetch_issue`` and one ``sk_kv_fetch_rob`` per plane, the side read channels ``sk_kv_fetch_side`` and one ``sk_kv_fetch_port`` per AXI read port.

Jobs
~~~~

The job tracker detects a new job at the rising ``valid`` of its context, tags it with a 2-bit dispatch order and one generation bit per context, and derives the block range and the first and last token in their pages a cycle later. A context counts as dead once it is killed, failed or released. The tracker reports the first error of each job as one ``EV_ERROR``. The status is bus error for an RRESP error (matched to the job by context and generation), invalid translation or bus error for a failed walker answer, and format mismatch when a plane cut by an epoch flip would continue in a page of another format or compressed length.

Translation table
~~~~~~~~~~~~~~~~~

The table is a ring of 16 slots shared by both ports. A slot stands for one block of one job and holds the translation, its epoch and two flags per port, finished and outstanding. Requests go out one per cycle from a registered request, oldest slot first, and an order FIFO matches the in-order answers to their slots. A slot is retired when both ports have finished it and nothing of it is counted. Releases are sent one per cycle, old parts of split slots first.

Issue
~~~~~

Each issue engine walks the table with its own pointer and follows jobs in dispatch order. For each slot it checks the translation, then computes the address in three registered steps (shift of the page by the frame shift, frame base, plane offset plus the first beat) and then issues the plane's bursts, one AR per cycle while a region is free. A plane therefore costs four cycles of set-up before its first burst. A BF16 or FP8 plane is read from the beat of the first token in range to the beat after the last one. A compressed plane is read from its start for its whole line count, also when that is longer than the raw plane. A count of 0 is read as one line, so that the decoder sees the plane and fails the job with decode error. A burst is issued only with the translation its address was built from and only while that translation's epoch is current. Otherwise the engine returns to the check step and builds the address again.

Reorder buffer
~~~~~~~~~~~~~~

Each ROB has ``MAX_BURSTS`` regions of 64 beats. A region is allocated at issue in round-robin order, freed when its last beat has drained, and its index is the burst's AXI ID. IDs 0 to ``MAX_BURSTS`` - 1 are therefore in use. Because the beats of one burst arrive in order, a per-region arrival count places each beat. The buffer is two single-port banks split by beat parity. A returning beat always wins its bank, because RREADY never drops, and the drain skips that cycle when it needs the same bank. A 10-entry item FIFO (``MAX_BURSTS`` + 2) keeps bursts and job ends in drain order. The drain reads one beat per cycle into a one-cycle pending stage, a 4-beat output FIFO and a register slice, and it reserves output space before each read. Beats of a dead context, or of an older generation of the context, are skipped as they arrive, and a job-end item leaves as one ``job_end`` beat once the items before it have drained.

Because a region is held for a whole burst, short bursts lower the data a port keeps in flight. With 64-beat planes (BF16, D = 128, 16-token pages) the eight regions cover 512 beats, while 16-beat planes cover only 128.

Ports and side channels
~~~~~~~~~~~~~~~~~~~~~~~

Each port arbitrates round-robin between KV bursts and its side channel into a register slice that drives AR, and registers each R beat before routing it by ID. A side read enters the slice only in a cycle in which AR is free (ARVALID low or ARREADY high), so it goes straight onto AR and never waits in the skid register. A KV burst can wait there. A side read that waits for AR therefore stays in its client's request slice, where a cancel still reaches it. This puts ARREADY on a path into the side channel's request slices and credits within the cycle, which is the only path from an AXI ready into a side channel. RREADY stays high out of reset, because each read has its buffer space reserved before it is issued. The control channel on port 0 (ID 14) serves ``desc_rd``, ``line_rd``, ``q_rd`` and ``new_rd`` round-robin, and the copy channel on port 1 (ID 15) serves ``copy_rd``. Each side channel has a 128-beat response buffer, issues a read only with credit for all its beats, allows eight reads outstanding and returns responses in issue order.

Each client request carries its context (``req_ctx``), and each client drives a cancel bit per context (``req_cancel``). A request is held in its client's register slice until it is issued, so a request of a cancelled context can still be waiting there, behind buffer credits or other clients. Such a request is never issued. It is dropped once every earlier read of the same client has returned its last beat, and the client sees a one-cycle ``rsp_drop`` in place of its data, in request order. A drop takes no credit and leaves the other clients and contexts alone. The Q load cancels a killed context, the append engine cancels its stopped job and the copy engine cancels the reads of a failed command, while the descriptor and line clients never cancel.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Step
     - Cycles
   * - issue engine AR to ``arvalid``
     - 1 (register slice)
   * - R handshake to ``beat_k`` or ``beat_v`` valid, beat already due
     - 5 (R register, bank write, drain read, output FIFO, register slice)

Page decoders
-------------

``sk_page_decoder`` is instantiated twice, with ``PLANE`` 0 on ``beat_k`` and ``fwd_k`` and ``PLANE`` 1 on ``beat_v`` and ``fwd_v``. Beats enter an 8-beat word FIFO whose ready is registered from the count. The FIFO is built from two ``sk_fifo`` instances that push and pop together, one for the 512 data bits and one for the 31 bits of plane fields, because a single 8 x 543-bit array would exceed the 4,096-bit limit for flop arrays.

The sequencer works on the head beat. At the first beat of a job it loads the job geometry, which was registered from the context a cycle earlier: the lead tokens from the tile start to ``start``, the tokens in range, the trailing tokens to the tile end, the distance from ``start`` to ``qpos0`` and the new-row count. Lead and trailing tokens are emitted as zero slices without a beat. A token in range takes ``D/32`` cycles, one slice per cycle. A BF16 beat is one slice, and an FP8 beat holds two slices, its low half first, converted by 32 combinational ``sk_fp8_to_bf16`` cells. A forwarded token waits for ``fwd.ready[c]``, reads its slice from the forward buffer and drops the plane data. The slot format is checked against the plane format at each beat. A mismatch stops the job with one ``EV_ERROR`` (format mismatch) and drops the rest of its beats.

The output path has two stages. The first registers the element tag and issues the forward read, the second merges the forward data, and a 4-beat output FIFO drives ``elem``. The sequencer emits only while the FIFO has room for everything in the two stages. A beat leaves on ``elem`` four cycles after its handshake on ``beat`` when the FIFOs are empty.

Compressed planes go through ``sk_comp_decoder`` (32 ``sk_comp_lane`` lane decoders, an 8-beat word FIFO with a 4-beat view, a prefix count that routes the requested words a step ahead), which ``sk_page_decoder`` instantiates. At the head of the word FIFO, the beats of a compressed plane of a BF16 slot go to the compressed decoder, and every decoded step comes out. Steps of tokens outside the plane's token range are dropped, and the others feed the same sequencer as BF16 beats, so zeroing and forwarded rows work unchanged. A decode error sends ``EV_ERROR`` with ``ST_DECODE`` once per job and drops the rest of the job's data up to its ``job_end``. A compressed plane costs one extra cycle.

Query and accumulator store
---------------------------

``sk_qo_store`` owns the two contexts. Context state (held, kill, the job snapshot) is in registers and broadcast on ``ctx_bus``. ``dispatch.ready`` stays high out of reset, because dispatch targets only a free context. ``dispatch.free[c]`` is registered and stays low while the context is held, while its Q load has reads outstanding and while ``append_busy[c]`` is high. ``ctx[c].kill`` is the registered ``dispatch.kill[c]`` of a held context.

``sk_qo_store_q`` queues Q loads in dispatch order, generates the reads and tracks them in an 8-entry FIFO. Responses are written one row slice per beat into the context's single-port Q RAM. The score array reads Q only after ``q_ready``, and the two contexts have separate RAMs. A load therefore never meets a read of the same RAM. A read returns two cycles after ``q.rd_enable`` (RAM and output register). A read error reports one ``EV_ERROR`` with bus error per job, unless the job has been killed, because a killed job already has its status and its table entry may belong to a later job by the time its last Q reads return. A kill stops the load after its offered read and stays in force after the release, until the next job enters the context. A release alone does not stop the load. A job with an empty range has no K tile, so the score array never waits for its ``q_ready``, and finalize can release its context before all its Q reads are issued. The load still reads every Q line, and the context stays busy until it ends. Such a job's record can therefore be written before its last Q read returns, and its table entry can then hold a later job. The error event names its context in ``data``, and the job table takes it only for an attention job in that context, which no later job can hold while the load runs.

``sk_qo_store_ml`` keeps m, l and the contribution flag of 64 rows per context in flops. Dispatch sets m to minus infinity and clears the flags, and l is left undefined until the first contribution. Reads return the next cycle and see a write to the same row in the same cycle.

``sk_qo_store_o`` splits each context's O into two single-port banks by address bit 0. Word ``group * (D/2) + dim_pair`` holds ``ROWS_PAR`` rows x 2 dims in FP32. A write has priority over a value-array read, which has priority over a finalize read. The value array keeps its read and its write of one cycle in different banks, and finalize reads a context only after ``done``, when the value array no longer touches it. The checker asserts both. A read returns two cycles after its enable.

Score array
-----------

``sk_score_array`` contains the K tile fill control ``sk_tile_fill`` with its RAM, the Q loader ``sk_score_qload``, the products and accumulators ``sk_score_mac`` and the drain ``sk_score_drain``.

The K tile buffer is one 1R1W RAM with two halves. Its fill control ``sk_tile_fill`` is the same module that the value array uses for V. A tile opens in the free half and is written slice by slice as elements arrive. A job end inside a tile closes it early, so a killed job whose decoder stopped mid-tile still drains. The fill control records per half the tile's first position, its out-of-range tokens and the beat count at which slice 0 is complete. The sequencer starts slice s of a tile once token 15 has written it (after ``15 * D/32 + s + 1`` beats) or once the tile is closed. Processing therefore overlaps the tail of the tile's arrival. It then issues one token slice per cycle in the order row group, slice, token.

For each slice step, the Q loader reads the ``ROWS_PAR`` row slices of the group one per cycle into a shadow register ahead of time, with zeros for rows beyond R. The K slice read from the RAM is registered once per row, so the RAM output drives ``ROWS_PAR`` registers rather than every multiplier. Yosys merges flops with equal inputs, so these copies, their valids and the per-row copies of the accumulator token are written in ``always_ff`` blocks that carry ``(* keep *)``. A register array that Yosys reads as a memory loses the attribute, so each K copy is a plain register of its row. The attribute does not stop Yosys from merging equal bits inside one register, so each row's one-bit valids ``k_valid``, ``k_row_valid`` and ``q_load_row`` are written in an ``always_ff`` of their own in a generate loop. The default ``sk_top`` netlist keeps all 24 of these flops. The shadow is copied into the active Q registers of each row one cycle after the slice starts, in step with the first K copy. Each row has 32 ``sk_bf16_mul`` cells and a 32-input ``sk_fp32_add_tree``, and an ``sk_fp32_add`` accumulates the slice sums into 16 FP32 registers per row, one per token. The old sum is read into a register one cycle before the add. The first slice adds -0, which returns its sum exactly. The data registers of the array load only with their valid, so an idle array holds its values and synthesis can gate their clocks.

When the last slice of a group starts, a drain command is queued. It waits 15 cycles until the accumulator of token 0 is final, then reads the 16 tokens one per cycle into a register, multiplies by ``score_c`` and applies the range, causal and window masks per row. Query token ``u`` of each row is stepped by a counter per lane instead of a divide by the group size. The drain owns two tile credits towards the softmax and spends one at the first group of each tile. The first slice of the next group may overwrite the accumulators only once the pending drain is sure to start.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Stage
     - Cycles
   * - issue to K slice read
     - 1
   * - K copy per row
     - 1
   * - products
     - 1
   * - 32-input tree
     - 10
   * - accumulate
     - 2
   * - drain start to score beat (read, scale, mask, register)
     - 5

Online softmax
--------------

``sk_softmax`` contains the arrival stage ``sk_softmax_arrive``, the score banks ``sk_softmax_sbuf``, the group preparation ``sk_softmax_prep``, the exponent pipelines ``sk_softmax_exp`` and the row assembly ``sk_softmax_row``.

The arrival stage writes each score beat into the score buffer half that ``tile_start`` selects and runs a per-row ``sk_fp32_max`` over the 16 tokens of a group. Its output feeds the next beat directly, because the score array sends a group's 16 beats back to back. At token 0 the second operand is minus infinity, selected by a flag that is registered from the previous beat's token (set after token 15 and after reset), so no token decode sits in front of the maximum. The tile maxima of complete groups go into a small 1R1W RAM. The score buffer has ``ROWS_PAR`` banks, and row i of token t sits in bank ``(i + t) mod ROWS_PAR``. A score beat thus writes each bank once, and a chunk of one row reads distinct banks.

The preparation stage starts a group once its maxima are written and the previous prepared group has been taken. In two stages it reads the tile maximum and forms ``m_new = max(m, tile max)`` against its own copy of the running maximum and contribution flags for the 64 rows, which it clears at each job end. The row stage writes m back to the store, where finalize reads it.

The issue stage takes one prepared group and sends one chunk of ``ROWS_PAR/2`` scores of one row per cycle (one score at ``LANES`` = 64), and a group takes 32 cycles (16 at ``LANES`` = 64). A row issues only with a P queue entry reserved for it, because the exponent pipelines cannot stall. At ``LANES`` = 512 a row keeps its entry for 17 cycles, from its first chunk until the pop is counted, so the queue has five entries to let a row issue every four cycles. The score banks register their read address, so the scores of a chunk arrive three cycles after its issue. The exponent pipelines register the issue once, with the chunk record loaded in every cycle, and then align it with that read. Each exp lane computes ``sigma - m_new``, ``sk_exp2`` and ``sk_bf16_round`` with a P16 result, and a masked score gives +0. The extra lane computes ``alpha = exp2(m_old - m_new)`` at the row's first chunk, forced to +0 before the row's first contribution. The softmax releases the score buffer half with a ``tile_release`` pulse two cycles after the last chunk of the tile's last group issues, when that chunk's bank read is done.

The row stage collects the chunks of a row, sends the row into the P queue with alpha and ``o_zero`` (no contribution before this tile), and sums the 16 P values with ``sk_fp32_add_tree``. It then reads l, computes ``alpha * l`` and adds the sum, taking the old l as +0 at the first contribution, and writes m and l back. A row whose ``m_new`` is still minus infinity leaves m and l untouched. P values are held in the queue as 23 bits, because a P16 value is never negative and has eight zero fraction bits.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Stage
     - Cycles
   * - chunk issue to sigma
     - 3 (address register, bank RAM, rotation register)
   * - subtract
     - 2
   * - exp2
     - 6
   * - P16 rounding
     - 1
   * - row sum tree
     - 8
   * - l update (read, multiply, add, write)
     - 1, 2, 2, 1

Value array
-----------

``sk_value_array`` contains the V tile fill control ``sk_tile_fill``, the V tile banks ``sk_value_vbuf``, the P row buffer ``sk_value_pbuf``, the mask builder ``sk_value_mask`` and the products and update ``sk_value_mac``.

The V tile buffer has two halves like the K buffer, the same fill control and the same start rule per slice. It transposes as it stores. Dim pair j of token t is kept in bank ``(t + j) mod 16`` of 16 1R1W banks. A beat thus writes each bank once, and a read of pair j finds all 16 tokens at one address. A read returns two cycles later, rotated into token order and registered once per row of the array. The copies carry ``(* keep *)`` for the same reason as the K copies of the score array, and each copy's read flag ``read_done`` is a register of its own, so all eight survive synthesis.

The P row buffer collects the ``ROWS_PAR`` rows of a group in a shadow while the previous group runs, and loads it into the active registers at the group start. Lanes beyond R take P = +0, alpha = +0 and a zero old O. The query token of each row is counted from the row order, without a divider. The mask builder computes the range, causal and window masks of all rows and tokens at the group start, and a masked token's product is forced to +0 whatever its V holds.

The array issues one dim pair per cycle. Each issue reads the V pair of all 16 tokens, forms ``ROWS_PAR`` x 2 x 16 ``sk_bf16_mul`` products with a P16 first operand, sums each row and dim with a 16-input tree, reads the old O word, computes ``(o_zero ? +0 : alpha * O) + tile sum`` and writes it back. Issues keep O address bit 0 equal to a free-running cycle phase, and the read-to-write distance is odd (7 cycles), so a read and a write in one cycle always fall in different banks. A stall of an odd number of cycles costs one extra cycle to realign the phase. As in the score array, the data registers and the stage tags load only with their valid. The product valid is formed one stage early and registered once per row and dim, so each copy drives the 16 multipliers of one tree straight from a flop. Each of the 16 copies is written in its own ``always_ff``, so Yosys keeps all of them and each drives the 16 multipliers of one tree.

When a job is killed, its two decoders may stop at different tiles. At the job end the array therefore drops P rows that have no V tile and a V tile that has no P rows, so the two streams leave the job together. After the job end has passed the pipeline, the context goes into a 2-entry ``done`` FIFO.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Stage, cycles after issue
     - Cycle
   * - V pair read
     - 2
   * - products
     - 3
   * - 16-input tree
     - 11
   * - O read issued, data
     - 7, 9
   * - alpha multiply
     - 9 to 11
   * - add
     - 11 to 13
   * - O write
     - 14

Finalize and write master
-------------------------

``sk_finalize`` contains the row stage ``sk_finalize_rows``, the normalizer ``sk_finalize_norm``, the output writer ``sk_finalize_out`` and the write arbiter ``sk_finalize_arb``.

The row stage takes one job at a time from ``done``. It captures the job fields, because the store may hand the context to another job after the release. It reads m, l and the contribution flag of rows 0 to R-1, one per cycle on ``ml_final``, computes ``v_scale * recip(l)`` (8 + 2 cycles) and ``(m + log2(l)) * ln 2`` (6 + 2 + 2 cycles) in two pipelines of equal length, and keeps the factors, the LSE values and the masked flags per context in registers. A killed job skips the reads and goes straight to the hand-off. The row tags, the m delay line, the O word and the normalizer's tag and assembly registers load only with a valid row or word, so the datapath holds still between jobs.

The normalizer first writes the LSE beats (16 rows per beat) into the write buffer. It then reads O one word per cycle, group by group and slice by slice, multiplies each FP32 by its row factor, rounds to BF16 (2 + 1 cycles), and assembles 16 dim pairs per row into one beat. A finished group of ``ROWS_PAR`` beats is written into the buffer one beat per cycle. A masked row writes +0 whatever O and l hold. Buffer space for a whole group is reserved before its first O read. ``ctx.release_valid`` rises one cycle after the last O word has arrived from the store.

The write buffer is a 128-beat 1R1W RAM filled in write order. The output writer splits the LSE region and the output region into bursts of at most 64 beats that stop at 4 KiB. When a row group is larger than 32 beats, bursts also stop at group ends, so a burst never waits for a group that waits for buffer space. An AW is offered only when all beats of its burst are in the buffer, and the LSE strobes cover rows 0 to R-1 exactly. B responses are matched to bursts in a 16-entry FIFO. After the job's last response ``EV_OUTPUT_DONE`` goes out, with bus error if any response failed. A killed job writes nothing and queues its event behind the responses of earlier jobs, so events stay in job order.

The arbiter holds each client's AW in a register slice and grants round-robin among output (ID 0), records (ID 1), append (ID 2) and copy (ID 3). The AXI ID is the client index. W beats follow in AW order, a whole burst at a time, from a 4-entry order FIFO through a register slice. BREADY is high out of reset, and each B response is routed by its ID one cycle later. A client offers an AW only with its data ready or on its way. The W channel can still wait a few cycles for append data while a decoder reads the same forward buffer.

Each slot is a two-entry register slice (``sk_reg_slice``), so a client sees ``aw_ready`` low only when two of its AWs wait in the slot and it offers a third. The W beats of a burst are taken only after the arbiter has accepted its AW, because ``w_ready`` needs the client's entry at the head of the order FIFO and ``aw_accept`` pushes that entry. The completion writer ``sk_queue_record`` starts a record only when its ``aw_valid`` and ``w_valid`` registers are both clear, that is, after the single W beat of the previous record has been taken and therefore after the previous AW has left the slot. At most one record AW is in the slot, the skid register of the slice stays empty and ``aw_ready`` of the record client never falls. A record AW still waits in its slot while AWREADY is low or another client is granted, and the checker covers that wait (``cover_record_aw_held``). The record stall point (``cover_record_aw_stall``) cannot be hit.

While the output or copy client raises ``aw_cancel``, its slot takes no part in the arbitration, and the arbiter drops the AWs the slot still holds, one per cycle, with an ``aw_drop`` pulse to the client a cycle later for each. These AWs were never offered on AW, and none of them enters the order FIFO, so W never waits for their beats. An AW that the arbiter has already placed on AW stays there until AWREADY, and its beats follow as usual. Each AW of these two clients that the arbiter places on AW is reported with an ``aw_offer`` pulse a cycle later.

The output writer counts the AWs it has handed to the arbiter and not yet seen offered or dropped, and it hands over the first AW of a job only when that count is zero, so every held AW belongs to one job. It raises ``aw_cancel`` while it holds AWs of a job that is killed or has had an error response of its own. The kill is registered first, so the cancel reaches the arbiter one cycle after ``job_kill`` rises. A dropped burst still has its response entry and its beats in the writer. Each drop gives one credit, which retires a response entry of the same job in place of a B response, and the next job's first AW also waits until the credits are used, so they never retire an entry of another job. The beats go to W only while an offered burst still owes beats. When none does and a dropped burst does, the head beat belongs to the dropped burst and is discarded without a handshake, because dropped bursts follow every offered burst of their job. The event therefore still follows the last B response of the bursts that were issued, and with AWREADY held low across a kill, no AW of the killed job is offered after it (``output_cancel_drops_held_addresses`` in the finalize unit test, and ``output_error_drops_held_addresses`` for an error response of the job).

The copy writer ``sk_append_copy_write`` offers its next AW as soon as the previous one is taken, with up to four bursts open, so the copy client can fill its slot. The beats of a burst whose AW has not been accepted stay in the writer's 64-beat buffer and 2-beat W slice, so the copy client reaches the stall only when the two bursts in its slot and the one it offers add up to 66 beats or less. Bursts are 32 beats except the last of a plane, which means a plane must end in a short burst. With AWREADY held low, a copy of 33 K lines and 33 V lines (bursts of 32, 1, 32 and 1 beats) stalls the copy client, whether its first AW or another client's AW is waiting on AWREADY. Copies of whole 32-line or 64-line planes never do.

Append and copy engine
----------------------

``sk_append_copy`` contains the append engine ``sk_append_copy_rows`` with its reader ``sk_append_copy_fill``, quantizer ``sk_append_copy_quant`` and write-data reader ``sk_append_copy_wdata``, two forward buffers ``sk_append_copy_fwd`` (K and V), and the copy engine ``sk_append_copy_copy`` with ``sk_append_copy_read``, ``sk_append_copy_write`` and the encoder ``sk_compress_encoder``. Append events go out ahead of copy events.

Append
~~~~~~

A new job with ``new_rows`` above 0 raises ``append_busy[c]`` at its rising ``valid`` and enters a 2-entry queue. The engine handles one job at a time. It reads the K rows and then the V rows from ``new_addr`` on ``new_rd`` in reads that stop at 4 KiB, and writes each slice into the context's forward buffer. For an FP8 slot each beat first passes 32 ``sk_fp8_quant`` cells and is converted back to BF16, so the buffer holds the values a later job will read from the page. When all rows are in the buffer, ``fwd.ready[c]`` rises and stays up until the context is released.

Meanwhile the engine translates the page of ``qpos0`` and, when the rows straddle into the next page, that page too, with at most three lookups outstanding. The entry format must equal the slot format (BF16 or FP8), and a compressed page fails with format mismatch. After the fill, the writer walks up to four segments (K and V of the first page, K and V of the second), issues bursts that stop at 4 KiB with at most four open, and reads the write data from the forward buffer. For an FP8 slot it packs two slices per beat, converting each buffered BF16 value back to its E4M3 code without rounding. Each forward buffer is one single-port RAM per context, with the fill first, then the decoder read, then the page writer.

The engine reports the first error as ``EV_ERROR`` and ends each job with ``EV_APPEND_DONE``, which carries the error, aborted when a kill cut the writes short, or success. It clears ``append_busy[c]`` with that event, after all reads, write responses and translation releases of the job.

Copy and compress
~~~~~~~~~~~~~~~~~

The copy engine takes one command at a time. It reads the K plane and then the V plane of the source frame on ``copy_rd`` into a 128-beat buffer, with space reserved before each read, and moves one plane at a time to the writer. The writer buffers 64 beats and issues bursts of up to 32 beats that stop at 4 KiB, with four open. A copy moves k_lines and v_lines lines. A compress reads the raw planes (``2PD/64`` lines each) through the encoder and writes the compressed streams. When either stream turns out longer than its raw plane, the writer drops the excess, the engine waits for all write responses of the pass and then runs a plain copy of the raw planes, reporting BF16. ``EV_COPY_DONE`` carries the status, the result format and the line counts.

The first error response of a command, RRESP on a copy read or BRESP on a copy write, sets the engine's ``failed`` flag within four cycles of the AXI handshake (two for a B response). From then on the command issues nothing more:

* The engine starts no further plane, the reader offers no read, and the reader's ``req_cancel`` makes the copy channel drop every read still waiting for AR, each with an ``rsp_drop``.
* The writer takes no more beats and offers no AW, and its ``aw_cancel`` makes the write arbiter drop the AWs still held in the copy slot.
* Reads already on AR return their beats into the reader's buffer, and bursts already on AW get all their beats from the writer's buffer.

The engine counts reads until their last beat or their drop, and bursts until their B response or their drop. When both counts are zero, it gives the reader, the encoder and the writer a one-cycle local reset (``datapath_clear``, a register ANDed into their ``rst_n``), which empties the read buffer, the encoder lanes and pack FIFO, the write buffer, the length FIFO and the W slice. Only then does it send ``EV_COPY_DONE`` with bus error and zero result fields, so the record follows the last response, and the next command starts on an empty datapath. The beats of a dropped burst can already sit in the W slice with ``w_valid`` high, and the local reset clears them without a handshake. This is safe because the arbiter serves the copy W port only for bursts it has placed on AW, and the W handshake checkers of the copy client are disabled while it cancels.

The copy read data goes from the output register of the fetch side channel straight into the write port of the copy buffer macros, and before placement this path misses hold at the fast corner against the 50 ps hold time of the macro until the hold repair of layout adds delay cells.

The encoder has 32 ``sk_compress_lane`` lanes, one per element lane, each with a 10-word queue. The lanes code one 32-element step per input beat, with the Rice parameter compared a cycle after the sums it uses. The encoder and decoder lanes share ``sk_rice_sums`` for that compare and for the running-sum update. A scheduler replays the decoder's word demand with the worst-case request rule and takes the words of 16 lanes per cycle in lane order. One step therefore costs two cycles. ``sk_compress_pack`` packs the words into beats through a 6-beat output FIFO that can take two beats in one cycle.

Kill, abort and errors
----------------------

A unit that detects an error of an attention job sends ``EV_ERROR`` with the job id. The sources in this build are the fetch (bus error on an RRESP error, invalid translation or bus error from the walker, format mismatch across a fence), the decoders (format mismatch), the store (bus error on the Q load) and the append engine (bus error, invalid translation, format mismatch). The job table keeps the first error status and marks the entry killed. While an attention entry is killed and still holds its context, the table drives ``dispatch.kill[c]`` and the store shows it as ``ctx[c].kill``. The table stops driving it at ``EV_OUTPUT_DONE`` or when a new job is granted the same context. That new job's ``dispatch.valid`` comes four cycles after its grant and the kill falls two cycles after it, so a new job never sees the old kill. An abort that reaches the table between the grant and the dispatch can still raise the new job's own kill before the store accepts the job. The store shows a kill only from the second cycle of a job, and every unit then handles it as a kill that came after the dispatch.

A killed context is wound down as follows:

* The fetch issues nothing more for it, skips its returning beats in the ROB, and sends the ``job_end`` beats once all bursts of the context have returned. Lookups already in the walker are answered and released at once.
* The decoders drop its data beats and pass ``job_end``. The tile buffers close a partial tile at the job end, the arrays run whatever they hold, and the value array drops unmatched P rows or V tiles.
* The Q load stops after its offered read and cancels the context's reads in the control channel, so reads without an address are dropped. The score array's Q loader treats a killed context as loaded.
* Finalize samples the kill when it accepts ``done``. A killed job skips its reads and writes, releases its context at the hand-off and sends ``EV_OUTPUT_DONE`` with success, which leaves the table's first error in place. A kill that arrives later reaches finalize through the per-job kill vector (``job_kill``, driven by the job table through ``sk_dispatch_if`` and ``sk_ctx_if``): the output writer hands over no further address, cancels the addresses it has handed to the arbiter that are not yet on AW, gives the bursts already offered all their beats, drops the rest of the job's beats, and sends ``EV_OUTPUT_DONE`` after the responses of the bursts issued.
* The append engine stops issuing reads and writes, cancels its new-row reads that have no address yet, waits for those in flight, releases its unused translations and sends ``EV_APPEND_DONE``. It keeps the kill of each context from the job's arrival, because a killed job can be released, and its kill dropped, while its append still waits behind the other context's append.

The record of a killed job waits only for ``EV_OUTPUT_DONE`` and, with new rows, ``EV_APPEND_DONE``. Q load reads and walker lookups of the job can therefore still be outstanding when the record is written. The store keeps the context busy until its Q reads have returned or been dropped, and the fetch releases the late translations as they arrive.

Abort of a ring is a one-cycle ``abort_request``. The table marks all running attention entries of that ring aborted and killed, while copy, compress and invalidation entries run to completion. The ring records its tail, reads the descriptors from its head to that tail even while paused or disabled, and completes each as a reject with status aborted (bus error when it cannot be read). It reports aborting until its head has reached the recorded tail and no aborted entry of the ring is left. Descriptors announced after the request are checked and dispatched as usual once the head has reached that tail, and they can take the head past it while aborted jobs still run. Drain records the tail in the same way, stops offering at it and pulses ``drained`` once the ring has no entry left in the table.

Context release
~~~~~~~~~~~~~~~

A context is held from the dispatch that fills it to the finalize release, which comes after the last O read or, for a killed job, at the hand-off to the writer. Finalize has captured everything it still needs by then. The store keeps the context from being free until its Q load has no read outstanding and ``append_busy[c]`` has fallen, so no response of the old job can land in the new job's state. A context is low in ``valid`` for at least one cycle between two jobs, and the users detect a new job at the rising edge. The output writes and the record of the old job then proceed while the next job streams.

Translation counting and the fence
----------------------------------

The walker keeps a 1-bit epoch and an 8-bit count of translations in use per epoch. Each hit decided in L1 and each valid answer at a walk commit adds to the count of the current epoch, and each release pulse subtracts from the count of the epoch it names. Invalid and bus-error answers are not counted. The fetch and the append engine each send at most one release per cycle.

The fence takes an invalidation in cycle t and applies it in cycle t+1. In that one cycle it clears the valid bits of all matching ways (by sequence, or all), marks stale every walk whose line read has left, drops the line being installed, and flips the epoch, which decisions see from cycle t+2. A stale walk commits nothing and is walked again, unless its line read returned an error. Such a walk answers its waiters with bus error, because the failed read was issued for their jobs and no entry of it is used. A line that commits in the apply cycle installs nothing, and its waiters are answered and counted in the old epoch, because their decision belongs to the cycle before the flip. When the count of the old epoch reaches zero, ``inval.done_valid`` pulses with the job and the fence latency goes to the counters. The next invalidation is taken only after the previous one has completed, so two epoch values are enough.

The fetch engine releases a translation when both ports have finished its slot and no burst of it is outstanding, or, for a dead job, as soon as nothing of it is outstanding. It compares each held translation with the walker epoch in each cycle. An old-epoch translation that has issued nothing is released and asked again. One that has issued bursts and has work left is split. Its old part stays counted until those bursts return, and the slot asks again and resumes the plane in the new page after the beats already issued. A burst is therefore never issued with an old-epoch translation after the fetch has seen the flip. The fence waits only for bursts already issued.

The append engine holds at most two translations. It releases one after the last write response of its segments, or at once when the translation is unused and stale or the job has stopped. A stale unused translation is asked again. An old-epoch translation that has issued writes and has rows left is split as in the fetch. Its old part is set aside and stays counted until the write responses of the bursts already issued have returned, and the slot asks again and writes the remaining rows with the new translation. An append write is therefore never issued with an old-epoch translation after the engine has seen the flip.

Decisions taken for the fence, the faults the models found and the test scenarios are in Translation fence models.

RAMs
----

Every RAM is an ``sk_ram_sp`` (single port) or ``sk_ram_1r1w`` (one read and one write port) instance. Both have a read latency of one cycle and hold their read data until the next read. A 1R1W read of the address written in the same cycle returns the old data. Arrays of at most 4,096 bits are built from flops. Larger arrays are tiled from the ASAP7 fakeram macros (``sk_ram_sp``) or fakeregfile macros (``sk_ram_1r1w``). The wrapper charges every candidate shape with the outline of its macros, a 2 um halo on each side (the layout halo) and a fixed 250 um2 per macro for pins, power hook-up and bank select, and takes the shape with the least charged area, then the fewest macros. Without the fixed charge a 32 x 512 buffer would be spread over 19 small macros. The table gives the instances at the default parameters.

.. list-table::
   :header-rows: 1
   :widths: 26 10 8 14 20 22

   * - Store
     - Wrapper
     - Count
     - Depth x width
     - Macros per instance
     - Access
   * - ROB banks (two per port)
     - SP
     - 4
     - 256 x 512
     - 2 x fakeram 256x256
     - one arrival or one drain per cycle each, by beat parity
   * - Control and copy read buffers (fetch)
     - 1R1W
     - 2
     - 128 x 516, 128 x 515
     - 48 x fakeregfile 32x46
     - one beat in and one out per cycle
   * - Walker ways
     - 1R1W
     - 4
     - 64 x 102
     - 2 x fakeregfile 64x64
     - one lookup read and one install per cycle
   * - Q (one per context)
     - SP
     - 2
     - 512 x 512
     - 4 x fakeram 256x256
     - load writes, then one row slice read per cycle
   * - O banks (two per context)
     - SP
     - 4
     - 512 x 512
     - 4 x fakeram 256x256
     - one read or write per bank per cycle
   * - K tile buffer
     - 1R1W
     - 1
     - 256 x 512
     - 16 x fakeregfile 128x64
     - one slice in and one out per cycle
   * - Softmax score banks
     - 1R1W
     - 8
     - 256 x 32
     - 8 x fakeregfile 32x46
     - one score beat in, one chunk out per cycle
   * - Softmax tile maxima
     - 1R1W
     - 1
     - 16 x 256
     - flops
     - one group in, one group out
   * - V tile banks
     - 1R1W
     - 16
     - 256 x 32
     - 8 x fakeregfile 32x46
     - one slice in and one dim pair of 16 tokens out per cycle
   * - Finalize write buffer
     - 1R1W
     - 1
     - 128 x 512
     - 8 x fakeregfile 128x64
     - one beat in and one out per cycle
   * - Forward buffers (per context and plane)
     - SP
     - 4
     - 128 x 512
     - 4 x fakeram 64x256
     - fill, then decoder read, then page writer
   * - Copy read buffer (append)
     - 1R1W
     - 1
     - 128 x 512
     - 8 x fakeregfile 128x64
     - one beat in and one out per cycle
   * - Copy write buffer (append)
     - 1R1W
     - 1
     - 64 x 512
     - 8 x fakeregfile 64x64
     - one beat in and one out per cycle

The FIFOs with a RAM behind them (``sk_fifo_ram``, used for the three read buffers and the copy write buffer) keep three output registers to cover the RAM latency without using ``out_ready`` to start a read. The other queues of the design are ``sk_fifo`` flop FIFOs, and the job, context and cache state (m and l, the walker's valid bits and sequence tags, the finalize factors) are flops. In the smallest build (``LANES`` = 64, ``MAX_HEAD_DIM`` = 64, ``MAX_BURSTS`` = 1, ``BTC_ENTRIES`` = 16) the walker ways, the tile maxima and the V banks become flops, and the other shapes change with the depths.

.. include:: ram_inventory.rst

Timing
------

The clock period is 2.78 ns, and a 32-bit add at the slow corner takes 1.1 ns. The cell pipelines (FP32 add and multiply in two stages, every adder-tree level in two, exp2 and log2 in six, the reciprocal in eight) are given in Arithmetic, section Timing. The unit pipelines are built around them, and the valid and data outputs between units leave from registers.

The feedback loops that close within one cycle are these:

* The softmax running tile maximum. One ``sk_fp32_max`` (a compare and a select) feeds its second operand for the next beat.
* The Rice lanes of the encoder and of the compressed decoder. Each decodes or codes one element and updates its running sum in one cycle, with the parameter compared a cycle later from the registered sums. In the decoder the word requests are decided a step ahead with the worst-case code length, so the prefix count and the word routing sit in the cycle before the lanes take the words.
* Counters and pointers, such as the 32-bit event counters, the job cycle counts and the fence latency (one 32-bit increment each), FIFO pointers, credits, ROB arrival counts and the walker's epoch counts (an 8-bit add and subtract).
* The decoder sequencer, which steps 32-bit position and count registers by one per token and selects the slice data through the FP8 converters into a register.

Every other loop spans several cycles by construction. A score accumulator is read and written again once per 16 issues, against a 2-cycle add. An O word is read 7 cycles after its issue and written at 14, and the same word comes back only in the next tile, at least 32 issues later. The softmax updates l once per row and tile. Wide address arithmetic is split into registered steps: the fetch issue engine takes three cycles to form a plane address, the output writer precomputes the next 4 KiB page in its plan cycle, and the ring and record addresses are registered from the head and tail.

Reset
-----

Reset is synchronous and active low on the single clock. Every control register (valid flags, states, pointers, counts, credits, epochs, arbiter pointers) is reset. RAM contents and datapath registers are not, and their readers are gated by reset valids. While ``rst_n`` is low, every ready of a FIFO or register slice is low, RREADY, BREADY and PREADY are low, and no VALID is raised.

After reset the contexts are empty, the job table is free, the walker has no valid way and its epoch and counts are zero, the rings' heads are zero and STATUS.IDLE reads 1. ``dispatch.ready`` and ``dispatch.free`` rise one cycle after reset ends, and a ring with announced descriptors requests its first read two cycles after reset ends. An APB access in the first cycle after reset is decoded normally and completes with its one wait state. m and the contribution flags are reset to minus infinity and zero, although dispatch sets them again for every job.

The checkers are disabled while ``rst_n`` is low. A checker that looks back across clock edges (``$past``, ``$stable``, ``|=>``) is also disabled until the edges it looks back to have sampled ``rst_n`` high, because the values sampled at the edge that applies the reset are those from before it. The condition comes from ``sk_reset_chk`` and holds for a reset of one edge as well as for a longer one. The arithmetic checkers apply it only to their properties that compare data LATENCY edges back, and they require that no output is valid within LATENCY edges of a reset. The register bank checker applies it only to the generation check, so that the APB timing of an access in the first cycle after reset is still checked. A testbench can raise ``rst_n`` in the same time step as a rising clock edge, and the design then leaves reset on that edge. On that edge ``disable iff`` already sees ``rst_n`` high while the checked signals are still sampled in reset. The register slice checker is therefore also disabled by the sampled ``rst_n``, because its ``in_ready`` follows ``rst_n`` through logic.

The engine keeps no record of transactions issued before a reset. The interface specification (section Reset) gives the procedure for resetting the engine alone.

Limitations
-----------

* STATUS.IDLE watches the AXI ports (``read_idle`` from the fetch, ``write_idle`` from the write arbiter), the descriptor reads and the job table. It does not see a block-table line read still queued inside the walker or the fetch's request slices for a job already aborted.
