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

``make synth`` synthesizes ``sk_top`` at the default build (``LANES=512 MAX_HEAD_DIM=256 MAX_BURSTS=8 BTC_ENTRIES=256``), the largest there is, because it fits a 24 GB machine. Set ``SYNTH_TOP_PARAMS`` for another build, for example the smallest one.

On the final RTL (7c95694, 2027-01-04) the run took 1,554 s in the flow's synthesis step and 1,837 s in all, with 15.8 GB in its largest process, on an 8-core machine that ran nothing else. The design has 3,580,286 cells, 562,814.2 um2 and 269,361 flops, with 178 macros. It meets setup at WC with 926.7 ps of slack. The worst path runs from ``route_step`` of the compressed decoder into the count of its word FIFO, 36 cells deep, in both page decoders. It meets hold at BC with 2.0 ps. The worst hold paths run from the ``r_error`` flops of ``u_kv_fetch.u_port0`` and ``u_port1`` into the write data of the fakeregfile macros of the fetch control and copy buffers.

Release 1.0 was synthesized on 727dd84, whose sources are those of f9fb424. The run took 4,911 s in the flow's synthesis step (Yosys and the step that writes the netlist database) and 5,654 s in all, with OpenSTA at about 15 GB at its peak, on a machine loaded to about 15 on 8 cores. The design has 3,527,388 cells, 554,675 um2 and 264,154 flops, with 178 macros.

It meets setup at WC with 950.4 ps of slack. The worst path runs from the P delay line of the softmax exponent stage into the first adder of the row-sum tree, 37 cells deep. Hold misses at BC by 1.3 ps on a path from a flop into the write data of a macro, the class that layout's hold repair handles (see Failing paths).

Two runs of the default build before 727dd84 missed setup. The first, on the RTL of 93fceef, missed setup by 5,219.6 ps through the one gate that formed the value-array multipliers' valid, which 1e770cf replaced with a register per row and dimension. The second, on e70505e, missed setup by 330.1 ps (TNS -144,714 ps). Every failing path ran from ``copy_ctx`` of the append engine through the valid and scale of the FP8 quantizer, which one gate in ``sk_append_copy_fill`` drove into all 32 lane cells (192 pins, 2,927 ps of slew). The lanes are kept modules in the top-level netlist, and ABC places no buffer on a net that leaves a module, so the unit run of ``sk_append_copy``, which is flat, had not shown the path. 13a77ea registers the quantizer inputs once per lane and adds a cycle to the quantizer. ``SYNTH_HIERARCHICAL=1 syn/run.sh sk_append_copy`` on 727dd84 then met setup with 1,086.7 ps, and the run of 727dd84 met it for the whole top.

The smallest build (``SYNTH_TOP_PARAMS='LANES=64 MAX_HEAD_DIM=64 MAX_BURSTS=1 BTC_ENTRIES=16'``) is a quicker check, and its netlist is the one that ``make gls`` simulates. On f9fb424 it took 2,624 s in the flow's synthesis step and 3,042 s in all, with Yosys at 1.6 GB and OpenSTA at 7.75 GB at their peaks. It has 1,754,667 cells and 130 macros, meets setup at WC with 902.2 ps of slack, and misses hold at BC by 1.3 ps on a path into the write data of a macro, the class that layout's hold repair handles (see Failing paths).

On the final RTL (b7c9e9d, 2027-01-04, 2,629 s on a machine that also ran layouts) the smallest build has 1,795,297 cells and the same 130 macros, and meets setup at WC with 1,019.0 ps and hold at BC with 1.9 ps. The worst setup path runs from the request step of the compressed decoder into the count of its word FIFO, 37 cells deep. The same run on c73276f, before the RAM wrappers stopped tying row and padding bits, had 1,795,308 cells and missed hold by 1.4 ps.

