Synthesis
=========

``make synth`` synthesizes the full-size design with the stock OpenROAD flow and times it with OpenSTA at the slow corner (1.08 V, 125 C).
It runs outside CI and writes everything under ``build/synth``.
The flow reads the RTL through Yosys's slang frontend with ``SYNTHESIS`` defined, so the RAM wrappers build on the IHP SRAM macros and the assertion blocks drop out.
The configuration is ``syn/config.mk`` with the constraints in ``syn/constraint.sdc``, and the same pair drives the layout (``SD_TOP`` picks the top, ``sd_bdm`` by default).

A single flow run of ``sd_bdm`` maps the modules with ABC one after another and does not finish within a working session on this machine (one such run, with ``ABC_AREA = 1``, was stopped after 2 h 15 min before ABC).
``make synth`` therefore synthesizes bottom-up, from the same config and SDC.
Each unit is a run of its own, in parallel (``syn/synth_unit.sh``), and so is the second lane's ``sd_tune`` (``LANE = 1``).
A last run synthesizes the glue, that is ``sd_bdm`` and both ``sd_lane`` modules with every unit left as a black box (``SYNTH_BLACKBOXES``).
Besides the unit instances and the nets between them, the glue holds one AND gate per lane (``tune_open`` in ``sd_lane``), and ``syn/report.py`` adds its 2 cells and 18 um2 to the chip's totals.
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
``syn/report.py`` writes ``build/synth/summary.txt``: cells, flops, area, both slacks and the buffers of ``repair_design`` per unit, the totals of the chip with both lanes, the whole-design slack and the worst paths.

.. list-table:: Constraints (``syn/constraint.sdc``)
   :header-rows: 1

   * - item
     - value
   * - clock ``clk`` on ``i_clk``
     - 15.625 ns (64 MHz)
   * - clock uncertainty, setup and hold
     - 0.3 ns, 0.1 ns
   * - clock transition
     - 0.15 ns
   * - port reference
     - ``clk`` at the clock pin of the reference flop (Port timing below): the ideal edge before clock tree synthesis, that flop's insertion delay at each corner afterwards
   * - input delay against the port reference, every input but ``i_clk``
     - max 3.906 ns (a quarter period), min 0.5 ns
   * - output delay against the port reference, every output
     - max 3.906 ns, min -0.3 ns
   * - input drive, output load
     - ``sg13g2_buf_4``, 6 fF

``make synth`` fails when a tool, a Liberty or LEF file, a netlist or a report is missing, or when a report cannot be parsed.
It does not fail on negative slack: it measures and lists the paths.

Layout
------

``make pnr`` runs the stock flow from synthesis to the final report on each run in ``PNR_UNITS`` (``syn/pnr_unit.sh``), from the same config and SDC, and writes under ``build/pnr``.
The core is sized for 40 % utilization and sits 20 um inside the die, where the power ring runs on TopMetal1 and TopMetal2.
The standard-cell grid follows the flow's IHP grid (Metal1 rails, TopMetal1 and TopMetal2 stripes).
The SRAM macros are placed by the flow's macro placer with a 20 um halo.
Their ``VDD!``, ``VDDARRAY!`` and ``VSS!`` straps on Metal4 are picked up by Metal5 stripes over each macro, which meet the TopMetal1 stripes (``syn/pdn.tcl``).
``VDDARRAY!`` joins ``VDD``, because the chip has no separate array supply.

The 22 SRAM macros of ``sd_dma_rest`` are not placed by the macro placer.
They block Metal2 to Metal4, and global routing finds no Metal5 track between the stripes of their power grid, so rows of them across the core leave no path for the wires between the ports, the macro pins and the cells.
``syn/macro_columns.tcl`` (``MACRO_PLACEMENT_TCL``) stacks them in two columns at the left and right core edges, the macros of one RAM together, each mirrored so that its pins face a channel of its own that opens into the core.
``syn/macro_columns_io.tcl`` (``PRE_IO_PLACEMENT_TCL``) keeps the ports off the die edges beside the columns.
The run's core is sized for 30 % utilization, because at 40 % the cells that the macro pins draw into the channels fill them close to their routing capacity.
Only the runs named in ``SD_MACRO_COLUMNS`` (``syn/config.mk``) use this floorplan.

The requirements ask of every run that every net is routed, that the router reports no DRC violation and that no setup or hold slack is negative at the slow or the fast corner.
The layout plan adds its own rule that hold buffers stay within 5 % of the run's cells, and ``syn/pnr_check.py`` checks both.
A run over that share is fixed in the RTL or the floorplan, not accepted.

Port timing
^^^^^^^^^^^

In the chip, the flops that drive and take a unit's ports are on the same clock tree as the unit's own flops, so they are fast or slow at the same corner.
The SDC therefore times every port from the clock's arrival at one of the run's own flops, the reference flop (``set_input_delay`` and ``set_output_delay`` with ``-reference_pin``).
Before clock tree synthesis that arrival is the ideal edge.
Afterwards it is the reference flop's insertion delay at the corner being timed, so a hold check at the fast corner launches or captures the port with the fast tree and a setup check at the slow corner with the slow tree.
The spread between the reference flop and the unit's other leaves is skew, which the hold uncertainty of 0.1 ns covers.
One latency for both corners would instead put the difference between the slow and the fast tree (about 0.28 ns) into every port's hold check at the fast corner.

The reference flop is the first standard-cell flop on ``clk``, by name, that drives an output port.
A unit without such a flop takes the first one whose output has a load.
A flop whose loads are all dead logic is removed by the dead logic removal at floorplan, and the timer then stops at a missing reference pin, while a flop that drives a port stays and every stage picks the same one.
No flop name is written into the SDC, because the SDC picks the flop from the netlist at every stage, and the SDC that the flow writes for each stage keeps the pin.

Parasitic estimates
^^^^^^^^^^^^^^^^^^^

The flow repairs timing with estimated parasitics, from the placement at clock tree synthesis and from the global routes after global routing, while ``syn/pnr_sta.tcl`` signs off with the parasitics that OpenRCX extracts from the routed layout.
The wire RC of the estimates is ``syn/layer_rc.tcl`` (``LAYER_PARASITICS_FILE``), fitted to that extraction, in place of the RC of the flow's IHP platform (its ``setRC.tcl``).

