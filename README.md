# Samarkand-PAE

Samarkand-PAE is a paged-attention engine for large-language-model inference, written in SystemVerilog. It computes grouped-query attention for one KV head per job over a paged KV cache: 512 BF16 multiply-accumulates per cycle with FP32 accumulation, two 512-bit AXI4 read ports for the K and V planes, one AXI4 write master, an APB4 register bank, four descriptor rings with a completion ring, and a block-table cache with an invalidation fence. The target clock is 360 MHz on ASAP7, single domain.

```
 APB4 --> sk_regs --------------------- config slots, rings, counters, irq
             |
 rings --> sk_queue_mgr --> dispatch --> contexts 0 / 1 (sk_qo_store)
             ^   |                          | Q load
  completion |   +-> invalidate -> sk_bt_walker <--- translate ---+
  writer ----+   +-> copy/compress -> sk_append_copy - forward -+  |
                                                                v  |
 AXI R0 (K) --> sk_kv_fetch (ROB 0) --> sk_page_decoder 0 --> sk_score_array --> sk_softmax
 AXI R1 (V) -->            (ROB 1) --> sk_page_decoder 1 --> sk_value_array <-- P, alpha
                                                                | O read-modify-write
 AXI W  <-- sk_finalize (write master, arbiter) <-- O, m, l ----+
```

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, registers, descriptors, records, block tables, page formats, job semantics, ordering, host procedures, reset, targets |
| `doc/arithmetic.rst` | the exact arithmetic (FP32 rules, trees, exp2, log2, reciprocal, FP8, attention datapath) |
| `doc/microarchitecture.rst` | the units as built, internal interfaces, pipelines, RAMs (with the generated `doc/ram_inventory.rst`) |
| `doc/verification.rst` | the random mix test, the parameter sweeps and coverage |
| `doc/formal.rst` | the SymbiYosys proofs and the mutant runs |
| `doc/fence_model.rst` | the Murphi models of the translation and invalidation protocol and of the walker pipeline, and the walker proof |
| `doc/synthesis.rst` | synthesis, constraints, layout flow and their results |
| `doc/design_review.rst` | design-review findings, fixes and covering tests |
| `sw/sk_regs.h` | C register and structure definitions |

## Release 1.0

Release 1.0 is the RTL of f9fb424, and the main branch holds it with the fixes listed below. The release checks below ran on f9fb424, except four that ran on other commits, each named in its row: the synthesis of the default `sk_top` (727dd84, whose RTL differs only in a bound checker that synthesis does not read), the layout of `sk_regs` (bdd85a0, which adds its floorplan setting), the gate-level simulation (f0babe7, which adds `make gls`) and `make formal` (in the local `.ci/run` on a4399e1, with the proofs and RTL of f9fb424). The commits from f9fb424 to 66ac9bf add top-level cases (`test_append_cases.py`, `test_feature_cases.py`, `test_order_cases.py`), `make gls`, `make pnr`, the layout setting and documents, and change no RTL. The RTL changes after 66ac9bf are the fixes under Since release 1.0, and the figures of this section and of Measured results are of the release 1.0 RTL unless they name a later commit. The added cases passed on the RTL of f9fb424 when they were written, and again in `make test` of the local `.ci/run` on a4399e1. Every feature of the specification is built. The release is signed off in layout for `sk_regs` alone: `sk_top` has been synthesized and timed but not placed and routed, and the per-row error target is missed (see Known issues).

### Since release 1.0

The commits after release 1.0 add top-level cases that drive operations into each other at the ports (`doc/verification.rst`, Cases where operations meet) and a hostile profile of the random mix. They found two design faults, both fixed in RTL with a unit or top-level case and a mutant row that puts the fault back:

- A job whose Q or new-row read came back with an error still issued the control reads it had already handed to the read channel, up to three bursts and 480 cycles later. The channel now drops a cancelled context's requests that have not reached AR (`test_bus_errors.py`, `query_and_new_row_errors`, mutant row 127).
- A job whose output or LSE write came back with an error still wrote the rest of its output. Finalize now stops offering the job's bursts once one of its own writes fails (`test_bus_errors.py`, `output_and_lse_write_errors`, the finalize unit case `finalize_write_error_stop`, mutant row 128).

Four behaviours that a user would call wrong or undefined were then fixed in RTL and stated in `doc/interface.rst`, each with top-level cases that failed on the earlier design and a mutant row that puts the fault back (`doc/formal.rst`, Fault rows):

- Weighted round-robin now holds its weights with short jobs. Each ring reads up to DESC_AHEAD = 3 descriptors ahead of dispatch, HEAD included (about 6,300 flops, 4,200 more than the single prefetched descriptor before). With all four rings backlogged by single-page decode jobs and 180-cycle memory, weights 3, 1, 1, 1 and 1, 2, 4, 8 give each ring exactly its weighted share over 210 dispatches, where one descriptor per ring gave plain round-robin (`test_read_ahead.py`, 11 cases, and `weight_shares_long_jobs` with 1,024-token jobs in `make regress`; mutant row 132).
- A failed copy or compress command stops at its first error response: no read or write of the command whose address was not yet offered is issued, and its record waits for what was issued (`test_command_errors.py`, 8 cases; mutant row 131). The write arbiter also drops the held output and LSE addresses of an aborted or failed attention job, so that such a job issues nothing after the abort window even with AWREADY held low (`test_abort_write_hold.py`; finalize unit cases; mutant rows from 140).
- A record write that gets an error response is reported as a lost record: status 8 in ERR_INFO with the record's own status, its tag and ring index in ERR_TAG, its completion-ring slot in the new ERR_SLOT, the new RECORDS_LOST counter, IRQ_STATUS.ERROR, and every counter counting the job once (`test_record_errors.py`, a failing record first, in the middle and last of a burst on each ring; mutant row 130).
- The remaining silences are settled, each with its case: the status of a job aborted while its output writes are in flight (a 16-cycle window after the last write response, `test_abort_cases.py`), the meaning of HEAD with descriptors read ahead, PAUSE and DRAIN written together and in either order and the edge at which a drain ends, the edge from which a commit makes a dispatch stale (DISPATCH_TO_Q = 9), and the Q reads of fully masked rows (`test_dispatch_rules.py`, `test_read_ahead.py`). At the end of a drain DRAINING now clears at the edge that sets PAUSE and raises DRAINED (mutant row 150).