Before the merging, the same smallest build ran 3 hours 35 minutes in Yosys on the RTL of d96477c and then failed the flow's final ``check -assert`` on the two drivers of ``dispatch.job_kill`` (see Failing checks). ``make elab`` now reads both builds with the hierarchy kept, so such a fault is found in about a minute.

Layout
------

``make pnr`` is the layout sign-off. It lays out every unit with the stock flow from synthesis to the final report, ``PNR_JOBS`` units at a time (2) with ``NUM_CORES`` threads each (2), then synthesizes the smallest ``sk_top`` and runs ``make gls`` on its netlist (see Gate-level simulation in the verification document). Every step runs even when an earlier one failed. The target prints one line per unit and fails at the end, naming each step that failed. The console output of each unit goes to ``build/layout/<unit>.log``.

``sk_top`` has 1.8 million cells at its smallest build, so it is laid out unit by unit. ``sk_regs`` is laid out whole. Every other unit has more than 40,000 cells at its default parameters and is laid out at the parameters of the smallest build that it takes. The compressed decoder is laid out inside the page decoder that holds it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters in layout
     - Cells after the flow's synthesis
   * - ``sk_regs``
     - default
     - 23,163
   * - ``sk_bt_walker``
     - ``BTC_ENTRIES=16``
     - 43,804
   * - ``sk_queue_mgr``
     - ``MAX_HEAD_DIM=64``
     - 79,416
   * - ``sk_qo_store``
     - ``LANES=64 MAX_HEAD_DIM=64``
     - 84,844
   * - ``sk_softmax``
     - ``LANES=64``
     - 99,125
   * - ``sk_kv_fetch``
     - ``MAX_BURSTS=1 MAX_HEAD_DIM=64``
     - 108,082
   * - ``sk_score_array``
     - ``LANES=64 MAX_HEAD_DIM=64``
     - 110,985
   * - ``sk_finalize``
     - ``LANES=64 MAX_HEAD_DIM=64``
     - 112,844
   * - ``sk_page_decoder`` (with ``sk_comp_decoder``, 165,855)
     - ``MAX_HEAD_DIM=64``
     - 212,293
   * - ``sk_append_copy``
     - ``MAX_HEAD_DIM=64``
     - 302,944
   * - ``sk_value_array``
     - ``LANES=64 MAX_HEAD_DIM=64``
     - 315,605

To lay out one unit, run ``make layout LAYOUT_DESIGN=<unit>``. It takes the parameters of the table, unless you give others in ``LAYOUT_PARAMS``. ``make layout LAYOUT_DESIGN=sk_top`` lays out the smallest ``sk_top`` whole, which no machine here can finish. The run folder is ``build/layout/<design>`` with the parameters appended to the name, or the same under ``LAYOUT_BUILD`` when you set it. These variables change a run:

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
     - The last flow target. Set ``grt`` to stop after global routing. The run then prints its figures and fails, because it has no detailed routing.
   * - ``LAYOUT_NETLIST``
     - unset
     - A netlist from ``syn/run.sh`` at the same parameters. The flow then skips its own synthesis.
   * - ``PNR_DESIGNS``, ``PNR_JOBS``
     - every unit, 2
     - The units that ``make pnr`` lays out and how many run at once.

A run that is started again goes on from the last step that finished, because the flow keeps its results. Delete the run folder after you change the flow settings.

Floorplan and placement
~~~~~~~~~~~~~~~~~~~~~~~

The settings in ``syn/config.mk`` and ``syn/layout.sh`` are:

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 35 and 0.52 for ``sk_regs``, 25 and 0.45 for ``sk_queue_mgr``, 30 and 0.50 for the other units
     - The die is sized from the cell area, unless the pins need a larger one. The larger units need room for the hold buffers of their inputs (see Hold at the ports).
   * - ``CELL_PAD_IN_SITES_GLOBAL_PLACEMENT``, ``CELL_PAD_IN_SITES_DETAIL_PLACEMENT``
     - 1
     - One free site on each side of every cell. Pin access otherwise solves each row of abutted cells as one group, which took half an hour of CPU time on ``sk_regs``.
   * - ``MACRO_PLACE_HALO``
     - 2 um on each side
     - Must equal the halo that the RAM wrappers charge every macro with.
   * - ``MIN_ROUTING_LAYER``, ``MAX_ROUTING_LAYER``
     - M2, M7 (M4 to M7 for the clock)
     - The platform defaults.
   * - ``PRE_CTS_TCL``, ``PRE_GLOBAL_ROUTE_TCL``
     - ``syn/repair.tcl``
     - Timing repair may insert buffers up to the instance count, where the stock limit is a fifth of it.