The platform's file gives Metal2 and Metal3 2.5 and 1.5 Ohm per um, about five times the 0.44 Ohm per um that OpenRCX extracts (the tech LEF's 0.103 Ohm per square at the 0.2 um width is 0.52), 2 Ohm per via against 20, and 10 to 30 % more capacitance per um.
Global routing also counts about 40 % more wire than the detailed router lays.
With the platform's values the estimates put the clock tree and the hold delays later than sign-off does, so the repair stops short of the delay that sign-off needs.
In a register-to-register hold check most of that error lies on both clock paths and cancels, but less of it cancels at an output port, and three output ports of ``sd_tune_mix`` met the margin in the repair and missed it after extraction.

We compared the estimates with sign-off on the output ports of one ``make pnr`` run of ``sd_trk_gain``, on copies of its databases in OpenROAD outside ``make``, each timed with the SDC that the flow wrote for its stage.
That run captured the ports at a fixed latency of a virtual clock, so the figures compare parasitics and not port timing.

.. list-table:: Fast-corner hold slack of the 46 output ports of ``sd_trk_gain``, estimate minus sign-off (ns)
   :header-rows: 1

   * - estimate
     - platform RC
     - fitted RC (``syn/layer_rc.tcl``)
   * - placement (``4_1_cts.odb``)
     - 0.076 to 0.103
     - 0.006 to 0.032
   * - global routes (``5_1_grt.odb``)
     - 0.089 to 0.128
     - -0.018 to 0.029

``syn/layer_rc.tcl`` is generated by ``syn/rc_fit.py`` from a routed run.
The script fits the extracted capacitance and resistance of every net to its routed length per layer and its vias, and scales the layer values by the ratio of routed to global-routed length (0.707 here).
For the placement estimate, which has no layers, it divides the extracted totals of the signal and of the clock nets by their estimated lengths.
The estimated lengths come from ``syn/net_lengths.tcl``, which estimates the parasitics of a database with 1 fF per um on every layer.
The present file was made from the ``sd_trk_gain`` run above:

.. code-block:: sh

   export SD_LIBS=$FLOW_HOME/platforms/ihp-sg13g2/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
   SD_ODB=$RESULTS/4_1_cts.odb SD_MODE=placement SD_OUT=placement_lengths.txt \
     openroad -no_init -exit syn/net_lengths.tcl
   SD_ODB=$RESULTS/5_1_grt.odb SD_MODE=global_routing SD_OUT=global_route_lengths.txt \
     openroad -no_init -exit syn/net_lengths.tcl
   python3 syn/rc_fit.py $RESULTS/6_final.def $RESULTS/6_final.spef \
     placement_lengths.txt global_route_lengths.txt > syn/layer_rc.tcl

The fit has these limits:

* It comes from one run. A larger run can have another ratio of routed to global-routed length.
* Both estimates stay slightly optimistic on the ports of ``sd_trk_gain``, by 0.020 ns on average at placement and 0.009 ns after global routing.
* The placement estimate times the leaf clock nets with the signal RC, whose capacitance per um is about a third above the extracted one on those nets.

Hold repair
^^^^^^^^^^^

The flow repairs hold after clock tree synthesis and after global routing, with a margin of 0.2 ns (``HOLD_SLACK_MARGIN``) on top of the SDC's hold uncertainty of 0.1 ns.
Every input-to-register path of a register bank needs a delay, so ``sd_regs`` can need more new buffers than the resizer's default limit of 20 %.
``syn/repair_hold.tcl`` raises the limit to 60 % through the flow's ``PRE_CTS_TCL`` and ``PRE_GLOBAL_ROUTE_TCL`` hooks.

The hold buffers sit on four kinds of path:

* Registers that hold their value.
  SG13G2 has no flop with an enable, so Yosys builds a register that holds as a plain flop with a mux from its own output.
  At the fast corner that loop (clock to Q, ``a21oi``, ``nor2``) takes about 0.18 ns, which leaves about 0.10 ns of hold slack after the uncertainty, and the repair buffers every such flop up to the margin.
* Registers loaded straight from another register, about one buffer per bit.
* SRAM data inputs, whose hold time is 0.3 to 0.45 ns at the fast corner.
  A pin driven straight from a unit input takes about four buffers and one driven from a register about one.
* Output ports driven from a flop.
  The minimum output delay of -0.3 ns and the hold uncertainty of 0.1 ns exceed a flop's clock-to-output delay of about 0.11 ns, so such a port needs about 0.3 ns of delay at the fast corner, and about 0.5 ns with the margin.

Clock gating is not built.
The flow does not map enable flops onto the PDK's clock gate (``sg13g2_lgcp_1``), although the architecture notes plan it (Clock, reset and time), so every register that holds keeps its mux and its hold buffers.
The units therefore keep an enable only where a register must hold, and pipeline registers whose inputs stand still while the lane is idle load in every clock (the Registers sections of the unit notes).

Flow runs up to clock tree synthesis without the repair (``SKIP_CTS_REPAIR_TIMING=1``, outside ``make``) show how far the holding loops dominate.
Of the register pins below the margin, 2,570 of 2,574 in ``sd_regs``, 1,898 of 2,018 in ``sd_map`` and 488 of 523 in ``sd_fe`` had their own flop as startpoint.
These counts were taken on earlier RTL of the three units.

Sign-off and checks
^^^^^^^^^^^^^^^^^^^

After the flow, ``syn/pnr_sta.tcl`` reads the final database with the parasitics extracted by OpenRCX, defines the slow and fast corners, and writes the worst slack and total negative slack for setup and hold at each corner, with propagated clocks.
It also counts the cells, the area, the routed nets and the signal nets that have no wire.
At each corner it reports the worst hold path from the inputs and to the outputs with the clock paths expanded (``paths_port_in_<corner>.txt``, ``paths_port_out_<corner>.txt``), reads the clock's arrival at the reference flop from them, and reads the range of the tree's insertion delay from ``report_clock_latency``.

``syn/pnr_check.py`` reads these figures for every run, with the hold buffers that the repair logs of clock tree synthesis and global routing report (``Inserted N hold buffers``), the cells of the run's own flow synthesis, the router's log and its DRC report, and the wall time of the flow.
It fails when a report or a figure is missing or cannot be parsed, a net is unrouted, the router reports a DRC violation, a slack is negative at either corner, the ports are not timed from the reference flop or its arrival lies outside that corner's tree, or the hold buffers exceed 5 % of the run's cells.
It prints one line per run and writes the figures of each finished run as list-table rows to ``build/pnr/syn_runs_table.rst``, with the nets routed and the router's violation count, and with the slacks grouped by corner.

