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
The glue has no cells, only the unit instances and the nets between them, and ``syn/report.py`` counts it as zero cells and zero area.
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
   * - clock uncertainty, setup and hold
     - 0.3 ns, 0.1 ns
   * - clock transition
     - 0.15 ns
   * - port reference
     - ``clk`` at the clock pin of the reference flop, the first standard-cell flop on ``clk`` by name that drives an output port (or else whose output has a load): the ideal edge before clock tree synthesis, that flop's insertion delay at each corner afterwards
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

Hold is repaired by the flow after clock tree synthesis and after global routing with a margin of 0.2 ns.
The SDC gives hold an uncertainty of 0.1 ns of its own and times the ports from the clock's arrival at one of the run's own flops (``set_input_delay -reference_pin``).
Every input-to-register path of a register bank needs a delay, so ``sd_regs`` can need more new buffers than the resizer's default limit of 20 %.
``syn/repair_hold.tcl`` raises the limit to 60 % through the flow's ``PRE_CTS_TCL`` and ``PRE_GLOBAL_ROUTE_TCL`` hooks.
Both repairs time the design with estimated parasitics, from the placement at clock tree synthesis and from the global routes after global routing.
The wire RC of these estimates is ``syn/layer_rc.tcl`` (``LAYER_PARASITICS_FILE``), fitted to the extraction of OpenRCX (Parasitic estimates below).

After the flow, ``syn/pnr_sta.tcl`` reads the final database with the parasitics extracted by OpenRCX, defines the slow and fast corners, and writes the worst slack and total negative slack for setup and hold at each corner, with propagated clocks.
It also counts the cells, the area, the routed nets and the signal nets that have no wire.
At each corner it reports the worst hold path from the inputs and to the outputs with the clock paths expanded (``paths_port_in_<corner>.txt``, ``paths_port_out_<corner>.txt``), reads the clock's arrival at the reference flop from them, and reads the range of the tree's insertion delay from ``report_clock_latency``.
``syn/pnr_check.py`` reads these figures for every run, with the hold buffers that the repair logs of clock tree synthesis and global routing report (``Inserted N hold buffers``), the cells of the run's own flow synthesis, the router's log and its DRC report, and the wall time of the flow.
It fails when a report or a figure is missing or cannot be parsed, a net is unrouted, the router reports a DRC violation, a slack is negative at either corner, the ports are not timed from the reference flop or its arrival lies outside that corner's tree, or the hold buffers exceed 5 % of the run's cells.
A run over that share is fixed in the RTL or the floorplan, not accepted.
It writes the rows of the table of runs to ``build/pnr/syn_runs_table.rst``.

The flops that drive and take the ports in the chip sit on the same tree as the unit's own and are fast or slow at the same corner.
A port is therefore launched or captured at the reference flop's arrival in the corner being timed, and the spread between that flop and the unit's other leaves is the skew that the hold uncertainty covers.
A single latency for every corner would put the difference between the slow and the fast tree (about 0.28 ns) into every port's hold check at the fast corner.
No reference flop name is written into the SDC, because the SDC picks it from the netlist at every stage, and the flow's written SDC of each stage keeps the pin.

Parasitic estimates
^^^^^^^^^^^^^^^^^^^

