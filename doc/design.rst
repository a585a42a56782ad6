Shelduck-BDM design
===================

Shelduck-BDM demodulates MF-TDMA bursts of 15 carriers from one complex 64 Msps input.
Everything runs on one 64 MHz clock, which is also the ADC's sample rate.
A channelizer splits the band into 16 channels of 8 Msps on a 4 MHz grid, and carrier c sits in channel c.
Channel 8, at Nyquist, is unused.
The carrier chain is time-multiplexed over two lanes: lane 0 serves carriers 0 to 7 and lane 1 serves carriers 8 to 15.
The burst time plan, the DMA and the registers are shared.

::

   adc -> sd_fe -> sd_chan ==2 lanes==> sd_tune -> sd_mf -+-> sd_det ---------> sd_est (estimates)
                                                           +-> sd_est ring -> readout -> sd_trk -> sd_map -> sd_dma -> AXI4
   sd_btp: time base, plan, apertures, tickets, enables     sd_regs: APB4, IRQ

The types and stream formats named below are defined in ``rtl/pkg/sd_pkg.sv``.
What software and the bus see is specified in ``interface.rst``.
Each unit has a short note under ``units/``.

Clock, reset and time
---------------------

* There is one clock and one synchronous active-low reset.
  Control state is reset.
  Datapath flops and RAM contents are not, and nothing depends on them before they are written.
* Every recursive datapath state (NCO phases, running sums, loop integrators, the DC estimate) is set at reset or at a cold opening (below).
  Only pure delay lines may start unwritten, and they are flushed by the fill time.
* sd_btp owns the time base, a free-running 48-bit count of clocks that is 0 in the first clock after reset and increments every clock.
  The ADC sample presented in the clock where the count is t is input sample t.
* Superframe starts are instants of the time base.
  In internal mode the first superframe starts ``BANK_LEAD`` (16,384) clocks after the first clock in which RUN reads 1, and the next ones every SF_LEN clocks.
  In external mode a pulse on ``i_sf_strobe`` announces a superframe that starts SF_DELAY clocks later.
  SF_LEN and SF_DELAY must be at least 16,384.
  A strobe that arrives before the superframe announced by the previous one has started is ignored and counted as a plan error.
* Superframes are numbered from 0 (the first after RUN) modulo 2^24.

Plan and apertures
------------------

* The plan has two banks of 1,024 entries in two single-port RAMs.
  Software writes the shadow bank, its segment table and its carrier settings, then requests a switch.
  A carrier's settings (rate, NCO, roll-off, loop gains, window, LLR width) are banked with the plan, because a rate change must take effect for exactly the bursts that were planned with it.
* The bank of a superframe is decided ``BANK_LEAD`` clocks before its start.
  A switch whose PLAN_SWITCH write has its access phase at least two clocks before that instant takes effect at that superframe, and a later one at the following superframe.
  A switch requested while RUN is clear applies from superframe 0.
  From the request until the switch the shadow bank refuses writes.
* Entries of a carrier are stored in time order, and a segment table gives each carrier's first entry and count.
  sd_btp prefetches the next entry of each carrier only, so it never searches.
  When a carrier's entries of the current superframe are exhausted, its pointer moves to its first entry in the bank decided for the next superframe, as soon as that bank is decided.
* An entry's times are computed at prefetch with the carrier's symbol period P (clocks per symbol, unsigned 16.16) from the bank that holds the entry.
  With the superframe start t_sf, symbol S starts at t_S = t_sf + S * P.
  The aperture opens at t_open = t_S - (A + F) * P, where F = 20 symbols is the fill time at every rate setting and A is the entry's aperture (0 to 16 symbols).
  The opening may lie in the previous superframe.
* An entry whose t_S is at or beyond the start of the following superframe is not scheduled and counts as a plan error.
  An entry whose modulation or UW length is reserved, whose aperture exceeds 16, or whose carrier differs from its segment's carrier counts as a plan error too.
  Every entry of carrier 8's segment counts as a plan error without being read, whatever the carrier's ENABLE.
* When t_open is reached, the entry takes the carrier's next sequence number (its ticket) and its fate is decided at once.
  It is dropped with reason plan conflict if its start lies before the end (t_S + length * P) of the previous opened burst of its carrier, or if the carrier is still active and the entry's chain settings (NCO frequency, symbol period, symbol increment, roll-off, timing gains) differ from those of the burst in the chain, or if sd_btp reaches it 63 clocks or more after its t_open.
  It is dropped with reason payload rule if its length minus its UW length is below 32 symbols.
  It is dropped with reason queue full if the record sequencer reports the carrier busy (queue full or drop run pending).
  A disabled carrier's entries are skipped without a ticket and, but for carrier 8's, are not checked for plan errors.
  Otherwise the burst opens.
  Either way a ticket goes to the record sequencer.
