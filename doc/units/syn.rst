Synthesis
=========

``make synth`` synthesizes the units with the stock OpenROAD flow and times each netlist with OpenSTA at the slow corner (1.08 V, 125 C).
It runs outside CI and writes everything under ``build/synth``.
The flow reads the RTL through Yosys's slang frontend with ``SYNTHESIS`` defined, so the RAM wrappers build on the IHP SRAM macros and the assertion blocks drop out.
The configuration is ``syn/config.mk`` with the constraints in ``syn/constraint.sdc``, and the same pair is meant for the layout run (``SD_TOP`` picks the top, ``sd_bdm`` by default).

The whole design did not finish synthesis in 20 minutes on this machine, because the flow maps the modules with ABC one after another.
``make synth`` therefore runs the eleven units one by one from the same config and SDC, in parallel (``syn/synth_unit.sh``).
Each unit is timed on its own, with the port delays of the SDC standing in for its neighbours, so paths between units and the glue in ``sd_bdm`` and ``sd_lane`` are not timed.
A lane unit is synthesized once and stands for both lanes.

Flow
----

Synthesis keeps the hierarchy (``SYNTH_HIERARCHICAL = 1``), so a run of ``sd_bdm`` can still be broken down per module.
Yosys runs with ``-noabc -nofsm`` for its generic passes and maps to the SG13G2 cells with ABC at the end, as the flow does.
FSM extraction runs once, in the first hierarchical pass.
A second run of it in Yosys 0.69 leaves flops with unconnected outputs in ``sd_est_post`` and then crashes ``opt_clean``, so the second pass is given ``-nofsm``.

The flow refuses memories over ``SYNTH_MEMORY_MAX_BITS``, 4,096 bits by default.
We raise it to 32,768 bits because the correlator history in ``sd_det`` (8 x 4,096 bits per lane) is read in parallel and is flops by design.

Static timing reads the standard cells and the macros at the slow corner and uses ideal clocks and no wire load, because nothing is placed yet.
Paths from ``i_rst_n`` are not timed here, because the reset net is unbuffered before placement.
The layout flow times them.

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

``make synth`` fails when a tool, a Liberty file or a report is missing, or when a report cannot be parsed.
It does not fail on negative slack: it measures and lists the paths.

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
