Synthesis and timing
====================

Samarkand-PAE is synthesized with the Yosys step of OpenROAD-flow-scripts for the ASAP7 platform and timed with OpenSTA against the 360 MHz clock at a period of 2777 ps. Setup is checked at the slow corner (WC, SS libraries) and hold at the fast corner (BC, FF libraries). Each unit is synthesized on its own at the default parameters, and the whole ``sk_top`` is synthesized at the default build and at the smallest one. The figures are taken before placement, so they contain no wire parasitics and no clock tree. They show which register stages are too long, and they bound the cell count and area that the layout flow starts from.

Running synthesis
-----------------

You need OpenROAD-flow-scripts in ``$FLOW_HOME`` and ``yosys``, ``openroad`` and ``sta`` on ``PATH``. From the repository root run:

::

  make synth-units
  make synth

``make synth-units`` synthesizes every unit top and every arithmetic cell, two at a time (set ``SYNTH_JOBS`` to change that), and prints the results table at the end. It fails when a run does not finish or when a report that the table needs is missing or does not parse. A design with negative slack is listed as failing, and the target still succeeds. ``make synth`` synthesizes ``sk_top`` with the parameters in ``SYNTH_TOP_PARAMS`` (the default build unless you override it, see Top-level size) and prints the same table for the top.

To synthesize one design by hand, for example a unit at another parameter value, run the script directly:

::

  syn/run.sh sk_score_array LANES=128

Every run gets its own folder ``build/synth/<design>``, named after the design and any parameter override (``build/synth/sk_top_LANES128``). Set ``SYNTH_BUILD`` to put the folders somewhere else. ``make synth-units`` also writes the console output of each run to ``<design>.log`` and the table to ``units.txt`` in that folder. To run a subset, name the designs in ``SYNTH_UNITS`` on the command line. A run folder contains these files:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``run.log``
     - the flow's console output
   * - ``results/asap7/<top>/base/1_2_yosys.v``
     - the netlist
   * - ``sources.txt``, ``sources.sha256``
     - the flat source list and its fingerprints
   * - ``setup.rpt``
     - the five worst setup paths per path group at WC
   * - ``hold.rpt``
     - the three worst hold paths per path group at BC
   * - ``drv.rpt``
     - slew, capacitance and fan-out violations
   * - ``timing.txt``
     - the figures that ``syn/sta.tcl`` writes for the table
   * - ``summary.json``
     - the row of the table, with the commit and the fingerprints

A run whose sources and flow settings are unchanged is not repeated. Each run records a SHA-256 fingerprint of every file it used (the RTL files that own cells in the design, the packages and interfaces they name, the wrapper, and the settings files in ``syn``), and ``syn/run.sh`` reuses the figures while every fingerprint still matches. The row then keeps the commit it was first run on. Set ``SYNTH_FORCE=1`` to run everything again. To see which runs are out of date without starting any, run:

