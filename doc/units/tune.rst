sd_tune: carrier tuner
======================

sd_tune moves each carrier of a lane to 0 Hz with its own NCO and decimates it by 2^d with a cascade of up to four halfband filters, so that sd_mf sees 2.5 to 5 samples per symbol.
One instance serves the eight channels of a lane.
The instance parameter ``LANE`` gives the lane, and an output item of channel k carries carrier {LANE, k}.

We work in fixed blocks of 8 channel samples (1 us) per carrier at every rate.
Samples are collected per channel into a ping-pong buffer, and a full block is queued.
Every 8 clocks one queued block is taken and runs through the mixer and the halfband stages at one sample per clock.
The state of the carrier (NCO phase, four pairs of halfband delay lines) is loaded from per-lane state RAMs into working registers before the block needs it and written back while the next block runs.
One MAC engine computes every halfband output of the lane, at most one per clock.

Normal operation
----------------

* **Collection.**
  A channel sample is taken when its channel's ``i_feed`` and ``i_active`` bits are both high.
  It is written with its marker bit into the current half of its channel (ping and pong are separate 64 x 33 two-port macros, addressed by channel and index).
  The eighth sample completes the block, which joins the ready queue (16 entries), and the channel moves to the other half.
  A half is busy from completion until its last sample is read.
* **Slots.**
  A free-running 3-bit phase divides time into slots of 8 clocks.
  In the last clock of a slot the head of the ready queue is dispatched, so a block starts at phase 0.
  Blocks of a carrier are processed in arrival order, and the lane input (one sample per clock, each channel once per 8 clocks) completes at most one block per 8 clocks on average, so the engine keeps up with all eight carriers at d = 0.
* **Mixer.**
  The NCO adds nco_freq (signed 0.32 cycles per channel sample) per processed sample and multiplies by exp(-j 2 pi phase), so a carrier at +f moves to 0 Hz.
  The phase advances only with samples that are taken, so a feed gap does not advance it.
* **Halfband stages.**
  Stage s runs when d >= s, with inputs 8, 4, 2 and 1 per block for s = 1 to 4.
  Each stage is kept in polyphase form: an odd-phase line O[0..7] and an even-phase line E[0..3].
  Output m is taken at odd input 2m + 1 and is sum h[k] x[2m + 1 - k] over the 15 taps, which the engine forms from four symmetric pairs and the centre tap E[3].
  Stage 4 gets one input per block, so its input parity is part of the state and it delivers an output every second block.
* **State.**
  A stage uses its working lines during a fixed window of 8 clocks per block.
  A swap buffer of the same size sits beside the working set.
  In the clock before a window the two exchange contents, the old block's lines go to the RAM from the swap buffer in six clocks, and the next block's lines arrive from the RAM into the swap buffer behind them.
  When the previous slot ran the same carrier the lines simply continue, and when the carrier was swapped out one slot earlier its lines are taken back from the swap buffer, because the RAM copy would be stale in both cases.
  Stages that the block does not use are neither read nor written.
* **Output.**
  Final results of the engine and d = 0 samples from the mixer go through an 8-entry queue to the ``o_item`` register, because a d = 0 block can meet results of older blocks in the same clock.
  Items of one carrier leave in time order and at 8/2^d Msps on average.

Block timing
^^^^^^^^^^^^

Clocks are counted from the first clock (phase 0) of the block's slot.

.. list-table::
   :header-rows: 1

   * - clock
     - step
   * - 2
     - NCO phase read (not for a continuing or initialized carrier)
   * - 4 to 11
     - NCO steps, phase of sample k in clock 4 + k
   * - 6 to 13
     - block buffer reads, the half is free after clock 13
   * - 10 to 17
     - mixed samples, stage 1 window, stage 1 issues in clocks 11, 13, 15, 17
   * - 12
     - NCO phase store
   * - 16 to 23
     - stage 2 window, issues in clocks 18 and 22
   * - 23 to 30
     - stage 3 window, issue in clock 28
   * - 33 to 40
     - stage 4 window, issue in clock 40
   * - issue + 5
     - engine result (to the next stage, or to the output queue)

The issue clocks of blocks in consecutive slots fall on distinct phases (stage 1 odd, stage 2 at 2 and 6, stage 3 at 4, stage 4 at 0), so the engine never gets two requests.
Stage s reads the next block's state in the six clocks from its window start minus 9, which is never earlier than the dispatch of that block.

Fixed-point formats
-------------------

