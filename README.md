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

## Features

Every unit of the architecture is built and integrated in `sk_top`. Each feature below is exercised by the named top-level tests (`dv/tests`), on the default and the smallest build (`make test-small`), and by the random mix (`test_mix.py`).

| Feature | Top-level tests |
|---|---|
| Four descriptor rings with doorbells, weighted round-robin dispatch and a completion ring with records and an interrupt | `test_queues.py` (`weighted_rings`, `completion_ring_full`) |
| Pause, drain, abort and disable per ring, abort with bursts in flight | `test_queue_control.py` |
| Eight configuration slots with shadow registers, commit and the generation check at dispatch | `test_registers.py` (`commit_and_generation`), `test_queues.py` (`stale_slot_generation`) |
| Bad-descriptor, bus-error and failure statuses, each job completed once | `test_queues.py` (`bad_descriptors`), `test_queue_control.py` (`failures_with_new_rows`), `test_memory.py` |
| Block-table cache (4-way, 256 entries by default, four walks in flight), invalidate-by-sequence and invalidate-all with the fence | `test_invalidation.py`, `test_migration.py` |
| Two AXI4 read masters with up to eight 64-beat KV bursts per port, reorder buffers, look-ahead across pages and jobs | `test_memory.py`, `test_targets.py` (`utilization_target`) |
| BF16, FP8 E4M3 and losslessly compressed BF16 pages (32 Rice-coded lanes), 32 elements per cycle per port | `test_decode.py`, `test_formats.py` |
| Decode and chunked prefill with causal, sliding-window and range masks, fully masked rows, empty and partial ranges | `test_decode.py`, `test_ranges.py`, `test_attention_smoke.py` |
| Append of up to 16 new K/V rows per job, seen by the job and by every later job on the sequence | `test_append.py`, `test_ordering.py` |
| Page copy and compress (with raw fallback) for copy-on-write and live migration | `test_copy.py`, `test_formats.py` (`compress_command`), `test_migration.py` |
| Finalize with reciprocal, BF16 rounding and log-sum-exp, one AXI4 write master for every client | every attention test; `test_targets.py` (`accuracy_against_fp64`) |
| Reset in mid-traffic, reset released on a clock edge and access in the first cycle after reset | `test_memory.py` (`reset_in_mid_traffic`, `reset_release_on_clock_edge`, `doorbell_in_first_cycle_after_reset`), `test_registers.py` (`access_in_first_cycle_after_reset`) |
| Build parameters LANES (64 to 512), MAX_HEAD_DIM, MAX_BURSTS and BTC_ENTRIES with bit-identical results | `test_sweep.py` (`make sweep`) |

## Build and test

You need Verilator 5.052, slang, Yosys 0.69 with `read_slang`, Verible, SymbiYosys with yices and abc, eqy, and Python 3.11 with cocotb 2.1, cocotbext-axi 0.1.28, cocotbext-apb 1.1.0, NumPy, ml-dtypes, pytest and pytest-xdist. Synthesis and layout need OpenROAD-flow-scripts in `$FLOW_HOME`. `.ci/run` installs the packages and runs the checks that continuous integration runs:

```
bash .ci/run
```

