Synthesis and timing
====================

Samarkand-PAE is synthesized with the Yosys step of OpenROAD-flow-scripts for the ASAP7 platform and timed with OpenSTA against the 360 MHz clock, a period of 2780 ps. Setup is checked at the slow corner (WC, SS libraries) and hold at the fast corner (BC, FF libraries). Each unit is synthesized on its own at the default parameters, and the whole ``sk_top`` is synthesized at a reduced size. The figures are taken before placement, so they contain no wire parasitics and no clock tree. They show which register stages are too long, and they bound the cell count and area that the layout flow starts from.

Running synthesis
-----------------

You need OpenROAD-flow-scripts in ``$FLOW_HOME`` and ``yosys``, ``openroad`` and ``sta`` on ``PATH``. From the repository root run:

::

  make synth-units
  make synth

``make synth-units`` synthesizes every unit top and every arithmetic cell, two at a time (set ``SYNTH_JOBS`` to change that), and prints the results table at the end. It fails when a run does not finish or when a report that the table needs is missing or does not parse. A design with negative slack is listed as failing, and the target still succeeds. ``make synth`` synthesizes ``sk_top`` with the parameters in ``SYNTH_TOP_PARAMS`` (the smallest build unless you override it, see Top-level size) and prints the same table for the top.

To synthesize one design by hand, for example a unit at another parameter value, run the script directly:

::

  syn/run.sh sk_score_array LANES=128

Every run gets its own folder ``build/synth/<design>``, named after the design and any parameter override (``build/synth/sk_top_LANES128``). Set ``SYNTH_BUILD`` to put the folders somewhere else. A run folder contains these files:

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

Yosys and ABC are single-threaded, and a unit run needs up to about 4 GB. On a shared machine a large array takes about an hour, so keep ``SYNTH_JOBS`` at two.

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
     - Keeps the many small macros close in layout runs.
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

