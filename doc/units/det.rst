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
   * - i_desc
     - ``burst_desc_t``
     - descriptor, valid with ``i_item.open``
   * - i_uw_table
     - ``uw_entry_t`` x 8
     - UW symbols and threshold T, read live during the burst
   * - i_active
     - 8 bits
     - items of an inactive carrier are ignored
   * - o_det
     - ``detection_t``
     - detection with the burst's descriptor and its opening symbol s0 (``open_sym``)
   * - o_miss
     - ``outcome_t``
     - status missed, reason none
   * - o_note
     - ``det_note_t``
     - every detection and miss, same clock

Operation
---------

We accept an item when it is valid and its carrier is active.
Every accepted item shifts into its carrier's history of its phase and updates that phase's running power sums.
Only items that lie in the correlation range of a queued burst go through the correlator, so a carrier outside its window spends power on the history and the power sums only.

* **Opening.**
  An item with ``open`` pushes its descriptor, with s0 = the item's symbol number, into the carrier's queue of two slots.
  The head slot is the burst whose window is being searched, the second is the burst waiting behind it.
  A third opening is taken only in the clock where the head leaves, and an assertion flags any other.
  A cold opening also clears both phase histories and all power sums of the carrier before its own sample enters.
  A warm opening only queues the descriptor, because the previous burst may still be searching on that history.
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

Pipeline
--------

The correlator is shared by the eight carriers and takes one item per clock with no stall.
Stage k holds the item k clocks after it was presented.

.. list-table::
   :header-rows: 1

   * - stage
     - correlator
     - power and control
   * - entry
     - read the carrier's history row, window of 64
     - slot match, correlation range, UW index
   * - 1
     - UW points aligned by sample age, r conj(u) by add and subtract, pairs
     - squares of the new and the three leaving samples
   * - 2
     - sums of eight
     - magnitudes
   * - 3
     - segment sums S_j, reordered from age to UW order
     - running sums P32, P48, P64 updated, P of the burst's L taken
   * - 4
     - S_re^2 and S_im^2
     -
   * - 5
     - |S_j|^2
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

We correlate on the full 16-bit samples of sd_mf, so every sum and product is exact and matches the specification's integer definition.

.. list-table::
   :header-rows: 1

   * - quantity
     - format
   * - sample r
     - signed 16 per rail
   * - term r conj(u)
     - signed 18 per rail
   * - segment sum S_j
     - signed 22 per rail (``SEG_W``)
   * - C
     - unsigned 44 (``METRIC_W``)
   * - P
     - unsigned 38 (``POWER_W``), exact running sum
   * - T
     - unsigned 4.12, the test is 256 C >= T (L/16) P
   * - T (L/16) P
     - unsigned 56
   * - cross products
     - unsigned 82

Segments beyond L carry zero in ``seg_re`` and ``seg_im``, and segment 0 is the first 16 UW symbols.

Storage and power
-----------------

.. list-table::
   :header-rows: 1

   * - item
     - flops
   * - histories, 8 carriers x 2 phases x 64 samples x 32 bits
     - 32,768
   * - power sums, 8 x 2 x 3 x 38 bits
     - 1,824
   * - descriptor queues, 8 x 2 slots
     - 3,776
   * - search state, 8 carriers
     - 3,256
   * - pipeline and output registers
     - about 7,000

The histories dominate the area.
A reduced word length (8 bits per rail with a per-carrier scale) would halve them and shrink the multipliers, but it needs a scale that holds over the whole window.
We did not build it, so the measurements below are for the full word length.
Every history row, power sum and pipeline register loads only for an accepted item of its carrier, and the correlator stages load only for items in a correlation range.
The multipliers are 8 of 16 x 16 bits, 8 of 22 x 22 bits, one of 18 x 38 bits and four of 44 x 38 bits, one per stage.

Assertions
----------

The module ends with concurrent assertions on these rules:

* a descriptor is never pushed into a full queue, except in the clock of a pop;
* a cold opening finds the carrier's queue empty and no search running;
* the descriptor's carrier equals the flagged item's carrier;
* a search starts only on a pass inside the head burst's window, and every search step is a correlated position within five of the window end;
* the reported peak lies between the first armed position and four past the last one;
* the bursts opened minus the outcomes of each carrier equal its queue fill and never exceed two, so each opened burst gets exactly one outcome;
* at most one of detection and miss per clock, and the note is valid exactly with them.

Verification
------------

The testbench in ``dv/unit/det`` drives synthetic 2-sample-per-symbol streams of eight interleaved carriers.
A burst is its UW followed by random QPSK symbols on one sample phase, with the mid samples halfway between neighbouring symbols, a random carrier phase, a frequency offset within plus or minus 1% of the symbol rate and white Gaussian noise.
The reference model recomputes every window from its own histories in exact integers and predicts every outcome.
The scoreboard compares each detection field and each miss with it, in order.
Further checks are on exactly one outcome per burst, the note, the event latency (at most 16 clocks) and the intended result of the directed cases.
The UW table of the tests uses T = 608, 960 and 1861 for 64, 48 and 32 symbols, which is 4.75, 5.63 and 7.27 times the noise mean 2P and gives about one false pass in 2,000 apertures.

.. list-table::
   :header-rows: 1

   * - make target
     - content
   * - test-det_edges
     - UW at the early edge, centre and late edge on both phases for all three lengths, UWs 4 symbols outside the window, noise only, full-scale and small samples, a leading echo that makes the search reach its sixth position, and ties with constant input and T = 0
   * - test-det_warm
     - chains of back-to-back bursts with warm openings inside the previous window (on-time and mid flagged items), one burst missed inside a chain
   * - test-det_aligned
     - eight carriers with identical timing at one item per clock, detections, misses and warm chains, and a third opening that meets the pop of a full queue in the same clock
   * - test-det_random, test-det_lane1
     - random apertures, lengths, offsets, levels and Es/N0 (0 to 15 dB), lane 0 and lane 1
   * - test-det_reset
     - reset in mid-traffic, new traffic from the first clock after it
   * - test-det_pd
     - detection rate, 1,000 bursts
   * - test-det_fa
     - false detections, 2,000 noise-only apertures

Every test also drives items of inactive carriers, with random flags, which must be ignored.

Results
-------

Both runs use a 64-symbol UW, A = 16 (the widest window, 70 armed positions), a uniform UW offset over the window, a random phase and a frequency offset within plus or minus 1% of the symbol rate.
A burst counts as detected when the reported peak lies within half a symbol of the true UW end.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
     - make target
   * - detection at Es/N0 = 2 dB
     - at least 99%
     - 1,000 of 1,000 (all on the peak)
     - test-det_pd
   * - false detections in 2,000 noise-only apertures
     - at most 2
     - 1
     - test-det_fa

The synthetic stream has no pulse shaping and perfect symbol timing on the UW's phase, so the detection figure does not include the matched filter's timing loss.