Layout runs
^^^^^^^^^^^

Routing takes about an hour per 30,000 cells on this machine, so every run holds at most about 60,000 cells after flow synthesis and routes within a working session.
``syn/runs.txt`` lists the runs, one line each: name, top module, size defines, top parameters and the modules left out.
``make synth-<run>`` synthesizes one run and ``make pnr PNR_UNITS=<run>`` lays it out.
By default ``PNR_UNITS`` names all 20 layout runs.

* ``sd_fe``, ``sd_regs`` and ``sd_map`` are laid out whole.
* ``sd_chan`` and ``sd_btp`` are laid out in reduced forms.
* ``sd_tune`` and ``sd_dma`` are laid out whole, and ``sd_mf``, ``sd_det``, ``sd_est`` and ``sd_trk`` in their reduced forms, each in pieces.
* ``sd_bdm`` and ``sd_lane`` hold only the instances of the units and the nets between them, so they have no run.
* The second lane's ``sd_tune`` differs from the laid-out one by its ``LANE`` parameter only and has no run of its own.

A reduced form sets size defines whose defaults are the chip's sizes, so it keeps every module and pipeline stage of the unit and shrinks only what is replicated: channels per lane (``SD_LANE_CHANNELS``, read by ``sd_pkg``), taps, history depth, UW blocks and plan slots.
Word widths are never reduced.
The reduced forms are linted and elaborated with their defines, but not simulated, because the unit testbenches are built for the chip's sizes.
Where arithmetic that serves one item per clock dominates a unit, its smallest form stays above 60,000 cells, and the unit is laid out in pieces.
The lines under ``SYNTHESIS ONLY`` in ``syn/runs.txt`` are reduced forms above the size of a layout run, or replaced by a smaller form, and are kept for ``make synth-<run>``.

A run in pieces leaves out submodules of its top, each laid out in a run of its own.
The module is read as a black box (``SYNTH_BLACKBOXES``), and ``syn/leave_out.tcl``, run at the flow's ``SYNTH_CANONICALIZE_TCL`` hook, removes its instances with ``expose -evert`` in Yosys, so that their connections become ports of the run.
Ports whose nets reach no cell of the run are then dropped: the clock and reset of the removed instances, and nets that only pass between a removed instance and a port or another removed instance.
The pins are timed like the unit's own ports, with a quarter of the period outside the run, from the run's reference flop.
A path from the rest of a unit into a piece is therefore checked in two parts, each with 3.906 ns for the other side, and is timed as a whole only in the joined netlist of ``make synth``.
The pieces are left out rather than placed as hard macros, because a macro needs the abstract of the piece's finished run.

* The UW interpolator of ``sd_est_calc`` is ``sd_est_cubic`` with its slope output (``TAG_W = 6``, ``SLOPE = 1``) and is a run of its own, while the readout's interpolator stays in ``sd_est_lc2uw4_rest``.
* ``sd_est_post`` is left out of ``sd_est_calc_lc2uw4_rest`` and laid out in ``sd_est_post_lc2uw4_rest``, which in turn leaves out its rotation step (``sd_est_post_rotation``).
* ``sd_trk_sincos`` is combinational between two registers of ``sd_trk``, so it stays in ``sd_trk_lc2_rest``.
* The history of ``sd_det`` (``sd_det_hist``) is instantiated in ``sd_det_corr`` and laid out with it in ``sd_det_corr_lc2_uw32``, because its window to the correlator is 576 bits wide in the reduced form and would otherwise be output ports of a run.

.. list-table:: Layout runs (``syn/runs.txt``)
   :header-rows: 1

   * - run
     - modules
     - defines and parameters
   * - ``sd_fe``
     - ``sd_fe``
     - none
   * - ``sd_regs``
     - ``sd_regs``
     - none
   * - ``sd_map``
     - ``sd_map``
     - none
   * - ``sd_chan_lc4t2``
     - ``sd_chan``
     - ``SD_LANE_CHANNELS=4``, ``SD_CHAN_BRANCH_TAPS=2``
   * - ``sd_btp_lc2``
     - ``sd_btp``
     - ``SD_LANE_CHANNELS=2``
   * - ``sd_tune_rest``
     - ``sd_tune`` without ``sd_tune_mix``
     - none
   * - ``sd_tune_mix``
     - ``sd_tune_mix``
     - none
   * - ``sd_dma_rest``
     - ``sd_dma`` without ``sd_dma_axi``
     - none
   * - ``sd_dma_axi``
     - ``sd_dma_axi``
     - none
   * - ``sd_mf_lc2t3_rest``
     - ``sd_mf`` without ``sd_mf_farrow``
     - ``SD_LANE_CHANNELS=2``, ``SD_MF_TAPS=3``
   * - ``sd_mf_farrow``
     - ``sd_mf_farrow``
     - none
   * - ``sd_trk_lc2_rest``
     - ``sd_trk`` without ``sd_trk_gain``
     - ``SD_LANE_CHANNELS=2``
   * - ``sd_trk_gain``
     - ``sd_trk_gain``
     - none
   * - ``sd_det_lc2_uw32_rest``
     - ``sd_det`` without ``sd_det_corr``
     - ``SD_LANE_CHANNELS=2``, ``SD_DET_SEGMENTS=2``
   * - ``sd_det_corr_lc2_uw32``
     - ``sd_det_corr`` with ``sd_det_hist``
     - ``SD_LANE_CHANNELS=2``, ``SD_DET_SEGMENTS=2``
   * - ``sd_est_lc2uw4_rest``
     - ``sd_est`` without ``sd_est_calc``
     - ``SD_LANE_CHANNELS=2``, ``SD_EST_UW_BLOCKS=4``
   * - ``sd_est_calc_lc2uw4_rest``
     - ``sd_est_calc`` without ``sd_est_post``, ``sd_est_cubic``
     - ``SD_LANE_CHANNELS=2``, ``SD_EST_UW_BLOCKS=4``
   * - ``sd_est_cubic_uw_lc2uw4``
     - ``sd_est_cubic``
     - ``SD_LANE_CHANNELS=2``, ``SD_EST_UW_BLOCKS=4``, ``TAG_W=6``, ``SLOPE=1``
   * - ``sd_est_post_lc2uw4_rest``
     - ``sd_est_post`` without ``sd_est_post_rotation``
     - ``SD_LANE_CHANNELS=2``, ``SD_EST_UW_BLOCKS=4``
   * - ``sd_est_post_rotation_lc2uw4``
     - ``sd_est_post_rotation``
     - ``SD_LANE_CHANNELS=2``, ``SD_EST_UW_BLOCKS=4``