::

  python3 syn/summary.py stale build/synth/*/summary.json

Yosys and ABC are single-threaded. Memory is not the limit for a unit: ``sk_append_copy`` with 292,505 cells peaked at 1.2 GB. Time is. On the shared machine that run took 35 minutes, and ``SYNTH_JOBS`` should stay at two or less when others are working.

Flow set-up
-----------

``syn/run.sh`` flattens the nested file list ``rtl/sk_top.f`` into an absolute list with ``syn/flist.py``, adds the unit's wrapper when it has one, calls the flow's ``synth`` target with ``syn/config.mk``, and runs ``syn/sta.tcl`` on the netlist. ``syn/summary.py`` turns the STA figures and the Yosys statistics into a row of the table.

Units whose ports are SystemVerilog interfaces are synthesized through a wrapper in ``syn/wrappers`` (``sk_syn_<unit>``). A wrapper instantiates each interface, exposes the signals of the unit's modport as flat ports named ``<port>_<signal>``, and adds no logic, so every wrapper port is a unit port. ``sk_comp_decoder`` and the arithmetic cells already have flat ports and are synthesized directly.

The flow settings in ``syn/config.mk`` are:

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - The RTL uses interfaces, packages and packed structs, which only the slang frontend reads.
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - See below.
   * - ``ADDER_MAP_FILE``
     - empty
     - See below.
   * - ``CORNER``, ``CORNERS``
     - ``WC``, and ``WC BC``
     - Mapping uses the slow corner. Both corners are timed, and layout repairs hold at the fast one.
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - the twelve fakeram7 and fakeregfile shapes
     - The RAM wrappers map every array over 4096 bits to these macros.
   * - ``MACRO_PLACE_HALO``
     - ``2 2``
     - The RAM wrappers choose macro shapes with this halo in their area charge, see RAM mapping.
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - The fakeram macros have no GDS.
   * - ``SYNTH_CANONICALIZE_TCL``
     - ``syn/canonicalize.tcl``
     - Maps constant tables to logic, see below.
   * - ``SYNTH_HIERARCHICAL``
     - 1 for ``sk_score_array``, ``sk_value_array`` and ``sk_top``, otherwise 0
     - See below.
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 4096
     - A flop array over 4096 bits stops the run, see Failing checks.
   * - ``POST_GLOBAL_ROUTE_TCL``, ``POST_FINAL_REPORT_TCL``
     - ``syn/corners.tcl``
     - Writes the worst setup and hold slack of each corner in layout runs.

The slang frontend reads the case-statement tables of ``sk_exp2``, ``sk_log2`` and ``sk_recip`` (up to 128 x 63 bits) as ROMs, and the flow rejects every memory over 4096 bits that is not a macro. ``syn/canonicalize.tcl`` therefore maps memories without a write port to logic right after the sources are read. RAMs are left alone, so an array over 4096 bits that does not go through ``sk_ram_sp`` or ``sk_ram_1r1w`` still stops the run.

The synthesis options were measured on three arithmetic cells. Slack is the worst setup slack in picoseconds and time is the Yosys step in seconds. The first column is the setting in use.

.. list-table::
   :header-rows: 1

   * - Cell
     - ``-noabc``, no adder map
     - generic ABC pass kept
     - platform adder map
   * - ``sk_fp32_add``
     - 895.1 ps, 253.3 um2, 30 s
     - 931.2 ps, 237.1 um2, 38 s
     - 210.3 ps, 217.2 um2, 45 s
   * - ``sk_fp32_mul``
     - 1072.1 ps, 497.7 um2, 51 s
     - 1040.6 ps, 514.2 um2, 50 s
     - 994.8 ps, 359.2 um2, 33 s
   * - ``sk_exp2``
     - 1087.8 ps, 682.3 um2, 56 s
     - 1145.4 ps, 697.5 um2, 534 s
     - 1268.0 ps, 567.0 um2, 53 s

The platform's adder map builds ripple carry chains from full-adder cells. It saves area, but it costs the FP32 adder 685 ps of slack, and that adder is the building block of every tree, so ``ADDER_MAP_FILE`` is left empty. ``-noabc`` drops the generic ABC pass that Yosys runs before the flow's own liberty-aware mapping. Its effect on slack is small and goes both ways (-36, +31 and -58 ps), so it is kept for run time only: on the table logic of ``sk_exp2`` the generic pass takes ten times as long, and on ``sk_softmax`` it had not finished after 17 minutes.

The two arrays and the top are synthesized with their hierarchy kept above 1000 gate equivalents (the platform's ``SYNTH_MINIMUM_KEEP_SIZE``), because the flow's ABC step did not finish a flat ``sk_score_array`` within 100 minutes. Kept modules are mapped one at a time. Every FP32 adder and multiplier registers its own outputs, so a module boundary rarely cuts a path, and on ``sk_fp32_add_tree`` the kept hierarchy even gave more slack (796.5 ps against 636.5 ps flat) for 12% more area. The slang frontend makes every instance a module of its own. Left like that, the score array at LANES=512 had about 1,500 kept modules, and ABC had mapped 462 of them after 3 hours 25 minutes. ``syn/canonicalize.tcl`` therefore merges every set of modules that differ only in their names and in the names of their private nets into one module, leaves first, right after the sources are read. This leaves 237 modules in the score array (about 20 besides the library cells) and 391 in ``sk_top``, and it changes no cell of the mapped netlist, because each merged module is mapped exactly as its twins were. ABC buffers the nets inside a kept module, but not a net that leaves it, so a register that drives many kept modules gets no buffer tree before placement. Such a net shows up as a slew violation in ``drv.rpt`` and a path of a few cells with several nanoseconds of delay.

Constraints
-----------

``syn/constraint.sdc`` holds one clock and a budget for every port, and layout reads the same file. It has no false path and no multicycle path.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - clock ``clk``
     - 2777 ps
     - 360 MHz is 2777.8 ps, so the period is rounded down to a whole picosecond
   * - input delay, maximum
     - 555.4 ps (a fifth of the period)
     - Every unit registers its outputs, so an input arrives after the sender's clock-to-Q and the wire between units.
   * - input delay, minimum
     - 20 ps
     - An input cannot change before the sender's fast-corner clock-to-Q, about 45 ps for the flops in these netlists.
   * - output delay, maximum
     - 555.4 ps
     - Leaves the receiving unit the same wire and setup budget.
   * - output delay, minimum
     - -20 ps
     - Outputs must hold through a receiving flop's hold window, at most 20 ps.
   * - input drive
     - ``BUFx2_ASAP7_75t_R``
     - A typical driver between units.
   * - output load
     - 3.898 fF
     - Four buffer inputs, the same load ABC assumes.

With these budgets an input-to-register or register-to-output path has 2221.6 ps and a register-to-register path the full 2777 ps. Every input, ``rst_n`` included, and every output has both a minimum and a maximum delay.

Before placement the reset is not timed. ``rst_n`` reaches every control flop through one unbuffered net, so its slew at this stage has no meaning. ``syn/sta.tcl`` sets a false path from ``rst_n`` for the synthesis reports only, and layout times the reset from the same constraint file once the net is buffered. The synthesis hold figures use an ideal clock, so they only show that no data path is shorter than a flop's hold time at the fast corner.

RAM mapping
-----------

``sk_ram_sp`` and ``sk_ram_1r1w`` keep arrays of at most 4096 bits in flops and tile larger arrays from fakeram7 macros (single port) or fakeregfile macros (one read and one write port). For every shape the wrapper works out how many macros the array needs and charges each of them with the area it takes in a floorplan: its outline grown by 2 um on every side, plus 250 um2 for pin access, the power hook-up and the bank-select logic. The shape with the least charged area is used, and on a tie the one with fewer macros. The fixed charge keeps a narrow buffer from being spread over many tiny macros. The 2 um must stay equal to ``MACRO_PLACE_HALO`` in ``syn/config.mk``, because the rule assumes the halo that layout keeps. The default build holds 178 macros (98 of them fakeregfile 128x64) and the smallest build 130.

The row bits of a macro deeper than its RAM take copies of the address on both ports, and the padding bits of the last slice take copies of the data, which are never read back. Tied to constants, these pins needed a tie cell each, and layout cannot place tie cells inside a macro halo (see Hold at the ports and tie cells). The regfile write mask is still tied high. Driven from the write enable, it added 64 loads to the enable of every regfile macro, and because synthesis does not buffer a net that leaves a kept module, the smallest ``sk_top`` missed setup by 9,498 ps before placement on 3ebbf89.

The RAM inventory in the microarchitecture document lists every instance of both builds with its depth, width, shape and macro count. It is generated by ``python3 syn/ram_inventory.py``, which elaborates each build with Yosys and reads the parameters that each wrapper chose from slang. Run it again after you change a wrapper or a RAM depth.

Top-level size
--------------

``make synth`` synthesizes ``sk_top`` at the default build (``LANES=512 MAX_HEAD_DIM=256 MAX_BURSTS=8 BTC_ENTRIES=256``), the largest there is, because it fits a 24 GB machine. Set ``SYNTH_TOP_PARAMS`` for another build, for example the smallest one. On 727dd84 the run took 4,911 s in the flow's synthesis step (Yosys and the step that writes the netlist database) and 5,654 s in all, with OpenSTA at about 15 GB at its peak, on a machine loaded to about 15 on 8 cores. The design has 3,527,388 cells, 554,675 um2 and 264,154 flops, with 178 macros.

It meets setup at WC with 950.4 ps of slack. The worst path runs from the P delay line of the softmax exponent stage into the first adder of the row-sum tree, 37 cells deep. Hold misses at BC by 1.3 ps on a path from a flop into the write data of a macro, the class that layout's hold repair handles (see Failing paths).

Three runs of the default build have been made. The first, on the RTL of 93fceef, missed setup by 5,219.6 ps through the one gate that formed the value-array multipliers' valid, which 1e770cf replaced with a register per row and dimension. The second, on e70505e, missed setup by 330.1 ps (TNS -144,714 ps). Every failing path ran from ``copy_ctx`` of the append engine through the valid and scale of the FP8 quantizer, which one gate in ``sk_append_copy_fill`` drove into all 32 lane cells (192 pins, 2,927 ps of slew). The lanes are kept modules in the top-level netlist, and ABC places no buffer on a net that leaves a module, so the unit run of ``sk_append_copy``, which is flat, had not shown the path. 13a77ea registers the quantizer inputs once per lane and adds a cycle to the quantizer. ``SYNTH_HIERARCHICAL=1 syn/run.sh sk_append_copy`` on 727dd84 then met setup with 1,086.7 ps, and the third run, on 727dd84, met it for the whole top.

Two later runs of the default build took the RTL changes made after release 1.0. On a127af9 (descriptor read-ahead, command stop rule and lost-record reporting) the design had 3,584,629 cells and met setup with 907.6 ps. On b6b0fa5, which adds the output cancel of the write arbiter and the register-bank and Q-load fixes, ``make synth`` took 3,551 s in all on 2026-12-22, on a machine that also ran simulations. The design has 3,581,303 cells, 562,923.0 um2 and 269,360 flops, with the same 178 macros, and meets setup at WC with 931.9 ps of slack. The worst path runs from the request step of the compressed decoder into the count of its word FIFO, 37 cells deep. Hold misses at BC by 1.3 ps on a path into the write data of a macro, as before. The RTL of b6b0fa5 is the final RTL of this work except for a bound checker, which synthesis does not read.

The smallest build (``SYNTH_TOP_PARAMS='LANES=64 MAX_HEAD_DIM=64 MAX_BURSTS=1 BTC_ENTRIES=16'``) is a quicker check, and its netlist is the one that ``make gls`` simulates. On f9fb424 it took 2,624 s in the flow's synthesis step and 3,042 s in all, with Yosys at 1.6 GB and OpenSTA at 7.75 GB at their peaks. It has 1,754,667 cells and 130 macros, meets setup at WC with 902.2 ps of slack, and misses hold at BC by 1.3 ps on a path into the write data of a macro, the class that layout's hold repair handles (see Failing paths).

Before the merging, the same smallest build ran 3 hours 35 minutes in Yosys on the RTL of d96477c and then failed the flow's final ``check -assert`` on the two drivers of ``dispatch.job_kill`` (see Failing checks). ``make elab`` now reads both builds with the hierarchy kept, so such a fault is found in about a minute.

Layout
------

``make layout`` lays out ``LAYOUT_DESIGN`` with the stock flow, from synthesis to the final report, and then prints its figures. The target runs ``syn/layout.sh``, which takes the same ``syn/config.mk`` and ``syn/constraint.sdc`` as synthesis, so the layout sees the same flow settings, macros and port budgets. The default design is ``sk_regs``, the smallest unit. To lay out another unit or the reduced top, run for example:

::

  make layout LAYOUT_DESIGN=sk_queue_mgr NUM_CORES=3
  make layout LAYOUT_DESIGN=sk_top

For ``sk_top`` the parameters in ``LAYOUT_PARAMS`` default to the smallest build (``LANES=64 MAX_HEAD_DIM=64 MAX_BURSTS=1 BTC_ENTRIES=16``). A unit is laid out at its default parameters.

The run folder is ``build/layout/<design>``, or ``LAYOUT_BUILD/<design>`` when you set ``LAYOUT_BUILD``. These variables change a run:

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Effect
   * - ``NUM_CORES``
     - 2
     - Threads of the placement and routing steps.
   * - ``LAYOUT_TARGET``
     - ``finish``
     - The last flow target. Set ``grt`` to stop after global routing, which is how a large block is checked on a small machine.
   * - ``LAYOUT_NETLIST``
     - unset
     - A netlist from ``syn/run.sh`` at the same parameters. The flow then skips its own synthesis.

The floorplan and placement settings in ``syn/config.mk`` are the same for every design, apart from ``sk_regs`` (see below):

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``CORE_UTILIZATION``
     - 40
     - The die is sized from the cell area, unless the pins need a larger one (see Die size and pins).
   * - ``PLACE_DENSITY``
     - 0.60
     - The platform default.
   * - ``CELL_PAD_IN_SITES_GLOBAL_PLACEMENT``, ``CELL_PAD_IN_SITES_DETAIL_PLACEMENT``
     - 1
     - One free site on each side of every cell, for pin access (see Routing time and memory).
   * - ``MACRO_PLACE_HALO``
     - 2 um on each side
     - Must equal the halo that the RAM wrappers charge every macro with.
   * - ``MIN_ROUTING_LAYER``, ``MAX_ROUTING_LAYER``
     - M2, M7 (M4 to M7 for the clock)
     - The platform defaults.

``syn/layout.sh`` lays out ``sk_regs`` at a ``CORE_UTILIZATION`` of 35 and a ``PLACE_DENSITY`` of 0.52. At 40 and 0.60 the padded cells filled 56% of the core evenly, and no detailed routing was let run to its end (see Routing time and memory). The lower figures give every cell about a seventh more room, and the die grows from 91.9 um to 98.1 um side. At these settings ``sk_regs`` routes without a violation (see Layout results).

After the flow, ``syn/layout_report.py`` prints the worst setup and hold slack at WC and at BC, the instance area, the utilization, the macro count, the total power, the flow's run time and peak memory, the router's DRC count and whether any net is left unrouted. The slack of each corner comes from ``syn/corners.tcl``, which the flow runs after global routing and after the final report, because the stock reports give the worst slack over both corners only. The other figures come from the flow's metrics files, and run time and memory from the time line at the end of every step log. The script fails when a report, a figure or a step's time line is missing or a line does not parse, and it fails a layout with negative slack at either corner or any DRC violation. The flow stops with an error when detailed routing leaves a net unrouted, and ``syn/corners.tcl`` names its report after the finish stage only when every net is routed, so a run that reaches the finish report has no unrouted net. A run stopped at global routing prints its figures and then fails, because it has no detailed routing and no DRC count.

You can run the script on a run folder by hand. On the first ``sk_regs`` run, which the out-of-memory killer ended in detailed routing, it fails as it must:

::

  $ python3 syn/layout_report.py build/layout/sk_regs --top sk_syn_regs
  layout_report: reading the finish stage of sk_syn_regs
  layout_report: .../reports/asap7/sk_syn_regs/base/corners_finish.txt is missing

Die size and pins
~~~~~~~~~~~~~~~~~

``syn/layout.sh`` runs the flow's synthesis first, counts the top-level pins of the netlist (one per bus bit) and sizes the die before the floorplan. The pins go on two layers at every edge, M4 and M6 on the left and right and M5 and M7 at the top and bottom. Two pins on one layer are at least four tracks apart, so three free tracks are left between them. M4 and M5 have a track pitch of 48 nm and M6 and M7 one of 64 nm, so one micron of edge holds 1/0.192 + 1/0.256 = 9.11 pins. The side that the pins need is

::

  side = 1.1 * pins / (4 * 9.11) um, rounded up to a whole micron

The extra tenth is left for the corners, which the pin placer keeps clear. When this side is larger than the one that the cells need at ``CORE_UTILIZATION`` (the square root of the synthesized cell area over the utilization, plus the 1 um core margin on each side), ``syn/layout.sh`` sets ``DIE_AREA`` to a square of that side and ``CORE_AREA`` 1 um inside it. Otherwise the flow sizes the die from the cells as before, and the pins are only spread over more tracks. The layers and the spacing reach the flow as ``IO_PLACER_H``, ``IO_PLACER_V`` and ``PLACE_PINS_ARGS``.

Before this rule the pins went on M4 and M5 at the platform's minimum spacing. ``sk_regs`` has 2,534 pins, and on its die of 91.8 um side they took every third track of both layers. The first version of the rule kept M4 and M5 and gave every pin five tracks, which needs a die of 168 um side. That die routed globally, but the detailed router's memory grows with the die area (see Routing time and memory), so the pins now share the edge between two layers and the die keeps the size that the cells need.

.. list-table::
   :header-rows: 1

   * - ``sk_regs``
     - Pins on M4 and M5, five tracks apart
     - Pins on M4, M5, M6 and M7, four tracks apart
   * - die side that the pins need
     - 168 um
     - 77 um
   * - die side that the cells need (3,230.7 um2 at 40%)
     - 91.9 um
     - 91.9 um
   * - die side used
     - 168 um
     - 91.87 um
   * - free pin positions for 2,534 pins
     - 2,776
     - 3,292
   * - pins on M4, M5, M6 and M7
     - 1,221, 1,313, 0 and 0
     - 664, 528, 691 and 651
   * - wire length of the pin nets after pin placement (HPWL)
     - 206,421 um
     - 61,859 um
   * - utilization after global routing
     - 14.0%
     - 44.6%

Routing time and memory
~~~~~~~~~~~~~~~~~~~~~~~

The first layout of ``sk_regs`` (RTL and settings of d96477c, two threads, cells abutted) spent most of its time in pin access and in the passes of the detailed router. The second run has the same RTL and flow settings apart from the cell padding, and differs also in its thread count and in starting from the flow's own synthesis. The fourth run is ``make layout`` on bdd85a0, whose RTL is that of f9fb424 and whose ``sk_regs`` sources are unchanged since 0c3c320, at the lower utilization and density of Layout. It ran while the machine was at a load of 9 to 19 on 8 cores, and its router averaged 1.4 cores for its three threads. Memory is given in GB of 1024 MB, as the tools print it.

.. list-table::
   :header-rows: 1

   * - Step
     - Cells abutted, d96477c, 2 threads
     - One free site per side, RTL of 93fceef, 3 threads
     - Pins on four layers, 0c3c320, 3 threads
     - 35% and 0.52, bdd85a0, 3 threads
   * - floorplan to clock tree
     - 14.5 min (13.1 min of CPU)
     - 19.4 min (12.2 min of CPU)
     - 15.1 min (14.1 min of CPU)
     - 15.4 min (14.8 min of CPU)
   * - pin access in global routing
     - 36.1 min (29.3 min of CPU)
     - 48 s (31 s of CPU)
     - 28 s (28 s of CPU)
     - 24 s (23 s of CPU)
   * - global routing step
     - 40.5 min
     - 6.6 min
     - 4.9 min
     - 3.2 min
   * - pin access in detailed routing
     - 22.9 min (28.8 min of CPU)
     - 55 s (29 s of CPU)
     - 17 s (28 s of CPU)
     - 15 s (20 s of CPU)
   * - cell groups solved by pin access
     - 16,035
     - 25,565
     - 25,435
     - 25,630
   * - first routing pass
     - 34.1 min (65.5 min of CPU), 6,889 violations
     - 72.7 min (60.0 min of CPU), 6,921 violations
     - 44.1 min (56.4 min of CPU), 6,758 violations
     - 54.4 min (52.9 min of CPU), 6,170 violations
   * - second routing pass
     - 35.2 min (69.5 min of CPU), 890 violations
     - 29.9 min (64.5 min of CPU), 943 violations
     - ended at 11:11 UTC, three minutes in
     - 31.6 min (54.0 min of CPU), 767 violations, then 369, 6 and none in the third to fifth passes (12 min)
   * - router memory at 10%, 20% and 30% of the first pass
     - 2.7, 4.6 and 5.8 GB
     - 3.0, 4.9 and 6.1 GB
     - about 3.3 GB at 10% and 6.3 GB at 30%
     - 3.3, 5.5 and 6.7 GB
   * - peak memory of the router
     - 8.0 GB, when the out-of-memory killer ended it in the third pass
     - 8.4 GB in the second pass
     - 7.9 GB in the first pass (7,952 MB as the router printed it)
     - 8.8 GB in the second pass (9,040 MB as the router printed it)

Pin access works out the access points of each distinct cell placement (217 here) and then, for every group of abutted cells in a row, one pattern that the whole group can use at once. ASAP7 cells are reached only through V1 onto M2, which also carries the followpin rails, so in a row of abutted cells every choice constrains its neighbours, and those groups took nearly all of the 29 minutes of CPU time. With one free site on each side of every cell almost every cell is its own group, and pin access takes half a minute. The padding adds no area (the utilization stays at 44.7%), because the die is sized from the cell area alone.

The padding did not change the routing itself. The first pass left 6,889 violations in the first run and 6,921 in the second, most of them end-of-line keep-out and spacing on M2 (3,060 and 3,171 keep-out violations). A pass takes about an hour of CPU time on this block. The router's memory rises to about 6 GB in the first third of the first pass and to 7.6 to 8.0 GB later, about the same with either placement and with two threads or three. The first run was ended at 8.1 GB (8,488,600 KB, the peak that GNU time gives for the process) because the other runs on the machine had filled the rest of its 24 GB. Before you start detailed routing of a block this size, make sure that at least 9 GB are free and stay free until the run ends.

The router's memory grows with the die area that it has routed, not only with the cell count. It works through the die in tiles of 7 x 7 global routing cells (about 4 um square) and keeps the tiles of one batch, a quarter of the die in a checkerboard pattern, until the whole batch is done. On the die of 168 um side (``make layout`` on 0b5e82c, three threads, 1,764 tiles) it held about 6 GB at a tenth of the first pass, against about 3.3 GB on the die of 91.9 um side (0c3c320), and it reached 7.9 GB eight minutes after routing began. That run was ended at 09:29 UTC, because a die with 3.35 times the area of the first runs, which already reached 8.0 and 8.4 GB, would not fit beside the other work on the machine.

Spreading the pins did not change the routing of the core. With the pins on four layers the first pass left 6,758 violations, against 6,921 with a pin on every third track of M4 and M5. The router counts them by layer:

.. list-table::
   :header-rows: 1

   * - Layer
     - After the first pass, 40% and 0.60
     - After the first pass, 35% and 0.52
     - Most frequent kinds at 40% and 0.60
   * - M1
     - 246
     - 256
     - metal spacing
   * - M2
     - 5,318
     - 5,002
     - end-of-line keep-out (3,189, then 3,087), rechecks (1,126, then 882), end-of-line spacing (560, then 534), shorts (333, then 363)
   * - M3 and the vias V2 and V3
     - 1,011
     - 765
     - rechecks (475), metal spacing (275), end-of-line keep-out (139)
   * - M4 to M7 and the vias V4 to V6
     - 183
     - 147
     - rechecks (77), end-of-line keep-out (55), shorts (23)

Nine in ten violations are on M1 and M2, where the cells are reached and which carry the followpin rails, and fewer than one in thirty are on the layers that hold the pins. The router is not held up by the die edge, so a larger die or a wider pin spacing is unlikely to make it converge faster on this block.

Nor is it held up by the spacing of the cells. At 35% utilization and a density of 0.52 every cell has about a seventh more room, and the first pass still left 6,170 violations, 9% fewer. The end-of-line keep-out violations on M2 fell by only 3%, and they did not change when the cells were padded apart either. They therefore most likely come from the pin access inside single cells, where neighbouring M1 pins of one cell are reached through short M2 stubs, and not from crowding between cells. The router's report of the violation positions is written only at the end of the run, so this was not checked. No floorplan setting tried here removes them, but the later passes of the router do. The fourth run went from 6,170 violations to 767 in its second pass and to none in its fifth, 98 minutes after detailed routing began. The earlier runs, with 890 and 943 violations after their second pass, were on the same course when they were ended.

Layout results
~~~~~~~~~~~~~~

``sk_regs`` is laid out to the end on the current RTL. ``make layout LAYOUT_BUILD=build/layout NUM_CORES=3`` ran on bdd85a0 (the RTL of f9fb424, with ``sk_regs`` at 35% utilization and a density of 0.52, see Layout) on 2026-12-21 from 12:58 to 15:02 UTC, on a machine at a load of 9 to 19 on 8 cores. Its 2,534 pins need 77 um of die side, so the die was sized from the cells to 98.1 um square. Synthesis, floorplan, placement, clock tree and global routing took 20.1 minutes. Hold repair added 1,413 buffers, and global routing used 19.5% of the routing resources with no overflow. Detailed routing took 98 minutes in five passes, which left 6,170, 767, 369, 6 and no violations. ``syn/layout_report.py`` found every check met, and its figures are in the first column of the second table below.

The finish report of this run also lists nine max-slew violations, at most 9.7 ps over the 320 ps limit. They are on the inputs of one net with 36 loads, driven by a BUFx5 that placement inserted. ``syn/layout_report.py`` does not check slew, so they do not fail the run, and the slack in its column already includes the delay of these slow edges.

The FP32 adder cell ``sk_fp32_add``, the building block of every adder tree, also has a finished layout. ``make layout LAYOUT_DESIGN=sk_fp32_add NUM_CORES=2`` ran on e999d31 on 2026-12-21 to the finish target in 637 s, on a machine loaded to about 15 on 8 cores. Its 100 pins need less die side than its cells, so the die was sized from the cells at 40% utilization (26.7 um side). ``syn/layout_report.py`` printed these figures and found every check met:

.. list-table::
   :header-rows: 1

   * - Figure
     - ``sk_fp32_add``, e999d31
   * - setup slack, WC
     - 516.4 ps
   * - hold slack, WC
     - 8.1 ps
   * - setup slack, BC
     - 1,460.0 ps
   * - hold slack, BC
     - 11.3 ps
   * - cell area
     - 248.3 um2
   * - utilization
     - 41.0%
   * - power
     - 0.39 mW
   * - flow run time and CPU time
     - 8.9 min, 12.8 min
   * - peak memory
     - 1.57 GB (detailed routing)
   * - router DRC violations
     - 0
   * - unrouted nets
     - none

The other ``sk_regs`` runs in the table below stopped in detailed routing.

The second column is the run before this one. ``make layout LAYOUT_BUILD=build/layout`` with ``NUM_CORES=3`` ran ``sk_regs`` on 0c3c320 (the RTL of main at 2bc752f with the die rule of Die size and pins) on 2026-12-21, first with ``LAYOUT_TARGET=grt`` and then again to the finish target, which went on from the global route. The flow sized the die from the cells to 91.9 um square and placed the 2,534 pins on M4 to M7, at least four tracks apart. Synthesis, floorplan, placement, clock tree and global routing took 21.6 minutes. Hold repair in the clock tree step added 1,269 buffers, and global routing used 21.1% of the routing resources with no overflow. A first detailed routing from 09:58 UTC was ended after six minutes at 4.3 GB, when the top-level run on the same machine took 15 GB. The second started at 10:19 UTC on a machine at a load of about 17 on 8 cores. Its first pass took 44.1 minutes and left 6,758 violations, and the second pass was ended at 11:11 UTC, three minutes in, because a second top-level timing run had started on the machine while the router held 7.8 GB. The layout therefore has no DRC count and is not signed off. The slack, area, utilization and power in its column were printed by ``syn/layout_report.py --stage grt`` after global routing.

The third column is the run before the die rule. ``make layout LAYOUT_DESIGN=sk_regs NUM_CORES=3`` ran on a commit that is not in the history of main (the RTL and scripts of 93fceef with the cell padding of 8bb956b) on 2026-12-21 from the flow's own synthesis, with ``sk_regs`` at its default parameters. The flow sized the die from the 40% utilization to 8430 um2 (about 92 um square). Floorplan, placement and clock tree took 19.4 minutes and global routing 6.6 minutes. Detailed routing started at 04:52 UTC, and its three threads got about one core between them while the shared machine ran at a load of 15 to 25 on 8 cores. The first pass took 72.7 minutes and left 6,921 violations. The second took 29.9 minutes, when the machine had emptied, and left 943. The run was ended at 06:35 UTC at the start of the third pass, because the working day had run out, so it has no DRC count.

The last two columns are the first ``sk_regs`` run (``syn/layout.sh sk_regs`` with ``NUM_CORES=2`` on d96477c, from the synthesis netlist through ``LAYOUT_NETLIST``, ended by the out-of-memory killer) and the one earlier layout that finished, ``syn/layout.sh sk_fp32_add`` with ``NUM_CORES=1`` on the RTL of 8ecc076, before the arithmetic cells were reworked. The ``sk_fp32_add`` run checked the flow and the report script. Its detailed routing took 2 hours 15 minutes at about a fifth of a core with a peak of 3.5 GB, and went from 600 violations to none. The slack, area, utilization and power of these two ``sk_regs`` columns were printed by ``syn/layout_report.py --stage grt`` after global routing, and run time and peak memory cover every step that ran. Of the older columns, only the ``sk_fp32_add`` one is signed off.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``sk_regs``, bdd85a0, 2026-12-21
     - ``sk_regs``, 0c3c320, 2026-12-21
     - ``sk_regs``, RTL of 93fceef, 2026-12-21
     - ``sk_regs``, d96477c, 2026-12-21
     - ``sk_fp32_add``, 8ecc076, 2026-12-20
   * - stage reached
     - final report
     - start of the second pass of detailed routing
     - start of the third pass of detailed routing
     - third pass of detailed routing
     - final report
   * - WC setup slack
     - 1003.7 ps
     - 1128.2 ps
     - 1065.8 ps
     - 1064.2 ps
     - 593.1 ps
   * - WC hold slack
     - 100.4 ps
     - 101.3 ps
     - 90.3 ps
     - 86.8 ps
     - 6.5 ps
   * - BC setup slack
     - 1661.6 ps
     - 1691.9 ps
     - 1703.8 ps
     - 1676.6 ps
     - 1475.0 ps
   * - BC hold slack
     - 41.0 ps
     - 25.6 ps
     - 27.1 ps
     - 23.4 ps
     - 9.8 ps
   * - instance area
     - 3609.1 um2
     - 3591.7 um2
     - 3596.0 um2
     - 3597.0 um2
     - 260.2 um2
   * - utilization
     - 39.2%
     - 44.6%
     - 44.7%
     - 44.7%
     - 41.7%
   * - macros
     - 0
     - 0
     - 0
     - 0
     - 0
   * - total power
     - 4.98 mW
     - 5.16 mW
     - 5.10 mW
     - 5.12 mW
     - 0.44 mW
   * - router DRC
     - 0
     - none, 6,758 violations after the first pass
     - none, 943 violations after the second pass
     - none, 850 violations when it was ended
     - 0
   * - flow run time
     - 122.1 min (165.8 min of CPU)
     - 21.6 min to global routing and 52 min of detailed routing until it was ended
     - 139.5 min until it was ended
     - 158.1 min
     - not recorded
   * - peak memory
     - 8.83 GB in detailed routing
     - 7.9 GB in the first pass of detailed routing
     - 8.4 GB, as the router printed it
     - 8.1 GB
     - 3.5 GB

What was not laid out
~~~~~~~~~~~~~~~~~~~~~

``sk_regs`` is the only unit with a finished layout (see Layout results). No other unit and no build of ``sk_top`` was laid out. The estimates below scale the detailed routing of ``sk_regs`` in its earlier runs by the cell count, 60 minutes of CPU time per pass for every 23,000 cells and three passes. They are estimates, not runs. The finished run of ``sk_regs`` needed five passes in 98 minutes on three threads, so the figures are more likely too low than too high.

.. list-table::
   :header-rows: 1

   * - Design
     - Cells
     - Macros
     - Reason
   * - ``sk_top``, smallest build
     - 1,754,667
     - 130
     - About 229 hours of CPU time for routing. The cell counts in this table are those of ``make synth`` and ``make synth-units`` on f9fb424.
   * - ``sk_value_array``
     - 1,062,691
     - 32
     - About 139 hours.
   * - ``sk_score_array``
     - 868,620
     - 16
     - About 113 hours.
   * - ``sk_append_copy``
     - 302,279
     - 48
     - About 39 hours.
   * - ``sk_page_decoder``
     - 212,293
     - none
     - About 28 hours.
   * - ``sk_finalize``
     - 203,567
     - 8
     - About 27 hours.
   * - ``sk_comp_decoder`` (inside each page decoder)
     - 165,855
     - none
     - About 22 hours.
   * - ``sk_softmax``
     - 136,171
     - 16
     - About 18 hours.
   * - ``sk_kv_fetch``
     - 115,014
     - 26
     - About 15 hours.
   * - ``sk_qo_store``
     - 107,216
     - 24
     - About 14 hours.
   * - ``sk_bt_walker``
     - 66,087
     - 8
     - About 9 hours. Not started.
   * - ``sk_queue_mgr``
     - 46,347
     - none
     - About 6 hours. Not started.

The detailed router of ``sk_regs`` held 6 to 8.8 GB. How its memory grows with the block is not known from these runs, so a larger unit may also not fit beside other work on a 24 GB machine.

Results
-------

The first table gives the synthesis runs of release 1.0 at the default parameters, as printed by ``python3 syn/summary.py rst --paths`` from the runs' ``summary.json`` files, all at the 2777 ps period. Cells are leaf cells including macros, area is the standard-cell and macro area reported by Yosys, and flops count every flip-flop and latch cell. Macros are given as count and shape (``8x64x64`` is eight 64 x 64 macros). WNS is the worst setup slack at WC and hold the worst hold slack at BC, both in picoseconds. Paths that start at ``rst_n`` are not counted, see Constraints. Each row names the commit and the date of its run. The second table gives the three worst setup paths of every run with their logic depth, the number of cells between the start and the end point.

``make synth-units`` ran on f9fb424 on 2026-12-21 from 12:53 to 15:06 UTC (7,949 s, two jobs, on a machine shared with the other release checks). ``make synth SYNTH_TOP_PARAMS='LANES=64 MAX_HEAD_DIM=64 MAX_BURSTS=1 BTC_ENTRIES=16'`` ran on f9fb424 on the same day, in 3,042 s with OpenSTA at 7.75 GB. ``make synth`` of the default build ran on 727dd84 (2026-12-21) and was not repeated, because its 15 GB in OpenSTA did not fit beside the other checks. The 120 source files and the 4 flow files that it read, with the fingerprints that ``syn/run.sh`` keeps in ``sources.sha256``, are byte-identical at f9fb424, so its row is the synthesis of the released RTL. Every figure of the unit rows equals that of the earlier runs of the same RTL on e70505e and 727dd84.

.. list-table::
   :header-rows: 1

   * - Design
     - Commit
     - Date
     - Cells
     - Area um2
     - Flops
     - Macros
     - WNS WC ps
     - Hold BC ps
   * - ``sk_fp32_add``
     - f9fb424
     - 2026-12-21
     - 2195
     - 243.5
     - 75
     - none
     - 894.0
     - 26.9
   * - ``sk_fp32_mul``
     - f9fb424
     - 2026-12-21
     - 4539
     - 538.8
     - 120
     - none
     - 1018.6
     - 26.9
   * - ``sk_fp32_max``
     - f9fb424
     - 2026-12-21
     - 696
     - 81.6
     - 33
     - none
     - 1588.6
     - 26.9
   * - ``sk_bf16_mul``
     - f9fb424
     - 2026-12-21
     - 824
     - 96.2
     - 25
     - none
     - 1299.2
     - 26.9
   * - ``sk_bf16_round``
     - f9fb424
     - 2026-12-21
     - 102
     - 15.5
     - 17
     - none
     - 1933.0
     - 26.9
   * - ``sk_exp2``
     - f9fb424
     - 2026-12-21
     - 5956
     - 723.8
     - 326
     - none
     - 1012.2
     - 26.9
   * - ``sk_log2``
     - f9fb424
     - 2026-12-21
     - 6094
     - 741.8
     - 356
     - none
     - 949.9
     - 25.0
   * - ``sk_recip``
     - f9fb424
     - 2026-12-21
     - 6793
     - 843.9
     - 373
     - none
     - 1559.1
     - 26.9
   * - ``sk_fp8_to_bf16``
     - f9fb424
     - 2026-12-21
     - 34
     - 3.1
     - 0
     - none
     - 1423.3
     - 18.9
   * - ``sk_fp8_quant``
     - f9fb424
     - 2026-12-21
     - 2073
     - 235.2
     - 56
     - none
     - 1156.6
     - 26.9
   * - ``sk_fp32_add_tree``
     - f9fb424
     - 2026-12-21
     - 31436
     - 3493.3
     - 1103
     - none
     - 653.7
     - 26.9
   * - ``sk_regs``
     - f9fb424
     - 2026-12-21
     - 22750
     - 3230.7
     - 4282
     - none
     - 1663.3
     - 26.9
   * - ``sk_queue_mgr``
     - f9fb424
     - 2026-12-21
     - 46347
     - 6227.0
     - 6090
     - none
     - 1086.6
     - 13.7
   * - ``sk_finalize``
     - f9fb424
     - 2026-12-21
     - 203567
     - 29067.0
     - 26103
     - 8x128x64
     - 510.8
     - 19.5
   * - ``sk_bt_walker``
     - f9fb424
     - 2026-12-21
     - 66087
     - 10320.8
     - 8211
     - 8x64x64
     - 1065.1
     - 7.5
   * - ``sk_softmax``
     - f9fb424
     - 2026-12-21
     - 136171
     - 21790.1
     - 15936
     - 16x128x64
     - 679.8
     - 7.3
   * - ``sk_comp_decoder``
     - f9fb424
     - 2026-12-21
     - 165855
     - 19050.5
     - 12059
     - none
     - 1319.3
     - 26.9
   * - ``sk_page_decoder``
     - f9fb424
     - 2026-12-21
     - 212293
     - 25415.5
     - 20275
     - none
     - 1192.4
     - 13.7
   * - ``sk_append_copy``
     - f9fb424
     - 2026-12-21
     - 302279
     - 53708.0
     - 37641
     - 32x128x64 8x128x64 8x64x64
     - 545.1
     - -22.3
   * - ``sk_qo_store``
     - f9fb424
     - 2026-12-21
     - 107216
     - 79196.8
     - 14551
     - 24x256x256
     - 1606.9
     - -4.9
   * - ``sk_kv_fetch``
     - f9fb424
     - 2026-12-21
     - 115014
     - 42714.6
     - 20823
     - 8x256x256 18x128x64
     - 1108.1
     - -1.4
   * - ``sk_score_array``
     - f9fb424
     - 2026-12-21
     - 868620
     - 106668.0
     - 45941
     - 16x128x64
     - 1076.7
     - -16.6
   * - ``sk_value_array``
     - f9fb424
     - 2026-12-21
     - 1062691
     - 132717.7
     - 42563
     - 32x128x64
     - 870.6
     - -12.9
   * - ``sk_top_LANES64_MAX_HEAD_DIM64_MAX_BURSTS1_BTC_ENTRIES16``
     - f9fb424
     - 2026-12-21
     - 1754667
     - 280427.5
     - 202326
     - 48x128x64 16x64x256 50x128x64 16x64x64
     - 902.2
     - -1.3
   * - ``sk_top_LANES512_MAX_HEAD_DIM256_MAX_BURSTS8_BTC_ENTRIES256``
     - 727dd84
     - 2026-12-21
     - 3527388
     - 554674.6
     - 264154
     - 32x128x64 32x256x256 98x128x64 16x64x64
     - 950.4
     - -1.3

.. list-table::
   :header-rows: 1

   * - Design
     - Slack ps
     - Levels
     - Start point
     - End point
   * - ``sk_fp32_add``
     - 894.0
     - 28
     - ``in_a[28]``
     - ``s1_magnitude[27]$_DFFE_PP_/D``
   * -
     - 917.4
     - 28
     - ``in_a[28]``
     - ``s1_magnitude[22]$_DFFE_PP_/D``
   * -
     - 925.2
     - 28
     - ``in_a[28]``
     - ``s1_magnitude[11]$_DFFE_PP_/D``
   * - ``sk_fp32_mul``
     - 1018.6
     - 26
     - ``in_b[3]``
     - ``s1_partial_low[34]$_DFFE_PP_/D``
   * -
     - 1027.8
     - 26
     - ``in_b[3]``
     - ``s1_partial_low[31]$_DFFE_PP_/D``
   * -
     - 1040.6
     - 27
     - ``in_a[3]``
     - ``s1_partial_high[33]$_DFFE_PP_/D``
   * - ``sk_fp32_max``
     - 1588.6
     - 13
     - ``in_a[31]``
     - ``out_result[1]$_SDFFCE_PP0P_/D``
   * -
     - 1588.6
     - 13
     - ``in_a[31]``
     - ``out_result[2]$_SDFFCE_PP0P_/D``
   * -
     - 1588.7
     - 13
     - ``in_a[31]``
     - ``out_result[0]$_SDFFCE_PP0P_/D``
   * - ``sk_bf16_mul``
     - 1299.2
     - 20
     - ``in_b[6]``
     - ``out_result[12]$_SDFFCE_PP0P_/D``
   * -
     - 1299.2
     - 20
     - ``in_b[6]``
     - ``out_result[13]$_SDFFCE_PP0P_/D``
   * -
     - 1299.2
     - 20
     - ``in_b[6]``
     - ``out_result[14]$_SDFFCE_PP0P_/D``
   * - ``sk_bf16_round``
     - 1933.0
     - 6
     - ``in_a[15]``
     - ``out_result[11]$_SDFFCE_PP1P_/D``
   * -
     - 1944.0
     - 6
     - ``in_a[15]``
     - ``out_result[13]$_SDFFCE_PP1P_/D``
   * -
     - 1945.1
     - 6
     - ``in_a[15]``
     - ``out_result[9]$_SDFFCE_PP1P_/D``
   * - ``sk_exp2``
     - 1012.2
     - 29
     - ``in_a[23]``
     - ``s1_fixed[29]$_DFFE_PP_/D``
   * -
     - 1063.7
     - 27
     - ``in_a[23]``
     - ``s1_fixed[28]$_DFFE_PP_/D``
   * -
     - 1091.2
     - 26
     - ``in_a[23]``
     - ``s1_fixed[30]$_SDFFCE_PN0P_/D``
   * - ``sk_log2``
     - 949.9
     - 31
     - ``in_a[18]``
     - ``u_poly.s1_curve_term[12]$_DFFE_PP_/D``
   * -
     - 955.8
     - 30
     - ``in_a[18]``
     - ``u_poly.s1_curve_term[13]$_DFFE_PP_/D``
   * -
     - 968.5
     - 30
     - ``in_a[18]``
     - ``u_poly.s1_curve_term[11]$_DFFE_PP_/D``
   * - ``sk_recip``
     - 1559.1
     - 25
     - ``s1_sig[3]$_DFFE_PP_/Q``
     - ``s2_error[13]$_DFFE_PP_/D``
   * -
     - 1566.1
     - 25
     - ``s5_estimate[6]$_DFFE_PP_/Q``
     - ``s6_correction[13]$_DFFE_PP_/D``
   * -
     - 1571.0
     - 25
     - ``s5_error[6]$_DFFE_PP_/Q``
     - ``s6_correction[14]$_DFFE_PP_/D``
   * - ``sk_fp8_to_bf16``
     - 1423.3
     - 4
     - ``in_code[2]``
     - ``out_result[12]``
   * -
     - 1423.3
     - 4
     - ``in_code[2]``
     - ``out_result[13]``
   * -
     - 1445.8
     - 4
     - ``in_code[5]``
     - ``out_result[5]``
   * - ``sk_fp8_quant``
     - 1156.6
     - 21
     - ``in_scale[3]``
     - ``s1_product[25]$_DFFE_PP_/D``
   * -
     - 1178.8
     - 21
     - ``in_scale[3]``
     - ``s1_product[30]$_DFFE_PP_/D``
   * -
     - 1223.8
     - 21
     - ``in_scale[3]``
     - ``s1_product[29]$_DFFE_PP_/D``
   * - ``sk_fp32_add_tree``
     - 653.7
     - 32
     - ``in_data[154]``
     - ``gen_level[0].gen_node[2].u_add.s1_magnitude[24]$_DFFE_PP_/D``
   * -
     - 663.2
     - 32
     - ``in_data[154]``
     - ``gen_level[0].gen_node[2].u_add.s1_magnitude[25]$_DFFE_PP_/D``
   * -
     - 667.5
     - 33
     - ``in_data[154]``
     - ``gen_level[0].gen_node[2].u_add.s1_magnitude[8]$_DFFE_PP_/D``
   * - ``sk_regs``
     - 1663.3
     - 11
     - ``apb_paddr[3]``
     - ``u_regs.g_slot[1].u_slot.generation[15]$_SDFFE_PN0P_/D``
   * -
     - 1663.3
     - 11
     - ``apb_paddr[3]``
     - ``u_regs.g_slot[2].u_slot.generation[15]$_SDFFE_PN0P_/D``
   * -
     - 1663.3
     - 11
     - ``apb_paddr[3]``
     - ``u_regs.g_slot[3].u_slot.generation[15]$_SDFFE_PN0P_/D``
   * - ``sk_queue_mgr``
     - 1086.6
     - 24
     - ``cfg_cring[26]``
     - ``u_queue_mgr.u_record.record_addr[63]$_DFF_P_/D``
   * -
     - 1105.2
     - 26
     - ``cfg_slot_gen[64]``
     - ``u_queue_mgr.u_dispatch.u_arb.streak[4]$_SDFFE_PN0P_/D``
   * -
     - 1105.2
     - 26
     - ``cfg_slot_gen[64]``
     - ``u_queue_mgr.u_dispatch.u_arb.streak[2]$_SDFFE_PN0P_/D``
   * - ``sk_finalize``
     - 510.8
     - 36
     - ``o_rd_data[289]``
     - ``u_finalize.u_norm.g_row[4].g_dim[1].u_mul.s1_partial_low[33]$_DFFE_PP_/D``
   * -
     - 521.1
     - 37
     - ``o_rd_data[289]``
     - ``u_finalize.u_norm.g_row[4].g_dim[1].u_mul.s1_partial_low[35]$_DFFE_PP_/D``
   * -
     - 536.8
     - 36
     - ``o_rd_data[289]``
     - ``u_finalize.u_norm.g_row[4].g_dim[1].u_mul.s1_partial_high[34]$_DFFE_PP_/D``
   * - ``sk_bt_walker``
     - 1065.1
     - 25
     - ``line_rd_rsp_data[448]``
     - ``u_bt_walker.u_fence.in_use[0][6]$_SDFF_PN0_/D``
   * -
     - 1070.9
     - 24
     - ``line_rd_rsp_data[448]``
     - ``u_bt_walker.u_fence.in_use[1][6]$_SDFF_PN0_/D``
   * -
     - 1084.1
     - 25
     - ``line_rd_rsp_data[448]``
     - ``u_bt_walker.u_fence.in_use[0][7]$_SDFF_PN0_/D``
   * - ``sk_softmax``
     - 679.8
     - 34
     - ``ml_rd_l[1]``
     - ``u_softmax.u_row.u_scale.s1_partial_low[34]$_DFFE_PP_/D``
   * -
     - 695.4
     - 33
     - ``ml_rd_l[1]``
     - ``u_softmax.u_row.u_scale.s1_partial_low[33]$_DFFE_PP_/D``
   * -
     - 695.6
     - 34
     - ``ml_rd_l[1]``
     - ``u_softmax.u_row.u_scale.s1_partial_low[32]$_DFFE_PP_/D``
   * - ``sk_comp_decoder``
     - 1319.3
     - 27
     - ``g_lane[9].u_lane.level[4]$_SDFFE_PP0P_/Q``
     - ``g_lane[30].u_lane.word[6]$_SDFFCE_PP0P_/D``
   * -
     - 1323.0
     - 27
     - ``g_lane[9].u_lane.level[4]$_SDFFE_PP0P_/Q``
     - ``g_lane[30].u_lane.word[28]$_SDFFCE_PP0P_/D``
   * -
     - 1325.4
     - 26
     - ``g_lane[9].u_lane.level[4]$_SDFFE_PP0P_/Q``
     - ``g_lane[30].u_lane.word[17]$_SDFFCE_PP0P_/D``
   * - ``sk_page_decoder``
     - 1192.4
     - 21
     - ``ctx_ctx[1230]``
     - ``u_page_decoder.pre_skip[0][31]$_DFF_P_/D``
   * -
     - 1226.3
     - 20
     - ``ctx_ctx[1230]``
     - ``u_page_decoder.pre_skip[0][30]$_DFF_P_/D``
   * -
     - 1240.2
     - 22
     - ``ctx_ctx[572]``
     - ``u_page_decoder.pre_skip[1][30]$_DFF_P_/D``
   * - ``sk_append_copy``
     - 545.1
     - 40
     - ``cfg_frame_shift[0]``
     - ``u_append_copy.u_copy.dst_base[63]$_DFFE_PP_/D``
   * -
     - 549.8
     - 39
     - ``cfg_frame_shift[3]``
     - ``u_append_copy.u_rows.segment_addr[58]$_DFFE_PP_/D``
   * -
     - 552.0
     - 39
     - ``cfg_frame_shift[0]``
     - ``u_append_copy.u_copy.u_write.addr[63]$_DFFE_PP_/D``
   * - ``sk_qo_store``
     - 1606.9
     - 13
     - ``ml_final_rd_row[0]``
     - ``u_qo_store.u_ml.ml_final.rd_m[0]$_DFFE_PP_/D``
   * -
     - 1606.9
     - 13
     - ``ml_final_rd_row[0]``
     - ``u_qo_store.u_ml.ml_final.rd_m[10]$_DFFE_PP_/D``
   * -
     - 1606.9
     - 13
     - ``ml_final_rd_row[0]``
     - ``u_qo_store.u_ml.ml_final.rd_m[11]$_DFFE_PP_/D``
   * - ``sk_kv_fetch``
     - 1108.1
     - 22
     - ``cfg_kv_base[0]``
     - ``u_kv_fetch.g_plane[0].u_issue.frame[63]$_DFFE_PP_/D``
   * -
     - 1177.9
     - 20
     - ``cfg_kv_base[0]``
     - ``u_kv_fetch.g_plane[0].u_issue.frame[61]$_DFFE_PP_/D``
   * -
     - 1222.3
     - 23
     - ``xlat_epoch``
     - ``u_kv_fetch.u_control.credits[7]$_SDFF_PN1_/D``
   * - ``sk_score_array``
     - 1076.7
     - 20
     - ``u_score_array/slice[1]$_SDFFE_PP0P_/Q``
     - ``k_ready``
   * -
     - 1215.7
     - 11
     - ``ctx_ctx[1313]``
     - ``k_ready``
   * -
     - 1313.3
     - 28
     - ``u_score_array/u_mac/g_row[0].acc_old[25]$_SDFFCE_PP0P_/Q``
     - ``u_score_array/u_mac/g_row[0].u_acc_add/s1_magnitude[21]$_DFFE_PP_/D``
   * - ``sk_value_array``
     - 870.6
     - 9
     - ``v_tag[4]``
     - ``u_value_array/u_vbuf/g_bank[0].u_bank.g_macros.g_bank[0].g_slice[0].u_macro/g_128x64.u_macro/wdata_in[31]``
   * -
     - 870.6
     - 9
     - ``v_tag[4]``
     - ``u_value_array/u_vbuf/g_bank[0].u_bank.g_macros.g_bank[1].g_slice[0].u_macro/g_128x64.u_macro/wdata_in[31]``
   * -
     - 870.6
     - 9
     - ``v_tag[4]``
     - ``u_value_array/u_vbuf/g_bank[10].u_bank.g_macros.g_bank[0].g_slice[0].u_macro/g_128x64.u_macro/wdata_in[31]``
   * - ``sk_top_LANES64_MAX_HEAD_DIM64_MAX_BURSTS1_BTC_ENTRIES16``
     - 902.2
     - 35
     - ``u_decoder_k/u_comp_decoder/route_step[0]$_SDFFE_PN0P_/Q``
     - ``u_decoder_k/u_comp_decoder/u_word_fifo/count[3]$_SDFF_PN0_/D``
   * -
     - 902.2
     - 35
     - ``u_decoder_v/u_comp_decoder/route_step[0]$_SDFFE_PN0P_/Q``
     - ``u_decoder_v/u_comp_decoder/u_word_fifo/count[3]$_SDFF_PN0_/D``
   * -
     - 904.6
     - 35
     - ``u_decoder_k/u_comp_decoder/route_step[0]$_SDFFE_PN0P_/Q``
     - ``u_decoder_k/u_comp_decoder/u_word_fifo/in_ready$_SDFF_PN0_/D``
   * - ``sk_top_LANES512_MAX_HEAD_DIM256_MAX_BURSTS8_BTC_ENTRIES256``
     - 950.4
     - 37
     - ``u_softmax/u_exp/u_p_delay/g_pipe.data_pipe[0][684]$_DFFE_PP_/Q``
     - ``u_softmax/u_row/u_tree.gen_level[0].gen_node[1].u_add/s1_magnitude[18]$_DFFE_PP_/D``
   * -
     - 950.9
     - 37
     - ``u_softmax/u_exp/u_p_delay/g_pipe.data_pipe[0][684]$_DFFE_PP_/Q``
     - ``u_softmax/u_row/u_tree.gen_level[0].gen_node[0].u_add/s1_magnitude[18]$_DFFE_PP_/D``
   * -
     - 951.9
     - 36
     - ``u_softmax/u_exp/u_p_delay/g_pipe.data_pipe[0][684]$_DFFE_PP_/Q``
     - ``u_softmax/u_row/u_tree.gen_level[0].gen_node[1].u_add/s1_magnitude[22]$_DFFE_PP_/D``

``sk_append_copy`` at f9fb424:

* hold -22.3 ps at BC

``sk_qo_store`` at f9fb424:

* hold -4.9 ps at BC

``sk_kv_fetch`` at f9fb424:

* hold -1.4 ps at BC

``sk_score_array`` at f9fb424:

* hold -16.6 ps at BC

``sk_value_array`` at f9fb424:

* hold -12.9 ps at BC

``sk_top_LANES64_MAX_HEAD_DIM64_MAX_BURSTS1_BTC_ENTRIES16`` at f9fb424:

* hold -1.3 ps at BC

``sk_top_LANES512_MAX_HEAD_DIM256_MAX_BURSTS8_BTC_ENTRIES256`` at 727dd84:

* hold -1.3 ps at BC

The two ``sk_top`` rows are the smallest and the default build (see Top-level size).

Failing paths
-------------

Every run in the Results table meets setup at WC. Seven runs miss hold at BC before placement, all on paths into the write data of a macro with no cell in between:

.. list-table::
   :header-rows: 1

   * - Design
     - Commit
     - Hold BC ps
   * - ``sk_append_copy``
     - f9fb424
     - -22.3
   * - ``sk_score_array``
     - f9fb424
     - -16.6
   * - ``sk_value_array``
     - f9fb424
     - -12.9
   * - ``sk_qo_store``
     - f9fb424
     - -4.9
   * - ``sk_kv_fetch``
     - f9fb424
     - -1.4
   * - ``sk_top``, smallest build
     - f9fb424
     - -1.3
   * - ``sk_top``, default build
     - 727dd84
     - -1.3

In the smallest ``sk_top`` the paths run from the ``r_error`` flops of ``u_kv_fetch.u_port0`` and ``u_port1`` into ``wdata_in`` of the fakeregfile behind ``u_kv_fetch.u_control``. On earlier runs of the same RTL the start points were the unit inputs ``copy_rd_rsp_data``, ``k_data``, ``v_tag`` and ``q_rd_rsp_data`` and the flop ``u_kv_fetch.u_port0.r_error``, and the end points the ``wdata_in`` or ``wd_in`` pins of the macros in the copy read buffer, the K tile RAM, the V tile banks, the Q store and the fetch control buffer. The start and end points of the runs in this table were not read again.

The fakeram7 and fakeregfile models have a hold time of 50 ps. A flop that drives a macro pin directly arrives after about 49 ps at the fast corner with an ideal clock, and an input port after 28 to 45 ps with its 20 ps minimum input delay. Inside ``sk_top`` the unit inputs above are driven by registers of the neighbouring units, so the top keeps only the register-to-macro class. The layout flow's hold repair buffers such nets, so the RTL is left as it is.

Failing checks
--------------

The flow refuses every flop array over 4096 bits, because such arrays must go through ``sk_ram_sp`` or ``sk_ram_1r1w`` to a macro. Every run in the table passed this check at the 4096-bit limit, so ``syn/config.mk`` raises the limit for no design.

Known issues
------------

* Seven runs miss hold at BC before placement by 1.3 to 22.3 ps on paths into macro write data, see Failing paths. None of these designs has been laid out, so it is not shown that hold repair closes them.
* ``sk_regs`` is the only unit laid out to the end, besides the FP32 adder cell. Its finish report lists nine max-slew violations of at most 9.7 ps on one net, which ``syn/layout_report.py`` does not check. No other unit and no build of ``sk_top`` was laid out (see What was not laid out).