.. list-table::
   :header-rows: 1

   * - signal
     - format
   * - channel sample, output item
     - 16-bit signed I and Q, input LSB
   * - NCO phase
     - 32-bit, cycles x 2^32
   * - sine table
     - 128 entries of a quarter wave at bin centres, unsigned 0.17
   * - sin and cos
     - signed 1.16 (18 bits), table value plus first-order Taylor step from the bin centre
   * - mixer output, delay lines
     - signed 18 bits, 1/2 input LSB, one bit of headroom
   * - halfband coefficients
     - signed 18 bits, 2^-18, centre tap 1/2
   * - engine sum
     - 39 bits, 2^-18 of the line format

Rounding adds half an LSB and truncates (round half up).
The mixer rounds to the line format and cannot overflow it.
An engine result that feeds the next stage is rounded and saturated to the line format, and a final result is rounded directly from the full sum to the output LSB and saturated to [-32768, 32767].
A d = 0 sample is rounded from the line format to the output and saturated.

The coefficients come from ``rtl/tune/gen_tune_tables.py``, which writes ``rtl/tune/sd_tune_coef_pkg.sv``.
It is an equiripple design with passband edge 0.135 and stopband edge 0.365 of the stage input rate.
With the quantized values h0 = h14 = -1189, h2 = h12 = 5883, h4 = h10 = -19531 and h6 = h8 = 80309 (x 2^-18), the passband ripple is 0.0043 dB and the stopband is 66.2 dB down.
At 2.5 samples per symbol the band that folds onto the occupied band ``|f| <= 0.675 Rs`` is the stopband of the last stage, so the alias rejection of the cascade is 66 dB by design.

State RAM
---------

Each stage has one two-port macro of 64 words of 74 bits (channel x 8 + word, words 0 to 5 used).
Word w holds entries 2w and 2w + 1 of the list O[0..6], E[0..3], parity, each as marker bit and 18-bit I and Q.
O[7] is not stored, because it is dead after an output.
The NCO phases sit in a two-port macro of 8 x 32.
Together with the two block buffer halves the lane uses seven macros, all behind ``sd_ram_tp``.

Registers and enables
---------------------

SG13G2 has no flop with an enable, so a register that holds its value loops through a mux from its own output, and that short path takes a hold buffer in layout.
A register of the tuner loads in every clock only where its inputs stand still while its stage is idle, so it changes in exactly the clocks it changed with an enable.
Every other register keeps its enable.

.. list-table::
   :header-rows: 1

   * - registers
     - kind
     - enable
   * - engine stages after the pre-add (``prod_r``, ``pair_sum_r``, ``sum_r``, the centre tap copies, ``result_*``), engine tag stages 2 to 5
     - pipeline fed by the stage before, which changes only in the clock after it loads
     - none
   * - block read index and half, two stages (``rd_pipe_*``)
     - pipeline fed by the read index and half, which stand still between reads
     - none
   * - engine pre-add, centre tap and first tag stage
     - engine input
     - issue, because stage 1's window follows the mixer and the lines while the engine is idle
   * - slot history ``block_r``, stage plans and owners, ``rd_ch_r``, ``rd_half_r``, pending tags of stages 3 and 4
     - control that is read over a whole slot or read
     - slot clock, read start or input
   * - working lines, swap buffers, ready and output queues, output item
     - data that waits
     - its own load
   * - descriptor, ``cold``, rate, frequency, block count and flags per carrier
     - per-carrier state in flops, read by the dispatch, the output or both in one clock
     - opening or dispatch of the carrier
   * - NCO phase, halfband lines
     - per-carrier state
     - in SRAM behind ``sd_ram_tp``

The output item keeps its enable although it is fed by the output queue, because after the last pop the read pointer moves on to an older entry, and the item would take it.
The landing word of a state RAM read is the slot clock minus three, so the stage keeps no copy of the read word.
The mixer (``sd_tune_mix``) is not part of this table.
The per-carrier enables that ``make test-top_power`` counts come from sd_btp and are unchanged, and with these registers that test counts its full-range carriers active on at most 26.15 % of cycles.

Opening marker and descriptor
-----------------------------

* ``i_open`` stores the descriptor and ``cold`` of its carrier and starts a wait of 122 + s + X(d) - late clocks, with s the channel's sd_chan output slot (0, 4, 2, 6, 1, 5, 3, 7 for channels 0 to 7), X(d) = -4, -4, 12, 12 and 76 clocks for d = 0 to 4, and late the request's ``late`` field.
  The first sample taken on that channel after the wait is marked, and a sample taken in the clock the wait ends counts as before it.
