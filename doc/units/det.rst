sd_det: unique-word detector
============================

Each lane has one sd_det.
It takes the 2-sample-per-symbol stream of sd_mf, keeps the last 64 samples of every carrier on both sample phases, and correlates them with the UW of the burst whose window is open.
A position that passes the threshold starts a search over itself and the next four positions, and the detector reports the best position as a detection (``detection_t``) or, when the window closes without a pass, a miss (``outcome_t``).
Each outcome is also sent to sd_btp as a ``det_note_t`` in the same clock.
The window, the metric and the search follow Shelduck-BDM design, Carrier lanes (detector window, detector metric, detection and miss).

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - type
     - use
   * - i_item
     - ``mf_item_t``
     - lane stream, at most one item per clock, ``seam`` and ``ticket`` unused
   * - i_open
     - 1 bit
     - an opening item leaves sd_tune (its ``valid`` and ``open``)
   * - i_desc
     - ``burst_desc_t``
     - sd_tune's descriptor, valid with ``i_open``, carrier taken from ``carrier``
   * - i_uw_table
     - ``uw_entry_t`` x 8
     - UW symbols and threshold T, read live during the burst
   * - i_active
     - 8 bits
     - items of an inactive carrier are ignored
   * - o_det
     - ``detection_t``
     - detection with the burst's opening symbol s0 (``open_sym``) and the descriptor fields that sd_est and the later units read (Descriptor queue), the other fields zero
   * - o_miss
     - ``outcome_t``
     - status missed, reason none
   * - o_note
     - ``det_note_t``
     - every detection and miss, same clock

Operation
---------

We accept an item when it is valid and its carrier is active.
Every accepted item is reduced to the detector word, shifts into its carrier's history of its phase and updates that phase's running power sums.
Only items that lie in the correlation range of a queued burst go through the correlator, so a carrier outside its window spends power on the history and the power sums only.

* **Opening.**
  The descriptor enters at sd_tune's opening item, when ``i_open`` is set and the descriptor's carrier is active, and waits in the carrier's queue of two slots behind the slots already counted.
  The carrier's next item with ``open`` from sd_mf is the flagged item of that opening, and it sets s0 = its symbol number and counts the slot.
  Until then the slot takes part in nothing, so the detector behaves as if the descriptor had come with the flagged item.
  The head slot is the burst whose window is being searched, the second is the burst waiting behind it.
  A third opening is taken only in the clock where the head leaves, and an assertion flags any other.
  A cold opening also clears both phase histories and all power sums of the carrier before its own sample enters.
  A warm opening only queues the descriptor, because the previous burst may still be searching on that history.
* **Carrier scale.**
  The detector works on 9-bit samples per rail (``DET_SAMPLE_W``), which is enough because the metric is non-coherent and normalized by P.
  Each carrier has a right shift e that is measured after every cold opening.
  Items are counted from the cold opening (index 0), and the level is the sum of ``|re| + |im|`` of the 16-bit samples of items 18 to 33.
  With m the position of the level's leading one, e = max(0, m - 6), which places the noise rms at 2.5 to 5 LSB when the items hold noise only.
  An item of index 36 or later enters as round(r / 2^e) per rail, rounded half up and saturated to plus or minus 255.
  Items 0 to 35 enter as zero, and they lie before the oldest sample of the first armed window (the mid sample of symbol s0 + F - M - 1).
  Warm openings keep the shift, so every window of a warm chain is on one scale.
  Items 18 to 33 lie before the earliest UW start (s0 + F), so they normally hold noise only; a signal there gives a coarser scale for the whole chain.
* **Window.**
  Positions are counted in half symbols from 2 * s0, and position 2 * sym + mid is the on-time or mid sample of a symbol.
  With L the UW length of the descriptor (``uw_length``), A its aperture, F = 20 and M = 1, the armed positions run from 2 (F + L - 1 - M) to 2 (F + 2A + L - 1 + M) + 1.
  We correlate from one position before the window to five after it, so the metrics on either side of any peak exist.
