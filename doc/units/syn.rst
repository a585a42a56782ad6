Synthesis
=========

``make synth`` synthesizes the full-size design with the stock OpenROAD flow and times it with OpenSTA at the slow corner (1.08 V, 125 C).
It runs outside CI and writes everything under ``build/synth``.
The flow reads the RTL through Yosys's slang frontend with ``SYNTHESIS`` defined, so the RAM wrappers build on the IHP SRAM macros and the assertion blocks drop out.
The configuration is ``syn/config.mk`` with the constraints in ``syn/constraint.sdc``, and the same pair drives the layout (``SD_TOP`` picks the top, ``sd_bdm`` by default).

A single flow run of ``sd_bdm`` maps the modules with ABC one after another and has not finished within the time of a working session on this machine.
``make synth`` therefore synthesizes bottom-up, from the same config and SDC.
Each unit is a run of its own, in parallel (``syn/synth_unit.sh``), and so is the second lane's ``sd_tune`` (``LANE = 1``).
A last run synthesizes the glue, that is ``sd_bdm`` and both ``sd_lane`` modules with every unit left as a black box (``SYNTH_BLACKBOXES``).
``syn/stitch.py`` then joins the glue and the unit netlists into one netlist of the whole chip, giving the submodules of each unit a prefix so that two units cannot clash on a module name.

Flow
----

Synthesis keeps the hierarchy (``SYNTH_HIERARCHICAL = 1``), so each run can still be broken down per module.
Yosys runs with ``-noabc -nofsm`` for its generic passes and maps to the SG13G2 cells with ABC at the end, as the flow does.
FSM extraction runs once, in the first hierarchical pass.
A second run of it in Yosys 0.69 leaves flops with unconnected outputs in ``sd_est_post`` and then crashes ``opt_clean``, so the second pass is given ``-nofsm``.

The flow refuses memories over ``SYNTH_MEMORY_MAX_BITS``, 4,096 bits by default.
We raise it to 32,768 bits because the correlator history in ``sd_det`` (8 x 4,096 bits per lane) is read in parallel and is flops by design.

Each unit is timed twice at the slow corner, with ideal clocks and the port delays of the SDC standing in for its neighbours.

* The unbuffered netlist (``syn/sta.tcl``), with paths from ``i_rst_n`` left out, because the reset net has no buffers yet.
* The netlist after ``repair_design`` in OpenROAD (``syn/buffer_sta.tcl``), which buffers every net past the Liberty limits of fanout, slew and capacitance.
  Cells are not placed and wires are not estimated, so this slack measures logic depth and buffered fanout, not wire length.
  Paths from ``i_rst_n`` are timed here.

The whole-chip netlist is built from the buffered unit netlists and timed as one design (``build/synth/whole``), so the paths between units and through the glue are timed as well.
The glue itself is not buffered.
``syn/report.py`` writes ``build/synth/summary.txt``: cells, flops, area and both slacks per unit, the totals of the chip with both lanes, the whole-design slack and the worst paths.

.. list-table:: Constraints (``syn/constraint.sdc``)
   :header-rows: 1

   * - item
     - value
   * - clock ``clk`` on ``i_clk``
     - 15.625 ns (64 MHz)
   * - clock uncertainty, transition
     - 0.3 ns, 0.15 ns
   * - input delay, every input but ``i_clk``
     - max 3.906 ns (a quarter period), min 0.5 ns
   * - output delay, every output
     - max 3.906 ns, min -0.3 ns
   * - input drive, output load
     - ``sg13g2_buf_4``, 6 fF

``make synth`` fails when a tool, a Liberty or LEF file, a netlist or a report is missing, or when a report cannot be parsed.
It does not fail on negative slack: it measures and lists the paths.

Layout
------

``make pnr`` runs the stock flow from synthesis to the final report on each unit in ``PNR_UNITS`` (``syn/pnr_unit.sh``), from the same config and SDC, and writes under ``build/pnr``.
The core is sized for 40 % utilization and sits 20 um inside the die, where the power ring runs on TopMetal1 and TopMetal2.
The standard-cell grid follows the flow's IHP grid (Metal1 rails, TopMetal1 and TopMetal2 stripes).
The SRAM macros are placed by the flow's macro placer with a 20 um halo.
Their ``VDD!``, ``VDDARRAY!`` and ``VSS!`` straps on Metal4 are picked up by Metal5 stripes over each macro, which meet the TopMetal1 stripes (``syn/pdn.tcl``).
``VDDARRAY!`` joins ``VDD``, because the chip has no separate array supply.
Hold is repaired by the flow after clock tree synthesis and after global routing with a margin of 0.2 ns, and the port delays of the SDC are the same as in synthesis.
Every input-to-register path of a register bank needs a delay, so ``sd_regs`` needs more new buffers than the resizer's default limit of 20 % (its first run stopped at 4,561 hold buffers).
``syn/repair_hold.tcl`` raises the limit to 60 % through the flow's ``PRE_CTS_TCL`` and ``PRE_GLOBAL_ROUTE_TCL`` hooks.