``make synth-<run>`` meets 15.625 ns at the slow corner on every run after flow synthesis, before layout.
``make synth-sd_trk_lc2_rest`` has not been run with the gear of the carrier loop (``trk.rst``, Loop).

Runs
^^^^

The table gives the latest ``make pnr`` run of every layout run under the present SDC, in the order of ``syn/runs.txt``.
A run that passes meets every check of ``syn/pnr_check.py``.
A run that fails only the 5 % rule has every net routed, no router DRC violation and no negative slack at either corner, so it meets the requirements' checks, but its hold buffers exceed the layout plan's 5 % of its cells.

.. list-table:: Layout runs (``make pnr``, slack in ns)
   :header-rows: 1

   * - run
     - cells
     - result
     - hold buffers
     - setup slack, slow / fast
     - hold slack, slow / fast
     - wall time
   * - ``sd_fe``
     - 8,981
     - fails only the 5 % rule
     - 519 (5.8 %)
     - 5.832 / 10.207
     - 0.513 / 0.182
     - 0.3 h
   * - ``sd_regs``
     - 15,884
     - fails only the 5 % rule
     - 5,450 (34.3 %)
     - 2.562 / 7.945
     - 0.569 / 0.155
     - 1.2 h
   * - ``sd_map``
     - 19,422
     - pass
     - 576 (3.0 %)
     - 3.866 / 7.143
     - 0.346 / 0.171
     - 0.8 h
   * - ``sd_chan_lc4t2``
     - 35,652
     - fails only the 5 % rule
     - 1,998 (5.6 %)
     - 5.230 / 10.089
     - 0.537 / 0.179
     - 0.8 h
   * - ``sd_btp_lc2``
     - 54,177
     - fails only the 5 % rule
     - 5,998 (11.1 %)
     - 3.598 / 6.220
     - 0.359 / 0.176
     - 1.2 h
   * - ``sd_tune_rest``
     - 50,672
     - fails only the 5 % rule
     - 6,896 (13.6 %)
     - 3.135 / 8.129
     - 0.535 / 0.164
     - 1.8 h
   * - ``sd_tune_mix``
     - 20,345
     - pass
     - 865 (4.3 %)
     - 2.141 / 7.768
     - 0.608 / 0.182
     - 0.7 h
   * - ``sd_dma_rest``
     - 27,836 (flow synthesis report)
     - not finished, detailed routing ended with 1 short, antenna repair's incremental routing stopped (below)
     - 3,759 (13.5 %)
     - not reached (1.11 ns after global routing, estimated)
     - not reached (0.20 ns after global routing, estimated)
     - 7.0 h, stopped
   * - ``sd_dma_axi``
     - 47,928
     - fails setup at the slow corner and the 5 % rule
     - 5,762 (12.0 %)
     - -0.816 / 5.080
     - 0.576 / 0.168
     - 1.7 h
   * - ``sd_mf_lc2t3_rest``
     - 31,419
     - fails only the 5 % rule
     - 2,474 (7.9 %)
     - 3.042 / 7.222
     - 0.504 / 0.176
     - 1.0 h
   * - ``sd_mf_farrow``
     - 17,136
     - pass
     - 575 (3.4 %)
     - 4.168 / 8.568
     - 0.589 / 0.152
     - 0.3 h
   * - ``sd_trk_lc2_rest``
     - 46,992
     - pass
     - 1,662 (3.5 %)
     - 4.496 / 7.009
     - 0.595 / 0.171
     - 0.9 h
   * - ``sd_trk_gain``
     - 7,836
     - pass
     - 270 (3.4 %)
     - 7.143 / 10.056
     - 0.614 / 0.187
     - 0.2 h
   * - ``sd_det_lc2_uw32_rest``
     - 45,545
     - fails only the 5 % rule
     - 3,555 (7.8 %)
     - 1.035 / 7.287
     - 0.622 / 0.185
     - 1.0 h
   * - ``sd_det_corr_lc2_uw32``
     - 37,571
     - fails only the 5 % rule
     - 4,488 (11.9 %)
     - 0.253 / 7.014
     - 0.606 / 0.183
     - 1.8 h
   * - ``sd_est_lc2uw4_rest``
     - 42,156
     - fails only the 5 % rule
     - 2,338 (5.5 %)
     - 2.152 / 5.398
     - 0.398 / 0.187
     - 1.3 h
   * - ``sd_est_calc_lc2uw4_rest``
     - 39,155
     - fails only the 5 % rule
     - 4,023 (10.3 %)
     - 1.131 / 5.339
     - 0.593 / 0.185
     - 2.0 h
   * - ``sd_est_cubic_uw_lc2uw4``
     - 43,207
     - pass
     - 1,227 (2.8 %)
     - 2.317 / 7.816
     - 0.618 / 0.175
     - 1.0 h
   * - ``sd_est_post_lc2uw4_rest``
     - 38,324
     - fails only the 5 % rule
     - 3,354 (8.8 %)
     - 5.345 / 6.755
     - 0.603 / 0.178
     - 1.9 h
   * - ``sd_est_post_rotation_lc2uw4``
     - 36,281
     - fails only the 5 % rule
     - 2,127 (5.9 %)
     - 1.485 / 5.800
     - 0.496 / 0.142
     - 0.7 h

Cells are the standard cells of the run's own flow synthesis, as ``syn/pnr_check.py`` counts them.
Hold buffers are the sum of both repairs, as a share of the cells.
The runs shared the 8-core machine with two or three other runs and, for part of their time, with simulation (load averages of 2 to 27), so the wall times are not those of an idle machine.