* **Pass and search.**
  An armed position of the head burst passes when C >= T * L * P.
  The first pass starts the search, which compares C/P of that position and the next four by cross-multiplication.
  A later position replaces the best only when it is strictly greater, so the earlier position wins a tie.
  The search runs to its end even past the last armed position.
* **Outcome.**
  The detection leaves after the fifth position, or after the sixth when the fifth is the peak, because the metric after the peak is reported too.
  A miss leaves when the last armed position has been tested without a pass.
  Either pops the head, and the waiting descriptor takes over.

Note that a window of zero samples passes, since C = P = 0 satisfies the test.
Real streams always carry noise, so we keep the rule as specified.

Descriptor queue
----------------

A slot keeps only the descriptor fields that the detector or a later unit reads, and the detection leaves the others zero.
The plan position (superframe, entry, bank), the enable and the tuner and matched-filter settings (NCO frequency, symbol period, roll-off, timing gains) are read by no unit after sd_det.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - read
   * - low bits of s0, aperture, UW index, UW length
     - 9 + 5 + 3 + 2 per slot
     - by every item of the carrier, for both slots, and by the decision stage
   * - sequence number, modulation, length, carrier loop gains, window tan(m) and mode, LLR width
     - 16 + 2 + 12 + 8 + 17 + 1 per slot
     - once, by the outcome
   * - carrier bits above the channel, symbol increment
     - 1 + 24 per carrier
     - once, by the outcome

The armed positions follow from the UW length and the aperture.
A slot is popped at the latest six positions after its last armed position, which is at most 233 half symbols after 2 s0, so every item that tests the slot lies less than 512 half symbols after 2 s0.
The low nine bits of s0 therefore give the exact offset, and the detection's ``open_sym`` is the finishing item's symbol number less half its offset.
The carrier bits and the symbol increment are kept once per carrier rather than per slot.
The carrier of a channel is fixed, and the symbol increment is a chain setting.
sd_btp drops an entry whose chain settings differ from those of the carrier's last opened burst while the carrier is active, so a descriptor that meets a queued or waiting burst carries the same value (asserted).

The outcome fields are read once per burst and could sit in RAM.
Sixteen slots of 56 bits are 896 enable flops, about 60,200 um^2 after synthesis (``sg13g2_dfrbpq_1`` and ``sg13g2_mux2_1``, 67.1 um^2) and 74,800 um^2 with one hold buffer each in layout.
The smallest macro that takes them, ``RM_IHPSG13_1P_64x64_c2_bm_bist``, is 50,489 um^2 (784.48 x 64.36 um) with 48 of its 64 words unused, and with the 20 um halo of the floorplan it covers 86,000 um^2.
It would also need an output register and a way to serve the tuner's push and the outcome's read in one clock on its single port, so the fields stay in flops.
In the reduced build the wrapper would keep them in flops anyway, because it has fewer than 64 words.

Pipeline
--------

The correlator is shared by the eight carriers and takes one item per clock with no stall.
Stage k holds the item k clocks after it was presented.
The entry decodes the history enables (shift, clear and row select) of the item's carrier and phase and registers one copy per group of 8 history samples and per phase, so no enable flop drives more than 144 history bits.
The history (``sd_det_hist``) is instantiated inside the correlator (``sd_det_corr``) that reads its window, so the 1,152-bit window never leaves the correlator.

The row select is set only for an item in a correlation range, so the window read is zero for every other item and while no item arrives.
The window and leaving-sample registers behind the history are therefore loaded on every clock and have no enable.
Each is read only in the clock after it was loaded, by the item that loaded it.
The leaving samples are read with the item's shift enable less its clear, which selects the item's own row for every accepted item and no row for a cold opening, whose history is being cleared.

The newest sample of the window is the stage-2 sample register, which also feeds the power sums.
It keeps its enable, because the reduced sample is formed from the carrier's item count and scale, and these can still change in the two clocks after the carrier's last item while the scale is being measured.