| Target | In CI | What it does |
|---|---|---|
| `make lint` | yes | Verilator `-Wall` and slang on the common cells at their parameter corners, on the default and the smallest build and on ten sweep points, checkers included |
| `make test` | yes | every unit, model and top-level test (`pytest dv`), one item per cocotb case, known issues as strict expected failures, the longest items first. On the smallest build it runs only the cases listed in `dv/tests/conftest.py` |
| `make elab` | yes | Yosys `read_slang` on both builds and the sweep points: no unwaived latch, combinational loop, undriven or multiply driven net |
| `make formal` | yes | the SymbiYosys proofs of `dv/formal` |
| `make mutants` | yes | the mutants of `dv/mutants/mutants.csv` whose recorded run times fit the budget, and every cited equivalence proof (`MUTANT_BUDGET=` runs every row) |
| `make test-small` | no | every top-level case on the smallest build |
| `make targets` | no | the target measurements alone, on the default build |
| `make regress SEEDS=N` | no | N seeds of the random mix on both builds, each three times as long as a CI seed, with the count of passing and failing seeds |
| `make sweep` | no | every sweep point, compared with the default build and the model. On 22af40f (2026-12-21) all ten points passed, bit-identical to the default build and the model, in 62 minutes. See `doc/verification.rst` |
| `make coverage` | no | line, branch, toggle and functional coverage of the top-level suite on instrumented builds, with a report per bin and per RTL source (`BUILDS=small COVERAGE_SELECT=small-` for the smallest build alone) |
| `make durations` | no | records the item times of the last `make test` in `dv/durations.txt`, from which `make test` orders its items |
| `make model` | no | the Murphi models (needs Debian's `rumur`) |
| `make synth-units`, `make synth` | no | synthesis and timing of each unit and cell, and of `sk_top`, on ASAP7 |
| `make layout` | no | place and route with the stock flow and the report of its figures, `sk_regs` unless `LAYOUT_DESIGN` names another unit or `sk_top` (smallest build) |

The shipped builds are `rtl/build_default.f` and `rtl/build_small.f` (LANES=64, MAX_HEAD_DIM=64, MAX_BURSTS=1, BTC_ENTRIES=16).

### CI run time

On a machine with six or more cores, `.ci/run` runs lint, elab, formal and mutants one after another on three eighths of the cores (three of eight) and `make test` beside them on the rest. With fewer cores it runs those four first and then `make test`, each on every core. `make test` starts the work units with the longest recorded times first. A unit testbench build with its items is one work unit, and every top-level item is one. The budget that `.ci/run` passes to `make mutants` is divided by the job count, so every machine runs the same rows, those whose recorded times add up to 720 s.

These checks were moved out of CI because each repeats a check that CI still runs:

| Moved out | Make target | Kept in CI |
|---|---|---|
| 49 of the 61 top-level cases on the smallest build | `make test-small` | every case on the default build, and 12 cases on the smallest build for its own parameters (MAX_HEAD_DIM=64, MAX_BURSTS=1, BTC_ENTRIES=16, LANES=64) and for the mix seeds |
| mutant rows beyond 720 s of recorded run time | `make mutants MUTANT_BUDGET=` | the quickest rows within 720 s and every equivalence proof |

The target measurements stay in CI. The table below gives the CPU time of each part of CI. The estimate assumes a machine that runs nothing else.

| Part | CPU time | Source of the figure |
|---|---|---|
| `make lint` | 663 s | `make lint SWEEP_JOBS=1` on d9e8661, 2026-12-21 |
| `make elab` | about 1,080 s | 85 s per sweep point and about 230 s for both builds, `make elab` on 09d310a |
| `make formal` | about 390 s | proof times of `.ci/run` on 09d310a |
| `make mutants` | about 1,480 s | 720 s of rows and about 760 s of equivalence proofs |
| shipped builds of `make test` | at most 2,000 s | 169 s and 84 s on eight cores, `.ci/run` on 09d310a |
| items of `make test` | 5,588 s | recorded times (`dv/durations.txt`) of the 250 items that CI runs |
| sum | about 11,200 s | |

The item time of `test_arrays[l512_d256-random_jobs]` in the table (1,179 s) predates its cut to the same nine jobs at about 10 s of simulation (e75ba97), which takes about 1,170 s off the sum. On an idle machine you should therefore expect about 85 minutes on 2 cores, including a minute for the packages, and on 8 cores about 22 minutes, set by the three cores of lint, elab, formal and mutants. These are estimates, not runs.

The last `.ci/run` here (commit 0905744, 2026-12-21, a fresh clone with an empty HOME, 8 cores shared with a synthesis run, a layout run and `make sweep`, load about 15) ran `make lint` in 773 s and `make elab` in 1,507 s on its three cores, both passing, while `make test` passed 250 items with 1 expected failure in 2,433 s (610 s for the shipped builds and 1,823 s of pytest) on its five. `make formal` then failed: the reorder-buffer proof hit its 900 s limit on the loaded machine, with the other 14 proofs passing in 932 s. The limit is now 2,400 s per proof (69ec680), and the run was stopped during `make mutants`, so it gives no total time and no whole `.ci/run` has passed on the current main. The dispatcher fix that followed (a61919e) was checked with lint of both builds, the queue-manager unit tests, a Yosys elaboration with the hierarchy kept, and `test_queue_control[small-abort_with_bursts_in_flight]`, not with a whole `.ci/run`.

## Measured results

The target figures were measured by `make test` in `.ci/run` on commit 0905744 (the RTL of the current main) on 2026-12-21, seed 1, on the default build with 180-cycle memory latency and reordering across IDs. `dv/tests/test_targets.py`, `dv/tests/test_migration.py` and `dv/tests/test_invalidation.py` print them as `FIGURE:` lines, and `make targets` repeats them.

| Measurement | Target | Measured |
|---|---|---|
| Read port utilization, decode BF16, D=128, G=8, P=16, 1,024-token contexts, 8 sequences on 2 queues | at least 85% per port | 98.1% (port 0), 98.1% (port 1) |
| The same run with one page in 16 migrated and invalidated | at least 75%, outputs bit-identical | 82.2% and 91.3%, outputs bit-identical to the run without migration (97.9% and 97.8%) |
| The same decode with 128-token contexts | reported | 68.0% and 68.7% |
| The same decode at D=64, G=8 | reported | 85.1% and 85.6% |
| Fence latency during the migration run, descriptor to record | reported | 220 to 1,227 cycles (mean 488) |
| LSE error against FP64, 1,024 rows per head dimension and data kind | at most 2^-12 | worst 2^-17.5 to 2^-17.9 |
| Per-row relative L2 error against FP64, worst row at D=64 / 128 / 256, Gaussian data | at most 2^-9 | 2^-8.77 / 2^-8.92 / 2^-9.01 (missed, see Known issues) |
| The same, data with an outlier channel | at most 2^-9 | 2^-8.07 / 2^-8.09 / 2^-8.27 (missed) |
| Rows above 2^-9, Gaussian / outlier channel, D=64 / 128 / 256 | reported | 5.76% / 1.27% / 0%, 18.85% / 15.72% / 13.18% |

In every accuracy case the engine's worst rows are those of the FP64 result rounded to BF16 on the same inputs, which the test prints beside each figure.

`make synth-units` synthesizes every unit and arithmetic cell at its default parameters and times it before placement, setup at the slow corner (WC) against 2,780 ps and hold at the fast corner (BC). The runs below are of the RTL of d96477c (2026-12-20 and 21), except where a row names another commit. `doc/synthesis.rst` has every row with its area, flops and three worst paths. Every arithmetic cell meets setup with at least 600.3 ps of slack (`sk_fp32_add_tree`) and hold with at least 18.9 ps. The units gave:

| Design | Cells | Macros | Worst setup slack, WC | Worst hold slack, BC |
|---|---|---|---|---|
| `sk_regs` | 22,700 | none | 1,675.4 ps | 26.9 ps |
| `sk_queue_mgr` | 45,684 | none | 882.6 ps | 13.7 ps |
| `sk_finalize` | 203,987 | 8 fakeregfile 128x64 | 551.7 ps | 19.5 ps |
| `sk_bt_walker` | 66,251 | 8 fakeregfile 64x64 | 1,020.0 ps | 7.5 ps |
| `sk_softmax` (4d315f1) | 133,797 | 16 fakeregfile 128x64 | 620.3 ps | 7.3 ps |
| `sk_comp_decoder` | 165,621 | none | 1,357.1 ps | 26.9 ps |
| `sk_page_decoder` | 210,280 | none | 1,047.4 ps | 13.7 ps |
| `sk_append_copy` | 292,505 | 32 fakeram7 128x64, 8 fakeregfile 128x64, 8 fakeregfile 64x64 | 451.3 ps | -22.3 ps |
| `sk_qo_store` | 107,200 | 24 fakeram7 256x256 | 1,613.5 ps | -4.9 ps |
| `sk_kv_fetch` | 115,722 | 8 fakeram7 256x256, 18 fakeregfile 128x64 | 1,277.7 ps | -1.4 ps |

The negative hold slacks are on paths from a flop or an input port straight into macro write data, which layout's hold repair buffers. No layout of these three units shows that yet. `sk_score_array`, `sk_value_array` and `sk_top` have no row (see Known issues).

RAMs over 4,096 bits are tiled from the ASAP7 fakeram and fakeregfile macros. Each wrapper takes the shape that needs the least floorplan area, counting every macro's outline grown by the 2 um layout halo plus a fixed 250 um2 per macro. This gives 178 macros at the default build and 130 at the smallest, listed in `doc/ram_inventory.rst` (generated by `syn/ram_inventory.py`).

`make layout` (`sk_regs`, RTL and settings of d96477c, 2 threads) completed global routing with 1,064.2 ps setup and 86.8 ps hold slack at WC, 1,676.6 ps and 23.4 ps at BC, 3,597 um2 of cells at 44.7% utilization and 5.12 mW. Detailed routing had 6,889 violations left after its first pass and 850 in its second, when the kernel's out-of-memory killer ended it at 8.4 GB, with other runs filling the machine's memory. It has no DRC count.

`make formal` runs 15 proofs (FIFOs, arbiters, walker fence, reorder-buffer regions, job table with a response bound of 30 cycles, tile credits, and the RTL walker's translation property), listed with their sizes, depths and times in `doc/formal.rst`. On c70ced0 (2026-12-21), `make formal FORMAL_JOBS=2` passed 14 of 15 proofs in 1,050 s on a machine loaded to about 30 on 8 cores. The reorder-buffer proof hit its 900 s limit there and passed alone in 920 s. The full run `make mutants MUTANT_BUDGET= MUTANT_JOBS=2` on c70ced0 (2026-12-21) had finished 59 of the 96 rows at 01:58 UTC, each killed or proved equivalent (the proof of row 1 passed when run again alone), and with the other rows at their last result the table holds 87 killed, 9 shown equivalent by proof and no survivors. `make model` explores 3.8 million states of the fence message model in 113 s and 2.7 million states of the walker pipeline model in 46 s.

### Coverage

`make coverage` has not yet completed a run of the whole suite. The instrumented default build did not finish compiling in the time available (49 of its 251 objects after 18 minutes at two compile jobs on a loaded 8-core machine), so the figures below come from the smallest build alone, with the RTL and checkers of 079da0a, on 2026-12-21. `make coverage BUILDS=small COVERAGE_SELECT=small-` ran on a model built in about 17 minutes at three compile jobs. It was stopped after 8 items because its sources changed during the run, and further small cases then ran on the same model with `SK_COVERAGE=1 SK_KEEP_BUILD=1` and three workers, longest first, until the time ran out. 16 of the 61 small cases completed, all passing. `dv/coverage/merge.py` and `dv/coverage/report.py` then gave the figures below.

The 16 cases are `append_response_held_after_attention`, `growing_sequence`, `rows_straddling_a_page_boundary`, `decode_and_masked_rows`, `compress_and_use`, `compress_validation`, `copy_commands`, `chunked_prefill`, `compressed_decode`, `invalidations_under_load`, `migrations_with_held_translations`, `reset_in_mid_traffic`, `migrate_under_running_jobs`, `migration_target`, `abort_with_bursts_in_flight` and `failures_with_new_rows`. The mix seeds and the other 45 small cases did not run, and no default-build case ran.

An item takes about nine times longer on the instrumented model than its time in `dv/durations.txt` on that machine (`growing_sequence` 343 s against 39 s). With the two instrumented builds on top, coverage cannot fit in the 30 minutes that CI aims at, so `make coverage` stays outside CI.

| Folder | Lines | Branches | Toggles |
|---|---|---|---|
| `rtl/append` | 94.4% (204/216) | 94.2% | 76.7% |
| `rtl/arith` | 96.1% (513/534) | 87.6% | 95.3% |
| `rtl/common` | 99.4% (311/313) | 96.9% | 88.0% |
| `rtl/decoder` | 91.3% (115/126) | 89.0% | 89.0% |
| `rtl/fetch` | 96.9% (156/161) | 91.4% | 73.7% |
| `rtl/finalize` | 100% (85/85) | 97.4% | 77.1% |
| `rtl/qo` | 95.1% (39/41) | 97.0% | 91.3% |
| `rtl/queue` | 96.8% (92/95) | 94.9% | 49.7% |
| `rtl/ram` | 38.9% (14/36) | 68.3% | 96.0% |
| `rtl/regs` | 90.4% (103/114) | 86.0% | 69.6% |
| `rtl/score` | 100% (50/50) | 97.5% | 88.1% |
| `rtl/softmax` | 100% (56/56) | 98.8% | 97.9% |
| `rtl/value` | 100% (38/38) | 98.6% | 93.2% |
| `rtl/walker` | 100% (68/68) | 98.1% | 60.0% |
| `rtl/if`, `rtl/top` | no lines | no branches | 73.8%, 68.9% |
| all RTL | 95.4% (1,844/1,933) | 93.8% (2,388/2,546) | 81.2% |

The checkers and the behavioural RAM models are excluded (`dv/coverage/exclusions.txt`). The report lists every source file. These sources reached less than 90% of their lines:

| Source | Lines | Reason |
|---|---|---|
| `sk_ram_1r1w.sv`, `sk_ram_sp.sv` | 40.7%, 33.3% | The missed lines are the constant function that picks the macro shape, which runs during elaboration and never in simulation. |
| `sk_log2.sv`, `sk_recip.sv` | 53.8%, 76.2% | The branches for zero, infinite and NaN inputs were not reached by the cases that ran. |
| `sk_bf16_mul.sv`, `sk_bf16_round.sv` | 77.8%, 83.3% | NaN and infinity operands. The cases with non-finite K, Q or V values (`test_formats.py`, `test_ranges.py`) did not run. |
| `sk_fp8_quant.sv`, `sk_append_copy_wdata.sv` | 82.4%, 69.2% | FP8 appends. No FP8 case ran. |
| `sk_page_decoder.sv` | 86.9% | The FP8 path and the slice setup of head dimensions above 64, which the smallest build does not have. |
| `sk_regs.sv` | 86.4% | Ring pause and drain writes and some register paths. `test_registers.py` and the pause and drain cases did not run. |

These bins were not hit. The model of this run still gave the read IDs, the write clients and the Rice parameters one shared point each (fixed in 0ba286a, not yet measured), so those bins appear only as totals: some read ID, some Rice parameter and some W stall were hit, and no AW stall was.

| Bins | Reason |
|---|---|
| every shape at head dimension 128 and 256 (18 bins) | The smallest build has MAX_HEAD_DIM=64, and no default-build case ran. |
| FP8 shapes at D=64, `append.fp8` | No FP8 case ran. |
| `range.empty`, `range.single_token` | `test_ranges.py` and the mix did not run. |
| `slot.rewritten_under_queued_job` | The mix and `stale_slot_generation` did not run. |
| `status.DECODE_ERROR`, `status.FORMAT_MISMATCH` | `compressed_truncated` and `format_mismatch` did not run. |
| walker: four walks in flight, re-walk of an invalid entry, a fill cut by an invalidation | Not reached by the cases that ran. The other invalidation cases and the mix did not run. |
| AW stall on any write client | Not reached by the cases that ran. `heavy_backpressure` did not run. |
| a record waiting on a full completion ring | `completion_ring_full` did not run. |
| pause and drain with jobs queued, running or holding bursts | `pause_ring` and `drain_ring` did not run. Abort was hit in all three states. |
| all 16 read IDs used on one port | Cannot be hit. A KV burst takes its reorder region as ID (0 to MAX_BURSTS - 1) and the side reads take 14 on port 0 and 15 on port 1, so IDs 8 to 13 are never used. |

## Known issues

- The per-row relative L2 error target of 2^-9 is missed: BF16 rounding of the exact result alone exceeds it (design-review finding 6), and the engine's worst rows equal those of the rounded FP64 result. `test_targets[default-accuracy_against_fp64]` is the one entry of `dv/known_issues.txt`.
- Synthesis is incomplete. `sk_top` has no row at any size. The smallest build on 1570486 (the RTL of d96477c) went through the whole Yosys step in 3 hours 35 minutes (7,110 s of CPU, 3.65 GB peak) and then failed the flow's final `check -assert` with 8 problems: `dispatch.job_kill[0..7]` has two drivers in the kept hierarchy. `sk_queue_dispatch` takes the `source` modport of `sk_dispatch_if`, whose `job_kill` is an output that it never drives, while `sk_queue_mgr` drives the same signal from the job table. Simulation, lint and the flat elaboration of `make elab` do not see it. `sk_queue_dispatch` now drives `dispatch.job_kill` from a new input, like `dispatch.kill`, and a Yosys elaboration of the smallest build with the hierarchy kept passes `check -assert` (it reports the 8 problems on the commit before). The top has not been synthesized again since, so no timing figure of the top exists. `sk_score_array` and `sk_value_array` have no row at LANES=512. Their runs of 1570486 (the array RTL of main) were stopped after 3 hours 25 minutes in ABC, with 462 and 567 kept modules mapped one at a time, because they could not end inside the working day (they got about a tenth of a core for their first 90 minutes). The 360 MHz clock is therefore not yet shown for the whole block.
- The per-row copies of the K and V slices in the arrays (`k_valid`, `k_row` and `q_load_row` in `sk_score_mac`, `read_data` in `sk_value_vbuf`) are equal registers, and Yosys's `opt_merge` merges equal flops unless the `always_ff` block itself carries `(* keep *)` (seen on a small design, not yet in an array netlist). The copies that cut the slice fan-out at LANES=512 may therefore end up as one register per slice. No array netlist at LANES=512 exists yet to show it.
- The `sk_softmax` row is of the registered score-bank address (4d315f1). The fifth P-queue entry added after it (7cceb6e, about 400 flops) has not been synthesized.
- Layout: `sk_regs` reached global routing with every slack positive, but its detailed routing did not finish, so it has no DRC count and is not signed off. No other unit and no build of `sk_top` has been laid out, because every other unit with a synthesis row is past 40,000 cells (`doc/synthesis.rst`, What was not laid out).
- Coverage has been measured on 16 of the 61 small cases only, with no default-build case (see Coverage). No directed test was added for the bins that were not hit.
- Four mutant equivalence proofs hold under stated conditions: row 80 where an out-of-range read returns zero as in Verilator, rows 94 and 119 in the cycles a read result is due with reads held off in reset, and row 90 for buffers that have held a tile since reset. No row has reached the top-level selection, because every survivor of its unit test has a proof.
- Formal limits: the RTL walker's translation property is bounded at depth 18 and has no simulation twin, the reorder buffer is proved at MAX_BURSTS=2 only (a run at 4 was stopped unfinished after 16 minutes), and the job table's response bound assumes that its neighbours answer within 16, 8 and 4 cycles.
- On a heavily loaded machine the reorder-buffer proof (920 s alone) and the proof of mutant row 1 (1,281 s alone) ran past the former 900 s limit, and the `.ci/run` on 0905744 failed `make formal` on the first of them. The limit of a proof is now 2,400 s in both `make formal` and `make mutants`. No proof was run again after the change.
- `make regress SEEDS=8` at the CI length passed 14 of 16 seeds on 2fea556. Seed 3 on the smallest build failed on a testbench fault, fixed in 8ab4399. Seed 6 on the smallest build (and likely seed 7 on the default build with the testbench of 93bf249) stopped on the cycle watchdog because a ring's STATUS.ABORTING stayed 1 after every job of its abort had completed. The cause was a design fault in the ring, fixed in a5396d3, and seed 6 on the smallest build passes on it (`make regress` item rerun alone at the CI length). Seed 7 on the default build was not rerun. See `doc/verification.rst`.
- The random mix still has limits. Block-table read errors come only from one sequence whose second table line always fails, never from a line read again after an invalidation. The abort check reruns a batch of decodes within the same run, not the whole seed. Records written just before the mid-traffic reset but not yet read are counted as lost and not checked. The record's cycles field is checked only for zero and against an upper bound.
- The CI items of the random mix (seeds 1 and 2) took 177 to 297 s on the default build and 302 to 931 s on the smallest build under a load average of about 35 on 8 cores, above the aim of about 120 s. `make regress SEEDS=20` and seeds at the regression length (three times the CI steps) have not been run.
- The invalidation-meets-walk case cannot make the stale walk return the old table line: the line read and the invalidation's descriptor read share in-order ID 14 on port 0.
- `.ci/run` has not been timed on an idle machine, and no whole run has passed on the current main. The run on 0905744 shared its cores with other work and failed `make formal` on the former 900 s proof limit (see CI run time). The 30-minute aim on 8 cores and the 2-core time are estimates from recorded figures.