* An opening is cold when the carrier is inactive and warm when the carrier is still active from an earlier burst.
  A cold opening initializes the carrier's recursive state in every unit (tuner NCO phase, timing loop, detector power sum and correlator history).
  A warm opening leaves that state running, because the earlier burst may still be using it, and only queues the new descriptor.
* A burst that opened before a plan switch keeps its descriptor, which travels with it through the lane, so it finishes under the old plan.

Carrier lanes
-------------

A lane moves items tagged with the carrier number, at most one per clock, and never stalls.
A carrier's state and every register at the head of a unit's pipeline load only for a valid item of an active carrier. Pipeline registers behind them may load in every clock, because their inputs stay still while the lane is idle.

* **Opening marker.**
  sd_btp sends the opening request (``open_req_t``) to the carrier's lane at t_open.
  sd_tune sets ``open`` on the first channel sample of that carrier whose signal time, given sd_chan's fixed delay, is at or after the opening instant.
  Samples of a cold carrier before it are not taken.
  The flag travels through every filter's delay line and leaves with the output whose centre tap holds the flagged sample.
  At every interface the flag therefore marks the item whose signal time is the opening instant, within one output sample.
  sd_tune's descriptor bus is valid in the clock of its flagged item, together with ``cold``.
  sd_mf keeps only its own settings from it, and sd_det takes the descriptor there and pairs it with the carrier's next flagged item from sd_mf.
  This needs a carrier's flagged item to leave sd_mf before the carrier's next opening leaves sd_tune.
  sd_mf delays the flag by 16 of its input samples, up to half a symbol to the next strobe and its 18-clock pipeline, less than 8 symbols at the highest rate, while the plan conflict and payload rules put two openings of a carrier at least length - 16 >= L + 16 symbols apart (length and L of the earlier burst).
* **Tuner (sd_tune).**
  The NCO mixes by -nco_freq cycles per channel sample (signed 0.32), so a carrier at +f is moved to zero.
  The halfband cascade decimates by 2^d, where d follows from the symbol period (``decim_of``) so that the sd_mf input has 2.5 to 5 samples per symbol.
  Every active carrier is served in fixed blocks of 8 channel samples whatever its d, and its state (NCO phase and all halfband delay lines) is loaded and stored within one block time.
  A carrier whose feed bit is low is not processed.
  The NCO phase is zeroed at a cold opening.
* **Matched filter and timing (sd_mf).**
  sd_mf delivers two items per symbol, the on-time sample (``mid`` = 0) and the mid-symbol sample (``mid`` = 1), in that order.
  It numbers the on-time samples of each carrier with a 16-bit symbol number that is reset to 0 and never restarted, and the mid sample carries the number of the on-time sample before it.
  All later units address a carrier's samples by these numbers.
  The interpolator's NCO advances by sym_inc half symbols per input sample.
  At a cold opening its position is set so that the flagged item is an on-time sample, and the loop is held at the nominal rate.
* **Timing correction.**
  sd_est sends one correction per detected burst (``tcorr_t``): the ticket, a step in symbols (signed 1.15, at most half a symbol) and the symbol number of the burst's last symbol.
  A positive step moves every later sampling instant later.
  sd_mf applies the step at the next on-time strobe and sets ``seam`` with the ticket on the first on-time item after it.
  If that would place the strobe in the past, the strobe is emitted at once.
  The loop then tracks with the burst's timing gains until the symbol number passes the payload end, and then it is held at the nominal rate again (integrator cleared).
  A correction that arrives when the carrier's symbol number is already past its payload end is discarded and reported on ``o_late_corr``.
* **Detector window.**
  Let s0 be the symbol number of the flagged item, L the UW length and M = 1 symbol of margin.
  The UW of the burst is expected to start at symbol s0 + F + A, give or take A.
  The detector is armed for correlations whose last UW symbol e satisfies s0 + F + L - 1 - M <= e <= s0 + F + 2A + L - 1 + M, on both sample phases.
  Positions are ordered in time: the on-time sample of e, then its mid sample.