* ``sd_dma_rest`` routes with its macros in edge columns (Layout), on the RTL of the cut-ring rule (``interface.rst``, Memory).
  Global routing finishes with no overflow, and its antenna repair leaves no violation after 415 jumpers and 431 diodes.
  Detailed routing took 4.3 h on the loaded machine (load average 10 to 28) and ended after 60 iterations with one short on Metal5, between ``VSS`` and a leaf of the clock tree (``clknet_leaf_5_i_clk``) at (2153.7, 2017.4) um, over the right macro column where the Metal5 stripes of the macro grid run.
  The antenna check after it found 151 violations, and repair inserted 232 diodes, whose incremental routing was at 4 violations after 9 iterations (1.1 h) when the run was stopped at the end of the session.
  Its timing at both corners was therefore not measured after routing, and after global routing the flow's estimate gave 1.11 ns of setup slack (to the output port ``u_axi_i_drop``) and 0.20 ns of hold slack.
  The layout before this one, on the RTL before the cut-ring rule, reached 0 routing violations and was left with 7 shorts on Metal2 to Metal5 after the same post-route antenna repair (170 violations, 314 diodes).
  A second repair pass after global routing with a ratio margin of 20 % and of 50 % found no violation beyond those the flow had repaired, so it changed nothing, and it was taken out of the config.
  Two more runs of this RTL, one with the core at 25 % and one without the post-route antenna repair, were still in detailed routing when the session ended.
* ``sd_dma_axi`` is laid out on the RTL that registers each carrier's write address beside its chunk length (``dma.rst``, AXI side), with every net routed and no router DRC violation.
  It misses setup at the slow corner by 0.816 ns, with a total of -95.136 ns over 331 endpoints.
  Every failing path starts at the write credit count (``credit_r``) and runs through the round-robin choice of the next LLR carrier.
  Eleven end at the staging read word (``o_rd_word``), after about 35 cells and a hold delay cell of 0.6 ns, which the port's minimum output delay asks for.
  The other 320 end in the word offsets of the active bursts (``act_offset_r``, -0.470 ns at worst), after about 45 cells, in which the offset, length and ring size of the chosen carrier are selected, added and compared.
  The address arithmetic no longer follows the choice, and no path into the address FIFO fails.
  The choice and what follows it must be split into pipeline stages in the RTL of ``sd_dma_axi``, which this revision does not do.
  ``make synth`` meets these paths, because it times ideal clocks without wires.
  The layout before, on the RTL that formed the address at issue, missed setup by 1.136 ns (total -14.633 ns over 10 endpoints, into ``o_rd_word`` and the address FIFO), and its offset paths did not fail.
* ``sd_regs`` takes 5,360 of its hold buffers at clock tree synthesis.
  It has 2,673 output bits, most of them register settings driven straight from flops, and each needs about 0.5 ns of delay (Hold repair).
* ``sd_chan_lc4t2`` takes 1,923 hold buffers at clock tree synthesis, as many as with its ports captured at one fixed latency (1,922), so they sit on registers and not on its ports (``chan.rst``, Reduced form).
* Where the hold buffers of ``sd_fe``, ``sd_btp_lc2`` and ``sd_est_post_rotation_lc2uw4`` sit has not been traced.
* The detailed router spends most of a run's time on Metal2 and Metal3, which carry nearly all the wire, while Metal4 and Metal5 stay almost empty (under 0.1 % in global routing).

At each corner the clock's arrival at the reference flop lies inside the range of the run's own tree in every run that finished, as ``syn/pnr_check.py`` checks.
``paths_port_in_<corner>.txt`` and ``paths_port_out_<corner>.txt`` show the expanded clock path to that flop in the worst hold path from an input and to an output.

.. list-table:: Port clock at each corner (``make pnr``, ns)
   :header-rows: 1

   * - run
     - reference flop, slow
     - tree, slow
     - reference flop, fast
     - tree, fast
   * - ``sd_trk_gain``
     - 0.413
     - 0.395 to 0.436
     - 0.188
     - 0.177 to 0.203
   * - ``sd_fe``
     - 0.467
     - 0.463 to 0.505
     - 0.209
     - 0.205 to 0.242
   * - ``sd_mf_farrow``
     - 0.562
     - 0.491 to 0.562
     - 0.296
     - 0.227 to 0.299
   * - ``sd_map``
     - 0.623
     - 0.579 to 0.669
     - 0.301
     - 0.262 to 0.320
   * - ``sd_tune_mix``
     - 0.655
     - 0.612 to 0.681
     - 0.340
     - 0.296 to 0.356
   * - ``sd_regs``
     - 0.762
     - 0.706 to 0.778
     - 0.359
     - 0.322 to 0.373
   * - ``sd_chan_lc4t2``
     - 0.757
     - 0.686 to 0.766
     - 0.373
     - 0.317 to 0.374
   * - ``sd_btp_lc2``
     - 1.031
     - 0.924 to 1.123
     - 0.517
     - 0.454 to 0.581
   * - ``sd_est_post_rotation_lc2uw4``
     - 0.697
     - 0.623 to 0.727
     - 0.339
     - 0.285 to 0.359
   * - ``sd_mf_lc2t3_rest``
     - 0.725
     - 0.710 to 0.764
     - 0.341
     - 0.324 to 0.381
   * - ``sd_trk_lc2_rest``
     - 0.740
     - 0.699 to 0.794
     - 0.361
     - 0.322 to 0.423
   * - ``sd_det_lc2_uw32_rest``
     - 0.749
     - 0.706 to 0.797
     - 0.370
     - 0.329 to 0.388
   * - ``sd_det_corr_lc2_uw32``
     - 0.789
     - 0.775 to 0.855
     - 0.382
     - 0.369 to 0.423
   * - ``sd_est_lc2uw4_rest``
     - 0.861
     - 0.794 to 0.893
     - 0.418
     - 0.378 to 0.447
   * - ``sd_est_calc_lc2uw4_rest``
     - 0.837
     - 0.793 to 0.880
     - 0.437
     - 0.392 to 0.470
   * - ``sd_est_cubic_uw_lc2uw4``
     - 0.685
     - 0.624 to 0.706
     - 0.352
     - 0.297 to 0.367
   * - ``sd_est_post_lc2uw4_rest``
     - 0.815
     - 0.775 to 0.855
     - 0.401
     - 0.367 to 0.450
   * - ``sd_dma_axi``
     - 0.897
     - 0.841 to 0.983
     - 0.461
     - 0.418 to 0.530
   * - ``sd_tune_rest``
     - 1.253
     - 1.076 to 1.314
     - 0.647
     - 0.537 to 0.686

The runs of ``sd_map``, ``sd_tune_mix`` and ``sd_regs`` took the first flop by name as the reference flop, and ``sd_btp_lc2`` the first flop by name with a load.
In each of them that flop has a load and stays in the design, and its arrival lies inside the tree as above.