After the flow, ``syn/pnr_sta.tcl`` reads the final database with the parasitics extracted by OpenRCX, defines the slow and fast corners, and writes the worst slack and total negative slack for setup and hold at each corner, with propagated clocks.
It also counts the cells, the area and the signal nets that have no wire.
``syn/pnr_check.py`` reads these figures, the router's log and its DRC report for every unit, and fails when a report or a figure is missing or cannot be parsed, a net is unrouted, the router reports a DRC violation, or a slack is negative at either corner.

Routing takes about an hour per 30,000 cells on this machine.
``sd_fe``, ``sd_regs`` and ``sd_map`` (10,000 to 25,000 cells) and ``sd_tune`` and ``sd_dma`` (74,000 and 76,000 cells) are laid out whole.
``sd_tune`` elaborates at two channels, but its dispatch schedule is built for eight, and ``sd_dma`` serves all 16 carriers, so neither has a reduced form.
The other six units are laid out in reduced forms, listed in ``syn/reduced.txt`` and named in ``PNR_UNITS``.
A reduced form sets size defines whose defaults are the chip's sizes, so it keeps every module and pipeline stage of the unit and shrinks only what is replicated: channels per lane (``SD_LANE_CHANNELS``, read by ``sd_pkg``), taps, history depth, UW blocks and plan slots.
Word widths are never reduced.
The reduced forms are linted and elaborated with their defines, but not simulated, because the unit testbenches are built for the chip's sizes.
Where arithmetic that serves one item per clock dominates a unit, its smallest form stays well above 40,000 cells, and its layout takes several hours.

.. list-table:: Reduced layout runs, cells after flow synthesis (``make synth-<run>``)
   :header-rows: 1

   * - run
     - defines
     - cells
     - whole unit
   * - ``sd_trk_lc2``
     - ``SD_LANE_CHANNELS=2``
     - 81,477
     - 93,940
   * - ``sd_btp_lc2``
     - ``SD_LANE_CHANNELS=2``
     - 54,751
     - 151,443
   * - ``sd_chan_lc4t2``
     - ``SD_LANE_CHANNELS=4``, ``SD_CHAN_BRANCH_TAPS=2``
     - 38,675
     - 291,420
   * - ``sd_mf_lc2t3``
     - ``SD_LANE_CHANNELS=2``, ``SD_MF_TAPS=3``
     - 69,232
     - 296,937
   * - ``sd_det_lc2_uw32``
     - ``SD_LANE_CHANNELS=2``, ``SD_DET_SEGMENTS=2``
     - 87,608
     - 361,772
   * - ``sd_est_lc2uw4``
     - ``SD_LANE_CHANNELS=2``, ``SD_EST_UW_BLOCKS=4``
     - 241,084
     - 274,721

The ``sd_est`` figures are from before the slope fit of its noise estimate and its shared multiplier, which took the whole unit to 280,461 cells and post-processing from 153,630 to 102,010 (doc/units/est.rst).
``sd_est_lc2uw4`` has not been synthesized again since.

``sd_mf`` has a second size define, ``SD_MF_TAPS`` (33 unless set, odd, from 3 to 33), which sets the number of matched-filter taps.
A shorter filter takes its taps from the centre of the generated table, so the table stays as it is, and it keeps the fold, the four adder levels and the filter latency.
The run ``sd_mf_lc2t3`` sets two channels and three taps, the smallest filter that still folds.
After flow synthesis it is 69,232 cells with a worst setup slack of +7.41 ns after buffering (``make synth-sd_mf_lc2t3``), against 76,079 cells for ``sd_mf_lc2t5`` at five taps.
The two filter rails are then 10,874 cells, but the Farrow rails (33,924) and the timing loop (20,701) do not shrink with taps or channels, because they handle one strobe per clock at any size.
This form is therefore still above 40,000 cells, and its layout takes longer than that of a 40,000-cell unit.

``sd_chan`` is laid out as ``sd_chan_lc4t2``, with four channels per lane and two taps per prototype branch (``SD_CHAN_BRANCH_TAPS``, 12 unless set).
Its FFT then has 8 points in three stages of the same stage module: one with the twiddle multipliers, one that rotates by -j and one without a twiddle.
The polyphase chains, the tap and coefficient selection, the MAC with its five pipeline registers and its first adder level, and the output rounding are all kept, with 8 real products in the MAC instead of 48.
Flow synthesis of the run (``make synth-sd_chan_lc4t2``) gives 38,675 cells, against 291,420 for the whole unit, with a setup slack of 7.63 ns after buffering at the slow corner.
At one tap per branch (``sd_chan_lc4t1``) it is 26,414 cells, but the MAC's first adder level then adds zeros only.

``sd_est`` has a second size, the number of 8-symbol blocks in the longest UW, which ``sd_est_pkg`` takes from the define ``SD_EST_UW_BLOCKS`` (8 unless set).
The run ``sd_est_lc2uw4`` sets 2 channels and 4 blocks.
It keeps every stage of the estimator and the readout, and shrinks the ring to two 256 x 64 macros, the detection queue to 2 entries and the block sums to 4, so its UWs are of 32 symbols.
``make synth-sd_est_lc2uw4`` gives 241,084 cells against 274,721 at full size, with a setup slack of 2.08 ns before buffering and 2.32 ns after (1,720 buffers).
Post-processing alone is 144,347 of them, and the two cubic interpolators and the CORDIC another 72,611, because their multipliers and stages serve one detection or one symbol at a time at any size.

