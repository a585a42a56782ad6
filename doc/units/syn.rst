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

Units of up to 40,000 cells are laid out whole: ``sd_fe``, ``sd_regs`` and ``sd_map``.
The other units are 74,000 to 654,000 cells, and routing takes about an hour per 30,000 cells on this machine, so they are not laid out by ``make pnr``.
They cannot be laid out at reduced sizes either, because the sizes of the package do not scale them.
With ``LANE_CHANNELS = 2`` and ``LANE_CH_W = 1``, ``sd_chan`` no longer elaborates (its FFT emits channels as a 3-bit bit-reversed phase), and neither does ``sd_tune`` (its dispatch table has 8 fixed slots).
The lane schedule of 8 channels per lane at 64 MHz is built into ``sd_chan`` and ``sd_tune``, so a smaller lane would change the structure rather than shrink it.
``UW_MAX_LEN`` is tied to the unique-word lengths of 32, 48 and 64 symbols in ``sd_det``, and ``NUM_CARRIERS`` and ``NUM_LANES`` fix the carrier numbering.

Gate-level checks
-----------------

``make gate`` runs after ``make synth`` and outside CI.

* Icarus Verilog 13 simulates each unit netlist of ``make synth`` (``GATE_X_UNITS``, all eleven by default) with the PDK's Verilog cell models (``-gno-specify``) and the functional models of the SRAM macros (``FUNCTIONAL``), from an all-X start.
  ``dv/gate/unit_reset.py`` writes the testbench from the unit's ports.
  The inputs are held at zero, reset is held for 16 clocks and the unit then runs for 64 clocks.
  The check fails if a control output is unknown at the end of reset or on any clock after it.
  Control outputs are every one-bit output, the valid bit of every port whose struct begins with ``valid`` (each element of a packed array), and every other plain vector except the payload of the AXI address and write channels.
  Data outputs may stay unknown while their valid is low, and are only reported.
* Verilator runs one top-level test (``GATE_TEST``, ``smoke`` by default) with the units in ``GATE_UNITS`` taken from their buffered netlists and the other units from RTL (``dv/gate/run_top.sh``).
  Verilator drops the specify blocks of the PDK's cell models, which leaves their delayed clock and data nets undriven, so the cells are modelled here by the functions of the Liberty file, written out by Yosys.
  The testbench runs in two-state logic, so this run checks function, and the X check above is left to Icarus.

``make gate-chip`` runs the reset check on the whole-chip netlist (``dv/gate/tb_reset.sv``), with the same stimulus at the ports of ``sd_bdm`` and two APB reads after reset.
It checks ``o_prdata``, ``o_pready``, ``o_pslverr``, ``o_awvalid``, ``o_wvalid``, ``o_wlast``, ``o_bready``, ``o_irq`` and ``o_carrier_active``.
Icarus's compiler needs about 10 KB per cell (310 MB for the 34,000 cells of ``sd_map``), so the chip of about 3.6 million cells needs some 35 GB and does not fit on this machine.
The unit checks are the largest that run here, and the glue of ``sd_bdm`` and ``sd_lane`` is not simulated at gate level.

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
     - 32 x 115, 32 x 64
     - 2 each
     - flops
   * - ``sd_tune`` NCO phase
     - 8 x 32
     - 2
     - flops

In all, 6 1P 1024x64, 34 2P 64x32 and 8 2P 256x32 macros.

The 2P 64x32 macro has no bit mask, so a 64-word ``sd_ram_tp`` must write whole words.
The 2P macros have no collision logic either, so a read of the word being written in the same clock would return an undefined value on silicon, where the model returns the old word.
Both rules are concurrent assertions in ``sd_ram_tp``, and no unit test trips them.
The mapping was compared with the flop model in Icarus against the PDK's functional macro models (random traffic, masked writes, several rows and columns), and the read data matched cycle for cycle.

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

The figures below were measured by ``make synth`` (units run one by one, slow corner, 15.625 ns). The RTL of several units changed while it ran, so a unit's row is for the sources at the time its run started.
Cells and area are for one instance, so the lane units (``sd_tune`` to ``sd_map``) appear twice in the chip.
Area is standard-cell area only, and the macro column gives the Liberty area of the unit's SRAM macros.