The present SDC picks a different flop in each of these four runs.
We timed their final layouts again with that flop as the reference, outside ``make``: ``syn/pnr_sta.tcl`` on the run's final database and extracted parasitics, with the reference pin of its final SDC replaced by the one that ``syn/constraint.sdc`` picks on the run's synthesized netlist.
Every arrival stays inside its corner's tree and every slack stays positive, so the four layouts meet the requirements' checks under the present SDC as well.

.. list-table:: Final layouts timed from the present SDC's reference flop (``syn/pnr_sta.tcl``, ns)
   :header-rows: 1

   * - run
     - reference flop
     - arrival, slow / fast
     - setup slack, slow / fast
     - hold slack, slow / fast
   * - ``sd_map``
     - ``o_end[0]``
     - 0.612 / 0.294
     - 3.866 / 7.143
     - 0.346 / 0.171
   * - ``sd_tune_mix``
     - ``o_entry[0]``
     - 0.642 / 0.311
     - 2.153 / 7.797
     - 0.608 / 0.182
   * - ``sd_regs``
     - ``o_fe_cfg[0]``
     - 0.751 / 0.355
     - 2.573 / 7.949
     - 0.569 / 0.155
   * - ``sd_btp_lc2``
     - ``u_bank/rdata_r[0]``
     - 1.031 / 0.517
     - 3.598 / 6.220
     - 0.359 / 0.176

Gate-level checks
-----------------

``make gate`` runs after ``make synth`` and outside CI, in two parts, ``gate-reset`` and ``gate-top``.
``make gate-chip`` runs the reset check on the whole chip, and ``make gate-chip-top`` the top-level test.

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

``gate-top`` runs one top-level test (``GATE_TEST``) in Verilator with the units in ``GATE_UNITS`` taken from their buffered netlists and the rest from RTL (``dv/gate/run_top.sh``).
The default is ``gate_mix`` (``top_gate_mix``), which carries pi/2-BPSK, QPSK and 8PSK bursts with 4-bit and 6-bit LLRs through both lanes in about 35,000 clocks, a quarter of the clocks of ``top_smoke``.
``GATE_TEST=smoke`` runs ``top_smoke``, which carries QPSK only.
``sd_bdm`` and ``sd_lane`` stay RTL, so the lane tap of the testbench still sees the unit boundaries.
``sd_tune`` takes the netlists of both lanes, and a small wrapper picks one by ``LANE``.

Verilator cannot run the PDK's flop UDPs, and it needs about 9 KB per cell instance of a cell library.
``dv/gate/inline_cells.py --two-state`` therefore replaces every cell instance by the primitives of its PDK model, with the mux UDPs as conditional expressions and the flops as ``always`` blocks.
A flop whose reset pin is tied off becomes a plain clocked flop.
A cell pin fed by a tie cell, directly or through a buffer inside the cell, is driven by an ``assign`` of the constant.
Buffers that drive only standard cells are dropped, and their output net is read from their input.
The C++ is compiled at ``-O1`` instead of Verilator's default ``-Os``, to shorten the compile of the long straight code of a netlist.
Verilator writes it in files and functions of at most 20,000 and 4,000 statements (``--output-split``, ``--output-split-cfuncs``), and ``make`` compiles every file on its own with ``GATE_JOBS`` jobs (3 by default).
Output groups are turned off and parallel builds forced, because Verilator 5.052 otherwise joins the files into one translation unit per build job.
``run_top.sh`` records wall time and peak memory of Verilation, of the C++ compile and of the test in ``verilate.time``, ``compile.time`` and ``<test>.time``.
For the two build steps it gives both the largest single process (``/usr/bin/time``) and the sum over the step's processes, sampled every 5 s.
``sd_mf``, ``sd_det`` and ``sd_est`` have no lane parameter, so their netlist serves both lanes of ``sd_lane`` and is compiled once.
The testbench runs in two-state logic, so this run checks function, and the X check is left to Icarus.

Whole chip
^^^^^^^^^^

``gate-chip`` runs the reset check on the whole-chip netlist of ``syn/stitch.py`` (``dv/gate/tb_reset.sv``), with the same stimulus at the ports of ``sd_bdm`` and two APB reads after reset.
It checks ``o_prdata``, ``o_pready``, ``o_pslverr``, ``o_awvalid``, ``o_wvalid``, ``o_bready``, ``o_irq`` and ``o_carrier_active`` on every clock, and the AXI payloads while their valid is high.
The two reads must return the reset values of ID and STATUS (``doc/interface.rst``, Register map) with ``o_pslverr`` low.

``gate-chip-top`` runs the top-level test of ``gate-top`` (``GATE_TEST``) on the same whole-chip netlist, read from ``$(WHOLE)/sd_bdm.v`` (``run_top.sh`` with ``sd_bdm=`` and no unit netlist).
No RTL is compiled but the packages, which the testbench imports.
The cells are inlined with ``--two-state`` as for ``gate-top``, and the SRAM macros are the PDK's functional models.
The lane tap is left out of the testbench, because the netlist has no ``sd_lane`` to bind it into, so the tests that read the tap cannot run on the chip netlist.
``GATE_DRY_RUN=1`` writes and prints the file list and stops before the cells are inlined.
To run it on the netlist of another synthesis run, ``SYNTH_BUILD`` names that run's folder (``make gate-chip-top SYNTH_BUILD=<folder>``).

Icarus's compiler needs about 8 KB per cell instance with the PDK's cell models (2.14 GB for the 270,340 buffered cells of ``sd_chan`` in ``make gate-reset``), so the 2.6 million cells of the chip would need over 20 GB.
``dv/gate/inline_cells.py`` (without ``--two-state``) writes each cell instance as the primitives and UDPs of its PDK model, in place, and drops the buffers that drive only standard cells.
Icarus then elaborates no scope per cell, and the whole chip compiles in 5.44 GB (``make gate-chip``).
The X behaviour is the PDK's own:

* the gates and UDPs are those of the cell models, with the same tables (``ihp_dff_r`` for the flops, ``ihp_mux2`` and ``ihp_mux4`` for the muxes), so a flop or mux with an unknown select, clock or reset gives X exactly where the PDK model does;
* where a cell model chains a gate into an inverter or a buffer through a net of its own, the pair is merged into one gate (``and`` and ``not`` into ``nand``), which has the same four-state table in Verilog;
* the specify blocks are dropped, as ``-gno-specify`` does, so the delayed nets of the timing checks are the pins themselves and the notifier is a register that is never written;
* a dropped buffer passes 0, 1 and X unchanged, and its input is always driven, so no Z is turned into a known value.