.. list-table::
   :header-rows: 1

   * - stage
     - correlator
     - power and control
   * - entry
     - history enables and row select decoded
     - slot match, correlation range, UW index
   * - 1
     - sample reduced to the detector word, history shifted, row of 64 read by one-hot AND-OR
     - level measurement of the carrier scale
   * - 2
     - UW points aligned by sample age, r conj(u) by add and subtract, sums of eight
     - magnitudes of the new and the three leaving samples and their differences
   * - 3
     - segment sums S_j, reordered from age to UW order
     - running sums P32, P48, P64 updated, P of the burst's L taken
   * - 4
     - S_re^2 and S_im^2
     -
   * - 5
     - ``|S_j|^2``
     -
   * - 6
     - C
     - T times the segment count
   * - 7
     - T L P and four cross products
     - forwarding from stage 8
   * - 8
     - pass, window and search decision, best update
     - queue pop, outcome registers loaded

High-fanout controls are registered and replicated so that every flop drives a few dozen to 144 loads:

* Stages 7 and 8 read per-carrier state (the best C and P for the products, the head descriptor, the search state and the best position for the detection) by AND-OR from one-hot copies of their item's carrier.
  The copies are decoded from the carrier of the stage before and registered, 1 for stage 7 and 10 for stage 8.
  Writes to per-carrier state are enabled by a one-hot copy and the decision.
* The compute flag of stage k equals that of stage k - 1 one clock earlier, so the datapath registers of stages 2 to 8 load from four registered copies of it.

Synthesis merges identical flops of one module, so every copy is its own instance of ``sd_reg_copy``, and the flow keeps the hierarchy.
With them, ``make synth-sd_det`` meets the 15.625 ns clock at the slow corner before and after buffering.
That run predates the move of the history into the correlator, and the chip-size unit has not been synthesized since, only its two reduced layout runs (``syn.rst``, Layout runs).
The worst path runs from the UW table port through the symbol select to the sums of eight (``syn.rst``, Synthesis results).

The power sums are updated in one stage by all items in order, so back-to-back items of one carrier never see a stale sum.
The best position of a carrier is updated in the decision stage, one clock after its cross products were formed.
When the item ahead in the pipeline belonged to the same carrier and set the best, the decision uses the products formed against that item instead of the stored best.
This costs two extra multipliers and lets one carrier's items arrive in consecutive clocks.

Outcomes leave 8 clocks after the clock in which the finishing item was presented, and every test measures this latency.
Every outcome is triggered by the one item in the decision stage, so at most one event leaves per clock, even when the searches of all eight carriers end on the same symbol.
We therefore need no event queue and lose no event.
``make test-det_aligned`` drives eight carriers with identical timing at one item per clock and sees their outcomes in eight consecutive clocks.

Fixed-point formats
-------------------

Every sum and product after the reduction is exact, so C and P follow the specification's integer definition on the reduced samples.
C and P are in the unit of the carrier's scale, so only their ratios are meaningful, and the ratio C / P differs from the 16-bit one only by the rounding of the samples.

.. list-table::
   :header-rows: 1

   * - quantity
     - format
   * - sample r after the scale
     - signed 9 per rail (``DET_SAMPLE_W``), within plus or minus 255
   * - shift e
     - unsigned 4, 0 to 14
   * - scale level
     - unsigned 21
   * - term r conj(u)
     - signed 10 per rail
   * - segment sum S_j
     - signed 14 per rail (``SEG_W``)
   * - C
     - unsigned 29 (``METRIC_W``)
   * - P
     - unsigned 23 (``POWER_W``), exact running sum
   * - T
     - unsigned 4.12, the test is 256 C >= T (L/16) P
   * - T (L/16) P
     - unsigned 41
   * - cross products
     - unsigned 52

Segments beyond L carry zero in ``seg_re`` and ``seg_im``, and segment 0 is the first 16 UW symbols.

Storage and power
-----------------

