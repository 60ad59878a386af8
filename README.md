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
| Pause, drain, abort and disable per ring, abort with bursts in flight | `test_queue_control.py` (`pause_and_drain_with_bursts_in_flight`, `abort_with_bursts_in_flight`) |
| Eight configuration slots with shadow registers, commit and the generation check at dispatch | `test_registers.py` (`commit_and_generation`), `test_queues.py` (`stale_slot_generation`) |
| Bad-descriptor, bus-error and failure statuses, each job completed once | `test_queues.py` (`bad_descriptors`), `test_queue_control.py` (`failures_with_new_rows`), `test_stall_cases.py` (`failed_translation_then_empty_job`), `test_memory.py` |
| Block-table cache (4-way, 256 entries by default, four walks in flight), invalidate-by-sequence and invalidate-all with the fence | `test_invalidation.py`, `test_migration.py`, `test_block_table_cache.py` |
| Two AXI4 read masters with up to eight 64-beat KV bursts per port, reorder buffers, look-ahead across pages and jobs | `test_memory.py`, `test_targets.py` (`utilization_target`) |
| BF16, FP8 E4M3 and losslessly compressed BF16 pages (32 Rice-coded lanes), 32 elements per cycle per port | `test_decode.py`, `test_formats.py` |
| Decode and chunked prefill with causal, sliding-window and range masks, fully masked rows, empty and partial ranges | `test_decode.py`, `test_ranges.py`, `test_attention_smoke.py` |
| Append of up to 16 new K/V rows per job, seen by the job and by every later job on the sequence | `test_append.py`, `test_ordering.py` |
| Page copy and compress (with raw fallback) for copy-on-write and live migration | `test_copy.py`, `test_formats.py` (`compress_command`), `test_migration.py` |
| Finalize with reciprocal, BF16 rounding and log-sum-exp, one AXI4 write master for every client | every attention test; `test_targets.py` (`accuracy_against_fp64`), `test_memory.py` (`write_stalls_on_every_client`, `copy_aw_stall`) |
| Completion records with the cycles field, also for records that wait behind other writes | `test_mix_cases.py` (`record_cycles_behind_other_writes`), `test_mix.py` |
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
| `make layout` | no | place and route with the stock flow and the report of its figures, with the die sized for the pins where they need more edge than the cells need area. `sk_regs` unless `LAYOUT_DESIGN` names another design |

The shipped builds are `rtl/build_default.f` and `rtl/build_small.f` (LANES=64, MAX_HEAD_DIM=64, MAX_BURSTS=1, BTC_ENTRIES=16).

### Continuous integration

On a machine with six or more cores, `.ci/run` runs lint, elab, formal and mutants one after another on three eighths of the cores and `make test` beside them on the rest. With fewer cores it runs those four first and then `make test`, each on every core. `make test` starts the work units with the longest recorded times first, and `make mutants` runs the rows whose recorded times add up to 720 s on every machine, with every cited equivalence proof. Two checks repeat in full outside CI: every top-level case on the smallest build (`make test-small`, of which CI keeps the 12 cases listed in `dv/tests/conftest.py`) and every mutant row (`make mutants MUTANT_BUDGET=`).

The local run of `.ci/run` on 737cd71 (2026-12-21, a fresh clone with an empty HOME, 8 cores shared with a top-level synthesis) passed `make lint` (894 s), `make elab` (961 s) and `make formal` (20 of 20 proofs, 93 s), and `make test` failed one of 266 items: the record-slot assertion added in 27eb464 fired in `reset_release_on_clock_edge`, because it was not held off on the sampled reset when the reset is released on a clock edge. a0bbca1 fixes the checker, and that case, `reset_in_mid_traffic`, `copy_aw_stall` and `write_stalls_on_every_client` then passed on both builds. The run was stopped during `make mutants`. The run after it, on a0bbca1 (2026-12-21, a fresh clone with an empty HOME, 8 cores shared at first with the last minutes of a top-level synthesis), passed in 2,047 s: `make lint` in 541 s, `make elab` in 804 s, `make formal` (20 of 20 proofs) in 104 s and `make mutants` (26 rows killed, all 6 equivalence proofs passing) on three cores, and `make test` (265 passed, 1 expected failure, 957 s of pytest after the builds) on five. The commits after a0bbca1 change only documents. That is 4 minutes over the 30-minute aim for 8 cores. No run on an idle machine was made. On 2 cores the CPU times recorded in earlier runs give an estimate of 90 to 100 minutes, which was not measured.

## Measured results

### Targets

`make test` printed these figures as `FIGURE:` lines in the local `.ci/run` on 737cd71 (2026-12-21, seed 1, default build, 180-cycle memory latency with reordering across IDs). `make targets` repeats them. The design RTL of 737cd71 is that of main, where only a bound checker changed after it.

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

In every accuracy case the engine's worst rows are those of the FP64 result rounded to BF16 on the same inputs, and the engine's own distance to that rounded result is at most 2^-9.31.