Both forms of each unit netlist passed the same reset check on the netlists of an earlier ``make synth``, which cross-checks the inlining.


Results
^^^^^^^

Every check below ran on the netlists of ``make synth`` on this RTL (Synthesis results).
These runs (``GATE_JOBS`` at its default of 3) and that ``make synth`` ran one after another and shared the 8-core machine with one layout run and with simulations (load average about 7 to 9), so no time in this section or in Synthesis results is that of an idle machine.

.. list-table:: Gate-level checks on this RTL
   :header-rows: 1

   * - make target
     - netlists
     - result
     - wall time
   * - ``make gate-reset``
     - the eleven units and the second lane's ``sd_tune``
     - pass, all 12
     - 196 s
   * - ``make gate-top``
     - the same 12, with ``sd_bdm`` and ``sd_lane`` in RTL
     - ``gate_mix`` passes
     - 1,955 s
   * - ``make gate-chip``
     - whole chip
     - pass
     - 139 s
   * - ``make gate-chip-top``
     - whole chip
     - ``gate_mix`` passes
     - 1,989 s

Every unit netlist leaves reset from X with every control output known at the end of reset and on each of the 64 clocks after it.
In every unit but ``sd_fe`` some data outputs stay unknown while their valid is low (``o_win`` of ``sd_regs``, the AXI address and write data of ``sd_dma``, for example), and these are only reported.
The table gives the cells of each unit before buffering (Synthesis results), while the netlists run are the buffered ones.

.. list-table:: Reset from X per unit (``make gate-reset``), PDK cell models, Icarus compile and run with peak memory
   :header-rows: 1

   * - unit
     - cells
     - compile
     - run
     - result
   * - sd_fe
     - 8,981
     - 0.51 s, 0.09 GB
     - 0.44 s, 0.04 GB
     - pass
   * - sd_regs
     - 15,884
     - 2.0 s, 0.18 GB
     - 1.49 s, 0.07 GB
     - pass
   * - sd_map
     - 19,422
     - 1.17 s, 0.18 GB
     - 1.45 s, 0.07 GB
     - pass
   * - sd_tune (lane 0, lane 1)
     - 71,292, 71,292
     - 4.3 s, 5.9 s, 0.70 GB
     - 3.9 s, 3.8 s, 0.26 GB
     - pass, pass
   * - sd_dma
     - 75,341
     - 5.4 s, 0.74 GB
     - 5.3 s, 0.27 GB
     - pass
   * - sd_trk
     - 88,292
     - 5.3 s, 0.70 GB
     - 3.4 s, 0.25 GB
     - pass
   * - sd_btp
     - 151,895
     - 9.6 s, 1.30 GB
     - 7.9 s, 0.46 GB
     - pass
   * - sd_chan
     - 268,282
     - 12.8 s, 2.14 GB
     - 11.1 s, 0.77 GB
     - pass
   * - sd_mf
     - 283,826
     - 15.1 s, 2.31 GB
     - 14.3 s, 0.82 GB
     - pass
   * - sd_det
     - 337,109
     - 22.7 s, 2.76 GB
     - 18.6 s, 0.99 GB
     - pass
   * - sd_est
     - 252,916
     - 16.1 s, 2.17 GB
     - 14.0 s, 0.78 GB
     - pass

``make gate-chip`` finds every checked output known at the end of reset and on every clock after it.
The ID and STATUS reads return 0x53440100 and 0x00000001 with ``o_pslverr`` low.
The AXI address and write data stay unknown while their valid is low, and are only reported.
``inline_cells.py`` inlines 991,022 cells and drops 657,689 buffers.
Icarus compiled the chip in 72.3 s with a peak of 5.45 GB and ran it in 36.5 s with 1.80 GB.

``make gate-top`` takes all eleven units and the second lane's ``sd_tune`` from their buffered netlists.
These hold 9,045 cells (``sd_fe``), 270,340 (``sd_chan``), 71,469 in each lane (``sd_tune``), 284,035 (``sd_mf``), 337,653 (``sd_det``), 253,283 (``sd_est``), 88,435 (``sd_trk``), 19,515 (``sd_map``), 152,090 (``sd_btp``), 75,471 (``sd_dma``) and 15,904 (``sd_regs``).
In both runs ``gate_mix`` wrote and checked 12 records, all detected, with no bit error in 1,536.
The testbench, the APB and AXI checkers and the scoreboard counted no error, and the test carried every modulation with both LLR widths in both lanes (26 AXI bursts, 192 beats).
``gate_mix`` writes ``PLAN_SWITCH`` once, to start its plan, so no request meets a pending switch in these runs.

.. list-table:: Top-level test on netlists in Verilator (``GATE_JOBS=3``)
   :header-rows: 1

   * - step
     - ``make gate-top``
     - ``make gate-chip-top``
   * - inlining (``inline_cells.py --two-state``)
     - not recorded
     - not recorded
   * - Verilation
     - 1,008 s, 13.30 GB
     - 1,037 s, 13.31 GB
   * - C++ compile, three jobs
     - 767 s, 1.06 GB largest process, 2.32 GB in all
     - 733 s, 1.07 GB largest process, 2.09 GB in all
   * - ``gate_mix``
     - 139.0 s, 75 MB
     - 182.2 s, 75 MB

Verilation needs about 13.3 GB in either target, so the two builds cannot run side by side on a machine of 23 GB.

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


Synthesis results
-----------------

Each unit is synthesized on its own with ``syn/synth_unit.sh`` (flow synthesis, OpenSTA at the slow corner, 15.625 ns), before and after ``repair_design``.
Cells and area are for one instance, so the lane units (``sd_tune`` to ``sd_map``) appear twice in the chip.
Cells, flops and area are counted before buffering.
Area is standard-cell area only, and the macro column gives the Liberty area of the unit's SRAM macros.

Every figure below comes from one ``make synth JOBS=3`` on this RTL, started from an empty build folder (``build/synth/summary.txt``).
It passed in 3,343 s (56 min) beside three layout runs, and its peak memory was not recorded (6.58 GB for the timing of the whole design in an earlier run of the same target).
The last column gives the seconds of each unit's flow synthesis, and the glue took 11 s.