The cases of this work found three more faults in the RTL, each fixed with a unit case and a mutant row: a Q load of a released context stopped early (row 147), a Q error of a killed load reached the job table (row 148), and a late Q error of an empty-range job changed the status of the next job in its table entry (row 149).

Later top-level cases found two more faults in the RTL, each fixed with a case that fails on the earlier design and a mutant row that puts the fault back (`doc/formal.rst`, Fault rows):

- A descriptor completed at HEAD without dispatch ended its ring's turn, because the next grant came while the ring's next head was still in its two check cycles. Commands, invalidations and rejected heads could also be granted while an attention job was handed to its context, which ended the turn of a ring whose next attention head was waiting only for that hand-over. The dispatcher now waits for the turn holder's checks and grants nothing during the hand-over, and `doc/interface.rst` says which heads are dispatchable (`test_dispatch_rules.py`, `turn_kept_after_rejected_head`; `test_read_ahead.py`, `round_robin_turns`; rows 151 and 153).
- A job with new rows that was aborted while its append waited behind the other context's append still read and wrote its new rows hundreds of cycles after the abort. The append engine now keeps the kill of each context from the job's arrival (`test_append_cases.py`, `abort_of_a_queued_append`; the append unit case `kill_while_queued`; row 152).

Three checker assertions stopped runs on legal input and were fixed, each with a case that fails on the earlier checkers. Properties that look back with `$past` or `$stable` fired after a reset of one cycle, so no checker now judges a value across a reset (the one-cycle reset cases of `test_memory.py` and `test_registers.py`). The walker's single-way check judged the way match in cycles with no lookup or fill, and now runs only with an operation in L1 (`test_block_table_cache.py`, `reinstall_into_a_full_set`, smallest build). A new walker property checks that no set holds two copies of an entry. The Q store's dispatch check fired on a job aborted between its grant and its dispatch, and now allows the job's own kill (`test_abort_cases.py`, `abort_between_grant_and_dispatch`).

Two checkers stopped runs at the limits of the fields and were fixed: the page decoder checker formed the end of the last logical block (2^32) in 32 bits, and two finalize checkers compared wrapping 16-bit counts. Release 1.1, with every release check on one commit that holds these fixes, has not been made (see Known issues).

The layout sign-off was then reworked. `make pnr` now lays out every unit, runs every step even after a failure and fails at the end. The gate-level reset bench read 0x030, which became ERR_SLOT with the lost-record reporting, as an unmapped word, so `make pnr` failed in `make gls`. It now reads ERR_SLOT and takes 0x034 as the unmapped word. The RAM wrappers no longer tie the unused row bits and the padding bits of a macro to constants, whose tie cells detailed placement could not put inside a macro halo, and the layout flow lets hold repair insert buffers up to the instance count and spreads the larger units and their pins (`doc/synthesis.rst`, Layout). The layout report also fails a run timed at a clock slower than 360 MHz.

## Features

Each case below runs in `make test` on the default build, and `make test-small` runs the top-level cases on the smallest build, except where the row says otherwise. Every case that runs jobs compares each of them with the reference model and checks that it completes exactly once. The random mix (`test_mix.py`) exercises every feature together.