The two arrays and the top are synthesized with their hierarchy kept above 1000 gate equivalents (the platform's ``SYNTH_MINIMUM_KEEP_SIZE``), because the flow's ABC step did not finish a flat ``sk_score_array`` within 100 minutes. Kept modules are mapped one at a time. Every FP32 adder and multiplier registers its own outputs, so a module boundary rarely cuts a path, and on ``sk_fp32_add_tree`` the kept hierarchy even gave more slack (796.5 ps against 636.5 ps flat) for 12% more area. The slang frontend makes every instance a module of its own, so a kept module is mapped once per instance.

Constraints
-----------

``syn/constraint.sdc`` holds one clock and a budget for every port, and layout reads the same file. It has no false path and no multicycle path.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - clock ``clk``
     - 2780 ps
     - 360 MHz
   * - input delay, maximum
     - 556 ps (a fifth of the period)
     - Every unit registers its outputs, so an input arrives after the sender's clock-to-Q and the wire between units.
   * - input delay, minimum
     - 20 ps
     - An input cannot change before the sender's fast-corner clock-to-Q, about 45 ps for the flops in these netlists.
   * - output delay, maximum
     - 556 ps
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

With these budgets an input-to-register or register-to-output path has 2224 ps and a register-to-register path the full 2780 ps. Every input, ``rst_n`` included, and every output has both a minimum and a maximum delay.

Before placement the reset is not timed. ``rst_n`` reaches every control flop through one unbuffered net, so its slew at this stage has no meaning. ``syn/sta.tcl`` sets a false path from ``rst_n`` for the synthesis reports only, and layout times the reset from the same constraint file once the net is buffered. The synthesis hold figures use an ideal clock, so they only show that no data path is shorter than a flop's hold time at the fast corner.

RAM mapping
-----------

``sk_ram_sp`` and ``sk_ram_1r1w`` keep arrays of at most 4096 bits in flops and tile larger arrays from fakeram7 macros (single port) or fakeregfile macros (one read and one write port). The wrappers pick the shape that wastes the fewest bits, then the one with the fewest macros. At the default parameters this puts 384 macros in the design, 288 of them fakeregfile 32x46 for the fetch read buffers and the softmax and V banks, and the smallest build holds 248 macros. So many small macros make a hard floorplan, see Known issues.

The RAM inventory in the microarchitecture document lists every instance of both builds with its depth, width, shape and macro count. It is generated by ``python3 syn/ram_inventory.py``, which elaborates each build with Yosys and reads the parameters that each wrapper chose from slang. Run it again after you change a wrapper or a RAM depth.

Top-level size
--------------

``make synth`` synthesizes the smallest build (``LANES=64 MAX_HEAD_DIM=64 MAX_BURSTS=1 BTC_ENTRIES=16``) by default, which is also the build that ``make layout`` starts from. The earlier choice was ``LANES=128`` with the hierarchy kept, and the default build (``LANES=512``) holds two arrays of 256 multipliers with their FP32 trees. Neither was run here. On the shared machine the smallest build alone had used 20 minutes of CPU time and 3.3 GB of memory in 106 minutes of wall-clock time before it reached technology mapping, so a larger top could not have finished within the working day. Time was the limit, not memory. On a machine of your own, set ``SYNTH_TOP_PARAMS=LANES=128`` to synthesize the larger top. The unit rows of the table stand for the default size.

The synthesis of the smallest build was stopped after 130 minutes of wall-clock time, still in the generic optimization before mapping, so the table has no ``sk_top`` row.

Layout
------

``make layout`` lays out ``sk_top`` at the parameters in ``LAYOUT_PARAMS`` with the stock flow, from synthesis to the final report. The default is the smallest build (``LANES=64 MAX_HEAD_DIM=64 MAX_BURSTS=1 BTC_ENTRIES=16``), because reduced lane counts serve place-and-route and even this build is well past 40,000 cells (see Results). The target runs ``syn/layout.sh``, which takes the same ``syn/config.mk`` and ``syn/constraint.sdc`` as synthesis, so the layout sees the same flow settings, macros and port budgets. To lay out one unit instead, run the script directly:

::

  syn/layout.sh sk_regs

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

After the flow, ``syn/layout_report.py`` prints the worst setup and hold slack at WC and at BC, the instance area, the utilization, the macro count, the total power and the router's DRC count. The slack of each corner comes from ``syn/corners.tcl``, which the flow runs after global routing and after the final report, because the stock reports give the worst slack over both corners only. The other figures come from the flow's metrics files. The script fails when a report or figure is missing or a line does not parse, and it fails a layout with negative slack at either corner or any DRC violation. A run stopped at global routing prints its figures and then fails, because it has no detailed routing and no DRC count.

Layout memory grows with the cell count, about 18 GB for 60,000 cells. Watch the run, and keep other builds small while it runs.

Only one layout was run, ``syn/layout.sh sk_fp32_add`` with ``NUM_CORES=1`` on the ``sk_fp32_add`` of commit 8ecc076 (before the arithmetic cells were reworked), to check the flow and the report script on a small design. The scripts were committed while it ran, and its final report stage already used the per-corner hook. It ran to the end of the flow. Detailed routing took 2 hours 15 minutes of wall-clock time at a fifth of a core, with a peak of 3.5 GB, and went from 600 violations to none. ``syn/layout_report.py`` gave these figures, and every check was met:

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - WC setup slack
     - 593.1 ps
   * - WC hold slack
     - 6.5 ps
   * - BC setup slack
     - 1475.0 ps
   * - BC hold slack
     - 9.8 ps
   * - instance area
     - 260.2 um2
   * - utilization
     - 41.7%
   * - macros
     - 0
   * - total power
     - 0.44 mW
   * - router DRC
     - 0

``sk_top`` was not laid out at any size, because its synthesis did not finish (see Top-level size), and no unit was laid out either. ``make layout`` has therefore not been run.

Results
-------

The table gives the units and arithmetic cells that were synthesized, at the default parameters. It has no ``sk_top`` row, see Top-level size. Cells are leaf cells including macros, area is the standard-cell and macro area reported by Yosys, and flops count every flip-flop and latch cell. WNS is the worst setup slack at WC and hold the worst hold slack at BC, both in picoseconds. Paths that start at ``rst_n`` are not counted, see Constraints. Each row names the commit that it was run on, as recorded by ``syn/run.sh``.

.. list-table::
   :header-rows: 1

   * - Design
     - Commit
     - Cells
     - Area um2
     - Flops
     - Macros
     - WNS WC ps
     - Hold BC ps
     - Levels
   * - ``sk_fp32_add``
     - 9ce0a6d
     - 2055
     - 228.4
     - 75
     - none
     - 881.0
     - 26.9
     - 30
   * - ``sk_fp32_mul``
     - 9ce0a6d
     - 4328
     - 512.7
     - 120
     - none
     - 962.6
     - 26.9
     - 28
   * - ``sk_fp32_max``
     - 9ce0a6d
     - 696
     - 81.6
     - 33
     - none
     - 1591.0
     - 26.9
     - 13
   * - ``sk_bf16_mul``
     - 9ce0a6d
     - 780
     - 90.4
     - 25
     - none
     - 1252.1
     - 26.9
     - 21
   * - ``sk_bf16_round``
     - 134fbae
     - 102
     - 15.5
     - 17
     - none
     - 1935.4
     - 26.9
     - 6
   * - ``sk_exp2``
     - a63d30f
     - 5998
     - 728.0
     - 326
     - none
     - 993.8
     - 26.9
     - 28
   * - ``sk_log2``
     - 81445cb
     - 6379
     - 773.0
     - 356
     - none
     - 985.6
     - 25.0
     - 28
   * - ``sk_recip``
     - 81445cb-dirty
     - 6714
     - 836.0
     - 373
     - none
     - 1580.6
     - 26.9
     - 24
   * - ``sk_fp8_to_bf16``
     - 81445cb-dirty
     - 34
     - 3.1
     - 0
     - none
     - 1425.1
     - 18.9
     - 4
   * - ``sk_fp8_quant``
     - 3ff1482
     - 2081
     - 236.8
     - 56
     - none
     - 1248.5
     - 26.9
     - 21
   * - ``sk_regs``
     - a7fde19
     - 22700
     - 3226.6
     - 4282
     - none
     - 1675.4
     - 26.9
     - 11
   * - ``sk_queue_mgr``
     - a7fde19-dirty
     - 46303
     - 6202.2
     - 6072
     - none
     - 973.4
     - 13.7
     - 25

The rows were made with ``make synth-units`` and ``syn/run.sh``. Commits 3ff1482 and 81445cb are on main. The other commits named in the table (a7fde19, 9ce0a6d, 134fbae and a63d30f) held the same RTL for these designs as 3ff1482, because every fingerprinted RTL file of those runs still matches. A name ending in ``-dirty`` means that the working tree held uncommitted changes, which for ``sk_recip`` and ``sk_fp8_to_bf16`` were documentation only and for ``sk_queue_mgr`` the order of ``SYNTH_UNITS`` in the Makefile. ``syn/config.mk`` has changed since the earlier runs, by the layout hooks and by the end of the page decoder's memory waiver, which change nothing for these designs. The runs still count as out of date, and a new ``make synth-units`` repeats them. The ``sk_queue_mgr`` row was made before ``sk_fp32_mul`` and ``sk_arith_valid_pipe`` changed on main, so it is out of date in its RTL as well.

These designs have no row, because the shared machine (load above 35 on 8 cores) gave each synthesis about a fifth of a core and the runs were started in order of size: ``sk_fp32_add_tree``, ``sk_finalize``, ``sk_bt_walker``, ``sk_softmax``, ``sk_comp_decoder``, ``sk_page_decoder``, ``sk_append_copy``, ``sk_qo_store``, ``sk_kv_fetch``, ``sk_score_array`` and ``sk_value_array``.

Failing paths
-------------

Every design in the table meets setup at WC and hold at BC, so no failing path is listed. The designs that were not run have no figures.

Failing checks
--------------

The flow refuses every flop array over 4096 bits, because such arrays must go through ``sk_ram_sp`` or ``sk_ram_1r1w`` to a macro. The page decoder's word FIFO (8 x 543 bits) broke this rule, and earlier runs raised the limit to 4344 bits for ``sk_page_decoder`` and ``sk_top``. Neither is in the table. The FIFO is now split into a data FIFO and a plane-field FIFO, so ``syn/config.mk`` no longer raises the limit for any design.

Known issues
------------

* ``sk_top`` has not been synthesized or laid out at any size, because the smallest build did not finish synthesis on the shared machine.
* Eleven units and cells have no synthesis row, see Results.
* Only ``sk_fp32_add`` has been laid out. No unit and no build of ``sk_top`` has a layout.
* The RAM wrappers put 384 macros (288 fakeregfile 32x46) into the default build and 248 into the smallest one, which makes the floorplan of the top hard. Choosing the shape by placed area with a per-macro charge would cut these to 178 and 130 macros.