Die size and pins
~~~~~~~~~~~~~~~~~

``syn/layout.sh`` runs the flow's synthesis first, counts the top-level pins of the netlist (one per bus bit) and sizes the die before the floorplan. The pins go on two layers at every edge, M4 and M6 on the left and right and M5 and M7 at the top and bottom. M4 and M5 have a track pitch of 48 nm and M6 and M7 one of 64 nm. With two pins on one layer at least four tracks apart, the side that the pins need is

::

  side = 1.1 * pins / (4 * (1/0.048 + 1/0.064) / 4) um, rounded up to a whole micron

The extra tenth is left for the corners, which the pin placer keeps clear. When this side is larger than the one that the cells need at the utilization above (the square root of the synthesized cell area over the utilization, plus the 1 um core margin on each side), ``syn/layout.sh`` sets ``DIE_AREA`` to a square of that side and ``CORE_AREA`` 1 um inside it. Otherwise the flow sizes the die from the cells, and the pins are spread over the longer edge: the spacing becomes the largest whole number of tracks, from 4 to 16, at which every pin still fits. Pins that cluster beside their logic at the minimum spacing leave the hold buffers of the inputs no room, and global routing of ``sk_bt_walker`` overflowed there (see Hold at the ports). Every unit so far has its die sized from the cells.

Hold at the ports
~~~~~~~~~~~~~~~~~

The port budgets of ``syn/constraint.sdc`` refer to the ideal clock edge at the clock port, while every flop inside a unit sees the clock after the insertion delay of its clock tree. On ``sk_bt_walker`` that delay is 198 to 237 ps at the fast corner, through a root buffer and four levels of BUFx24, and on the larger die of ``sk_queue_mgr`` it reaches 521 ps at the slow corner. An input may change 20 ps after the ideal edge, so every input that reaches a flop through a few cells misses hold by about the insertion delay until hold repair delays it. Smaller clock buffers (BUFx4f to BUFx8) and larger sink clusters lowered the delay by at most 45 ps in trials on the placed walker. The constraint is kept as it is, so hold repair after the clock tree adds a chain of buffers to every such input:

.. list-table::
   :header-rows: 1

   * - Unit
     - Endpoints that missed hold after the clock tree
     - Worst hold slack before repair
     - Hold buffers added
   * - ``sk_regs``
     - 3,054
     - -208.1 ps
     - 2,258
   * - ``sk_bt_walker``
     - 2,374
     - -310.5 ps
     - 15,627
   * - ``sk_softmax`` (RTL of 3ebbf89)
     - 5,086
     - -527.3 ps, at the write address of a macro
     - 2,980
   * - ``sk_queue_mgr``
     - 9,917
     - -460.2 ps
     - not printed, 127,102 instances after the step from 79,416 synthesized cells, and hold still missed by 304.7 ps

With the stock limit of a fifth of the instances, the clock tree step of ``sk_bt_walker`` stopped with RSZ-0060, and ``syn/repair.tcl`` therefore raises the limit to the instance count. At 40% utilization and a density of 0.60 the walker's 13,951 buffers then piled up beside its input pins, and global routing overflowed there. ``sk_queue_mgr`` has 4,955 pins, and at 40% its 38,905 buffers did not fit the rows, so detailed placement failed in the clock tree step. The utilization, density and pin spacing above give them room.