.. list-table:: Cells, area and slack per unit (``make synth``)
   :header-rows: 1

   * - unit
     - cells
     - flops
     - cell area (um2)
     - macros (um2)
     - worst setup slack (ns)
     - failing endpoints
   * - sd_fe
     - 9,430
     - 505
     - 116,438
     - 0
     - 8.99
     - 0
   * - sd_chan
     - 316,212
     - 11,880
     - 3,383,199
     - 0
     - -31.56
     - 2,460
   * - sd_tune
     - 73,726
     - 8,651
     - 1,109,978
     - 16 (841,934)
     - 6.86
     - 0
   * - sd_mf
     - 351,022
     - 18,934
     - 4,579,614
     - 0
     - 2.79
     - 0
   * - sd_det
     - 654,442
     - 48,517
     - 7,773,856
     - 0
     - -333.03
     - 44,247
   * - sd_est
     - 223,719
     - 13,194
     - 2,965,862
     - 2 (527,892)
     - 0.55
     - 0
   * - sd_trk
     - 104,762
     - 4,675
     - 1,292,771
     - 0
     - 2.56
     - 0
   * - sd_map
     - 33,847
     - 3,554
     - 494,061
     - 0
     - 5.80
     - 0
   * - sd_btp
     - 188,604
     - 17,330
     - 2,514,234
     - 2 (527,892)
     - -55.81
     - 358
   * - sd_dma
     - 166,844
     - 22,535
     - 2,732,490
     - 10 (875,375)
     - 3.14
     - 0
   * - sd_regs
     - 16,126
     - 2,905
     - 287,863
     - 0
     - 9.08
     - 0

The three failing units fail on unbuffered nets of very high fanout, which the netlist has before placement.
The delay of such a net comes from extrapolated Liberty tables, so the slack is not a measure of logic depth, and their timing is open until a buffered netlist is timed.

.. list-table:: Worst path of the failing units (``make synth``)
   :header-rows: 1

   * - unit
     - start, end
     - slack (ns)
     - net that dominates
   * - sd_det
     - ``i_item[68]`` to ``u_hist/o_window[686]``
     - -333.03
     - ``i_item[68]``, fanout 16,433 (92.8 ns), then 2,079
   * - sd_btp
     - ``u_fetch/c5[0]`` to ``u_fetch/errors_r[14]``
     - -55.81
     - ``u_fetch/c5[0]`` and ``c5[1]``, fanout 1,228 each (49.4 ns)
   * - sd_chan
     - ``u_poly/o_valid`` to ``u_mac/product_r[0][351]``
     - -31.56
     - ``u_poly/o_valid``, fanout 2,091 (34.2 ns), ``u_mac/valid_r[0]`` 1,172

The eight other units meet setup with the same unbuffered netlist.
The tightest are ``sd_est`` (0.55 ns, ``u_calc/u_post/p_count_r[0]`` to ``xm_ii_r[49]``), ``sd_trk`` (2.56 ns, to ``s10_tan_re_r[37]``) and ``sd_mf`` (2.79 ns).
Hold at the slow corner fails by up to 0.96 ns, mostly on flops that drive an output port directly, where the SDC asks for 0.3 ns of hold beyond the 0.3 ns uncertainty.
Hold is a layout figure (fast corner, propagated clocks) and is not judged here.
Paths between units, paths from ``i_rst_n``, the whole design in one run and the fast corner were not timed.

The word-level check found 17 chains through two counts or more.
Most are sums of three terms of 32 bits or more in one expression, which may synthesize to one carry-save stage and one adder.

.. list-table:: Arithmetic chains over budget (``make synth``, lane 0 shown)
   :header-rows: 1

   * - unit
     - source line
     - chain
   * - sd_fe
     - sd_fe.sv:92
     - three 32-bit adds in the DC loop recursion (count 3)
   * - sd_det
     - sd_det_corr.sv:167-168, sd_det_power.sv:62
     - two adds of 43 to 44 bits, an add and a subtract of 38 bits
   * - sd_est
     - sd_est_calc.sv:152
     - two subtracts of 46 to 47 bits
   * - sd_mf
     - sd_mf_loop.sv:399-400
     - 53-bit multiply then 54-bit add
   * - sd_trk
     - sd_trk.sv:242-243, sd_trk.sv:604
     - three-term sums of 33 bits, two 32-bit adds into ``theta_r``
   * - sd_tune
     - sd_tune_mix.sv:263-266
     - three-term sums of 33 bits
   * - sd_btp
     - sd_btp_fetch.sv:195-196, sd_btp_frame.sv:59 and 210
     - adds of 46 to 47 bits, two 32-bit subtracts
   * - sd_chan
     - sd_chan_fft_stage.sv:179-180
     - three-term sums of 33 to 34 bits after the twiddle products