``sd_det`` has a second define, ``SD_DET_SEGMENTS``, the history depth in 16-symbol segments (4 unless set).
The run ``sd_det_lc2_uw32`` sets two channels and two segments.
It keeps the correlators of both phases with their segment sums, the power normalization, the carrier scale and the threshold and search, and it holds 32 samples per carrier and phase instead of 64.
``make synth-sd_det_lc2_uw32`` gives 87,608 cells with a setup slack of 4.121 ns at the slow corner, which is still above 40,000.
Most of what is left does not depend on the carriers or the depth, because the five multipliers of the decision stages take about 31,000 cells and the terms and sums of eight of a 32-sample window about 17,000.

``sd_trk`` at two channels (``make synth-sd_trk_lc2``) is 81,477 cells, against 93,940 whole, with a setup slack of 3.63 ns.
Its per-carrier state is only about 4,000 cells at that size.
The rest is the ten multipliers of the derotator and the loop (about 47,000 cells with the mapper's buffers) and the five of the gain pipeline, which serve one symbol per clock at any lane size, so no size define brings the unit near 40,000 cells.

``sd_btp`` sizes its per-carrier state from ``SD_LANE_CHANNELS`` as well, with one slot per lane channel (carriers 0, 1, 8 and 9 at two channels).
Its pointers, slots, segment registers and issue state shrink, and the plan RAMs, the settings RAM, the frame timer and the prefetch pipeline stay as they are.
``make synth-sd_btp_lc2`` gives 54,751 cells, against 151,443 whole, with a setup slack of 6.09 ns.
The define ``SD_PLAN_CARRIERS`` takes it down to two slots (run ``sd_btp_pc2``, carriers 0 and 8), and ``make synth-sd_btp_pc2`` gives 44,506 cells with a setup slack of 5.79 ns.
About 20,000 of those cells are the five products that convert an entry's symbol times to clocks, which take one entry per clock at any carrier count, so two slots are as far as the unit shrinks.

Gate-level checks
-----------------

``make gate`` runs after ``make synth`` and outside CI, in two parts, ``gate-reset`` and ``gate-top``.
``make gate-chip`` runs the reset check on the whole chip.

Reset from X
^^^^^^^^^^^^

``gate-reset`` simulates each unit netlist of ``make synth`` (``GATE_X_UNITS``, the eleven units and the second lane's ``sd_tune``) in Icarus Verilog 13, from an all-X start.
The cells are the PDK's Verilog models (``-gno-specify``) and the SRAM macros its functional models (``FUNCTIONAL``).
``dv/gate/unit_reset.py`` writes the testbench from the unit's ports.
The inputs are held at zero, reset is held for 16 clocks and the unit then runs for 64 clocks.
The check fails if a control output is unknown at the end of reset or on any clock after it.

* Control outputs are every one-bit output, the valid bit of every port whose struct begins with ``valid`` (each element of a packed array), and every other plain vector.
* The AXI address and write data payloads, ``o_wlast`` included, are checked only while their valid is high, because AXI lets them be anything while it is low.
* Other data outputs may stay unknown while their valid is low, and are only reported.

Top-level test on netlists
^^^^^^^^^^^^^^^^^^^^^^^^^^

``gate-top`` runs one top-level test (``GATE_TEST``, ``smoke`` by default) in Verilator with the units in ``GATE_UNITS`` taken from their buffered netlists and the rest from RTL (``dv/gate/run_top.sh``).
``sd_bdm`` and ``sd_lane`` stay RTL, so the lane tap of the testbench still sees the unit boundaries.
``sd_tune`` takes the netlists of both lanes, and a small wrapper picks one by ``LANE``.

Verilator cannot run the PDK's flop UDPs, and it needs about 9 KB per cell instance of a cell library.
``dv/gate/inline_cells.py --two-state`` therefore replaces every cell instance by the primitives of its PDK model, with the mux UDPs as conditional expressions and the flops as ``always`` blocks.
A flop whose reset pin is tied off becomes a plain clocked flop.
A cell pin fed by a tie cell, directly or through a buffer inside the cell, is driven by an ``assign`` of the constant.
Buffers that drive only standard cells are dropped, and their output net is read from their input.
The C++ is compiled at ``-O1`` instead of Verilator's default ``-Os``, to shorten the compile of the long straight code of a netlist.
The testbench runs in two-state logic, so this run checks function, and the X check is left to Icarus.

Whole chip
^^^^^^^^^^

``gate-chip`` runs the reset check on the whole-chip netlist of ``syn/stitch.py`` (``dv/gate/tb_reset.sv``), with the same stimulus at the ports of ``sd_bdm`` and two APB reads after reset.
It checks ``o_prdata``, ``o_pready``, ``o_pslverr``, ``o_awvalid``, ``o_wvalid``, ``o_bready``, ``o_irq`` and ``o_carrier_active`` on every clock, and the AXI payloads while their valid is high.

Icarus's compiler needs 8 to 10 KB per cell instance with the PDK's cell models (2.3 GB for the 294,000 cells of ``sd_chan``), so the chip of about 2.8 million cells would need some 25 GB.
``dv/gate/inline_cells.py`` (without ``--two-state``) writes each cell instance as the primitives and UDPs of its PDK model, in place, and drops the buffers that drive only standard cells.
Icarus then elaborates no scope per cell, and ``sd_chan`` compiles in 0.62 GB instead of 2.3 GB.
The X behaviour is the PDK's own:

* the gates and UDPs are those of the cell models, with the same tables (``ihp_dff_r`` for the flops, ``ihp_mux2`` and ``ihp_mux4`` for the muxes), so a flop or mux with an unknown select, clock or reset gives X exactly where the PDK model does;
* where a cell model chains a gate into an inverter or a buffer through a net of its own, the pair is merged into one gate (``and`` and ``not`` into ``nand``), which has the same four-state table in Verilog;
* the specify blocks are dropped, as ``-gno-specify`` does, so the delayed nets of the timing checks are the pins themselves and the notifier is a register that is never written;
* a dropped buffer passes 0, 1 and X unchanged, and its input is always driven, so no Z is turned into a known value.

Both forms of each unit netlist passed the same reset check on the previous revision's netlists, which is a cross-check of the inlining.

Results
^^^^^^^

The netlists are those of ``make synth`` on this revision (Results below), before the size defines and the estimator changes at its end, except where a row says otherwise.
The times were taken on a machine shared with layout runs and other simulations.

.. list-table:: Reset from X per unit (``make gate-reset``), PDK cell models, Icarus compile and run with peak memory
   :header-rows: 1

   * - unit
     - cells
     - compile
     - run
     - result
   * - sd_fe
     - 10,080
     - 1.5 s, 0.10 GB
     - 1.3 s, 0.04 GB
     - pass
   * - sd_regs
     - 15,657
     - 4.2 s, 0.18 GB
     - 2.8 s, 0.07 GB
     - pass
   * - sd_map
     - 24,322
     - 5.2 s, 0.24 GB
     - 4.7 s, 0.09 GB
     - pass
   * - sd_tune (lane 0, lane 1)
     - 73,666, 73,665
     - 18 s, 11 s, 0.73 GB
     - 19 s, 11 s, 0.27 GB
     - pass, pass
   * - sd_dma
     - 75,948
     - 13 s, 0.75 GB
     - 11 s, 0.28 GB
     - pass
   * - sd_trk
     - 93,940
     - 18 s, 0.75 GB
     - 16 s, 0.27 GB
     - pass
   * - sd_btp
     - 151,440
     - 25 s, 1.29 GB
     - 23 s, 0.46 GB
     - pass
   * - sd_chan
     - 291,420
     - 38 s, 2.31 GB
     - 40 s, 0.82 GB
     - pass
   * - sd_mf
     - 296,937
     - 64 s, 2.42 GB
     - 54 s, 0.86 GB
     - pass
   * - sd_det
     - 361,772
     - 75 s, 2.95 GB
     - 74 s, 1.06 GB
     - pass
   * - sd_est
     - 274,721
     - 60 s, 2.26 GB
     - 53 s, 0.81 GB
     - pass

Cells are counted before buffering (``make synth``); the netlists run here are the buffered ones.
The netlists of ``sd_chan``, ``sd_mf``, ``sd_det``, ``sd_est`` and ``sd_btp`` synthesized again at the end of this revision (The whole design, below) pass the same check (compiled in 28 to 35 s with at most 2.96 GB, run in 12 to 43 s).
The inlined form (``GATE_INLINE=1``) passed the same check on the previous revision's netlists and was not run again.
Earlier, the one finding of this check was ``o_wlast`` of ``sd_dma``, which stays unknown after reset while ``o_wvalid`` is low.
AXI allows that, so the check treats ``o_wlast`` as write payload.

``make gate-chip`` passes on this revision's whole-chip netlist (2,795,278 cells before buffering, both lanes): every checked output is known at the end of reset and on every clock after it, and both APB reads return the reset values (``ID`` 0x53440100, ``STATUS`` 1).
Icarus compiled it in 727 s with a peak of 5.68 GB and ran it in 145 s with 1.87 GB.
The joined chip of the end of this revision (2,830,820 cells, The whole design below) passes the same check, compiled in 311 s with a peak of 5.73 GB and run in 81 s with 1.89 GB.

.. list-table:: Top-level test on netlists (``make gate-top``, ``top_smoke``), the other units from RTL
   :header-rows: 1

   * - units from netlists
     - build
     - run
     - result
   * - sd_fe, sd_regs, sd_map, sd_dma
     - 26 min, 1.23 GB
     - 68 s, 14 MB
     - pass
   * - sd_fe, sd_regs, sd_map, sd_dma, sd_btp, sd_trk
     - 45 min, 2.84 GB
     - 244 s, 22 MB
     - pass
   * - sd_fe, sd_regs, sd_map, sd_dma, sd_btp, sd_trk, sd_tune (both lanes)
     - 37 min, 4.08 GB
     - 402 s, 27 MB
     - pass
   * - the same and sd_chan
     - stopped in the C++ compile after 40 min (5.5 GB in Verilator's front end), to free memory for ``make gate-chip``
     - not run
     - not run

Each passing run wrote and checked 100 records (100 detected, no bit error in 31,756) over 2 ms of simulated time.
The first run with ``sd_dma`` stopped at the port checker's assertion on the AW fields.
``inline_cells.py --two-state`` had folded each buffer from a tie cell into a constant inside the cell, so nothing drove ``o_awburst``, ``o_awsize``, ``o_awcache``, ``o_awprot`` and ``o_awid``, which Verilator read as 0.
A pin fed by a constant is now driven by an ``assign``, and the runs above are with that fix.
The earlier pass with ``sd_fe``, ``sd_regs`` and ``sd_map`` alone predates it.

``sd_chan``, ``sd_mf``, ``sd_det`` and ``sd_est`` have not been run from their netlists in this test.
The runs above took about 6 KB and 6 seconds of build per cell, so the 2.2 million cells of these four (the lane units twice) would need about 13 GB and several hours of build, which this machine has not had to spare alongside the layouts.

RAM macros
----------

Under ``SYNTHESIS`` the wrappers tile the array onto one macro family, keep the output register, tie the BIST pins to 0 and ``A_DLY`` to 1.
``sd_ram_sp`` uses the 64-bit 1P macros and ``sd_ram_tp`` the 32-bit 2P macros, port A writing and port B reading.
The depth is the smallest of 64, 256, 512 and 1024 words that holds the array, or 1024 words in several rows.
A row select register, loaded on each read, picks the row in front of the output register.
A wrapper of fewer than 64 words keeps the flop model, because no macro is that shallow.

.. list-table:: Wrapper instances and their macros
   :header-rows: 1

   * - instance
     - words x bits
     - count
     - macros each
   * - ``sd_est`` sample ring
     - 1024 x 64
     - 4
     - 1 x 1P 1024x64
   * - ``sd_btp`` plan banks
     - 1024 x 46
     - 2
     - 1 x 1P 1024x64 (18 bits unused)
   * - ``sd_tune`` stage state
     - 64 x 74
     - 8
     - 3 x 2P 64x32 (22 bits unused)
   * - ``sd_tune`` collect buffer
     - 64 x 33
     - 4
     - 2 x 2P 64x32 (31 bits unused)
   * - ``sd_dma`` staging banks
     - 256 x 64
     - 4
     - 2 x 2P 256x32
   * - ``sd_dma`` record identities
     - 60 x 35
     - 1
     - 2 x 2P 64x32 (29 bits unused)
   * - ``sd_dma`` pack entry tables
     - 64 x 115, 64 x 64
     - 2 each
     - 4 x 2P 64x32 (13 bits unused), 2 x 2P 64x32
   * - ``sd_btp`` carrier settings of both banks
     - 64 x 64
     - 1
     - 1 x 1P 64x64
   * - ``sd_tune`` NCO phase
     - 8 x 32
     - 2
     - flops

In all, 6 1P 1024x64, 1 1P 64x64, 46 2P 64x32 and 8 2P 256x32 macros.

The 2P 64x32 macro has no bit mask, so a 64-word ``sd_ram_tp`` must write whole words.
The 2P macros have no collision logic either, so a read of the word being written in the same clock would return an undefined value on silicon, where the model returns the old word.
Both rules are concurrent assertions in ``sd_ram_tp``, and no unit test trips them.
``make gate-ram`` compares the mapping with the flop model in Icarus, on the PDK's functional macro models (``dv/gate/ram_map.sh``).
It builds both wrappers under ``SYNTHESIS`` at the sizes of the table and at deeper and wider sizes with several rows and columns (13 in all), writes every word, then runs 4,000 clocks of random reads and masked writes against ``sd_ram_model``.
The read data matched on every clock, about 2,000 reads per size.

Arithmetic depth
----------------

The architecture budget is one multiply or one 32-bit add per pipeline stage.
``syn/arith_paths.py`` checks it on the flattened word-level netlist before mapping (``syn/arith.ys``), bit by bit from register to register.
A multiply counts once unless one operand is a constant with at most two bits set.
An add or subtract counts once when its result is 32 bits or wider after width reduction.
A sum of three terms counts as two adds here, although Yosys may build it as a carry-save stage and one adder.
Every chain that counts two or more is listed in ``build/synth/arith_paths.txt``.

Results
-------

Each unit was synthesized on its own with ``syn/synth_unit.sh`` (flow synthesis, unbuffered netlist, OpenSTA at the slow corner, 15.625 ns), before and after this revision's area and timing work.
"Before" is the design as it stood before that work, and "after" is the unit's sources at the end of its own changes.
Later merges touched two of them (the opening delay in ``sd_btp`` and ``sd_tune``, the seam rule in ``sd_est``) and were not synthesized again.
Cells and area are for one instance, so the lane units (``sd_tune`` to ``sd_map``) appear twice in the chip.
Area is standard-cell area only, and the macro column gives the Liberty area of the unit's SRAM macros.
The run of ``make synth`` that joins and times the whole chip did not finish on this machine (see below), so no row here includes paths between units.

.. list-table:: Cells, flops, area and slack per unit, before and after (``syn/synth_unit.sh``, slow corner, unbuffered)
   :header-rows: 1

   * - unit
     - cells
     - flops
     - cell area (um2)
     - macros (um2)
     - worst setup slack (ns)
   * - sd_fe
     - 9,430 / 10,080
     - 505 / 658
     - 116,438 / 128,210
     - 0
     - 8.99 / 8.39
   * - sd_chan
     - 316,212 / 291,420
     - 11,880 / 11,944
     - 3,383,199 / 3,179,402
     - 0
     - -31.56 / 2.74
   * - sd_tune
     - 73,726 / 73,390
     - 8,651 / 8,651
     - 1,109,978 / 1,105,735
     - 16 (841,934)
     - 6.86 / 6.86
   * - sd_mf
     - 351,022 / 296,937
     - 18,934 / 18,401
     - 4,579,614 / 3,953,103
     - 0
     - 2.79 / 3.88
   * - sd_det
     - 654,442 / 350,308
     - 48,517 / 29,243
     - 7,773,856 / 5,295,616
     - 0
     - -333.03 / -18.16
   * - sd_est
     - 277,677 / 266,390
     - 14,889 / 12,665
     - 3,307,507 / 3,068,027
     - 2 (527,892)
     - -39.44 / -5.01
   * - sd_trk
     - 104,762 / 98,230
     - 4,675 / 3,965
     - 1,292,771 / 1,220,123
     - 0
     - 2.56 / 3.13
   * - sd_map
     - 33,847 / 31,041
     - 3,554 / 2,149
     - 494,061 / 405,185
     - 0
     - 5.80 / 6.94
   * - sd_btp
     - 188,604 / 148,666
     - 17,330 / 14,560
     - 2,514,234 / 2,076,812
     - 2 (527,892) / 3 (578,381)
     - -55.81 / 3.08
   * - sd_dma
     - 166,844 / 74,386
     - 22,535 / 10,209
     - 2,732,490 / 1,183,791
     - 10 (875,375) / 22 (1,506,825)
     - 3.14 / 4.59
   * - sd_regs
     - 16,126
     - 2,905
     - 287,863
     - 0
     - 9.08

Counting the lane units twice, the standard cells went from 3.69 million cells, 254,000 flops and 46.1 mm2 to 2.77 million cells, 190,000 flops and 37.0 mm2.
The "before" row of ``sd_est`` is our own rerun of the sources before the change, and it differs from the earlier figure of 223,719 cells and 0.55 ns that an older revision gave.

Where the area went:

* ``sd_det`` correlates on 9-bit samples with a per-carrier scale instead of 16-bit samples, and reads its history through a one-hot select (``doc/units/det.rst``).
* ``sd_dma`` keeps its pack entry tables in macros and forms the LLR address at issue, so 12,000 flops left it for 12 more 2P 64x32 macros.
* ``sd_btp`` keeps both banks' carrier settings in a 64x64 macro.
* ``sd_mf`` takes its offset reciprocal from the symbol period and uses 14-bit taps.
* ``sd_trk`` and ``sd_map`` carry a one-bit tag down their pipelines and keep the burst header in a two-entry FIFO.

Timing closure
^^^^^^^^^^^^^^

The table above left two units failing setup before buffering, and buffered timing had been run on three units only.
``sd_det`` failed by 18.16 ns from its decision-stage channel register, whose fanout of 1,009 was unbuffered, and ``sd_est`` by 5.01 ns where a multiplexer indexed by ``rot_count_r`` fed a multiply.
Both are fixed in the RTL.

* ``sd_det`` decodes the channel one stage early into registered one-hot copies (1 for stage 7, 10 for stage 8), and the history's shift, clear and row selects and the stage enables are kept register copies per group of 8 samples (``sd_reg_copy``, one instance per copy, because synthesis merges identical flops of one module).
* ``sd_est`` shifts its eight UW blocks through fixed registers and steps the block angle by -omega / 2, so no index multiplexer sits in front of the CORDIC or a multiply.
  The load and step enables of the four block arrays (1,536 flops) are registered copies, one per word.
  A first version drove them from one decode gate, 2,768 loads that ``repair_design`` left unbuffered (-21.59 ns after buffering).

The table gives every unit at the start of this revision and now, each synthesized on its own by ``make synth`` (``syn/synth_unit.sh``), with the worst setup slack at the slow corner before and after ``repair_design``.
The "start" figures of ``sd_det`` and ``sd_est`` are those of the table above, because their runs at the start of this revision were stopped, and they were not timed after buffering.
Both runs of this revision were made on a machine shared with layout and simulation jobs.

.. list-table:: Cells, flops, area and slack per unit, start of this revision / now (``make synth``, slow corner, 15.625 ns)
   :header-rows: 1

   * - unit
     - cells
     - flops
     - cell area (um2)
     - slack unbuffered (ns)
     - slack buffered (ns)
   * - sd_fe
     - 10,080 / 10,080
     - 658 / 658
     - 128,210 / 128,210
     - 8.391 / 8.391
     - 8.071 / 8.071
   * - sd_chan
     - 291,420 / 291,420
     - 11,944 / 11,944
     - 3,179,402 / 3,179,402
     - 2.744 / 2.744
     - 3.166 / 3.166
   * - sd_tune
     - 72,546 / 73,666
     - 8,651 / 8,651
     - 1,113,790 / 1,121,919
     - 6.920 / 7.286
     - 6.925 / 6.990
   * - sd_mf
     - 296,937 / 296,937
     - 18,401 / 18,401
     - 3,953,103 / 3,953,103
     - 3.877 / 3.877
     - 3.877 / 3.877
   * - sd_det
     - 350,308 / 361,772
     - 29,243 / 29,726
     - 5,295,616 / 5,373,106
     - -18.160 / 1.646
     - not run / 1.646
   * - sd_est
     - 266,390 / 274,721
     - 12,665 / 13,126
     - 3,068,027 / 3,148,638
     - -5.010 / 2.326
     - not run / 2.373
   * - sd_trk
     - 98,230 / 93,940
     - 3,965 / 3,979
     - 1,220,123 / 1,205,885
     - 3.132 / 3.940
     - 3.132 / 3.940
   * - sd_map
     - 31,041 / 24,322
     - 2,149 / 2,149
     - 405,185 / 348,706
     - 6.944 / 8.267
     - 6.928 / 7.964
   * - sd_btp
     - 149,489 / 151,440
     - 14,566 / 14,583
     - 2,105,555 / 2,115,120
     - 4.410 / 4.416
     - 4.492 / 4.416
   * - sd_dma
     - 74,386 / 75,948
     - 10,209 / 10,209
     - 1,183,791 / 1,195,127
     - 4.591 / 4.591
     - 4.447 / 4.447
   * - sd_regs
     - 16,540 / 15,657
     - 2,906 / 2,762
     - 291,074 / 277,737
     - 8.987 / 9.194
     - 8.384 / 9.031

Counting the lane units twice and both ``sd_tune`` lanes, the standard cells went from 2.77 to 2.80 million cells, 190,000 to 192,000 flops and 37.0 to 37.2 mm2.
Every unit now meets 15.625 ns at the slow corner before and after buffering.

The worst path of ``sd_det`` starts at its UW table input, whose 3.906 ns input delay stands for the clock-to-output and wiring of ``sd_regs``, and runs through the symbol select into the UW products.
The worst paths of the other large units run between registers: a coefficient into a product in ``sd_chan``, the channel register into the delay-line write select in ``sd_mf``, a squarer in ``sd_est`` and a multiply of the period pipeline in ``sd_btp``.
``sd_map`` went from 31,041 to 24,322 cells when the header FIFO of ``sd_trk`` and ``sd_map`` became one module (``sd_hdr_fifo``), and ``sd_btp`` grew by 1,500 cells for its wrap-safe instant compares.

After the table was made, the burst header was cut to the fields that the units after sd_est read (``doc/design.rst``, Burst header).
The header FIFO holds two entries and the output register, so it lost 3 x 183 flops in ``sd_trk`` and 3 x 208 in ``sd_map``.
``make synth-sd_trk`` went from 93,940 cells, 3,979 flops and 1,205,885 um2 to 92,567 cells, 3,430 flops and 1,154,284 um2, and ``make synth-sd_map`` from 24,322 cells, 2,149 flops and 348,706 um2 to 23,007 cells, 1,525 flops and 301,026 um2.
Counting both lanes, that is 2,346 flops and 0.20 mm2 less.
The worst setup slack before buffering moved from 3.940 to 3.028 ns in ``sd_trk``, where the worst path is now the tan(m) multiply at S10, whose RTL did not change, and from 8.267 to 7.935 ns in ``sd_map``.

The whole design
^^^^^^^^^^^^^^^^

At the end of this revision ``sd_chan``, ``sd_mf``, ``sd_det``, ``sd_est`` and ``sd_btp`` were synthesized again, after their size defines and the estimator's slope fit, shared multiplier and seam interpolation, and joined with the netlists of the other units from the run of ``make synth`` before those changes, whose sources did not change (``make synth`` with ``SYNTH_RUNS`` set to the five, the other unit folders taken over).

.. list-table:: Units synthesized again at the end of this revision (slow corner, unbuffered / after ``repair_design``)
   :header-rows: 1

   * - unit
     - cells
     - flops
     - cell area (um2)
     - worst setup slack (ns)
     - before these changes
   * - sd_chan
     - 290,505
     - 11,944
     - 3,172,321
     - 3.022 / 3.693
     - 291,420 cells, 2.744 / 3.166 ns
   * - sd_mf
     - 295,598
     - 18,401
     - 3,997,343
     - 3.589 / 4.045
     - 296,937 cells, 3.877 / 3.877 ns
   * - sd_det
     - 362,133
     - 29,726
     - 5,363,431
     - 2.098 / 2.098
     - 361,772 cells, 1.646 / 1.646 ns
   * - sd_est
     - 293,732
     - 15,828
     - 3,663,797
     - 1.626 / 1.626
     - 274,721 cells, 3,148,638 um2, 2.326 / 2.373 ns
   * - sd_btp
     - 151,831
     - 14,583
     - 2,132,118
     - 4.600 / 4.601
     - 151,440 cells, 4.416 / 4.416 ns

The size defines leave the chip-size logic of ``sd_chan``, ``sd_mf``, ``sd_det`` and ``sd_btp`` as it was, and their figures moved by less than 1 % of cells, as ABC's mapping does between runs.
``sd_est`` grew by 19,011 cells and 16 % of cell area per lane.
Post-processing shrank from 153,630 to 101,379 cells with its shared multiplier, but the calculation stage grew from 32,306 to 81,925 cells with the slope sums of the noise fit, the UW interpolator from 28,820 to 43,198 cells with its slope output, and the readout's interpolator from 29,376 to 37,658 cells with the seam weights.
Its worst path is now in post-processing, from ``omega_pi_r`` into the block cross products, at 1.626 ns.

The joined chip, timed as one design at the slow corner with ideal clocks:

* Worst setup slack is 1.626 ns, with none of the 200,803 endpoints failing, over 2,830,820 cells, 197,626 flops and 38.3 mm2 of standard cells and 61 macros (4.8 mm2), both lanes counted.
  The worst path is the one of ``sd_est`` above, so no path between units or through the glue is worse than the units' own.
* Worst hold slack with ideal clocks is -0.908 ns, from a register of ``sd_est`` into the data input of its sample-ring macro, whose hold time is longer than a flop's.
  Hold is repaired in layout, as in the unit runs.
* The word-level check finds no chain through more than one multiply or 32-bit add.

Before these changes the joined chip was 2,795,278 cells, 192,222 flops and 37.2 mm2, with a worst setup slack of 2.373 ns (``make synth`` from 00:22 to 01:35 of the same revision, ``JOBS = 5``).

An earlier single flow run of the whole ``sd_bdm`` (``ABC_AREA = 1``) was stopped after 2 h 15 min before ABC, and the unit-by-unit run of the previous revision did not reach the join.

Layout
^^^^^^

The layout of ``sd_fe`` (previous revision, whose ``sd_fe`` RTL this revision does not change) routes every one of its 11,569 nets with no router DRC violation, and its setup slack is 5.953 ns at the slow corner and 10.192 ns at the fast corner, hold slack 0.556 ns and 0.037 ns (11,568 cells, 47.9 % utilization, 43 minutes).
``syn/pnr_check.py`` passes on it.

No other unit has finished ``make pnr``.
This revision's runs started from main at 03:22 and shared the machine with synthesis, simulation and CI runs (load average 15 to 40 on 8 cores), which stretched every step.
Global routing left no overflow on any of them.

.. list-table:: Layout runs of this revision, as far as they went
   :header-rows: 1

   * - run
     - hold buffers at clock tree synthesis
     - setup slack after clock tree synthesis
     - where it stood
   * - ``sd_map`` (second run)
     - 4,876
     - 4.29 ns
     - detailed routing, 21,918 violations after the first pass (at 3 h 30 min), not finished when these notes were written
   * - ``sd_regs`` (second run)
     - 4,861
     - 4.25 ns
     - detailed routing, first pass, not finished when these notes were written
   * - ``sd_chan_lc4t2``
     - 4,188
     - 4.68 ns
     - detailed routing, first pass, not finished when these notes were written
   * - ``sd_tune`` (second run)
     - 17,592
     - 2.71 ns
     - stopped in global routing after 2 h 30 min
   * - ``sd_dma`` (second run)
     - 365
     - 0.01 ns
     - stopped in global routing after 2 h 30 min
   * - ``sd_trk_lc2``
     - 7,039
     - 4.07 ns
     - stopped in global routing after 2 h

``sd_tune``, ``sd_dma`` and ``sd_trk_lc2`` were stopped at 05:51 so that the three smaller runs could use the machine, because none of the six would otherwise have reached the end of detailed routing within the session.
``sd_btp_lc2``, ``sd_mf_lc2t3``, ``sd_det_lc2_uw32`` and ``sd_est_lc2uw4`` have not been laid out.
The earlier runs of ``sd_map`` and ``sd_regs`` (previous revision) were stopped in detailed routing with 14,616 and 35,452 violations, and those of ``sd_tune`` and ``sd_dma`` at the start of detailed routing.
The 0.01 ns of ``sd_dma`` after clock tree synthesis is a path inside the AXI side, from the count of its completion FIFO (``u_comp_fifo``) into ``act_offset_r``, where the buffered netlist before layout had 4.447 ns, so placed wires take most of the margin on that path.

Arithmetic depth
^^^^^^^^^^^^^^^^

The word-level check (``syn/arith.ys`` and ``syn/arith_paths.py``, part of ``make synth``) was run on this revision's whole design, as it stood when the run above started (before the wrap-safe compares of ``sd_btp``), and finds no chain through more than one multiply or 32-bit add.
The earlier revision had 17 such chains, in ``sd_fe``, ``sd_det``, ``sd_est``, ``sd_mf``, ``sd_trk``, ``sd_tune``, ``sd_btp`` and ``sd_chan``, and each was split into stages in the RTL.