* **Detector metric.**
  For a position, take the last L samples of its phase, r_0 to r_(L-1), and the UW points u_k (QPSK points 1+j, -1+j, 1-j or -1-j, see ``interface.rst``).
  The segment sums are S_j = sum of r_k * conj(u_k) over the 16 samples of segment j, the metric is C = sum of ``|S_j|^2``, and the power is P = sum of ``|r_k|^2``.
  The samples r_k are those of sd_mf reduced to the 9-bit detector word by a per-carrier shift that is measured on the noise after each cold opening (``units/det.rst``, Carrier scale).
  For noise alone C averages 2P.
  A position passes when C >= T * L * P, with the threshold T (unsigned 4.12) of the burst's UW table entry.
  The first pass starts a search over that position and the next four (both phases), and the largest C/P wins, compared by cross-multiplication.
  On a tie the earlier position wins.
* **Detection and miss.**
  A detection reports the burst's opening symbol s0, the peak's symbol number and phase, the S_j, the metric C at the peak and at the positions just before and after it, and P at the peak (``detection_t``).
  If the window closes without a pass, a miss is reported.
  After either, the carrier's next queued descriptor takes over.
  One descriptor can wait per carrier while a window is open.
  P and the correlator history are cleared at a cold opening only.
* **Estimator (sd_est).**
  sd_est keeps each carrier's last 256 symbols (both samples of each) in a ring addressed by symbol number.
  Ring writes never wait.
  On a detection it derives, from the UW read back through the readout interpolator and from the correlation values, the estimates of ``burst_hdr_t``.
  The UW start is u0 = peak symbol - L + 1 on the peak's phase.
  The fractional timing is the delay of the true symbol instants from the on-time grid, in (-0.5, 0.5] symbols, and the timing correction step equals it.
  The start offset is the peak's position in half symbols from the nominal UW start, 2 * (peak symbol - L + 1 - s0 - F - A) + peak phase.
  With D the true UW start after the nominal one, in symbols on the on-time grid, the start offset is within one half symbol of 2D, and D minus the fractional timing is an integer.
  Note that the on-time grid is set at a cold opening to within half an sd_mf input sample of the opening instant, and after a warm opening it is wherever the carrier's loop left it.
  It must finish a detection within 160 clocks on average.
* **Readout.**
  Payload symbol i (i = L to length - 1, counted from the UW start) is the sample of symbol number u0 + i.
  Samples written before the burst's seam pass through a 4-tap cubic interpolator with the estimated timing, and later samples pass straight.
  The seam symbol itself is the seam item, except after a negative step that leaves the mid sample before it less than one sd_mf input sample from the corrected instant, where sd_mf may have clamped the seam item.
  That symbol is then interpolated at the corrected instant from the samples on both sides of the step (``units/est.rst``, Seam).
  If no seam with the burst's ticket has been seen by the time a symbol is written, that symbol is interpolated, so a discarded correction leaves the whole payload interpolated.
  The readout serves all ready carriers at one symbol per clock per lane, with two symbols of one carrier at least 14 clocks apart.
  If a payload symbol is overwritten in the ring before it is read, the burst is dropped with reason ring overflow: an item with ``dropped`` and ``last`` set ends it, and no more of its symbols leave.
* **Tracker (sd_trk).**
  sd_trk derotates with a per-carrier NCO started from the header's phase_payload and freq and runs a second-order decision-directed loop with gains 2^-car_kp_shift and 2^-car_ki_shift.
  For pi/2-BPSK, symbol i is rotated back by i * pi/2 before the decision.
  With the decision d and the symbol z, the update is accepted only if ``|Im w| <= tan(m) * Re w``, where w = z * conj(d) rotated by the reference's offset from the tracked phase.
  tan(m) is the carrier's win_tan, clamped below tan(pi/M) for the burst's modulation.
  In tracking mode the reference is the tracked phase itself.
  In fixed mode the reference starts at phase_payload and advances by the loop's frequency integrator only, so proportional corrections do not move it.
  The loop latency is at most 14 clocks.
  sd_trk's output symbols lie at the nominal constellation points of ``interface.rst`` (for pi/2-BPSK after the back-rotation), scaled by the amplitude.
* **Demapper (sd_map).**
  sd_map computes max-log LLRs Lambda_b(z) = max over points x with b = 0 of Re(z conj x) minus max over points with b = 1, for unit-magnitude points.
  The output is sat(round(Lambda * llr_mant * 2^-llr_exp)) to 6 bits (-32 to 31) or 4 bits (-8 to 7).
  A positive LLR favours bit 0.
  sd_est sets llr_mant and llr_exp to K / q, where K = 2a / N0 with the amplitude a and the noise energy per complex sample N0, and q is 0.25 for 6-bit and 1 for 4-bit LLRs.