The RAM wrappers once tied the unused row bits and the padding bits of a macro to constants, and every such pin got a tie cell of its own. Detailed placement of ``sk_softmax`` failed on 104 of its 512 tie-low cells, which global placement had left inside a macro halo. The wrappers now drive those pins from the address and the data (see RAM mapping). The 1,024 tie-high cells of its regfile write masks were placed.

Checks
~~~~~~

After the flow, ``syn/layout_report.py`` prints the worst setup and hold slack at WC and at BC, the instance area, the utilization, the macro count, the total power, the flow's run time and peak memory, the router's DRC count and whether any net is left unrouted. The slack of each corner comes from ``syn/corners.tcl``, which the flow runs after global routing and after the final report, because the stock reports give the worst slack over both corners only. The other figures come from the flow's metrics files, and run time and memory from the time line at the end of every step log. The script fails when a report, a figure or a step's time line is missing or a line does not parse, and it fails a layout with negative slack at either corner, any DRC violation or a clock period in the run longer than the 2777.8 ps of 360 MHz. The flow stops with an error when detailed routing leaves a net unrouted, and ``syn/corners.tcl`` names its report after the finish stage only when every net is routed, so a run that reaches the finish report has no unrouted net. A run stopped at global routing prints its figures and then fails. Slew and capacitance limits are not checked.

Routing time and memory
~~~~~~~~~~~~~~~~~~~~~~~

The detailed router's memory grows with the die area that it has routed. It works through the die in tiles of 7 x 7 global routing cells and keeps the tiles of one batch until the batch is done. On ``sk_regs`` (a die of 99.2 um side) it held 8.7 GB, and on ``sk_bt_walker`` (138.4 um) 17.4 GB, so the memory rises by about 0.9 GB for every 1,000 um2 of die. By that rate the next units, with dies of 207 um (``sk_queue_mgr``) and 241 um (``sk_softmax``) side, need about 38 GB and 51 GB, and no unit larger than the walker can be routed on a machine with 24 GB. The rate is an estimate from two runs. Both routers reached their peak in the first pass.

Layout results
~~~~~~~~~~~~~~

The runs below used ``syn/layout.sh``, the script of ``make layout`` and ``make pnr``, with the flow settings of the final commit, on 2027-01-04 on one 8-core machine that ran several of them at once. ``sk_regs``, ``sk_bt_walker`` and ``sk_queue_mgr`` ran on the RTL of c73276f, which differs from the final RTL only in whitespace, in checkers that synthesis does not read, and in the macro branch of the RAM wrappers, which these units do not use at these parameters. The figures were printed by ``syn/layout_report.py``, with ``--stage grt`` for the runs that stopped after global routing.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``sk_regs``
     - ``sk_bt_walker``, ``BTC_ENTRIES=16``
     - ``sk_softmax``, ``LANES=64``, RTL of 3ebbf89
     - ``sk_queue_mgr``, ``MAX_HEAD_DIM=64``
   * - stage reached
     - final report
     - final report
     - global routing
     - clock tree step (global routing ended)
   * - die side, pin spacing
     - 99.2 um, 5 tracks
     - 138.4 um, 16 tracks
     - 241.2 um, 15 tracks
     - 207.3 um, 5 tracks
   * - WC setup and hold slack
     - 1,051.0 ps and 116.0 ps
     - 751.7 ps and 96.1 ps
     - 10.9 ps and 88.7 ps
     - 1.4 ps or more (over both corners) and -304.7 ps
   * - BC setup and hold slack
     - 1,674.4 ps and 52.4 ps
     - 1,481.3 ps and 48.1 ps
     - 1,224.7 ps and 31.5 ps
     - 1.4 ps or more, hold not reported
   * - instance area, utilization
     - 3,763.5 um2, 40.0%
     - 6,878.9 um2, 37.1%
     - 17,764.5 um2, 31.1%
     - 127,102 instances
   * - total power
     - 5.17 mW
     - 19.3 mW
     - 56.2 mW
     - not reported
   * - router DRC violations, unrouted nets
     - 0, none
     - 0, none
     - not routed
     - not routed
   * - flow run time, CPU time
     - 101.0 min, 185.6 min (2 threads)
     - 87.7 min, 349.7 min (6 threads in detailed routing)
     - 61.0 min, 81.5 min to global routing (2 threads)
     - 107 min in the clock tree step alone (3 threads)
   * - peak memory
     - 8.7 GB (detailed routing)
     - 17.4 GB (detailed routing)
     - 2.8 GB (global routing)
     - 1.6 GB (clock tree)