* The wait makes the marked sample the one whose signal time is the opening instant.
  sd_chan delivers the sample of slot s 121.5 + s clocks after its signal time (95.5 clocks of prototype group delay and 26 clocks of sd_fe and sd_chan pipeline).
  sd_btp presents the request late clocks after the truncated opening time, because due openings leave one per clock in carrier order, so the wait is shortened by that amount.
  The shortest wait is 117 clocks and late is at most 63, so the wait never runs out before the request.
  X(d) centres the error of the halfband cascade, which moves the mark of a cold opening back by 0, 0, 2, 2 and 10 channel samples at d = 0 to 4, so the marked output of a cold opening lies within 4 clocks of the opening instant.
* While a cold request waits, its channel's samples are not taken, so the marked sample is still the first sample of the new state.
* The marker bit travels with its sample through every delay line.
  An output carries the marker of its centre tap or of the odd input just after it, so the marked output is the one whose centre holds the marked sample, rounded down to the even input at each stage.
  A marked input n of a stage leaves on output n / 2 + 3 (integer division).
* ``o_item.open`` is set on that output, ``o_item.cold`` repeats the request's cold bit, and ``o_desc`` holds the descriptor in the same clock.
  The descriptor is kept in the carrier's register until then, so one opening per carrier can be in flight, and ``o_desc`` is read from that register while the marked item is at the output.
  The carrier's next request is accepted once the marker has left the output queue, so it writes the register one clock after the marked output at the earliest.
* The register keeps only the fields that the tuner, sd_mf and sd_det read (Descriptor store).
  In ``o_desc`` the plan position (superframe, entry, bank), the enable and the NCO frequency are zero, and the carrier is {LANE, k}.
* When the wait of a cold request ends, the carrier's partial block is dropped, so the marked sample starts a block.
  That block and every later one use the descriptor's nco_freq and d, its NCO phase is zero at the marked sample and its delay lines start from zero.
  Blocks of the previous burst still queued keep the old settings.
* A warm request changes nothing else, so the phase and the lines continue.

Descriptor store
----------------

Each carrier holds one descriptor in flops from its opening request to its marked output, 164 bits in all.

.. list-table::
   :header-rows: 1

   * - fields
     - bits
     - read
   * - NCO frequency, symbol period
     - 32 + 32
     - by the dispatch of the cold opening's first block, the symbol period also by sd_mf at the marker
   * - symbol increment, roll-off, timing loop gains
     - 24 + 2 + 8
     - by sd_mf at the marker, the symbol increment also by sd_det
   * - sequence number, modulation, length, UW index and length, aperture, carrier loop gains, window tan(m) and mode, LLR width
     - 16 + 2 + 12 + 3 + 2 + 5 + 8 + 17 + 1
     - by sd_det at the marker

The fields are read once per opening, but eight words are too few for a macro.
The 164 bits would take three ``RM_IHPSG13_1P_64x64_c2_bm_bist`` (151,467 um^2) or six ``RM_IHPSG13_2P_64x32_c2`` (315,725 um^2), each with 56 of its 64 words unused.
The 1,312 enable flops are about 88,000 um^2 after synthesis (``sg13g2_dfrbpq_1`` and ``sg13g2_mux2_1``, 67.1 um^2) and 109,500 um^2 with one hold buffer each in layout, so the store stays in flops.
The RAM wrapper would also keep a store of fewer than 64 words in flops.

Special cases
-------------

* **Feed gaps.** A partial block waits while the feed is low and is completed by the next samples taken, so no sample is lost or reordered.
  The last samples of a burst (at most 7) therefore leave only when the carrier is fed again, and a cold opening drops them.
* **Reset.** Control state is reset and every block in flight is lost.
  Each carrier's first block after reset starts from zero state and zero phase, with d = 0 and zero frequency unless a cold opening came first, so no unwritten RAM is read.
* **Input rate.** Each word of a half must be read before its channel writes it again, and an assertion checks this word by word.
  With the sd_chan cadence a channel writes word k of a half again 72 + 8k clocks after completing the half.
  The worst dispatch order reads word k 64 + k clocks after completion (the half is free after 71 clocks, also the largest figure seen in the tests), so the margin is 8 clocks at word 0 and grows by 7 clocks per word.
  A faster or burstier input would overrun the buffer.

Assertions
----------