.. list-table:: Cells, flops, area and slack per unit (``make synth``, slow corner, 15.625 ns)
   :header-rows: 1

   * - unit
     - cells
     - flops
     - cell area (um2)
     - macros (um2)
     - slack unbuffered / buffered (ns)
     - buffers added by ``repair_design``
     - flow synthesis (s)
   * - sd_fe
     - 8,981
     - 574
     - 113,588
     - 0
     - 8.295 / 8.269
     - 64
     - 75
   * - sd_chan
     - 268,282
     - 11,875
     - 2,957,087
     - 0
     - 3.090 / 3.353
     - 2,058
     - 1,508
   * - sd_tune (each lane)
     - 71,292
     - 8,103
     - 1,067,540
     - 16 (841,934)
     - 7.884 / 7.765
     - 177
     - 346 (lane 0), 362 (lane 1)
   * - sd_mf
     - 283,826
     - 16,462
     - 3,778,935
     - 0
     - 4.296 / 4.296
     - 209
     - 1,485
   * - sd_det
     - 337,109
     - 27,350
     - 5,300,179
     - 0
     - 1.870 / 1.872
     - 544
     - 1,129
   * - sd_est
     - 252,916
     - 14,706
     - 3,267,336
     - 2 (527,892)
     - 2.662 / 2.662
     - 367
     - 1,023
   * - sd_trk
     - 88,292
     - 3,259
     - 1,082,581
     - 0
     - 2.754 / 2.754
     - 143
     - 321
   * - sd_map
     - 19,422
     - 874
     - 234,436
     - 0
     - 7.401 / 7.117
     - 93
     - 152
   * - sd_btp
     - 151,895
     - 14,583
     - 2,108,486
     - 3 (578,381)
     - -0.143 / 2.377
     - 195
     - 453
   * - sd_dma
     - 75,341
     - 9,968
     - 1,172,833
     - 22 (1,506,825)
     - 4.710 / 4.710
     - 130
     - 155
   * - sd_regs
     - 15,884
     - 2,764
     - 281,678
     - 0
     - 9.184 / 9.044
     - 20
     - 71

Every unit meets 15.625 ns after ``repair_design``, and the chip is built from those buffered netlists.
The worst paths after buffering are these:

* ``sd_det`` (1.872 ns) runs from its UW table input (``i_uw_table[19]``) through the symbol select into the UW products (``u_corr/octet_im_s3``). The 3.906 ns input delay of that port stands for the clock-to-output and wiring of ``sd_regs``.
* ``sd_est`` (2.662 ns) also starts at its UW table input (``i_uw_table[1166]``) and ends in the UW correlation of ``sd_est_calc`` (``u_calc/d_re_r``).
* ``sd_btp`` (2.377 ns) runs inside ``sd_btp_fetch`` from ``sel_ptr_r[15]`` into ``o_cand[4]``.
* ``sd_trk`` (2.754 ns) is the tan(m) multiply at S10, from ``s9_channel_r`` into ``s10_tan_re_r``.
* ``sd_chan`` (3.353 ns) runs from the polyphase coefficients (``u_poly/o_coef``) into the MAC products (``u_mac/product_r``).
* ``sd_regs`` (9.044 ns) runs from ``i_paddr[3]`` into the read data register ``prdata_r``.

The unbuffered netlist of ``sd_btp`` misses 15.625 ns on 6 endpoints by up to 0.143 ns (total -0.821 ns), on the same path.
Its start ``sel_ptr_r[15]`` drives 343 loads without a buffer, and the flop's output alone takes 4.66 ns.
``repair_design`` buffers that net, and the buffered netlist, from which the chip is built, meets the clock on the same path with 2.377 ns, as does the whole chip.

Before clock tree synthesis the reference flop's arrival is the ideal edge, so the paths from and to the ports carry the 3.906 ns external delay from that edge.
``check_setup`` reports nothing on the whole chip or on the unbuffered timing of any unit but ``sd_fe``.
There it lists one unconstrained endpoint, ``in_valid_r/D``, which is driven straight from ``i_rst_n``, and the unbuffered timing leaves paths from ``i_rst_n`` out on purpose (Flow).

The whole design
^^^^^^^^^^^^^^^^

``make synth`` joins every unit into one netlist and times it at the slow corner with ideal clocks.

.. list-table:: The whole design (``make synth``, both lanes counted)
   :header-rows: 1

   * - figure
     - value
   * - standard cells, before buffering
     - 2,626,099
   * - flops
     - 181,272
   * - standard-cell area
     - 36,095,703 um2 (36.1 mm2)
   * - SRAM macros
     - 61 (4,824,860 um2, 4.8 mm2)
   * - worst setup slack, joined netlist
     - 2.377 ns, 0 of 184,309 endpoints failing (total 0 ns), inside ``sd_btp_fetch`` from ``u_btp/u_fetch/sel_ptr_r[15]`` into ``o_cand[4]``
   * - next worst paths
     - 2.754 ns in ``sd_trk`` (both lanes), 3.122 ns inside ``sd_btp_fetch`` from ``scan_hot_r`` into ``ptr_r``
   * - worst hold slack, ideal clocks
     - -0.708 ns (total -896.1 ns), from ``g_lane[0].u_lane/u_est/item_r[0]`` into the data input of a sample-ring macro
   * - worst unit after ``repair_design``
     - ``sd_det``, 1.872 ns, on a path from an input port

The joined netlist has more slack than ``sd_det`` alone, because the worst path of ``sd_det`` starts at an input port, which the unit's run times with a quarter of the period outside the unit.
No path between units or through the glue is worse than the units' own.

Hold slack with ideal clocks is negative where a register feeds an SRAM data input, whose hold time is longer than a flop's.
``make synth`` does not repair hold, which is repaired in layout, as in the layout runs.

The word-level check (Arithmetic depth) lists 2 chains, both in the frequency step of ``sd_est``, so the budget is not met by the check's own count.
Each is a 54-bit add or subtract, ``a + (b ^ {W{s}}) + W'(s)``, which the check counts as two adds, although the third term is the single bit ``s`` and the sum needs one adder with a carry-in.
``sd_est`` meets 15.625 ns with 2.662 ns of slack after ``repair_design``, so we keep both chains as they are.
``make synth`` does not fail on the check.

.. list-table:: Chains over the arithmetic budget (``make synth``, ``build/synth/arith_paths.txt``)
   :header-rows: 1

   * - line of ``rtl/est/sd_est_post_frequency.sv``
     - word
     - endpoint bits
   * - 200
     - ``weighted``
     - 108
   * - 209
     - ``x_sum``
     - 216