* **Burst header.**
  sd_est sends the header with a burst's first payload item, and first items leave sd_est at least 11 clocks apart (``units/est.rst``).
  sd_trk keeps the header in a two-entry FIFO beside its pipeline, presents it on ``o_hdr`` with the first item and holds it there until the next first item.
  sd_map passes it from ``i_hdr`` to ``o_hdr`` without a register.
  A first item leaves sd_map seven clocks after it arrives, so sd_map needs first items at least 8 clocks apart to find its header still there.
  ``o_hdr`` is thus valid in the clock of the first item on ``o_llr`` but not necessarily later, and sd_dma reads it in that clock.
  sd_trk and sd_map each pass on only the fields that the units after them read, as listed below.
  The descriptor's superframe, entry, bank, enable and NCO frequency end at sd_tune, which passes them on as zero.
  Its symbol period, rolloff and timing-loop settings end at sd_det, whose detection carries them as zero, and the UW index, aperture and symbol increment end at sd_est.
  A record takes its superframe, entry and bank from the ticket.

.. list-table:: Burst header between the lane units
   :header-rows: 1

   * - type
     - path
     - fields
     - bits
   * - ``burst_hdr_t``
     - sd_est to sd_trk
     - carrier, seq, modulation, length_m1, uw_length, llr6, car_kp_shift, car_ki_shift, win_tan, win_track, freq, phase, phase_payload, timing, amplitude, snr_db, metric, start_offset, llr_mant, llr_exp
     - 211
   * - ``map_hdr_t``
     - sd_trk to sd_map
     - as ``burst_hdr_t`` without the four sd_trk settings and phase_payload
     - 170
   * - ``dma_hdr_t``
     - sd_map to sd_dma
     - as ``map_hdr_t`` without carrier, llr_mant and llr_exp
     - 145

The carrier stays in ``map_hdr_t`` because sd_map asserts that it matches the first item's carrier.

Bursts, tickets and records
---------------------------

* **Outcomes.**
  Every ticket ends as detected, missed or dropped.
  A miss comes from sd_det.
  A burst that was detected ends in sd_dma, as detected after its last LLR write was acknowledged, or as dropped (LLR space, LLR overflow, ring overflow, bus error).
  A dropped burst reports no LLRs.
* **Sequencer.**
  The record sequencer in sd_dma keeps a ticket queue of depth 4 per carrier and writes each carrier's records strictly in sequence order, taking carriers round robin.
  When a ticket arrives and the carrier's queue is full, the ticket starts a drop run (first sequence number and count).
  While the run is pending every later ticket of the carrier joins it, even if the queue has room again.
  The run's records follow the queue's in order.
  The sequencer reports a carrier busy while its queue is full or a run is pending.
  The busy bit depends on the sequencer's registers only, so it covers every ticket accepted before the current clock.
  sd_btp drops every ticket of a busy carrier with the first reason that applies (plan conflict, payload rule, queue full), and the ticket joins the run whatever its reason.
  A drop run keeps no plan identity and no reason, so its records carry reason queue full and superframe, entry and bank as invalid (``id_valid`` = 0).
* **Ring position.**
  Every record carries the LLR ring offset that follows the last allocation made for its own or an earlier burst of the carrier (``ring_next``).
  Software copies it to the LLR read pointer once it has consumed the record, so space allocated to a dropped burst is freed too.
* **Enables.**
  sd_btp drives one active bit per carrier.
  It rises at an opening and falls when the carrier's feed has ended and no burst of the carrier remains between sd_tune and sd_map.
  The feed ends at the carrier's feed-until instant, the latest end needed by any open burst.
  An opening raises the burst's need to t_open + (2F + 2A + 2 + length) * P.
  A detection lowers that burst's need to the detection time plus (length - L + 4) * P, and a miss removes it, but neither cuts short another open burst.
  A burst leaves the lane at a miss or when its last item leaves sd_map.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - item
     - figure
   * - channelizer output
     - 2 samples per clock, 16-bit I and Q
   * - lane stream into sd_mf
     - at most 1 sample per clock
   * - lane stream after sd_mf
     - at most 0.8 samples per clock
   * - tuner block
     - 8 channel samples (1 us) at every rate
   * - fill time F
     - 20 symbols at every rate
   * - tracker loop latency
     - at most 14 clocks
   * - estimator
     - 160 clocks per detection on average per lane
   * - AXI load
     - at most 144 MB/s of LLRs against 512 MB/s