| Feature | Top-level cases (`dv/tests`) |
|---|---|
| Four descriptor rings with doorbells, weighted round-robin dispatch, a completion ring with records and an interrupt | `test_queues.py` (`weighted_rings`, `completion_ring_full`), `test_order_cases.py` (`doorbell_steps_over_valid_descriptors`, `doorbell_steps_over_bad_descriptors`, `completion_ring_slow_head`), `test_registers.py` (`interrupts_and_errors`), `test_ring_control.py` (`weights_rewritten_while_busy`), `test_shape_limits.py` (`smallest_rings`, `largest_rings`, and `largest_rings_wrap` in `make regress`), `test_read_ahead.py` (descriptor read-ahead and weighted shares with single-page jobs, 11 cases, and `weight_shares_long_jobs` in `make regress`), `test_dispatch_rules.py` (`head_at_each_step`, `turn_kept_after_rejected_head`) |
| Pause, drain and abort per ring, and the global CTRL.ENABLE | `test_queue_control.py` (`pause_ring`, `drain_ring`, `pause_and_drain_with_bursts_in_flight`, `abort_with_bursts_in_flight`, `abort_with_held_append`, `disable_lets_dispatched_jobs_finish`), `test_ring_control.py` (17 cases, at every step of the head job, on two rings at once and with commands), `test_config_race.py` (`enable_toggles`), `test_abort_cases.py` (eight cases on the 16-cycle abort window, and `abort_between_grant_and_dispatch` with the abort swept across the job's grant), `test_abort_write_hold.py` (four cases with AWREADY held across the abort), `test_dispatch_rules.py` (`pause_write_edge`, `pause_and_drain_edges`, `drain_end_edges`, `abort_edge_after_last_response`), `test_read_ahead.py` (`pause_and_drain_together`, `drain_end_against_pause_write`) |
| An aborted job leaves every other job bit-identical | `test_queue_control.py` (`abort_with_bursts_in_flight`), `test_ring_control.py` (every case) |
| Eight configuration slots with shadow registers, commit and the generation check at dispatch | `test_registers.py` (`commit_and_generation`), `test_queues.py` (`stale_slot_generation`), `test_config_race.py` (nine cases racing commits against dispatch, and the generation wrap in `make regress`), hostile mix seeds 101 and 102 (`test_mix.py`, `test_mix_hostile`), `test_dispatch_rules.py` (`commit_edge`), `test_read_ahead.py` (`generation_checked_at_dispatch`) |
| APB4 register bank: access rules, reset values, error registers, status bits and counters | `test_registers.py` (`reset_values_and_access`, `unmapped_and_unaligned`, `counters_after_run`, `status_bits`), `test_record_errors.py` (lost records on each ring: ERR_INFO, ERR_TAG, ERR_SLOT, RECORDS_LOST) |
| Failure statuses: bad descriptor, stale slot, bus error, invalid translation, decode error, format mismatch, aborted, record lost | `test_queues.py` (`bad_descriptors`), `test_queue_control.py` (`failures_with_new_rows`), `test_formats.py` (`compressed_truncated`, `format_mismatch`), `test_stall_cases.py` (`failed_translation_then_empty_job`), `test_append_cases.py` (`table_line_error_for_append`), `test_bus_errors.py` (eight cases, an error on the first, a middle and the last beat of every client), `test_codec_limits.py` (`compress_length_boundary`), `test_command_errors.py` (eight cases, SLVERR and DECERR on copy and compress reads and writes), `test_record_errors.py` (four cases) |
| Block-table cache (4-way, 256 entries by default, four walks in flight), invalidate by sequence and invalidate all with the fence | `test_feature_cases.py` (`block_table_cache_ways_and_entries`), `test_block_table_cache.py` (`four_walks_in_flight`, `rewalk_of_invalid_entry`, `fill_cut_by_invalidation`, `reinstall_into_a_full_set`), `test_invalidation.py` (seven cases), `test_append_cases.py` (`flip_during_row_writes`), `test_migration.py` (`migrate_under_running_jobs`), `test_fence_load.py` (14 cases), `test_shape_limits.py` (`fields_at_their_maxima`) |
| Two resident job contexts | `test_feature_cases.py` (`two_resident_contexts`) |
| Two AXI4 read ports with up to eight 64-beat KV bursts per port, reorder buffers, look-ahead across pages and jobs | `test_feature_cases.py` (`outstanding_kv_bursts`, default build), `test_memory.py` (`interleaved_read_data`, `heavy_backpressure`), `test_targets.py` (`utilization_target`), `test_bus_errors.py` (`read_latency_extremes`, `channel_holds`, `interleaved_beats_every_id`) |
| BF16, FP8 E4M3 and losslessly compressed BF16 pages (32 Rice-coded lanes), 32 elements per cycle per port | `test_decode.py`, `test_formats.py` (`fp8_decode_and_prefill`, `fp8_appends`, `compressed_decode`), `test_feature_cases.py` (`page_decode_rate`, default build), `test_codec_limits.py` (`escape_on_every_element`, `rice_parameter_limits`, `compress_special_values`, `decode_with_interleaved_reads`, `fp8_limits`) |
| Decode and chunked prefill with causal, sliding-window and range masks, fully masked rows, empty and partial ranges | `test_decode.py` (`decode_groups_dims_pages`, `decode_long_context`, `chunked_prefill`), `test_ranges.py` (four cases), `test_attention_smoke.py` (`decode_and_masked_rows`), `test_shape_limits.py` (`sixty_four_rows_across_pages`, `odd_groups_and_row_counts`, `range_edges_within_a_page`, `long_context`, `positions_near_the_top_of_the_field`, `last_block_of_the_field`, `addresses_at_the_top`, `frame_shift_at_its_maximum`), `test_codec_limits.py` (`score_overflow`, `single_unmasked_token`, `special_operands`, `masked_row_lse`), `test_dispatch_rules.py` (`query_reads_of_masked_rows`) |
| Append of up to 16 new K/V rows per job, seen by the job and by every later job on the sequence | `test_append.py` (four cases), `test_ordering.py` (`copy_after_slow_append`, `hazard_with_held_append_data`), `test_append_cases.py` (four cases) |
| Page copy and compress (with raw fallback) for copy-on-write and live migration | `test_copy.py` (three cases), `test_formats.py` (`compress_command`), `test_invalidation.py` (`copy_on_write_prefix`), `test_migration.py` (`migration_target`, `tail_page_migration`, `copy_after_appending_job`), `test_command_errors.py` (the stop rule of a failed command) |
| Finalize with reciprocal, BF16 rounding and log-sum-exp, one AXI4 write master for every client | `test_targets.py` (`accuracy_d64_gaussian`, `accuracy_d64_outlier` and the same at D=128 and 256, on 1,024-token contexts), `test_memory.py` (`write_stalls_on_every_client`, `copy_aw_stall`), `test_bus_errors.py` (`output_and_lse_write_errors`, `record_write_errors`) |
| Completion records with the cycles field, also for records that wait behind other writes | `test_mix_cases.py` (`record_cycles_behind_other_writes`, default build), `test_mix.py` |
| Reset in mid-traffic, reset released on a clock edge and access in the first cycle after reset, each with resets of several cycles and of one cycle | `test_memory.py` (`reset_in_mid_traffic`, `reset_release_on_clock_edge`, `doorbell_in_first_cycle_after_reset`, `mid_traffic_reset_of_one_cycle`, `clock_edge_release_after_one_cycle`, `doorbell_in_first_cycle_after_one_cycle_reset`), `test_registers.py` (`access_in_first_cycle_after_reset`, `access_in_first_cycle_after_one_cycle_reset`, `one_cycle_reset_after_commit`) |
| Build parameters LANES (64 to 512), MAX_HEAD_DIM, MAX_BURSTS and BTC_ENTRIES with bit-identical results | `test_sweep.py` (`make sweep` only) |

## Build and test

You need Verilator 5.052, slang, Yosys 0.69 with `read_slang`, Verible, SymbiYosys with yices and abc, eqy, and Python 3.11 with cocotb 2.1, cocotbext-axi 0.1.28, cocotbext-apb 1.1.0, NumPy, ml-dtypes, pytest and pytest-xdist. Synthesis and layout need OpenROAD-flow-scripts in `$FLOW_HOME`. `.ci/run` installs the packages and runs the checks that continuous integration runs:

```
bash .ci/run
```

| Target | In CI | What it does |
|---|---|---|
| `make lint` | yes | Verilator `-Wall` and slang on the common cells at their parameter corners, on the default and the smallest build and on ten sweep points, checkers included |
| `make test` | yes | every unit, model and top-level test (`pytest dv`), one item per cocotb case, known issues as strict expected failures, the longest items first. On the smallest build it runs only the cases listed in `dv/tests/conftest.py` |
| `make elab` | yes | Yosys `read_slang` on both builds and the sweep points, with no unwaived latch, combinational loop, undriven or multiply driven net, and both builds again with the hierarchy kept, as synthesis reads them, with no undriven or multiply driven net |
| `make formal` | yes | the SymbiYosys proofs of `dv/formal` |
| `make mutants` | yes | the mutants of `dv/mutants/mutants.csv` whose recorded run times fit the budget, and every cited equivalence proof (`MUTANT_BUDGET=` runs every row) |
| `make test-small` | no | every top-level case on the smallest build |
| `make targets` | no | the target measurements alone, on the default build |
| `make regress SEEDS=N` | no | N seeds of the random mix on both builds, each three times as long as a CI seed, `REGRESS_JOBS` at a time (2), with the count of passing and failing seeds |
| `make sweep` | no | every sweep point, compared with the default build and the model |
| `make coverage` | no | line, branch, toggle and functional coverage of the top-level suite on instrumented builds, with a report per bin and per RTL source. `COVERAGE_BUILDS` picks the builds (`small lanes64` by default, where `lanes64` is LANES=64 with every head dimension), and `COVERAGE_SELECT` filters the items |
| `make durations` | no | records the item times of the last `make test` in `dv/durations.txt`, from which `make test` orders its items |
| `make model` | no | the Murphi models (needs Debian's `rumur`) |
| `make synth-units`, `make synth` | no | synthesis and timing of each unit and cell, and of `sk_top` at the default build (`SYNTH_TOP_PARAMS` for another), on ASAP7 |
| `make layout` | no | place and route of one unit with the stock flow and the report of its figures, `sk_regs` unless `LAYOUT_DESIGN` names another unit, at the parameters that `make pnr` uses |
| `make gls` | no | gate-level checks of the synthesized smallest build in Icarus: every control output known from the first cycle after a reset from X, and `access_in_first_cycle_after_reset` on the netlist |
| `make pnr` | no | the release sign-off: `make layout` of every unit, `PNR_JOBS` (2) at a time, then `make synth` at the smallest build and `make gls`. Every step runs, and the target fails at the end if any of them failed (see Layout) |

The shipped builds are `rtl/build_default.f` and `rtl/build_small.f` (LANES=64, MAX_HEAD_DIM=64, MAX_BURSTS=1, BTC_ENTRIES=16).

### Continuous integration

On a machine with six or more cores, `.ci/run` runs lint, elab, formal and mutants one after another on three eighths of the cores and `make test` beside them on the rest. With fewer cores it runs those four first and then `make test`, each on every core. `make test` starts the work units with the longest recorded times first, and `make mutants` runs the rows whose recorded times add up to 720 s, with every cited equivalence proof. On fewer than four cores `.ci/run` leaves out two parts so that it stays near an hour: `make lint` and `make elab` take the two shipped builds only, and the ten sweep points run in `make lint-sweep` and `make elab-sweep`. The mutant rows are chosen to add up to 720 s times the cores over eight (180 s on two cores), and `make mutants MUTANT_BUDGET=` runs the rest. `make test` runs in full on every machine. Coverage is not part of CI, because its instrumented builds and runs take over two hours on 8 cores (see Known issues). The checks that repeat in full outside CI are in the release checks table below.

A run of `.ci/run` on two cores (`taskset -c 6,7`, so that it sees two cores, in a fresh clone of 680f41a with an empty HOME, 2026-12-23) passed in 2,801 s (47 minutes) while the full mutant table and then `make test-small` and `make regress` used the other six cores: `make lint` 42 s, `make elab` 104 s, `make formal` 71 s, `make mutants` 277 s (the two-core share of rows and the 7 proofs), and `make test` 450 passed and 5 expected failures (2,051 s of pytest).

A run of `.ci/run` on two cores (`taskset -c 6,7`, fresh clone of e017f47 with an empty HOME, 2027-01-04) passed in 5,362 s while layouts used the other cores: `make test` 450 passed and 5 expected failures, `make mutants` 11 rows killed and all 7 proofs. The commits after e017f47 change only documents and the layout settings file and script, with the same layout result. The last local run of `.ci/run`, on 018651e (2027-01-05, a fresh clone with an empty HOME, 8 cores with no other work), passed in 838 s (14 minutes): `make lint` in 110 s, `make elab` in 242 s, `make formal` (20 of 20 proofs) in 41 s and `make mutants` (35 rows killed, all 7 equivalence proofs passing) in 180 s on three cores, and `make test` (450 passed, 5 expected failures) on five. The commits after 018651e change only documents. `dv/durations.txt` holds the item times of the run on 680f41a.

## Measured results

### Targets

`make test` in the local `.ci/run` on 680f41a (2026-12-23, seed 1, default build, 180-cycle memory latency with reordering across IDs) printed these figures as `FIGURE:` lines. `make targets` runs the same cases and prints the same lines.

| Measurement | Target | Measured |
|---|---|---|
| Read port utilization, decode BF16, D=128, G=8, P=16, 1,024-token contexts, 8 sequences on 2 queues | at least 85% per port | 97.2% (port 0), 97.2% (port 1) |
| The same run with one page in 16 migrated and invalidated | at least 75%, outputs bit-identical | 81.4% and 90.5%, outputs bit-identical to the run without migration (97.5% and 97.5%) |
| The same decode with 128-token contexts | reported | 66.6% and 67.2% |
| The same decode at D=64, G=8 | reported | 87.9% and 88.4% |
| Fence latency during the migration run, descriptor to record | reported | 13 to 791 cycles (mean 442) |
| LSE error against FP64, 1,024-token contexts, 256 / 192 / 128 rows at D=64 / 128 / 256 per data kind, inputs within the stated domain | at most 2^-12 | worst 2^-17.73 (D=64, outlier channel), at most 2^-19.59 with Gaussian data |
| Per-row relative L2 error against FP64, worst row at D=64 / 128 / 256, Gaussian data, the same contexts and rows | at most 2^-9 | 2^-8.85 / 2^-8.92 / 2^-9.05 (missed at D=64 and 128, see Known issues) |
| The same, data with an outlier channel | at most 2^-9 | 2^-8.21 / 2^-8.25 / 2^-8.21 (missed) |
| Rows above 2^-9, Gaussian / outlier channel, D=64 / 128 / 256 | reported | 4.30% / 1.04% / 0%, 20.31% / 13.54% / 26.56% |
| Clock | 360 MHz on ASAP7 | met before placement at the default build, see Timing. After layout, met by `sk_regs` and `sk_bt_walker`, and not shown for the other units, which are not routed (see Layout) |

In every accuracy case the engine's worst rows are those of the FP64 result rounded to BF16 on the same inputs, and the engine's own distance to that rounded result is at most 2^-9.27. The 512 multiply-accumulates per cycle are those of the default build (LANES=512). `test_feature_cases.py` (`page_decode_rate`) measured 31.94 to 32.00 elements per cycle per port for BF16, FP8 and compressed pages in the same run.

### Timing

`make synth-units` and `make synth` synthesize every unit and arithmetic cell at its default parameters and `sk_top` at a build, and time each netlist before placement: setup at the slow corner (WC) and hold at the fast corner (BC), at the 2,777 ps period of 360 MHz. `doc/synthesis.rst` gives the area, flops and three worst paths of every release 1.0 row (Results), and the runs of the final RTL under Top-level size.

| Design | Commit | Cells | Macros | Worst setup slack, WC | Worst hold slack, BC |
|---|---|---|---|---|---|
| arithmetic cells (11) | f9fb424 | 34 to 31,436 | none | 653.7 ps (`sk_fp32_add_tree`) or more | 18.9 ps or more |
| `sk_regs` | f9fb424 | 22,750 | none | 1,663.3 ps | 26.9 ps |
| `sk_queue_mgr` | f9fb424 | 46,347 | none | 1,086.6 ps | 13.7 ps |
| `sk_bt_walker` | f9fb424 | 66,087 | 8 fakeregfile 64x64 | 1,065.1 ps | 7.5 ps |
| `sk_kv_fetch` | f9fb424 | 115,014 | 8 fakeram7 256x256, 18 fakeregfile 128x64 | 1,108.1 ps | -1.4 ps |
| `sk_comp_decoder` | f9fb424 | 165,855 | none | 1,319.3 ps | 26.9 ps |
| `sk_page_decoder` | f9fb424 | 212,293 | none | 1,192.4 ps | 13.7 ps |
| `sk_qo_store` | f9fb424 | 107,216 | 24 fakeram7 256x256 | 1,606.9 ps | -4.9 ps |
| `sk_score_array`, LANES=512 | f9fb424 | 868,620 | 16 fakeregfile 128x64 | 1,076.7 ps | -16.6 ps |
| `sk_softmax`, LANES=512 | f9fb424 | 136,171 | 16 fakeregfile 128x64 | 679.8 ps | 7.3 ps |
| `sk_value_array`, LANES=512 | f9fb424 | 1,062,691 | 32 fakeregfile 128x64 | 870.6 ps | -12.9 ps |
| `sk_finalize` | f9fb424 | 203,567 | 8 fakeregfile 128x64 | 510.8 ps | 19.5 ps |
| `sk_append_copy` | f9fb424 | 302,279 | 32 fakeram7 128x64, 8 fakeregfile 128x64, 8 fakeregfile 64x64 | 545.1 ps | -22.3 ps |
| `sk_top`, smallest build (`make synth SYNTH_TOP_PARAMS=...`) | f9fb424 | 1,754,667 | 130 | 902.2 ps | -1.3 ps |
| `sk_top`, default build (`make synth`) | 727dd84, same sources as f9fb424 | 3,527,388 | 178 | 950.4 ps | -1.3 ps |
| `sk_top`, default build (`make synth`), final RTL | 7c95694 | 3,580,286 | 178 | 926.7 ps | 2.0 ps |
| `sk_top`, smallest build, final RTL | b7c9e9d | 1,795,297 | 130 | 1,019.0 ps | 1.9 ps |

`make synth-units` ran on f9fb424 on 2026-12-21 from 12:53 to 15:06 UTC with two jobs, on a machine shared with the other release checks. `make synth` of the smallest build ran on f9fb424 on the same day (3,042 s, OpenSTA at 7.75 GB). The default `sk_top` of release 1.0 was synthesized on 727dd84 (2026-12-21, 5,654 s, OpenSTA at about 15 GB). On the final RTL, `make synth` of the default build ran on 7c95694 on 2027-01-04 and that of the smallest build on b7c9e9d, whose RTL is the same. Both meet setup and hold before placement. The fingerprints that `syn/run.sh` records of the 120 source files and 4 flow files that the run of 727dd84 read match the files of f9fb424, so that run is the synthesis of the released RTL. Every design meets setup at WC. The hold misses at BC are all in runs of the release 1.0 RTL, on paths from a flop or an input straight into macro write data, the class that layout's hold repair handles. None of the units that miss hold has been laid out (see Known issues). The per-row valid copies of the arrays (`k_valid`, `k_row_valid`, `q_load_row`, `read_done` and the product valid) are each a register of their own, and the default `sk_top` netlist keeps every copy.

### Layout

`make pnr` lays out `sk_top` unit by unit, because its smallest build has 1.8 million cells. `sk_regs` (23,163 cells) is laid out whole. Every other unit has more than 40,000 cells at its default parameters and is laid out at the parameters of the smallest build that it takes (LANES=64, MAX_HEAD_DIM=64, MAX_BURSTS=1, BTC_ENTRIES=16), from the same `syn/config.mk` and `syn/constraint.sdc`. The compressed decoder is laid out inside the page decoder. `doc/synthesis.rst` (Layout) gives the settings and every run.

The runs below used `syn/layout.sh`, the script of `make layout` and `make pnr`, with the flow settings of the final commit, on 2027-01-04 on one 8-core machine with several runs at once. `sk_regs` and `sk_bt_walker` ran on the RTL of c73276f, which differs from the final RTL only in whitespace, in checkers that synthesis does not read and in the macro branch of the RAM wrappers, which neither unit uses at these parameters. Every check below is at the 2,777 ps clock.

| Unit | Stage reached | Setup and hold slack, WC | Setup and hold slack, BC | Result |
|---|---|---|---|---|
| `sk_regs` | finished | 1,051.0 ps and 116.0 ps | 1,674.4 ps and 52.4 ps | every check met: every net routed, no router DRC violation, 3,763 um2 at 40.0% of a 99.2 um die, 101 minutes on 2 threads, 8.7 GB |
| `sk_bt_walker`, BTC_ENTRIES=16 | finished | 751.7 ps and 96.1 ps | 1,481.3 ps and 48.1 ps | every check met: every net routed, no router DRC violation, 6,879 um2 at 37.1% of a 138.4 um die, 15,627 hold buffers, 88 minutes, 17.4 GB |
| `sk_softmax`, LANES=64 | global routing, RTL of 3ebbf89 | 10.9 ps and 88.7 ps | 1,224.7 ps and 31.5 ps | not routed: the detailed router would need about 51 GB for its 241 um die. 3ebbf89 drove the regfile write mask from the write enable, which the final RTL does not |
| `sk_queue_mgr`, MAX_HEAD_DIM=64 | clock tree | 1.4 ps or more and -304.7 ps | 1.4 ps or more, hold not reported | fails: after 107 minutes of hold repair in the clock tree step, 127,102 instances from 79,416 cells, inputs into the ring fetch addresses still miss hold. Global routing was ended to leave memory for the walker's router, which for its 207 um die would need about 38 GB |
| `sk_qo_store`, `sk_kv_fetch`, `sk_score_array`, `sk_finalize`, `sk_page_decoder`, `sk_append_copy`, `sk_value_array` | synthesis only | | | not laid out: 84,844 to 315,605 cells, with dies larger than that of `sk_softmax` at the same utilization |

Two causes stop the larger units. The port budgets refer to the ideal clock edge, so after the clock tree (198 to 237 ps of insertion delay at BC on the walker, about 400 to 520 ps at WC on the larger dies) every input that reaches a flop through a few cells misses hold until hold repair adds a chain of buffers to it. The walker took 15,627 such buffers, 36% of its cells, and the hold buffers on its inputs also take setup slack. The constraint is not eased for this. The detailed router's memory grows with the die area, about 0.9 GB per 1,000 um2 (8.7 GB on the 99 um die of `sk_regs`, 16.9 GB on the 138 um die of the walker), so no larger unit can be routed on a 24 GB machine. `make pnr` therefore fails, and the figures above are the best that each unit reached.

The FP32 adder cell `sk_fp32_add` also has a finished layout on e999d31, from before these settings (every check met).

### Gate-level simulation

`make gls` on the netlist of `make synth` at the smallest build of the final RTL (b7c9e9d, 1,795,297 cells) passed on 2027-01-04 in 484 s at 5.5 GB: with every flop and RAM word at X and `rst_n` low for 1 or 16 cycles, every control output was known from the first cycle after reset and every register read its reset value, ERR_SLOT included, and `access_in_first_cycle_after_reset` passed on the cone of 609,488 cells in 507 cycles. The run on d0b6873 had failed because the bench took 0x030, now ERR_SLOT, for an unmapped word.

The older runs below are of the release 1.0 netlist. `make gls` on the netlist of `make synth SYNTH_TOP_PARAMS='LANES=64 MAX_HEAD_DIM=64 MAX_BURSTS=1 BTC_ENTRIES=16'` (RTL of f9fb424) passed on f0babe7 (2026-12-21, 783 s, 5.4 GB at its peak). Icarus needs about 16 GB for the whole netlist of 1,754,667 cells, so both checks run on the part that drives the control outputs and PRDATA (595,174 cells and 34 macros, every cell kept unchanged). With every flop and RAM word at X and `rst_n` low for 1 or 16 cycles, every AXI VALID and READY, PREADY, PSLVERR and `irq` was known from the first cycle after reset, and the registers read their reset values. `test_registers.py` (`access_in_first_cycle_after_reset`) passed on the netlist in 501 cycles. A decode job has also run on the whole netlist of the smallest build, synthesized again from the RTL of f9fb424 (at 66ac9bf, with the same figures). `make gls GLS_STEPS=test GLS_CASE=test_gate_level.decode_bf16_and_compressed GLS_CASE_NETLIST=full GLS_MEMORY_LIMIT=20 GLS_FLOP_RANDOM=1` passed on 79fac64 (2026-12-21): one decode step over a BF16, a compressed and a partly filled BF16 block read both ports and wrote its output rows, LSE and record in 1,541 cycles (619 s, 14.6 GB at its peak in Icarus), and the record and the whole bus memory matched the model. `GLS_FLOP_RANDOM=1` starts every plain flop at a random bit, as in silicon and in the RTL simulations. Without it the case stops at cycle 533 with X on three ARADDR bits, because synthesis folded the load enable of the burst address flops (no reset) into their D logic, which the cell models keep at X while Q is X. The RTL puts that address on AR only after loading it, so its start value does not matter (`doc/verification.rst`, Top-level case).

### Release checks

The checks below ran on 2026-12-21 on one 8-core machine shared by all of them, on f9fb424 unless the row names another commit.

| Check | Result |
|---|---|
| `make test-small` | 69 of 69 items passed (67 top-level cases and mix seeds 1 and 2 on the smallest build), 1,309 s at two jobs |
| `make regress SEEDS=20` | 40 of 40 seeds passed, 20 on each build at three times the CI length, 4,896 s at three jobs |
| `make sweep` | all ten points passed, bit-identical to the default build and the model, 4,757 s |
| `make mutants MUTANT_BUDGET=` | 100 rows ran on f9fb424 (94 killed, 6 proved equivalent), but 14 of the first draw's rows had been moved out of that table without a run and replaced by new draws. The 13 whose lines remain were put back and ran, and 11 of them stay (the other two do not build and are pruned). The whole table of 126 rows ran on 680f41a: 119 killed, 7 proved equivalent, none survived, none waived (`doc/formal.rst`, Mutant results) |
| `make targets` | utilization 98.1% on each port, 82.2% and 91.3% with migration and bit-identical outputs, the LSE target met and the L2 row target missed, on 32-token accuracy rows. The Targets table above gives the figures of 680f41a, at 1,024 tokens |
| `make synth-units` | every unit and arithmetic cell, 7,949 s at two jobs: every design meets setup at WC, five miss hold at BC before placement (Timing) |
| `make synth` | the smallest build on f9fb424 meets setup with 902.2 ps and misses hold by 1.3 ps. The default build is the run of 727dd84, whose sources are those of f9fb424 (Timing) |
| `make layout` | `sk_regs` on bdd85a0 (RTL of f9fb424): every net routed, no router DRC violation, positive slack at WC and BC |
| `make gls` | passed on the netlist of f9fb424 (above) |
| `make formal` | 20 SymbiYosys proofs, all unbounded except the walker's version check (depth 18): all 20 passed in 75 s in the local `.ci/run` on a4399e1, whose RTL and proofs are those of f9fb424 |
| `make model` | 3.8 million states of the fence message model and 2.7 million of the walker pipeline model explored without a violation, on the models of 3d6064e, which have not changed since |

### Coverage

The coverage flow last ran on 2026-12-21 on the RTL and checkers of 0d292bf, on the smallest build and on `lanes64` (LANES=64 with every head dimension up to 256), and was not repeated on f9fb424 (see Known issues). 117 items completed, all passing, and 30 items did not run because of the time. `doc/verification.rst` (Coverage) gives the figures per folder and per build.

| Measure | Result |
|---|---|
| RTL lines | 96.3% (2,313 of 2,402) |
| RTL branches | 95.5% (3,150 of 3,298) |
| RTL toggles | 91.7% |
| testbench bins | 60 of 60, every job shape at every head dimension included |
| checker cover points | 43 of 47. The every-ID points of both read ports cannot be hit, and the record client's AW stall cannot be hit (proved, `dv/coverage/unreachable.txt`). The copy client's AW stall was reached by `copy_aw_stall`, which came after the run |

Sources under 90% of their lines are the RAM wrappers (the shape function runs only during elaboration), `sk_log2` and `sk_recip` (special inputs that the engine never passes), `sk_append_copy_wdata` (Verilator counts early returns of a function as never taken, shown by `dv/coverage/return_in_function.sv`) and `sk_append_copy_rows` at 89.5%. Its three unreached paths (an epoch flip between an append's row writes, a stop while the writer waits for a held translation, and a bus error on an append's translation) are reached since by `test_append_cases.py` on both builds, checked on an instrumented smallest build.

## Known issues

- The per-row relative L2 error target of 2^-9 is missed: BF16 rounding of the exact result alone exceeds it (design-review finding 6), and the engine's worst rows equal those of the FP64 result rounded to BF16. The measurement runs on 1,024-token contexts on the default build, one case per head dimension and data kind, and five of the six cases are entries of `dv/known_issues.txt` with their figures. With outlier-channel data the worst row is 2^-8.21 at D=64, 2^-8.25 at D=128 and 2^-8.21 at D=256, with 20.3%, 13.5% and 26.6% of rows above the target. With Gaussian data it is 2^-8.85 at D=64 (4.3% of rows) and 2^-8.92 at D=128 (1.0%), and the D=256 case meets the target on its 128 rows (worst 2^-9.05). The cases are `test_targets[default-accuracy_d64_gaussian]` and the five named alike.
- `make pnr` fails, because only `sk_regs` and `sk_bt_walker` of the eleven units are laid out with every check met (see Layout). The best figures of the others: `sk_softmax` (LANES=64, RTL of 3ebbf89) reaches global routing with 10.9 ps of setup slack at WC and positive hold at both corners, and `sk_queue_mgr` (MAX_HEAD_DIM=64) misses hold at WC by 304.7 ps after 107 minutes of hold repair in the clock tree step, with 1.4 ps of setup slack left. `sk_qo_store`, `sk_kv_fetch`, `sk_score_array`, `sk_finalize`, `sk_page_decoder`, `sk_append_copy` and `sk_value_array` were synthesized for layout and not placed. Two causes stop them: every input that reaches a flop through a few cells needs about the clock tree's insertion delay (200 to 520 ps) of hold buffers, because the port budgets refer to the ideal clock edge, and the detailed router needs about 0.9 GB per 1,000 um2 of die, more than 24 GB for every unit larger than the walker. The clock target is therefore shown after layout for two units only.
- Before placement, hold at BC misses by 1.4 to 22.3 ps in the unit runs of `sk_append_copy`, `sk_score_array`, `sk_value_array`, `sk_qo_store` and `sk_kv_fetch` (release 1.0 RTL), on paths into macro write data. None of these units was laid out, so it is not shown that hold repair closes them. On the final RTL both builds of `sk_top` meet hold before placement (Timing).
- `make synth-units` has not run since release 1.0, and the unit rows of Timing are of the release 1.0 RTL.
- Gate-level simulation has run one decode job on the whole smallest netlist, and only with flops that start from a random bit rather than X. The netlist is that of the release 1.0 RTL, so the fixes since then have not run on gates. The gate-level case `kv_error_and_abort` (a KV read error on one ring and an abort of the other) has run on RTL only (173 s on the smallest build), not on a netlist.
- The requirements put coverage in CI, but it runs outside CI (`make coverage`), because the instrumented builds and the suite take over two hours on 8 cores. Its last run is of 0d292bf, before the fetch fixes of 34d2d34 and 727dd84 and the quantizer change of 13a77ea, and it was not repeated on f9fb424 or on the fixes after it, for the time. The cases added after it were checked for their own corners only.
- Mutant row 80 is shown equivalent only with undefined bits read as zero, because its extra loop pass reads a bit of `present` that does not exist. Rows 90, 94, 119 and 123 are killed only by reset cases that read the flags themselves.
- Formal limits: the walker's end-to-end version check is bounded at depth 18 and has no simulation twin. The job table's response bound assumes that its neighbours answer within 16, 8 and 4 cycles. The record-slot proof checks a copy of the checker's counting logic, so a change to that logic must be copied into `dv/formal/sk_record_aw_formal.sv`.
- `make elab` keeps the hierarchy for the two shipped builds only, so a multiply driven net that exists only at a sweep point would not be found. The hierarchical read uses the behavioural RAM models, where synthesis reads the macros as black boxes.
- The random mix brackets the record's cycles field from the bus, because dispatch and the hand-over to the write master cannot be seen at the ports, and it allows 2 cycles at each end. Commands, rejected descriptors and jobs aborted before dispatch have only the upper bound. A replay of an aborted job on an FP8 sequence is compared with the model at its replay only, because a repeated append may quantize its rows with another slot's scales.
- The invalidation-meets-walk case cannot make the stale walk return the old table line: the line read and the invalidation's descriptor read share in-order ID 14 on port 0.
- Release 1.1 has not been made. On the final RTL, `.ci/run` passed on two cores (on e017f47), `make synth` of both builds and `make gls` passed, and `sk_regs` and `sk_bt_walker` are laid out. `make sweep`, `make regress`, `make synth-units`, `make coverage` and a whole `make pnr` were not run on this RTL.
- `weight_shares_long_jobs` (weighted shares with 1,024-token jobs over 210 dispatches per weight set) runs in `make regress` only, not in `make test`, because it simulates about 1.8 million cycles (1,199 s on the default build and 1,620 s on the smallest, on a loaded machine). A window shorter than about 160 dispatches cannot hold the 5-point share for weights 1, 2, 4 and 8, because the last round of the weight-8 ring is partial. It passed on both builds on 0dff3aa.
- The specification gives no number of dispatches over which the weighted share is taken, and does not say how soon a drain of an empty ring ends or whether PAUSE holds back a descriptor at HEAD whose read failed (`turn_kept_after_rejected_head` accepts either). The cases take 210 dispatches, compare only the first eight dispatches of `round_robin_turns` with a fixed order, and accept an empty-ring drain that ends before a later PAUSE write. `pause_write_edge` requires a held job to be dispatched exactly at the edge of the write that clears PAUSE, which is stricter than the specification. The read-ahead limit of three descriptors is checked only on paused rings and behind held jobs, where the bus log shows the reads, and the rule that a descriptor completed without dispatch uses up a turn is checked for rejected and unreadable descriptors but not for aborted ones.