### Timing

`make synth-units` and `make synth` synthesize every unit and arithmetic cell at its default parameters and `sk_top` at the default build (LANES=512, MAX_HEAD_DIM=256, MAX_BURSTS=8, BTC_ENTRIES=256), and time each netlist before placement: setup at the slow corner (WC) and hold at the fast corner (BC), at the 2,777 ps period of 360 MHz. `doc/synthesis.rst` gives every row with its area, flops and three worst paths.

| Design | Commit | Cells | Macros | Worst setup slack, WC | Worst hold slack, BC |
|---|---|---|---|---|---|
| arithmetic cells (11) | e70505e | 34 to 31,436 | none | 653.7 ps (`sk_fp32_add_tree`) or more | 18.9 ps or more |
| `sk_regs` | e70505e | 22,750 | none | 1,663.3 ps | 26.9 ps |
| `sk_queue_mgr` | e70505e | 46,347 | none | 1,086.6 ps | 13.7 ps |
| `sk_bt_walker` | e70505e | 66,087 | 8 fakeregfile 64x64 | 1,065.1 ps | 7.5 ps |
| `sk_kv_fetch` | 727dd84 | 115,014 | 8 fakeram7 256x256, 18 fakeregfile 128x64 | 1,108.1 ps | -1.4 ps |
| `sk_comp_decoder` | e70505e | 165,855 | none | 1,319.3 ps | 26.9 ps |
| `sk_page_decoder` | e70505e | 212,293 | none | 1,192.4 ps | 13.7 ps |
| `sk_qo_store` | e70505e | 107,216 | 24 fakeram7 256x256 | 1,606.9 ps | -4.9 ps |
| `sk_score_array`, LANES=512 | e70505e | 868,620 | 16 fakeregfile 128x64 | 1,076.7 ps | -16.6 ps |
| `sk_softmax`, LANES=512 | e70505e | 136,171 | 16 fakeregfile 128x64 | 679.8 ps | 7.3 ps |
| `sk_value_array`, LANES=512 | e70505e | 1,062,691 | 32 fakeregfile 128x64 | 870.6 ps | -12.9 ps |
| `sk_finalize` | e70505e | 203,567 | 8 fakeregfile 128x64 | 510.8 ps | 19.5 ps |
| `sk_append_copy` | 727dd84 | 302,279 | 32 fakeram7 128x64, 8 fakeregfile 128x64, 8 fakeregfile 64x64 | 545.1 ps | -22.3 ps |
| `sk_top`, default build (`make synth`) | 727dd84 | 3,527,388 | 178 | 950.4 ps | -1.3 ps |

The runs were made on 2026-12-21. The RTL of e70505e differs from that of 727dd84 only in the fetch unit and the append engine's FP8 quantizer, whose units were run again on 727dd84, and the RTL after 727dd84 differs only in the bound checkers, which synthesis does not read. The default `sk_top` therefore meets setup at 360 MHz on the RTL of main. The run before it, on e70505e, missed by 330.1 ps on one net that drove all 32 lanes of the FP8 quantizer across kept module boundaries, which 13a77ea fixed by registering the quantizer inputs once per lane (`doc/synthesis.rst`, Top-level size). The per-row valid copies of the arrays (`k_valid`, `k_row_valid`, `q_load_row`, `read_done` and the product valid) are each a register of their own, and the default `sk_top` netlist keeps every copy.

### Layout

`make layout LAYOUT_DESIGN=sk_fp32_add NUM_CORES=2` on e999d31 (2026-12-21) laid out the FP32 adder cell, the building block of every adder tree, to the end: every net routed, no router DRC violation, setup and hold slack of 516.4 ps and 8.1 ps at WC and 1,460.0 ps and 11.3 ps at BC, 248.3 um2 of cells at 41.0% utilization, in 637 s. No unit finished (see Known issues).

### Checks