``sk_softmax`` ran on 3ebbf89, whose RAM wrapper drove the regfile write mask from the write enable (see RAM mapping). Its run on the final RTL was ended in global placement to leave memory for the walker's router, as was a run of ``sk_qo_store`` in detailed placement. Its WC setup slack of 10.9 ps is on an input path from ``score_score`` into the maximum of the arrival stage, which carries 25 hold buffers. ``sk_kv_fetch``, ``sk_score_array``, ``sk_finalize``, ``sk_page_decoder``, ``sk_append_copy`` and ``sk_value_array`` were synthesized for layout (see the cell counts above) and not placed. At 30% utilization their dies are larger than that of ``sk_softmax``, so their routers would need more than 51 GB by the rate in Routing time and memory.

The FP32 adder cell ``sk_fp32_add`` has a finished layout from e999d31 (2026-12-21), made with the settings of that commit at 40% utilization: every check met, 516.4 ps and 8.1 ps of setup and hold slack at WC and 1,460.0 ps and 11.3 ps at BC.

Results
-------

The first table gives the synthesis runs of release 1.0 at the default parameters, as printed by ``python3 syn/summary.py rst --paths`` from the runs' ``summary.json`` files, all at the 2777 ps period. Cells are leaf cells including macros, area is the standard-cell and macro area reported by Yosys, and flops count every flip-flop and latch cell. Macros are given as count and shape (``8x64x64`` is eight 64 x 64 macros). WNS is the worst setup slack at WC and hold the worst hold slack at BC, both in picoseconds. Paths that start at ``rst_n`` are not counted, see Constraints. Each row names the commit and the date of its run. The second table gives the three worst setup paths of every run with their logic depth, the number of cells between the start and the end point.

``make synth-units`` ran on f9fb424 on 2026-12-21 from 12:53 to 15:06 UTC (7,949 s, two jobs, on a machine shared with the other release checks). ``make synth SYNTH_TOP_PARAMS='LANES=64 MAX_HEAD_DIM=64 MAX_BURSTS=1 BTC_ENTRIES=16'`` ran on f9fb424 on the same day, in 3,042 s with OpenSTA at 7.75 GB. ``make synth`` of the default build ran on 727dd84 (2026-12-21) and was not repeated on f9fb424, because its 15 GB in OpenSTA did not fit beside the other checks. The 120 source files and the 4 flow files that it read, with the fingerprints that ``syn/run.sh`` keeps in ``sources.sha256``, are byte-identical at f9fb424, so its row is the synthesis of the released RTL. Every figure of the unit rows equals that of the earlier runs of the same RTL on e70505e and 727dd84.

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

* ``make pnr`` fails. ``sk_regs`` and ``sk_bt_walker`` are laid out with every check met, and no other unit is routed. The larger units need hold buffers on every input that reaches a flop through a few cells, and their detailed routing needs more memory than a 24 GB machine has (see Hold at the ports and Routing time and memory). ``sk_queue_mgr`` also misses hold after repair, and ``sk_softmax`` meets setup by only 10.9 ps after global routing.
* The hold misses before placement of the unit runs in the Results table (1.4 to 22.3 ps into macro write data) were not checked after layout, because none of those units was laid out. On the final RTL both builds of ``sk_top`` meet hold before placement (see Top-level size).