.. list-table::
   :header-rows: 1

   * - item
     - flops
   * - histories, 8 carriers x 2 phases x 64 samples x 18 bits
     - 18,432
   * - power sums, 8 x 2 x 3 x 23 bits
     - 1,104
   * - carrier scale (item count, level, shift), 8 carriers
     - 248
   * - descriptor queues, 8 x 2 slots of 75 bits, 25 bits and a waiting bit per carrier
     - 1,408
   * - search state, 8 carriers
     - about 2,200
   * - history enables, carrier selects, window and pipeline registers
     - about 2,900

The histories dominate the area.
Every history row and power sum loads only for an accepted item of its carrier, and the correlator stages load only for items in a correlation range.
The window and leaving-sample registers load on every clock, but their row selects are zero while no item arrives, and the window's for every item outside a correlation range.
The multipliers are one of 18 x 23 bits and four of 29 x 23 bits, one per stage, and the squares are 9 and 14 bits wide.
The history is a shift register per carrier and phase with a read by carrier and phase.
A rotating organisation would save the shift but needs a 64-way rotation of the row at the read, which costs more than the shift enables.

Reduced size
------------

Two defines size the detector for a reduced layout (``syn/runs.txt``), and both default to the chip's size.
They keep every module and pipeline stage and shrink only what is replicated per carrier or per history sample.

.. list-table::
   :header-rows: 1

   * - define
     - chip
     - ``sd_det_lc2_uw32``
     - what it sizes
   * - ``SD_LANE_CHANNELS`` (``LANE_CHANNELS``)
     - 8
     - 2
     - history rows, power sums, carrier scales, descriptor queues, search state, carrier selects
   * - ``SD_DET_SEGMENTS`` (``DET_SEGMENTS``)
     - 4
     - 2
     - history depth ``DET_DEPTH`` (16 samples per segment), correlator terms, sums of eight and segment sums, running power sums

A build with fewer segments than the longest UW correlates a longer UW over its newest ``DET_DEPTH`` symbols.
Its segment order, power sum and threshold product are those of the longest UW that the history holds, so in the 32-symbol build the squares of segments 2 and 3 fold away.
Such a build is for layout only, and the unit tests run at the chip's size.

The reduced detector is laid out as two runs, ``sd_det_corr_lc2_uw32`` (the correlator with the history) and ``sd_det_lc2_uw32_rest``.
Both route with no router DRC violation and no negative slack, and both exceed the layout plan's 5 % of hold buffers: ``sd_det_corr_lc2_uw32`` takes 4,488 (11.9 % of its cells, most of them on the history, Hold buffers of the correlator run, below) and ``sd_det_lc2_uw32_rest`` 3,555 (7.8 %, ``syn.rst``, Runs).

We synthesized ``sd_det_lc2_uw32_rest`` with ``make synth-sd_det_lc2_uw32_rest`` before and after the queue was cut to the fields that are read (Descriptor queue).
The run has two carriers, so its queue loses 590 bits (161 in each of four slots, less the 27 bits kept once per carrier) and the detection register 110 bits.
At the chip's eight carriers the queue is 1,408 flops against 3,784 per lane, which we have counted from the RTL and not synthesized.

.. list-table:: ``sd_det_lc2_uw32_rest``, by ``make synth-sd_det_lc2_uw32_rest``
   :header-rows: 1

   * - figure
     - whole descriptor per slot
     - fields read
   * - cells
     - 46,934
     - 45,545
   * - flops
     - 3,344
     - 2,676
   * - two-input muxes
     - 2,927
     - 1,803
   * - area (um^2)
     - 620,174
     - 564,956
   * - worst setup slack, slow corner
     - 3.512 ns
     - 3.180 ns

The worst path is the same in both, from the correlator's metric pin into the product C_new P_best of stage 7, whose logic did not change.

The logs of the 14 unit tests are identical before and after the cut, apart from the simulator's speed lines, compared file by file outside make.

Hold buffers of the correlator run
----------------------------------