| Check | Result |
|---|---|
| `make formal` | 20 SymbiYosys proofs (FIFOs, arbiters, walker fence and translation property, reorder-buffer regions at MAX_BURSTS 2, 4 and 8, job table, tile credits, the record client's write slot), all unbounded except the walker's version check (depth 18). `make formal FORMAL_JOBS=2` passed all 20 in 168 s on 157f2e6, and the local `.ci/run` on 737cd71 passed all 20 in 93 s |
| `make mutants` | 100 one-line RTL faults in `dv/mutants/mutants.csv`: with every row at its last result, 94 killed and 6 shown equivalent by proof. No full run of the table has been made on the present RTL |
| `make regress SEEDS=20` | 36 of 40 seeds passed on the RTL and testbench of 0d292bf (2026-12-21, 95 minutes at three jobs). The four failures were faults of the testbench (two) and of the mix's cycles bounds under the clarified record specification (two), and all four pass on the fixed testbench. The passing seeds were not run again on the fixed testbench, and the regression was not run on the RTL after 0d292bf (fetch and quantizer fixes) |
| `make test-small` | 67 of 67 items passed on 0d292bf (2026-12-21, 2 hours 43 minutes at three jobs on a loaded machine). Not run on the later RTL |
| `make sweep` | all ten points passed, bit-identical to the default build and the model, on 22af40f (2026-12-21). Not run since, so the RTL changes after 22af40f are not covered by it |
| `make model` | 3.8 million states of the fence message model and 2.7 million of the walker pipeline model explored without a violation (last run on an earlier commit, unchanged models) |

### Coverage

The coverage flow ran on 2026-12-21 on the RTL and checkers of 0d292bf, on the smallest build and on `lanes64` (LANES=64 with every head dimension up to 256), with the items run as `SK_COVERAGE=1 SK_CASE_BUILDS="small lanes64"` pytest batches and then merged. 117 items completed, all passing. Every top-level case ran on at least one build, and 30 items (29 smallest-build cases that ran at `lanes64`, and `growing_sequence` at `lanes64`) did not run because of the time. The default build was not instrumented. The RTL changed after 0d292bf (fetch and quantizer fixes), and the run was not repeated on it. `doc/verification.rst` (Coverage) gives the figures per folder and per build.

| Measure | Result |
|---|---|
| RTL lines | 96.3% (2,313 of 2,402) |
| RTL branches | 95.5% (3,150 of 3,298) |
| RTL toggles | 91.7% |
| testbench bins | 60 of 60, every job shape at every head dimension included |
| checker cover points | 43 of 47. The every-ID points of both read ports cannot be hit, and the record client's AW stall cannot be hit (proved, `dv/coverage/unreachable.txt`). The copy client's AW stall was reached by `copy_aw_stall`, which came after the run |

Sources under 90% of their lines are the RAM wrappers (the shape function runs only during elaboration), `sk_log2` and `sk_recip` (special inputs that the engine never passes), `sk_append_copy_wdata` (Verilator counts early returns of a function as never taken, shown by `dv/coverage/return_in_function.sv`) and `sk_append_copy_rows` at 89.5% (three reachable append corners without a directed case: an epoch flip while an append has issued part of its row writes, a stop while waiting for a held translation, and a bus error on an append's translation).

## Known issues

- The per-row relative L2 error target of 2^-9 is missed: BF16 rounding of the exact result alone exceeds it (design-review finding 6), and the engine's worst rows equal those of the FP64 result rounded to BF16. `test_targets[default-accuracy_against_fp64]` is the one entry of `dv/known_issues.txt`.
- Five unit runs and the default `sk_top` miss hold at BC before placement by 1.3 to 22.3 ps, on paths from a flop or an input straight into macro write data. Only a layout with hold repair can close them, and none of these designs was laid out.
- Layout: no unit has been laid out to the end, so the block is not signed off. `sk_regs` (22,750 cells, 2,534 pins) was tried twice more with the die and pins sized for the pin count (`doc/synthesis.rst`, Die size and pins). Global routing met timing at both corners, but detailed routing left 6,758 violations after its first pass, nine in ten of them on M1 and M2 among the cells, so the die edge is not what holds the router up. Both runs were ended in detailed routing at about 8 GB to leave memory for a top-level timing run. A lower placement density was not tried. Only the FP32 adder cell finished. The other units are 2 to 47 times larger than `sk_regs`, and `sk_top` was not laid out at any build.
- No release has been made. The release checks were not all run on one commit: the regression, `make test-small` and the coverage run are of 0d292bf, the sweep of 22af40f, and no full mutant run has been made on the present table. Between 0d292bf and the present RTL the fetch unit and the FP8 quantizer changed.
- `sk_append_copy_rows` has three reachable corners that no test reaches (see Coverage).
- Mutant row 80 is shown equivalent only with undefined bits read as zero, because its extra loop pass reads a bit of `present` that does not exist. Rows 90, 94, 119 and 123 are killed only by reset cases that read the flags themselves.
- Formal limits: the walker's end-to-end version check is bounded at depth 18 and has no simulation twin. The job table's response bound assumes that its neighbours answer within 16, 8 and 4 cycles. The record-slot proof checks a copy of the checker's counting logic, so a change to that logic must be copied into `dv/formal/sk_record_aw_formal.sv`.
- `make elab` keeps the hierarchy for the two shipped builds only, so a multiply driven net that exists only at a sweep point would not be found. The hierarchical read uses the behavioural RAM models, where synthesis reads the macros as black boxes.
- The random mix brackets the record's cycles field from the bus, because dispatch and the hand-over to the write master cannot be seen at the ports, and it allows 2 cycles at each end. Commands, rejected descriptors and jobs aborted before dispatch have only the upper bound. A replay of an aborted job on an FP8 sequence is compared with the model at its replay only, because a repeated append may quantize its rows with another slot's scales.
- The invalidation-meets-walk case cannot make the stale walk return the old table line: the line read and the invalidation's descriptor read share in-order ID 14 on port 0.
- The cycle watchdog of the mix names at most four open jobs in its message.