The flow repairs timing with estimated parasitics, while ``syn/pnr_sta.tcl`` signs off with the parasitics that OpenRCX extracts from the routed layout.
Until this revision the estimates used the wire RC of the flow's IHP platform (its ``setRC.tcl``).
That file gives Metal2 and Metal3 2.5 and 1.5 Ohm per um, about five times the 0.44 Ohm per um that OpenRCX extracts (the tech LEF's 0.103 Ohm per square at the 0.2 um width is 0.52), 2 Ohm per via against 20, and 10 to 30 % more capacitance per um.
Global routing also counts about 40 % more wire than the detailed router lays.
The estimates therefore put the clock tree and the hold delays later than sign-off does.

In a register-to-register hold check the error of the tree lies on both clock paths, and most of it cancels.
Under the former SDC an output port was captured at a fixed source latency of a virtual clock ``vclk``, so the whole error of the launching tree and of the data path went into its slack.
This is why the three ports of ``sd_tune_mix`` stayed above the 0.2 ns margin in the repair after global routing and failed after extraction.

We timed the output ports of ``sd_trk_gain`` at the fast corner on copies of the databases of its ``make pnr`` run, each with the SDC that the flow wrote for that stage, in OpenROAD outside ``make``.
Columns (a) to (d) use the platform's wire RC or no estimate, and (a') and (b') repeat (a) and (b) with ``syn/layer_rc.tcl``.

.. list-table:: Hold slack at the fast corner of the worst output ports of ``sd_trk_gain`` (ns)
   :header-rows: 1

   * - port
     - (a) ``4_1_cts.odb``, placement estimate
     - (b) ``5_1_grt.odb``, global-route estimate
     - (c) ``6_final.odb``, no parasitics
     - (d) ``6_final.odb`` with the SPEF (``syn/pnr_sta.tcl``)
     - (a') as (a), fitted RC
     - (b') as (b), fitted RC
   * - ``o_gain_odd[8]``
     - 0.339
     - 0.358
     - 0.206
     - 0.258
     - 0.282
     - 0.280
   * - ``o_gain_odd[9]``
     - 0.351
     - 0.374
     - 0.206
     - 0.262
     - 0.293
     - 0.288
   * - ``o_gain_odd[11]``
     - 0.352
     - 0.378
     - 0.206
     - 0.262
     - 0.293
     - 0.291
   * - ``o_gain_even[2]``
     - 0.357
     - 0.382
     - 0.207
     - 0.263
     - 0.287
     - 0.289
   * - clock at the flop of ``o_gain_odd[8]``
     - 0.245
     - 0.239
     - 0.147
     - 0.178
     - 0.190
     - 0.183
   * - (d) minus this column, 46 ports
     - -0.103 to -0.076
     - -0.128 to -0.089
     - 0.052 to 0.134
     - 0
     - -0.032 to -0.006
     - -0.029 to 0.018

The SDC of every stage carries the latency of ``vclk`` (early 0.338 ns, late 0.670 ns), propagated clocks and the 6 fF port load.
The 352 hold cells of clock tree synthesis (``sg13g2_dlygate4sd3_1``) and the 46 output buffers reach the final database with the same masters, and the repair after global routing added none.
Without any parasitics (c) the ports are lower still, because the wires then carry no load.
On ``o_gain_odd[8]`` the launching clock arrives 0.061 ns earlier after extraction than in the global-route estimate, and the data path is 0.039 ns shorter.
The error grows with wire length, so the larger ``sd_tune_mix`` (21,507 nets against 8,083) can lose more than the 0.11 ns of ``sd_trk_gain``.
Its databases were not kept, so its 0.29 ns was not measured again.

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

We tested the file on copies of the run's databases only, without a new layout run.

* The repair step of global routing (``repair_timing`` with the flow's arguments) on ``5_1_grt.odb`` finds no endpoint below the margin with the platform's wire RC, as the run's log shows, and 5 with the fitted RC, 4 of them among the 12 register pins that are below 0.2 ns at sign-off. It inserts 4 buffers.
* Clock tree synthesis and its repair on ``3_place.odb``, with the commands of the flow's ``cts`` stage, build 22 clock buffers instead of 24 and insert 352 hold buffers, as the run did. The tree's fastest flop is at 0.183 ns in the fitted estimate against 0.234 ns with the platform's RC.

Neither step was routed afterwards, so there is no sign-off figure of the fitted flow yet.
The following limits remain.

* The fit comes from one run. A larger run can have another ratio of routed to global-routed length.
* Both estimates stay slightly optimistic on the ports of ``sd_trk_gain``, by 0.020 ns on average at placement and 0.009 ns after global routing.
* The placement estimate times the leaf clock nets with the signal RC, whose capacitance per um is about a third above the extracted one on those nets.
* Output ports now get the hold delay that sign-off needs and the old estimates hid, so a run close to the 5 % limit on hold buffers can move over it.

Hold endpoints before repair
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

To see what the hold buffers are for, we ran clock tree synthesis again on the placed databases of the first three runs of this revision without its repair (``SKIP_CTS_REPAIR_TIMING=1``, outside ``make``) and counted the endpoints whose hold slack is below the flow's 0.2 ns margin.

.. list-table:: Hold endpoints below 0.2 ns after clock tree synthesis, before repair
   :header-rows: 1

   * - run
     - output ports, fast corner (negative)
     - register pins, fast corner (negative)
     - endpoints at the slow corner (negative)
     - hold buffers of the repair
   * - ``sd_fe``
     - 98 (94)
     - 523 (0)
     - 65 ports (2)
     - 839
   * - ``sd_map``
     - 386 (386)
     - 2,018 (0)
     - 606 register pins (0)
     - 3,132
   * - ``sd_regs``
     - 2,524 (2,515)
     - 2,574 (0)
     - 45 register pins (0)
     - 5,666

No register-to-register or input-to-register path has negative hold slack at either corner.
Every negative endpoint is an output port at the fast corner, whose capture is timed with the late latency of the slow corner, and the remaining endpoints have positive slack below the 0.2 ns margin.

Nearly all of those register pins are self loops: 2,570 of 2,574 in ``sd_regs``, 1,898 of 2,018 in ``sd_map`` and 488 of 523 in ``sd_fe`` have their own flop as startpoint.
SG13G2 has no flop with an enable, so Yosys builds a flop that holds its value as a plain flop with a mux from its own output.
At the fast corner that loop (clock to Q, ``a21oi``, ``nor2``) takes about 0.18 ns, which leaves about 0.10 ns of hold slack after the 0.1 ns uncertainty, and the repair buffers every such flop up to the 0.2 ns margin.
The hold buffers therefore come from two causes: the output ports under the latency of ``vclk``, and the enable flops under the margin.

Clock gating removes the second cause, because a gated flop has no feedback mux.
We tried it outside ``make``, with the ``clockgate`` pass of Yosys placing ``sg13g2_lgcp_1`` gates on groups of at least four flops just before the flops are mapped (enable flops with a synchronous reset get the enable "enable or reset"), and ran the flow up to clock tree synthesis on the three units.
The netlists passed ``make gate-reset`` and ``make gate-top`` (``smoke``) with all three units from their gated netlists.

.. list-table:: Trial with clock gating, flow up to clock tree synthesis
   :header-rows: 1

   * - run
     - cells, without / with gates
     - hold buffers with gates
     - self loops below 0.2 ns, with gates
     - clock insertion delay with gates (ns), fast minimum / slow maximum
   * - ``sd_fe``
     - 10,080 / 8,562
     - 677 (7.9 %)
     - 74
     - 0.434 / 1.080
   * - ``sd_regs``
     - 15,657 / 10,197
     - 4,805 (47 %)
     - 1,367
     - 0.570 / 1.577
   * - ``sd_map``
     - 23,007 / 20,910
     - 1,361 (6.5 %)
     - 1
     - 0.549 / 1.399

The gates take 11 to 35 % of the cells away, and nearly every self loop with them.
The 1,367 loops left in ``sd_regs`` are mostly the LLR ring settings and ``rec_base_r``, whose byte lanes are written as ``(q & ~mask) | (data & mask)``, a form in which Yosys sees no enable.
Every run still stays above 5 %, because the deeper tree (a balanced tree to the gates, the gate, a tree below it) raised the insertion delay at the slow corner by 0.33 to 0.57 ns and the skew to up to 0.52 ns.
Direct register-to-register paths under different gates then fall below the margin, and the latency of ``vclk``, measured on the ungated ``sd_fe`` tree, no longer matches the tree.
Measured again on the gated tree, its late latency would be 1.080 ns against a fast tree starting at 0.434 ns, which adds about 0.4 ns to the hold requirement of every output port.
The flow of this revision therefore has no clock gating, and the runs table gives the ungated figures.

Runs
^^^^

Routing takes about an hour per 30,000 cells on this machine, so every run holds at most about 60,000 cells after flow synthesis and routes within a working session.
``syn/runs.txt`` lists the runs, one line each: name, top module, size defines, top parameters and the modules left out.
``make synth-<run>`` synthesizes one run and ``make pnr PNR_UNITS=<run>`` lays it out.
``PNR_UNITS`` names every layout run, smallest first.

* ``sd_fe``, ``sd_regs`` and ``sd_map`` are laid out whole.
* ``sd_chan`` and ``sd_btp`` are laid out in reduced forms.
* ``sd_tune`` and ``sd_dma`` are laid out whole, and ``sd_mf``, ``sd_det``, ``sd_est`` and ``sd_trk`` in their reduced forms, each in pieces.
* ``sd_bdm`` and ``sd_lane`` hold only the instances of the units and the nets between them, so they have no run.

A reduced form sets size defines whose defaults are the chip's sizes, so it keeps every module and pipeline stage of the unit and shrinks only what is replicated: channels per lane (``SD_LANE_CHANNELS``, read by ``sd_pkg``), taps, history depth, UW blocks and plan slots.
Word widths are never reduced.
The reduced forms are linted and elaborated with their defines, but not simulated, because the unit testbenches are built for the chip's sizes.
Where arithmetic that serves one item per clock dominates a unit, its smallest form stays above 60,000 cells, and the unit is laid out in pieces.

A run in pieces leaves out submodules of its top, each laid out in a run of its own.
The module is read as a black box (``SYNTH_BLACKBOXES``), and ``syn/leave_out.tcl``, run at the flow's ``SYNTH_CANONICALIZE_TCL`` hook, removes its instances with ``expose -evert`` in Yosys, so that their connections become ports of the run.
Ports whose nets reach no cell of the run are then dropped: the clock and reset of the removed instances, and nets that only pass between a removed instance and a port or another removed instance.
The pins are timed like the unit's own ports, with a quarter of the period outside the run, from the run's reference flop.
A path from the rest of a unit into a piece is therefore checked in two parts, each with 3.906 ns for the other side, and is timed as a whole only in the joined netlist of ``make synth``.
The pieces are left out rather than placed as hard macros, because a macro needs the abstract of the piece's finished run.

* The run ``sd_bdm_rest`` was removed because ``sd_bdm`` no longer has logic of its own.
  It laid out the late-correction counter and the interrupt events, which now sit in ``sd_regs``, their only reader.
  Its 27 cells took 16 hold buffers, one or two on each output pin, so it failed the 5 % limit.
* The second lane's ``sd_tune`` differs from the laid-out one by its ``LANE`` parameter only and has no run of its own.
* The UW interpolator of ``sd_est_calc`` is ``sd_est_cubic`` with its slope output (``TAG_W = 6``, ``SLOPE = 1``) and is a run of its own, while the readout's interpolator stays in ``sd_est_lc2uw4_rest``.
* ``sd_trk_sincos`` is combinational between two registers of ``sd_trk``, so it stays in ``sd_trk_lc2_rest``.
* The history of ``sd_det`` (``sd_det_hist``) is instantiated in ``sd_det_corr`` and laid out with it in ``sd_det_corr_lc2_uw32``, because its window to the correlator is 576 bits wide in the reduced form and would otherwise be output ports of a run (Detector history).
* ``sd_est_post`` is left out of ``sd_est_calc_lc2uw4_rest`` and laid out in ``sd_est_post_lc2uw4_rest``, which in turn leaves out its rotation step (``sd_est_post_rotation``).

.. list-table:: Layout runs (cells after flow synthesis, ``make synth-<run>``; layout figures from ``make pnr``, slack in ns)
   :header-rows: 1

   * - run
     - modules
     - defines and parameters
     - cells
     - hold buffers
     - nets routed
     - router DRC
     - setup / hold, slow
     - setup / hold, fast
     - wall time
   * - ``sd_fe``
     - ``sd_fe``
     - none
     - 8,981
     - 522 (5.8 %)
     - 9,620 of 9,620
     - 0
     - 5.837 / 0.537
     - 10.176 / 0.181
     - 0.5 h
   * - ``sd_regs``
     - ``sd_regs``
     - none
     - 15,884
     - 5,450 (34.3 %)
     - 28,128 of 28,128
     - 0
     - 2.562 / 0.569
     - 7.945 / 0.155
     - 1.2 h
   * - ``sd_map``
     - ``sd_map``
     - none
     - 19,422
     - 576 (3.0 %)
     - 20,006 of 20,006
     - 0
     - 3.866 / 0.346
     - 7.143 / 0.171
     - 0.8 h
   * - ``sd_chan_lc4t2``
     - ``sd_chan``
     - ``SD_LANE_CHANNELS=4``, ``SD_CHAN_BRANCH_TAPS=2``
     - 35,652
     - 1,998 (5.6 %)
     - 37,892 of 37,892
     - 0
     - 5.230 / 0.537
     - 10.089 / 0.179
     - 0.8 h
   * - ``sd_btp_lc2``
     - ``sd_btp``
     - ``SD_LANE_CHANNELS=2``
     - 54,177
     - 5,998 (11.1 %)
     - 57,330 of 57,330
     - 0
     - 3.598 / 0.359
     - 6.220 / 0.176
     - 1.2 h
   * - ``sd_tune_rest``
     - ``sd_tune`` without ``sd_tune_mix``
     - none
     - 50,672
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
   * - ``sd_tune_mix``
     - ``sd_tune_mix``
     - none
     - 20,345
     - 865 (4.3 %)
     - 21,461 of 21,461
     - 0
     - 2.141 / 0.608
     - 7.768 / 0.182
     - 0.7 h
   * - ``sd_dma_rest``
     - ``sd_dma`` without ``sd_dma_axi``
     - none
     - 26,384
     - 3,369 (12.8 %) at clock tree synthesis
     - global routing failed (congestion, overflow on every layer)
     - not reached
     - not reached
     - not reached
     - 0.9 h
   * - ``sd_dma_axi``
     - ``sd_dma_axi``
     - none
     - 45,497
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
   * - ``sd_mf_lc2t3_rest``
     - ``sd_mf`` without ``sd_mf_farrow``
     - ``SD_LANE_CHANNELS=2``, ``SD_MF_TAPS=3``
     - 31,419
     - 2,919 (9.3 %) at clock tree synthesis and global routing of a run stopped in detailed routing
     - not finished
     - not finished
     - not finished
     - not finished
     - stopped at the end of this revision
   * - ``sd_mf_farrow``
     - ``sd_mf_farrow``
     - none
     - 17,136
     - 575 (3.4 %)
     - 17,457 of 17,457
     - 0
     - 4.224 / 0.589
     - 8.627 / 0.152
     - 0.4 h
   * - ``sd_det_lc2_uw32_rest``
     - ``sd_det`` without ``sd_det_corr``
     - ``SD_LANE_CHANNELS=2``, ``SD_DET_SEGMENTS=2``
     - 45,545
     - 4,066 (8.9 %) at clock tree synthesis of a run stopped in global routing
     - not finished
     - not finished
     - not finished
     - not finished
     - stopped at the end of this revision
   * - ``sd_det_corr_lc2_uw32``
     - ``sd_det_corr`` with ``sd_det_hist``
     - ``SD_LANE_CHANNELS=2``, ``SD_DET_SEGMENTS=2``
     - 37,571
     - 4,488 (11.9 %) at clock tree synthesis and global routing of a run unfinished at the end of this revision
     - not finished
     - not finished
     - not finished
     - not finished
     - in detailed routing at the end of this revision
   * - ``sd_est_lc2uw4_rest``
     - ``sd_est`` without ``sd_est_calc``
     - ``SD_LANE_CHANNELS=2``, ``SD_EST_UW_BLOCKS=4``
     - 42,158
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
   * - ``sd_est_calc_lc2uw4_rest``
     - ``sd_est_calc`` without ``sd_est_post``, ``sd_est_cubic``
     - ``SD_LANE_CHANNELS=2``, ``SD_EST_UW_BLOCKS=4``
     - 39,155
     - 4,023 (10.3 %) at clock tree synthesis and global routing of a run unfinished at the end of this revision
     - not finished
     - not finished
     - not finished
     - not finished
     - in detailed routing at the end of this revision
   * - ``sd_est_cubic_uw_lc2uw4``
     - ``sd_est_cubic``
     - ``SD_LANE_CHANNELS=2``, ``SD_EST_UW_BLOCKS=4``, ``TAG_W=6``, ``SLOPE=1``
     - 43,207
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
   * - ``sd_est_post_lc2uw4_rest``
     - ``sd_est_post`` without ``sd_est_post_rotation``
     - ``SD_LANE_CHANNELS=2``, ``SD_EST_UW_BLOCKS=4``
     - 38,324
     - 3,354 (8.8 %) at clock tree synthesis and global routing of a run unfinished at the end of this revision
     - not finished
     - not finished
     - not finished
     - not finished
     - in detailed routing at the end of this revision
   * - ``sd_est_post_rotation_lc2uw4``
     - ``sd_est_post_rotation``
     - ``SD_LANE_CHANNELS=2``, ``SD_EST_UW_BLOCKS=4``
     - 36,281
     - 2,127 (5.9 %)
     - 34,112 of 34,112
     - 0
     - 1.485 / 0.496
     - 5.800 / 0.142
     - 0.7 h
   * - ``sd_trk_lc2_rest``
     - ``sd_trk`` without ``sd_trk_gain``
     - ``SD_LANE_CHANNELS=2``
     - 46,992
     - 1,937 (4.1 %) at clock tree synthesis and global routing of a run stopped in detailed routing
     - not finished
     - not finished
     - not finished
     - not finished
     - stopped at the end of this revision
   * - ``sd_trk_gain``
     - ``sd_trk_gain``
     - none
     - 7,836
     - 270 (3.4 %)
     - 7,996 of 7,996
     - 0
     - 7.143 / 0.614
     - 10.053 / 0.187
     - 0.3 h

The table gives the latest run of each. Runs of this revision time every port from the run's reference flop at each corner (Layout, above), and the rows of ``sd_fe``, ``sd_regs``, ``sd_map``, ``sd_chan_lc4t2``, ``sd_btp_lc2``, ``sd_tune_mix``, ``sd_dma_rest``, ``sd_mf_farrow``, ``sd_est_post_rotation_lc2uw4`` and ``sd_trk_gain`` come from them. The other rows come from earlier revisions, whose SDC timed the ports against ``vclk`` with one latency for both corners (early 0.338 ns, late 0.670 ns).

* ``sd_trk_gain``, ``sd_mf_farrow``, ``sd_map`` and ``sd_tune_mix`` pass every check of ``syn/pnr_check.py``, with 270, 575, 576 and 865 hold buffers (3.4 %, 3.4 %, 3.0 % and 4.3 % of their cells).
  Under the former SDC they took 352, 564, 771 and 975.
* ``sd_fe`` routes every net with no router DRC violation and no negative slack at either corner in each of its three runs, and ``syn/pnr_check.py`` fails each on hold buffers: 845 (8.4 % of 10,080 cells) in the first, 620 (6.9 % of 8,981) in the second, after its pipeline registers lost their enables, and 522 (5.8 %) in the third, the first with the ports timed at each corner's tree.
  Of the 620 buffers of the second run, about 240 sat on the 98 output ports and the rest on register pins. The split of the third was not traced.
* ``sd_chan_lc4t2`` routes every net with no router DRC violation and no negative slack at either corner, and fails on hold buffers only (1,998, 5.6 %).
  Its former run missed hold at the fast corner on ten output ports of ``o_lane`` (up to 0.069 ns), and this run has 0.179 ns there.
  The hold buffers at clock tree synthesis are the same as under the former SDC (1,923 against 1,922), so they do not sit on its ports.
* ``sd_btp_lc2`` (first run, RTL with the plan switch rule) and ``sd_est_post_rotation_lc2uw4`` (first run) route every net with no router DRC violation and no negative slack at either corner, and fail on hold buffers only: 5,998 (11.1 % of 54,177 cells) and 2,127 (5.9 % of 36,281). Where they sit was not traced.
* ``sd_dma_rest`` took 3,369 hold buffers at clock tree synthesis (12.8 %, against 4,024 under the former SDC), and global routing then stopped with congestion again, with overflow on every layer at an average usage of 10 to 40 % per layer (Metal2 11,562, Metal3 2,490, Metal4 18,876, Metal5 2,268). Where the congestion sits was not traced.
* ``sd_regs`` (RTL with the plan switch rule of this revision) routes every net with no router DRC violation and no negative slack at either corner, and fails on hold buffers only: 5,450 (34.3 % of 15,884 cells), 5,360 of them at clock tree synthesis.
  The run before (former SDC, fitted wire RC) took 7,925 at clock tree synthesis and stopped in global routing with an overflow of one on Metal5.
  An output driven straight from a flop still needs about 0.3 ns of delay at the fast corner, and about 0.5 ns with the flow's margin, because the minimum output delay of -0.3 ns and the hold uncertainty of 0.1 ns exceed a flop's clock-to-output delay of about 0.11 ns. sd_regs has 2,673 output bits, most of them register settings. Where the buffers of this run sit was not traced.
* The ports of every run laid out under this SDC are timed from the reference flop's arrival at the corner being timed. At each corner that arrival lies inside the range of the run's own tree, as ``syn/pnr_check.py`` checks, for example on ``sd_trk_gain`` 0.415 ns within 0.395 to 0.436 ns at the slow corner and 0.192 ns within 0.177 to 0.203 ns at the fast corner (``paths_port_in_<corner>.txt`` and ``paths_port_out_<corner>.txt`` of ``make pnr``, which show the expanded clock path to that flop in the worst hold path from an input and to an output).

The first six runs of this table took the first flop by name as the reference, which had a load and stayed in the design in each of them, and ``sd_btp_lc2`` took the first flop by name with a load.
The rule now prefers a flop that drives an output port, because in ``sd_chan_lc4t2`` the first flop by name fed only logic that the floorplan's dead logic removal takes away, and the timer stopped at the missing reference pin.

.. list-table:: Port clock at each corner (``make pnr``, ns)
   :header-rows: 1

   * - run
     - reference flop, slow
     - tree, slow
     - reference flop, fast
     - tree, fast
   * - ``sd_trk_gain``
     - 0.415
     - 0.395 to 0.436
     - 0.192
     - 0.177 to 0.203
   * - ``sd_fe``
     - 0.488
     - 0.463 to 0.504
     - 0.230
     - 0.206 to 0.241
   * - ``sd_mf_farrow``
     - 0.506
     - 0.491 to 0.562
     - 0.237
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

* ``sd_trk_lc2_rest`` (with the carrier loop's gear), ``sd_mf_lc2t3_rest`` and ``sd_det_lc2_uw32_rest`` were being laid out with the fitted wire RC at the end of this revision, and their rows give the hold buffers that clock tree synthesis and global routing had inserted by then.
  ``sd_trk_lc2_rest`` stays under 5 %, and ``sd_mf_lc2t3_rest`` and ``sd_det_lc2_uw32_rest`` are near 9 %.
  The cells of ``sd_trk_lc2_rest`` are those of its own flow synthesis, counted as ``syn/pnr_check.py`` counts them.
* ``sd_det_corr_lc2_uw32``, ``sd_est_post_lc2uw4_rest`` and ``sd_est_calc_lc2uw4_rest`` were in detailed routing under this SDC at the end of this revision, and their rows give the hold buffers that clock tree synthesis and global routing had inserted by then.
  Under the former SDC and the platform's wire RC the flow up to clock tree synthesis (its ``cts`` target, outside ``make``) had inserted 3,955 in ``sd_det_corr_lc2_uw32`` (10.5 %), 3,199 of them on the detector history's enable flops, against 4,092 at clock tree synthesis in this run.
* ``sd_dma_rest`` lost 492 flops in an earlier revision, and a proxy count of its hold endpoints fell from 4,477 to 4,068, nearly all of the difference on registers (``doc/units/dma.rst``, Hold buffers of sd_dma_rest).
* ``sd_mf_lc2t3_rest`` has not been through the flow since sd_mf dropped its copy of the descriptor and its pipeline copies of the ticket, the symbol number, the Farrow taps and the Gardner mid sample.
  Its figure on this revision is a proxy count: OpenSTA, outside ``make``, reads the netlist of ``make synth-sd_mf_lc2t3_rest`` at the fast corner with ``SYNTH_FAST_LIBS``, sets ``sd_clock_tree`` before reading ``syn/constraint.sdc`` and gives ``clk`` a source latency of 0.36 ns in place of the tree, and counts the endpoints with hold slack below 0.2 ns.
  The count fell from 2,531 on the RTL before those copies were removed to 2,034 (252 output ports, 1,073 register pins with a holding mux loop, 709 fed from another register, none from an input port or on an SRAM input), with 31,423 and 31,419 cells.
  It leaves out the skew of the tree and the wires, so the flow can count differently, and it gives no buffer count. On the netlist with the descriptor it counts 3,002 endpoints where the flow found 3,054 before repair, and at the flow's 1.26 buffers per endpoint the run would still be above 5 % (about 8 %, ``doc/units/mf.rst``, Hold endpoints of the reduced run).
* The wall times of this revision's runs were spent with two to three other runs and, for part of them, simulation on the same 8-core machine (load averages of 2 to 27).

Every run was synthesized with ``make synth-<run>`` on the RTL of this revision, one at a time on a machine shared with layout and simulation jobs, except ``sd_regs`` and ``sd_est_cubic_uw_lc2uw4``, whose RTL did not change since their last synthesis, and ``sd_fe`` and ``sd_tune_mix``, whose cells are those of their layout runs.
Each of these runs meets 15.625 ns at the slow corner after flow synthesis, before layout, with a worst setup slack of at least 2.848 ns after ``repair_design``, the figure of ``sd_det_lc2_uw32_rest`` before the history moved.
Synthesized again after the history moved, ``sd_det_lc2_uw32_rest`` had 3.512 ns and ``sd_det_corr_lc2_uw32`` 3.883 ns.
The rows of ``sd_tune_rest`` and ``sd_det_lc2_uw32_rest`` come from ``make synth-sd_tune_rest`` and ``make synth-sd_det_lc2_uw32_rest`` on the RTL in which the two units keep only the descriptor fields that are read (``tune.rst``, Descriptor store, and ``det.rst``, Descriptor queue), with 6.118 ns and 3.180 ns.
The rows of ``sd_est_lc2uw4_rest``, ``sd_est_calc_lc2uw4_rest`` and ``sd_est_post_lc2uw4_rest`` come from ``make synth-<run>`` on the RTL in which sd_est keeps only the descriptor fields it reads (``est.rst``, Estimator), with 4.375, 3.981 and 6.716 ns.
``sd_trk_lc2_rest`` is 47,791 cells against 81,477 for ``sd_trk_lc2`` (synthesized in an earlier revision), although ``sd_trk_gain`` holds only 8,217 of those.
In ``sd_trk_lc2`` ABC maps the top module with about 21,800 more buffers, and the flow removes the buffers of synthesis at global placement in any case.

Detector history
^^^^^^^^^^^^^^^^

The history of ``sd_det`` (``sd_det_hist``) was laid out on its own in an earlier revision, as ``sd_det_hist_lc2_uw32`` (10,771 cells).
That run routed with no router DRC violation, but it took 4,853 hold buffers (45 %), and with extracted parasitics it missed hold at the fast corner by 0.046 ns (``make pnr``), which was not traced.
Its window was a set of output ports, so the platform's wire RC (Parasitic estimates) may be the cause here as well, but that run was not analysed again.
Its window to the correlator (576 bits in the reduced form) was a set of output ports, each timed against the late latency of ``vclk``.
The history now sits inside ``sd_det_corr``, which reads the window, and the window and leaving-sample registers load on every clock without an enable (``doc/units/det.rst``, Pipeline).

We ran the flow up to clock tree synthesis once for ``sd_det_corr_lc2_uw32`` (its ``cts`` target, outside ``make``, on one core).
It inserted 3,955 hold buffers, 10.5 % of the 37,571 cells of its flow synthesis.
We then read the database after clock tree synthesis in OpenROAD and followed each chain of hold buffers to the flops and output ports that it reaches through at most two further cells.
A chain that reaches several kinds is counted in the first row that it reaches.

.. list-table:: Hold buffers of ``sd_det_corr_lc2_uw32`` at clock tree synthesis, by endpoint
   :header-rows: 1

   * - endpoint
     - hold buffers
     - endpoints reached
   * - history flops
     - 3,199
     - 2,304 of 2,304
   * - window flops
     - 293
     - 397 of 558
   * - output ports
     - 145
     - 115
   * - other correlator registers
     - 291
     - 325
   * - none within two cells
     - 27
     -
   * - all
     - 3,955
     -

The buffers sit on register pins, not on ports.
Every history flop has at least one, about 1.4 on average, and the history's buffers alone are 8.5 % of the run's cells.
Each history flop holds its value through a mux from its own output, and its shift path from the flop before it passes only the clear gate and that mux.
Of the history's 3,199 buffers, 2,221 sit on chains that lead from a flop back to its own mux, and 872 between the mux and the D pin, where they serve the self loop and the shift path together.
The output ports take 145 buffers (3.7 %), 49 of them on chains that also return to the output register's own mux.
The window register has no self loop, but in the reduced form its path from a history flop through the row read is two cells long, so 293 buffers remain on it.
The other correlator registers are its stage registers (sums of eight, squares, magnitudes and outputs), nearly all loaded under the stage enables, and 237 of their 291 buffers sit on their self loops.

The joined run therefore stays above 5 %, and without the history's buffers it would take 756 (2.0 %).
Clock gating would remove the self loops but not the shift paths, which would then pass the clear gate only.
A history written in place (one word per item at a write pointer of its carrier and phase, with the row rotated at the read) has no shift path, so together with clock gating it would need no hold buffer in the history.
Without clock gating it would still need about one buffer per flop for the self loops, and we estimate the rotation at six levels of two-input muxes over the 1,152-bit row (about 6,900 per lane at the chip's size), so it is not built.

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
``GATE_TEST=smoke`` runs ``top_smoke``, the QPSK-only test of the earlier runs below.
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

``gate-chip-top`` runs the top-level test of ``gate-top`` (``GATE_TEST``) on the same whole-chip netlist, read from ``$(WHOLE)/sd_bdm.v`` (``run_top.sh`` with ``sd_bdm=`` and no unit netlist).
No RTL is compiled but the packages, which the testbench imports.
The cells are inlined with ``--two-state`` as for ``gate-top``, and the SRAM macros are the PDK's functional models.
The lane tap is left out of the testbench, because the netlist has no ``sd_lane`` to bind it into, so the tests that read the tap cannot run on the chip netlist.
``GATE_DRY_RUN=1`` writes and prints the file list and stops before the cells are inlined.
To run it on the netlist of another synthesis run, ``SYNTH_BUILD`` names that run's folder (``make gate-chip-top SYNTH_BUILD=<folder>``).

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
So does the netlist of ``sd_est`` with its post-processing split into steps and the block cross products weighted (260,734 cells buffered, the netlist of run D below), compiled in 35 s with 2.24 GB and run in 27 s with 0.80 GB.
The inlined form (``GATE_INLINE=1``) passed the same check on the previous revision's netlists and was not run again.
Earlier, the one finding of this check was ``o_wlast`` of ``sd_dma``, which stays unknown after reset while ``o_wvalid`` is low.
AXI allows that, so the check treats ``o_wlast`` as write payload.

``make gate-chip`` passes on this revision's whole-chip netlist (2,795,278 cells before buffering, both lanes): every checked output is known at the end of reset and on every clock after it, and both APB reads return the reset values (``ID`` 0x53440100, ``STATUS`` 1).
Icarus compiled it in 727 s with a peak of 5.68 GB and ran it in 145 s with 1.87 GB.
The joined chip of the end of this revision (2,830,820 cells, The whole design below) passes the same check, compiled in 311 s with a peak of 5.73 GB and run in 81 s with 1.89 GB.
The joined chip of ``make synth`` after ``sd_est_post`` was split and the header was cut (2,758,614 cells, the netlist of run F) passes it too, compiled in 328 s with a peak of 5.72 GB and run in 83 s with 1.89 GB.
On the unit netlists of that run, ``make gate-reset`` passes for all twelve (every unit and the second lane's ``sd_tune``).

.. list-table:: Top-level test on netlists (``make gate-top``, ``top_smoke``), the other units from RTL, earlier builds (``-j 4``, with Verilator's default output groups)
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

The large units were then run one build at a time, with the C++ split and compiled file by file with three jobs, each beside the RTL of every other unit.
Their netlists are those of ``make synth-<unit>`` on this revision, from sources that the later narrowing of the burst header did not touch.
Run D is on the sources after ``sd_est_post`` was split into its steps and the block cross products were weighted, with the rest of the design in RTL of the same revision.
Cells are counted in the buffered netlist that the run reads.
The machine was shared with three layout runs and other builds (load average 17 to 33 on 8 cores), which accounts for most of the spread in build time.

.. list-table:: Top-level test on netlists, split C++ with three compile jobs (``make gate-top GATE_UNITS=<unit>``, ``top_smoke``)
   :header-rows: 1

   * - run
     - units from netlists
     - cells
     - Verilation
     - C++ compile (largest process, all processes)
     - test
     - result
   * - A
     - sd_chan
     - 292,720
     - 494 s, 1.64 GB
     - 1,314 s, 0.50 GB, 1.23 GB
     - 224 s, 16 MB
     - pass
   * - B
     - sd_mf (both lanes)
     - 295,855
     - 732 s, 2.65 GB
     - 1,537 s, 0.51 GB, 1.20 GB
     - 460 s, 23 MB
     - pass
   * - C
     - sd_det (both lanes)
     - 362,686
     - 438 s, 3.03 GB
     - 890 s, 0.50 GB, 1.23 GB
     - 124 s, 20 MB
     - pass
   * - D
     - sd_est (both lanes)
     - 260,734
     - 299 s, 2.75 GB
     - 593 s, 0.51 GB, 1.14 GB
     - 110 s, 23 MB
     - pass

Each run wrote and checked 100 records (100 detected, none missed or dropped, no bit error in 31,756), with no error from the environment, the scoreboard or the bus checkers.

Between them, the runs have taken every unit from its netlist at least once, and the lane units in both lanes.
The other seven units ran together in the earlier builds, on the netlists of the full ``make synth``, before the burst header was narrowed in ``sd_trk``, ``sd_map`` and ``sd_dma``, and were not run again.
Runs A to D carried QPSK only.

Run E is the build of run A with ``gate_mix`` (``make gate-top GATE_UNITS=sd_chan GATE_JOBS=2``, the same ``sd_chan`` netlist of 292,720 cells, the rest of the design in RTL of this revision).
Verilation took 175 s and 1.65 GB, and the C++ compile with two jobs 795 s (0.51 GB in the largest process, 0.98 GB in all).
``gate_mix`` passed in 12.6 s with 16 MB: 12 records, 12 detected with no bit error in 1,536, and every modulation with both LLR widths in both lanes.
``top_smoke`` passed on the same build in 42 s.
Apart from the run of ``sd_regs`` and ``sd_btp`` below, ``gate_mix`` has not been run with any other unit netlist.

``make gate-chip-top`` passes ``gate_mix`` on the whole chip's netlist (run F).
The netlist is that of ``make synth`` on the RTL after ``sd_est_post`` was split and the header was cut, the run whose figures are given under The joined chip above, and the testbench is that of ``gate_mix``.
Two later changes of ``sd_est_post`` (the two-adder weighting of the frequency step and the narrower words of the rotation step) are not in that netlist, and each was proved equal to the RTL before it, register for register, with Yosys' ``equiv_induct``.
The file list holds the fourteen packages of the RTL and no other RTL file, the inlined netlist, the SRAM models and the testbench without the lane tap, which has no ``sd_lane`` module to bind to in the netlist.

.. list-table:: Whole-chip top-level test in Verilator (run F, ``make gate-chip-top GATE_JOBS=2``)
   :header-rows: 1

   * - step
     - wall time
     - peak memory
   * - inlining (``inline_cells.py --two-state``, 1,033,209 cells, 696,230 buffers dropped)
     - 88 s
     - 0.80 GB
   * - Verilation
     - 1,441 s
     - 13.9 GB
   * - C++ compile, two jobs
     - 2,187 s
     - 1.85 GB in all
   * - ``gate_mix``
     - 331 s
     - 76 MB

``gate_mix`` wrote and checked 12 records, all detected, with no bit error in 1,536 and no error from the environment, the scoreboard or the bus checkers, and carried pi/2-BPSK, QPSK and 8PSK with 4-bit and 6-bit LLRs in both lanes.
The build ran on the shared machine beside a layout run and CI, and Verilator's own peak of 13.9 GB sets the memory the build needs.

Run G repeats run F on the whole-chip netlist of the later ``make synth`` above (The whole design), in which ``inline_cells.py --two-state`` inlined 1,002,659 cells and dropped 672,423 buffers.
Verilation took 1,198 s and 13.5 GB, the C++ compile with two jobs 1,329 s (2.1 GB in all processes), and ``gate_mix`` 206 s and 74 MB.
``gate_mix`` wrote and checked 12 records, all detected, with no bit error in 1,536, and every modulation with both LLR widths in both lanes.
On the netlists of the same run ``make gate-reset`` passes for all twelve unit netlists, and ``make gate-chip`` passes on the whole chip (Icarus compile 86 s and 5.6 GB, run 42 s and 1.8 GB).

The netlists of ``make synth-sd_regs`` and ``make synth-sd_btp`` on commit ce0a64c of main (Plan switch rule, below) were checked on their own, with the rest of the design in RTL of the same commit.
The buffered netlists hold 15,904 cells (``sd_regs``) and 152,090 cells and 3 macros (``sd_btp``).

.. list-table:: ``sd_regs`` and ``sd_btp`` from their netlists, commit ce0a64c
   :header-rows: 1

   * - make target
     - step
     - wall time, peak memory
     - result
   * - ``make gate-reset GATE_X_UNITS="sd_regs sd_btp"``
     - ``sd_regs``, Icarus compile and run
     - 3.2 s, 0.18 GB and 1.5 s, 0.07 GB
     - pass
   * -
     - ``sd_btp``, Icarus compile and run
     - 13 s, 1.30 GB and 11.5 s, 0.46 GB
     - pass
   * - ``make gate-top GATE_UNITS="sd_regs sd_btp" GATE_JOBS=2``
     - Verilation
     - 89 s, 1.14 GB
     -
   * -
     - C++ compile, two jobs
     - 240 s, 0.50 GB (0.95 GB in all)
     -
   * -
     - ``gate_mix``
     - 4.5 s, 12 MB
     - pass

Both units leave reset from X with every control output known at the end of reset and on each of the 64 clocks after it.
The data of ``o_win`` in ``sd_regs``, and of ``o_open``, ``o_ticket`` and ``o_win`` in ``sd_btp``, stay unknown while their valid is low, and are only reported.
``gate_mix`` wrote and checked 12 records, all detected, with no bit error in 1,536, no error from the environment, the scoreboard or the bus checkers, and every modulation with both LLR widths in both lanes.
The whole ``make gate-top`` took 346 s on the shared machine, beside three layout runs and other simulations.
``gate_mix`` writes ``PLAN_SWITCH`` once, to start its plan, so no request meets a pending switch in this run.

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
* ``sd_trk`` and ``sd_map`` carry a one-bit tag down their pipelines. ``sd_trk`` keeps the burst header in a two-entry FIFO, and ``sd_map`` passes on the header that ``sd_trk`` holds.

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

``make synth`` was run again on the RTL after ``sd_est_post`` was split into its step modules and the burst header was cut (``JOBS = 3``, 90 min on the shared machine, 6.1 GB at most, before the two-adder weighting of the frequency step).
``sd_est`` is 260,317 cells and 15,705 flops with a worst setup slack of 3.232 ns, and the worst unit is now ``sd_det`` at 2.098 ns.
The joined chip is 2,758,614 cells, 195,034 flops and 37.5 mm2 of standard cells with 61 macros (4.8 mm2), with a worst setup slack of 3.028 ns in ``sd_trk`` over 198,211 endpoints, none failing.
The joined chip has more slack than ``sd_det`` alone, because the worst path of ``sd_det`` starts at an input port, which the unit's run times with a quarter of the period outside the unit.

An earlier single flow run of the whole ``sd_bdm`` (``ABC_AREA = 1``) was stopped after 2 h 15 min before ABC, and the unit-by-unit run of the previous revision did not reach the join.

``make synth`` was run once more on this revision's RTL before the carrier loop's gear and the narrower descriptor stores and pipeline trims of ``sd_tune``, ``sd_det``, ``sd_est``, ``sd_mf`` and ``sd_dma`` (``JOBS = 2``, 67 min beside three layout runs).
The joined chip is 2,678,448 cells, 190,252 flops and 36.8 mm2 of standard cells with 61 macros (4.8 mm2), with a worst setup slack of 2.377 ns over 193,284 endpoints, none failing, on a path inside ``sd_btp_fetch`` from ``sel_ptr_r`` into ``o_cand``.
The worst unit after ``repair_design`` is ``sd_det`` at 2.006 ns, whose worst path starts at an input port.
Before ``repair_design`` the netlist of ``sd_btp`` misses 15.625 ns on 6 endpoints by up to 0.143 ns, and after it has 2.377 ns.

Plan switch rule
^^^^^^^^^^^^^^^^

``sd_regs`` and ``sd_btp_frame`` give a ``PLAN_SWITCH`` request no effect when it meets a pending switch or the clock of the switch.
Both units were synthesized again on commit ce0a64c of main, with the SDC that times the ports from the reference flop.
The SDC loads without an error or a warning in OpenSTA (``syn/sta.tcl``) and in OpenROAD (``syn/buffer_sta.tcl``), and ``check_setup`` lists no unconstrained endpoint and no port without a delay.
Before clock tree synthesis the reference flop's arrival is the ideal edge, so the paths from and to the ports carry the 3.906 ns external delay from that edge.

.. list-table:: ``sd_regs`` and ``sd_btp`` on commit ce0a64c (slow corner, 15.625 ns)
   :header-rows: 1

   * - unit
     - make target
     - cells
     - flops
     - cell area (um2)
     - macros (um2)
     - slack unbuffered / buffered (ns)
     - buffers of ``repair_design``
     - wall time
   * - sd_regs
     - ``make synth-sd_regs``
     - 15,884
     - 2,764
     - 281,678
     - 0
     - 9.184 / 9.044
     - 20
     - 40 s
   * - sd_btp
     - ``make synth-sd_btp``
     - 151,895
     - 14,583
     - 2,108,486
     - 3 (578,381)
     - -0.143 / 2.377
     - 195
     - 199 s

The worst path of ``sd_regs`` runs from ``i_paddr`` into the read data register ``prdata_r``.
Before buffering, ``sd_btp`` misses 15.625 ns on 6 endpoints by up to 0.143 ns (total -0.821 ns), on paths inside ``sd_btp_fetch`` from ``sel_ptr_r[15]``, whose 343 loads are unbuffered, into ``o_cand``.
After ``repair_design`` the same path has 2.377 ns and no endpoint fails.
``sd_btp`` had the same slacks in the ``make synth`` run above.

Layout
^^^^^^

No run of ``syn/runs.txt`` has been laid out yet, so the layout columns of the table of runs read "not run".
The earlier runs were made with whole units of up to 76,000 cells and reduced forms of up to 88,000, and with the SDC before the virtual clock, when hold had the setup uncertainty of 0.3 ns.

* ``sd_fe`` (previous revision, whose ``sd_fe`` RTL this revision does not change) routed every one of its 11,569 nets with no router DRC violation, with setup slack 5.953 ns at the slow corner and 10.192 ns at the fast corner and hold slack 0.556 ns and 0.037 ns (11,568 cells, 43 minutes).
  ``syn/pnr_check.py`` passed on it as it then was.
* At clock tree synthesis ``sd_regs`` took 4,861 hold buffers, ``sd_map`` 4,876, ``sd_chan_lc4t2`` 4,188, ``sd_trk_lc2`` 7,039 and ``sd_tune`` 17,592, that is 9 % to 31 % of their cells, while ``sd_dma`` took 365 (0.5 %).
  The present check fails a run above 5 %.
* ``sd_map``, ``sd_regs`` and ``sd_chan_lc4t2`` passed global routing with no overflow and did not finish detailed routing within the session (``sd_map`` had 21,918 violations after the first pass).
  ``sd_tune``, ``sd_dma`` and ``sd_trk_lc2`` were stopped in global routing after 2 to 2.5 hours to give the machine to the smaller runs.
* The setup slack of ``sd_dma`` after clock tree synthesis was 0.01 ns, on a path inside the AXI side from the count of its completion FIFO (``u_comp_fifo``) into ``act_offset_r``, where the buffered netlist before layout had 4.447 ns, so placed wires took most of the margin on that path.
  ``sd_dma_axi`` is now a run of its own.

Arithmetic depth
^^^^^^^^^^^^^^^^

The word-level check (``syn/arith.ys`` and ``syn/arith_paths.py``, part of ``make synth``) was run on this revision's whole design, as it stood when the run above started (before the wrap-safe compares of ``sd_btp``), and finds no chain through more than one multiply or 32-bit add.
The earlier revision had 17 such chains, in ``sd_fe``, ``sd_det``, ``sd_est``, ``sd_mf``, ``sd_trk``, ``sd_tune``, ``sd_btp`` and ``sd_chan``, and each was split into stages in the RTL.