* No sample is written into a word of a busy half that its read has not yet passed, the ready and output queues never overflow, and a read only starts on a completed block.
* The mixer meets each sample with its own sin and cos.
* Every stage receives inputs only while it owns a block, loads land inside the slot, a store never hits the word being read, and a line-only stage issues before its next odd input.
* At most one engine request per clock, and items of a carrier leave in block and index order.
* Openings name a carrier of this lane other than carrier 8, and never a carrier whose marker is still waiting or in flight.
* The wait of every request, after its ``late`` is taken off, is at least one clock.

Verification
------------

The testbench in ``dv/unit/tune`` drives a lane with sums of complex tones (one sample per clock, round robin or in the bit-reversed order of sd_chan), openings, feed changes and resets, and logs every taken sample, request and output.
It places each request's mark by the wait above, computed from the sd_chan timing and the request's ``late``, and holds back the samples of a channel whose cold request is waiting.
``check.py`` is the reference model: per carrier it cuts the taken samples into segments at cold openings, mixes each with exp(-j 2 pi n nco_freq / 2^32), runs the halfband cascade in floating point from zero state over the complete blocks and predicts every marker.
It compares every item (at most 3 LSB per rail, SQNR at least 60 dB), the marker positions and cold bits, and the item count.
The testbench checks ``o_desc`` against the request's descriptor with the fields above set to zero, and counts which state path each block took.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - tune_rate_d0 .. tune_rate_d4
     - one carrier at each d with a warm opening
   * - tune_mixed_d0_d4
     - carrier 0 at d = 0 and carrier 1 at d = 4
   * - tune_full_d0, tune_full_mixed
     - all eight carriers at d = 0, and at every d
   * - tune_back_to_back
     - blocks of one carrier in adjacent slots and two slots apart
   * - tune_open_mid
     - warm openings inside blocks at every d
   * - tune_warm_open, tune_cold_open
     - phase continuing through a warm opening, restarting at a cold one after a partial block
   * - tune_feed_toggle
     - feed bits dropping and rising inside blocks
   * - tune_reset
     - resets in mid-traffic, openings in the first clock after reset
   * - tune_alias_d1, tune_alias_d4
     - tones on the folding bands
   * - tune_nco
     - constant input, NCO spectrum
   * - tune_open_late
     - cold openings of all eight carriers at every d presented on consecutive clocks with ``late`` 7 to 14, then warm openings with ``late`` 0 to 7 and one with 62
   * - tune_random
     - random rates, openings, feed changes and cold restarts

Results
^^^^^^^

.. list-table::
   :header-rows: 1

   * - figure
     - value
     - target
     - make target
   * - halfband alias rejection, d = 1
     - 66.4 dB
     - 60 dB
     - make test-tune_alias_d1
   * - alias rejection of the cascade, d = 4
     - 67.0 dB
     - 60 dB
     - make test-tune_alias_d4
   * - NCO spur-free dynamic range at 16 bits
     - 94.8 dB
     - 60 dB
     - make test-tune_nco
   * - SQNR against the model, worst carrier
     - 85.1 dB
     - 60 dB
     - make test (tune_* tests)
   * - largest error against the model
     - 1.71 LSB (tune_nco)
     - 3 LSB
     - make test (tune_* tests)
   * - marked sample to its output, d = 0, 1, 2, 3, 4
     - 118, 131, 240, 435, 893 clocks
     - under 8 symbols
     - make test-tune_full_mixed, tune_full_d0, tune_open_mid, tune_rate_d*

The latencies include the group delay of the halfbands and exclude feed gaps.
At the fastest rate of each setting they are 5.9, 3.3, 3.0, 2.7 and 2.8 symbols.
The output queue held at most 6 items in the tests, against an 8-entry queue.

Synthesis
^^^^^^^^^

The tuner is laid out in two runs: ``sd_tune_mix`` and ``sd_tune_rest`` (``sd_tune`` with ``sd_tune_mix`` left out, its connections as pins).
``sd_tune_mix`` passes every layout check with 865 hold buffers (4.3 % of its cells), and ``sd_tune_rest`` routes with no router DRC violation and no negative slack but takes 6,896 hold buffers (13.6 % of its cells), over the layout plan's 5 % (``syn.rst``, Runs).

``make synth-sd_tune_rest`` gives 50,672 cells, 7,237 flops and 827,603 um2 of standard cells (the 16 SRAM macros are not counted), with a worst setup slack of 6.118 ns at the slow corner after the target's buffering.
Its holding loops show where the enable loops take hold buffers.
A holding loop is a flop whose D input is driven by a cell that has the flop's own output as an input, counted in the target's buffered netlist with a short script outside make.
The netlist has 1,533, and the descriptor store holds 1,312 of them (1,056 descriptor bits and 256 NCO frequency bits).
