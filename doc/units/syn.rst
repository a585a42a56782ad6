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