We followed each chain of hold buffers to the flops and output ports that it reaches through at most two further cells, in the database after clock tree synthesis of a flow run of ``sd_det_corr_lc2_uw32`` (its ``cts`` target, outside ``make``).
That run captured the ports at one virtual-clock latency for both corners and used the platform's wire RC, and it inserted 3,955 hold buffers, 10.5 % of the 37,571 cells of its flow synthesis.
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

Every history flop has at least one buffer, about 1.4 on average, and the history's buffers alone are 8.5 % of the run's cells.
Each history flop holds its value through a mux from its own output, and its shift path from the flop before it passes only the clear gate and that mux.
Of the history's 3,199 buffers, 2,221 sit on chains that lead from a flop back to its own mux, and 872 between the mux and the D pin, where they serve the self loop and the shift path together.
The output ports take 145 buffers (3.7 %), 49 of them on chains that also return to the output register's own mux.
The window register has no self loop, but in the reduced form its path from a history flop through the row read is two cells long, so 293 buffers remain on it.
The other correlator registers are the stage registers (sums of eight, squares, magnitudes and outputs), nearly all loaded under the stage enables, and 237 of their 291 buffers sit on their self loops.
Without the history's buffers the run would take 756 (2.0 %).

Clock gating would remove the self loops but not the shift paths, which would then pass the clear gate only.
A history written in place (one word per item at a write pointer of its carrier and phase, with the row rotated at the read) has no shift path, so together with clock gating it would need no hold buffer in the history.
Without clock gating it still needs about one buffer per flop for the self loops, and the rotation takes about six levels of two-input muxes over the 1,152-bit row (about 6,900 per lane at the chip's size), so it is not built.

Assertions
----------

The module ends with concurrent assertions on these rules:

* a descriptor is never pushed into a full queue, except in the clock of a pop;
* a carrier's tuner opening and its flagged item alternate, starting with the tuner opening;
* a cold opening finds the carrier's queue empty and no search running;
* the carrier kept for the queue equals the flagged item's carrier;
* a descriptor pushed while the carrier has a queued or waiting burst carries that burst's carrier bits and symbol increment;
* every item that tests a queued slot lies less than 512 half symbols after the slot's 2 s0, and the detection's ``open_sym`` equals the full opening symbol, which the assertions keep beside the slots;
* a search starts only on a pass inside the head burst's window, and every search step is a correlated position within five of the window end;
* the reported peak lies between the first armed position and four past the last one;
* the bursts opened minus the outcomes of each carrier equal its queue fill and never exceed two, so each opened burst gets exactly one outcome;
* a carrier's scale is set before its first item at the new scale, and a reduced sample never takes the value -256;
* the window's row select is set only on a row that shifts in the same clock without a clear;
* at most one of detection and miss per clock, and the note is valid exactly with them.

Verification
------------

The testbench in ``dv/unit/det`` drives synthetic 2-sample-per-symbol streams of eight interleaved carriers.
A burst is its UW followed by random QPSK symbols on one sample phase, with the mid samples halfway between neighbouring symbols, a random carrier phase, a frequency offset within plus or minus 1% of the symbol rate and white Gaussian noise.
The driver gives each descriptor on ``i_open`` before the burst's flagged item, as sd_tune does: a warm opening with the carrier's previous item, a cold one in the carrier's first turn after it has become active.
The reference model takes the descriptor with the flagged item, reduces the samples by the carrier scale rule above, recomputes every window from its own histories in exact integers and predicts every outcome.
The scoreboard compares each detection field and each miss with it, in order.
Further checks are on exactly one outcome per burst, the note, the event latency (at most 16 clocks) and the intended result of the directed cases.
The UW table of the tests uses T = 608, 960 and 1861 for 64, 48 and 32 symbols, which is 4.75, 5.63 and 7.27 times the noise mean 2P and gives about one false pass in 2,000 apertures.
The rate runs of the 48- and 32-symbol UW (``+uw=48`` and ``+uw=32``) program that entry with the reference model's threshold instead, T = 1051 and 2056, which the top-level plans use (5.17, 6.16 and 8.03 times 2P for four, three and two segments, about 0.25 false detections expected in 2,000 apertures).

.. list-table::
   :header-rows: 1

   * - make target
     - content
   * - test-det_edges
     - UW at the early edge, centre and late edge on both phases for all three lengths, UWs 4 symbols outside the window, noise only, full-scale and small samples, a leading echo that makes the search reach its sixth position, and ties with constant input and T = 0
   * - test-det_warm
     - chains of back-to-back bursts with warm openings inside the previous window (on-time and mid flagged items), one burst missed inside a chain
   * - test-det_aligned
     - eight carriers with identical timing at one item per clock, detections, misses and warm chains, and a third tuner opening that meets the pop of a full queue in the same clock
   * - test-det_random, test-det_lane1
     - random apertures, lengths, offsets, levels and Es/N0 (0 to 15 dB), lane 0 and lane 1
   * - test-det_reset
     - reset in mid-traffic, new traffic from the first clock after it
   * - test-det_pd
     - detection rate, 1,000 bursts
   * - test-det_fa
     - false detections, 2,000 noise-only apertures
   * - test-det_pd_uw48, test-det_pd_uw32
     - as test-det_pd with the 48- and 32-symbol UW
   * - test-det_fa_uw48, test-det_fa_uw32
     - as test-det_fa with the 48- and 32-symbol UW
   * - test-det_curve
     - detection rate at Es/N0 -6 to 2 dB (800 bursts per step) and false detections in 2,000 noise-only apertures at T = 400, against full precision
   * - test-det_strong
     - single bursts on cold openings at Es/N0 20 to 45 dB in steps of 5 dB (320 bursts per step, noise rms 20 to 120 LSB so that no sample clips at 16 bits), against full precision

Every test also drives items of inactive carriers, with random flags, which must be ignored.
In the pd and fa tests, test-det_curve and test-det_strong the testbench also runs reference models with 16-bit samples (full precision), with other word lengths, and with 16-bit samples and T moved by 0.1 dB up and down, on the same stream.
They only count outcomes, except in test-det_strong, where the detections of full precision also give the C/P ratio and the parabola vertex through the three metrics around the peak, which sd_est reads.
The burst detection of test-det_warm includes bursts whose opening is not the carrier's latest (32-symbol UW and 32-symbol payload back to back, A = 16, UW on the late edge), and the scoreboard checks ``open_sym`` against the generator's opening.

Results
-------

The rate runs use A = 16 (the widest window, 70 armed positions), a uniform UW offset over the window, a random phase and a frequency offset within plus or minus 1% of the symbol rate.
A burst counts as detected when the reported peak lies within half a symbol of the true UW end.

.. list-table::
   :header-rows: 1

   * - figure
     - UW, T
     - target
     - measured
     - make target
   * - detection at Es/N0 = 2 dB
     - 64, 608
     - at least 99%
     - 1,000 of 1,000 (all on the peak)
     - test-det_pd
   * - detection at Es/N0 = 2 dB
     - 48, 1051
     - full precision less 3 standard deviations
     - 1,000 of 1,000 (all on the peak), full precision 1,000
     - test-det_pd_uw48
   * - detection at Es/N0 = 2 dB
     - 32, 2056
     - full precision less 3 standard deviations
     - 953 of 1,000 (all on the peak), full precision 956, lowest count allowed 936
     - test-det_pd_uw32
   * - false detections in 2,000 noise-only apertures
     - 64, 608
     - at most 2
     - 0 (full precision 1)
     - test-det_fa
   * - false detections in 2,000 noise-only apertures
     - 48, 1051
     - at most 2
     - 0 (full precision 0)
     - test-det_fa_uw48
   * - false detections in 2,000 noise-only apertures
     - 32, 2056
     - at most 2
     - 0 (full precision 0)
     - test-det_fa_uw32

The requirements set a detection rate for the 64-symbol UW only.
For the shorter UWs the design must detect at least as many bursts as full precision on the same stream, less three standard deviations of a binomial count, sqrt(N p (1 - p)) with p = (n + 1) / (N + 2) from the full-precision count n of N bursts.
The two detectors see the same samples, so their counts differ by far less than two independent runs would, and a correct design fails this bound with a probability well below 0.2%.
The bound is 20 bursts at the 32-symbol UW, about the effect of moving T by 0.1 dB (full precision detected 934 and 967 bursts with T raised and lowered by 0.1 dB).
The 32-symbol UW at its threshold detects about 95% at 2 dB, so the 99% target of the 64-symbol UW would not hold for it at that Es/N0.

The word length was chosen with test-det_curve, which needs a loss of at most 0.1 dB against full precision.
The loss is the shift of the Es/N0 at which the detection rate first reaches 50% and 90%, interpolated between steps of 1 dB.
The false detections at the lowered threshold must lie between those of full precision with T raised and lowered by 0.1 dB, which gave 80 and 121.

.. list-table::
   :header-rows: 1

   * - word per rail
     - loss at 50%
     - loss at 90%
     - detected at 2 dB, of 800
     - false detections at T = 400
   * - 16 bits (full precision)
     - 0
     - 0
     - 800
     - 97
   * - 4 bits
     - -0.006 dB
     - -0.003 dB
     - 799
     - 109
   * - 5 bits
     - 0.030 dB
     - 0.043 dB
     - 800
     - 107
   * - 6 to 8 bits
     - 0.035 dB
     - 0.057 dB
     - 800
     - 107
   * - 9 bits (design)
     - 0.035 dB
     - 0.057 dB
     - 800
     - 107

Every word length is within 0.1 dB on the curve, and the loss comes from the power-of-two scale rather than from the word.
For detection alone 5 bits would do, because 4 bits missed one burst at 2 dB that full precision detected.
The word is 9 bits because the scale follows the noise measured after the cold opening, so the word must also carry the strongest burst above that noise.
With 9 bits a sample saturates at 51 to 102 times the noise rms per rail, which leaves bursts up to about 32 dB Es/N0 unclipped.
C and P of a clipped burst still detect it, but sd_est derives its fractional timing from them.
With 5 bits, ``top_smoke`` reported Es/N0 about 9 dB low on two carriers sent at 28 dB (their timing came from clipped metrics), and with 9 bits those records pass.

The clip level follows the Es/N0 of the burst and nothing else.
The scale is set by the carrier's own noise after the channelizer and matched filter, which an adjacent carrier 10 dB stronger reaches only through the channelizer's stopband of at least 80 dB.
A gain step moves the burst against that noise, so it changes only the burst's Es/N0.
test-det_strong measures detection above the clip level:

.. list-table::
   :header-rows: 1

   * - Es/N0
     - detected, of 320
     - full precision
     - vertex against full precision (symbols RMS)
     - C/P against full precision (dB RMS)
   * - 20, 25, 30 dB
     - 320 each, all on the peak
     - 320 each
     - 0.0002 or less
     - 0.002 or less
   * - 35 dB
     - 320, all on the peak
     - 320
     - 0.0012
     - 0.026
   * - 40 dB
     - 320, all on the peak
     - 320
     - 0.0054
     - 0.082
   * - 45 dB
     - 320, all on the peak
     - 320
     - 0.0091
     - 0.200

Detection is not affected up to 45 dB, the highest step, and the requirements' targets lie at 2 to 10 dB.
The metrics that sd_est reads move by less than 0.01 symbols of timing up to 45 dB on this stream.
Its samples have no pulse shaping, so a matched-filter output with its overshoot will clip a few dB earlier, which this test does not measure.

The synthetic stream has no pulse shaping and perfect symbol timing on the UW's phase, so the detection figure does not include the matched filter's timing loss.
At the top the UW meets sd_mf's on-time grid at any phase, and that loss takes the 32-symbol UW from 95.3% to 92.3% (full precision 95.6% and 92.5%, ``verification.rst``, Detection of the shorter UWs).
