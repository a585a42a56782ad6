Shelduck-BDM verification
=========================

We verify the block at its ports against one transaction-level reference model.
The model and every test are written from ``interface.rst`` and ``design.rst``, without the RTL.
Where the block and the specification disagree, the specification decides.

Environment
-----------

The reference model (``dv/model``) is a set of SystemVerilog classes in real arithmetic.
It draws a plan, builds the composite ADC signal that the plan's bursts produce, and predicts every record.
The top-level testbench (``dv/top``, module ``tb``) wraps ``sd_bdm`` with the parts below, all in ``dv/common``.

.. list-table::
   :header-rows: 1

   * - part
     - job
   * - plan generator (``plan_gen``)
     - carrier settings, UW table and entries from constraints, and the APB writes that program them
   * - signal generator (``signal_gen``)
     - composite 64 Msps input, AWGN, DC offset, 12-bit quantizer
   * - predictor
     - superframe times, tickets, sequence numbers, identities, plan errors and allowed outcomes of every record
   * - APB driver
     - register accesses, drives on the falling edge and samples PREADY on the rising edge
   * - AXI slave memory
     - sparse memory, random stalls on AW, W and B, a hold window, one-shot SLVERR or DECERR on chosen addresses, channel reset with the block on request
   * - record monitor
     - acts as the host: polls REC_WR, decodes records and LLRs from memory, writes LLR_RD from RING_NEXT and then REC_RD
   * - scoreboard
     - checks each record against the prediction, counts bit errors from the LLR signs, collects figures and cover points
   * - port checker
     - concurrent assertions on the APB and AXI ports, bound into ``sd_bdm``
   * - watchdog
     - fails the test after ``+max_cycles`` clocks (3,000,000 by default)

The ADC driver plays sample t in the clock where the block's time base is t.
The testbench keeps its own copy of the time base, cleared by reset exactly as the specification states.

Time reference
^^^^^^^^^^^^^^

RUN is written by APB.
We take the time base of the clock that completes that write as t_w.
RUN reads 1 from the next clock, so the first superframe starts at t_sf(0) = t_w + 1 + 16,384.
Symbol S of superframe n then starts at t_sf(n) + S * P, where P is SYM_PERIOD in clocks, and the aperture opens (A + 20) * P earlier.
We allow one clock of doubt in this reference in the timing check below and nothing else.
Latency in the channelizer or anywhere else in the chain is not a tolerance, because the specification places the opening marker at the item whose signal time is the opening instant.

Each test clears RUN in the first 1,024 clocks of a superframe.
The generator never opens an aperture there, so the set of issued tickets does not depend on the exact clock of the stop.
``top_quiesce`` clears RUN in mid-plan instead, at an instant with no opening within 256 clocks.

Stimulus
--------

Plans
^^^^^

* Carriers are drawn from 0 to 7 and 9 to 15.
  A rate is a symbol period of 20 to 320 clocks (3.2 Msym/s to 200 ksym/s), either drawn from a list or uniform.
  SYM_PERIOD is the period in 16.16 and SYM_INC is 16 * 2^d / SYM_PERIOD rounded to 0.24, with d from the period.
* The occupied band, Rs (1 + roll-off) wide, stays within 2.4 MHz of the channel centre, with 5% to spare.
  The model also keeps 0.3 MHz free between the bands of adjacent carriers (0 and 15 are adjacent, 7 and 9 are not), because overlapping carriers are no valid traffic.
  NCO offsets are drawn upwards in frequency from carrier 9 to carrier 7, each between the bound that its lower neighbour sets and the highest value that still leaves every carrier above it a legal offset.
  A new rate draw is needed only when the rates themselves cannot be placed.
* Roll-off, modulation, UW entry (lengths 32, 48, 64 with their own thresholds), aperture 0 to 16 and length are drawn per entry.
* Bursts of a carrier are placed in time order with random gaps, some with no guard at all.
  A chosen share of entries breaks the payload rule or overlaps its predecessor, and a chosen share carries no signal.
* The first aperture of every carrier opens at least 1,024 clocks after the superframe start.
* Loop gains are TIM_KP 4, TIM_KI 13, CAR_KP 5 and CAR_KI 10 on every carrier (see Loop gains below), and the window is 30 degrees, clamped by the block for 8PSK.
  On QPSK symbols whose index from the UW start is below 64 the carrier loop runs at 2^-4 and 2^-8 (``interface.rst``).
  ``interface.rst`` has GAINS read 0 after reset, a gain of 1 in all four loops and no working value, and it recommends 0x0000A5D4, the gains above.
  WIN_TRACK and the LLR width are drawn where a test asks for it.

The UW thresholds follow from the false-detection target.
For noise alone C/(2P) is Gamma(n)/n over n segments, and we program T = 2x / L with x = 5.17, 6.16 and 8.03 for four, three and two segments.
This gives one false pass in about 5.6e5 noise positions.
An aperture of 16 symbols has 70 positions, so 2,000 noise-only apertures expect about 0.25 false detections, well inside the limit of 2.
The expected count must sit that far below the limit, because a run of 2,000 apertures would otherwise fail a correct block by chance.
The unit tests ``det_pd_uw48``, ``det_fa_uw48``, ``det_pd_uw32`` and ``det_fa_uw32`` measure the rates of the 48- and 32-symbol UW at these thresholds (Results of ``units/det.rst``), and ``top_detect_uw48`` and ``top_detect_uw32`` measure their detection at the top (Detection of the shorter UWs, below).

Programming follows ``interface.rst``: CTRL cleared, SF_LEN, the UW table, the record ring (64 records), one LLR ring per carrier (32 KB unless the test says otherwise), IRQ_ENABLE, the counters cleared, then all 16 carrier settings, all 16 segment words and the entries of the shadow bank, PLAN_SWITCH and RUN.
FE_CTRL is left at its reset value.
Every carrier's settings and segment word are written, because the RAM-backed windows start unwritten.
The switch is requested before RUN rises, so the bank decided for superframe 0 is the new one.

Signal
^^^^^^

Each burst is its UW followed by random payload bits, mapped with the constellations of ``interface.rst`` and shaped by a root-raised-cosine pulse of the carrier's roll-off (8 symbols each side, unit energy).
For every burst the model draws:

* the true UW start at S + x symbols, with x from -A to A (-0.5 to 0.5 for A = 0), or exactly -A or A where a test asks for the aperture edge;
* a frequency offset within 1% of the symbol rate, a phase, and a gain step of up to 2 dB either way;
* on carriers that a test marks as strong, 10 dB more power than their neighbours;
* on request, a phase walk in the payload of 0.17 cycles (61 degrees) in total, more than pi/4.

Two bursts of one carrier are never on air at once, for the same reason as the gap between carriers.
A burst never starts before the true end of the carrier's previous sent burst.
When it could come within 4 symbols of that end, it continues the previous burst's symbol grid after a whole number of free symbols, as the next slot of one terminal would, so no intersymbol interference arises between the two.
Before drawing x, the model looks ahead at the carrier's later entries and caps x so that each of them still fits inside its own aperture.
A test fails if the model ever has to let two bursts overlap.

A burst's Es/N0 is amplitude^2 * P / N0 with N0 the complex noise power per ADC sample (24 LSB rms by default).
The carrier sits at c * 4 MHz, or (c - 16) * 4 MHz for c from 9, plus its programmed NCO offset as the 0.32 register value gives it.
The sum of all bursts and the noise is rounded to 12 bits.

Record prediction
-----------------

The predictor walks the superframes that a test runs and every entry of the bank in force for each one.
Superframes can be added while a test runs (``top_plan_switch`` adds those of the new bank once the switch is requested), and each carrier's history carries over.
An entry is a plan error and gets no ticket when its UW start lies at or past the next superframe start, its modulation or UW length is reserved, its aperture exceeds 16, or its carrier differs from its segment's.
A disabled carrier gets no tickets.
The model does not follow a carrier's ticket queue, so it never predicts queue full by itself.
``top_drop_run``, ``top_ring_race`` and ``top_queue_fate`` allow or require it where their plans fill a queue, and in every other test a queue-full record fails the outcome check.
Every other entry whose aperture opens while RUN is set takes the carrier's next sequence number, and its allowed outcome is:

.. list-table::
   :header-rows: 1

   * - case
     - expected record
   * - start before the end (S + length) of the carrier's previous opened burst
     - dropped, plan conflict
   * - chain settings differ from the previous opened burst while the carrier is active
     - dropped, plan conflict
   * - payload below 32 symbols
     - dropped, payload rule
   * - signal sent in the aperture
     - detected
   * - no signal sent
     - missed
   * - in ``top_axi_drop``, burst 1 of carrier 2 (AXI held during its payload)
     - detected, or dropped for LLR overflow
   * - in ``top_axi_drop``, burst 2 of carrier 2 (header during the hold)
     - dropped for LLR space
   * - in ``top_axi_drop``, other bursts whose payload meets the hold
     - detected, or dropped for LLR overflow
   * - in ``top_axi_drop``, carrier 12 without a ring
     - dropped for LLR space
   * - in ``top_axi_drop``, carrier 5 with an injected SLVERR
     - detected, or dropped for bus error (exactly one)
   * - in ``top_detect``
     - detected or missed, counted

The model cannot see the active bits, so it bounds them.
A carrier is surely active at an opening while its previous opened burst still needs the lane, which lasts at least to the burst's true end plus 3 symbols when it carries signal, and to S + A + L symbols when it does not.
The carrier is surely inactive once every opened burst's feed need (the opening plus (2F + 2A + 2 + length) * P) lies 8,192 clocks in the past, which covers the readout of a full estimator ring and the filters.
An opening between the two bounds is cold or warm depending on the block.
A chain-setting change there has no single expected outcome, so the test fails with a message instead of guessing, and the tests avoid the case.

Checks
------

Records are checked exactly for identity, order and status, and within tolerance for estimates.

.. list-table::
   :header-rows: 1

   * - field
     - check
   * - sequence number, carrier
     - next expected number of that carrier (records of one carrier in order, none lost or repeated)
   * - status and reason
     - inside the allowed set above
   * - superframe, entry, bank, ID_VALID
     - as predicted, ID_VALID set (drop-run records: ID_VALID 0 and every other field zero but RING_NEXT)
   * - modulation, LLR6, LLR length
     - for detected bursts and bursts dropped after detection (reasons 4 to 7): the entry's modulation and width. LLR length bits-per-symbol * payload LLRs for detected bursts (bytes for 6-bit, half rounded up for 4-bit) and 0 for dropped ones
   * - fields without a detection
     - for missed bursts and bursts dropped at issue: estimates, metric, modulation, LLR6, LLR length and LLR offset all 0
   * - LLR offset and RING_NEXT
     - with an allocation (detected, LLR overflow, bus error, and ring overflow when RING_NEXT moved): the offset equals the carrier's previous RING_NEXT and RING_NEXT is the offset plus the allocation rounded to 8 bytes, modulo the ring size. Without one: RING_NEXT unchanged and the offset 0. A carrier without a ring reports 0 in both
   * - LLRs
     - a negative LLR decides 1, a zero LLR counts as an error
   * - frequency
     - within 5 * sqrt(2) * sigma + 3e-4 cycles per symbol, sigma = sqrt(6 / (Es/N0 * L (L^2 - 1))) / 2 pi
   * - phase
     - after removing one constant per carrier, within 5 * sqrt(2) * sigma + 3 degrees, sigma^2 = (4L - 2) / (L (L + 1)) / (2 Es/N0), on carriers with NCO 0 only
   * - timing
     - in (-0.5, 0.5]
   * - start offset
     - see below
   * - amplitude
     - after removing one gain per carrier, within 1 dB + 2 * 20 log10(1 + 5 / sqrt(2 L Es/N0))
   * - Es/N0
     - within 1.5 dB + 5 * 4.34 / sqrt(L) dB of the burst's Es/N0, or above 25 dB less that tolerance when the burst is above 25 dB
   * - metric
     - at least T * L / 2, less one LSB
   * - bit errors per burst
     - at most 5 * n * BER(Es/N0 - 2 dB) where a test is strict (zero in practice at the SNRs used)
   * - cycle slip
     - where BER(Es/N0 - 2 dB) is below 1%, in every test: more than an eighth of the second half of a payload wrong, or, from the symbols decided by the LLR signs against the sent ones, a run of 8 payload symbols turned by one nonzero multiple of the constellation's symmetry angle (a quarter turn for QPSK), or more than 8 wrong symbols in any 32

The start offset and the timing are checked together, as the specification relates them.
The record places the UW start at D = round(start offset / 2 - timing) + timing symbols on the on-time grid, which is the only value with D minus the timing whole and the start offset within a half symbol of 2D.
The model knows the true start x relative to the nominal one.
After a cold opening the on-time grid lies within half an sd_mf input sample (4 * 2^d / P symbols) of the opening instant, so D must be within that bound of x.
After a warm opening the grid is wherever the carrier's loop left it, up to a symbol from the opening instant, so D must be within one symbol of x.
Both bounds add 0.05 + 5 / (2 sqrt(L Es/N0)) symbols for the estimator and one clock for the time reference.

The specification fixes neither the phase reference of the chain nor its gain.
With NCO 0 the mixing in sd_tune is the identity, so the phase of a carrier differs from the model's by one constant, and we fit it from all of that carrier's bursts.
With an NCO offset the constant changes at every cold opening by up to a quarter cycle, so we do not check phase there.
The LLR signs check the phase of every burst to within the decision region anyway.

At the end of every test the scoreboard requires all predicted records, the testbench waits for STATUS.IDLE, and the counters CNT_DETECTED, CNT_MISSED and CNT_DROPPED must equal the records seen.
IRQ_STATUS must show the matching events, o_irq must be high, and a W1C write must clear them.
Every test also reads SF_COUNT as all ones and STATUS.RUNNING as 0 between RUN and the first superframe.
Failed checks are counted by kind, and each test ends with a ``SUMMARY`` line giving its verdict, its records by status and its error count.

Port assertions
^^^^^^^^^^^^^^^

``sd_tb_port_checker`` is bound into ``sd_bdm`` and asserts:

* PREADY, AWVALID, WVALID and BREADY low from the second clock of reset;
* AW and W held stable until accepted;
* AWBURST INCR, AWSIZE 8 bytes, AWLEN at most 15, AWCACHE 0011, AWPROT 000, 8-byte aligned, no 4 KB crossing;
* at most four writes outstanding between AW and B handshakes;
* at most 8 APB wait states, and our own APB and B channel rules;
* carrier 8 never active, and no unknown value on the control outputs;
* records of every carrier written with consecutive sequence numbers from 0 after reset, decoded from word 0 of every write into the record ring (REC_BASE and REC_SIZE followed from the APB writes).

The AXI slave memory also checks that WLAST falls on beat AWLEN + 1.

Tests
-----

Every test runs from random initial state (``+verilator+rand+reset+2``, fixed seed).
That state is two-state (random 0 and 1, never X), so it shows a state used before it is set only where the random value changes a result.
It does not cover the failing case of R9, a run from unknown state, and no test opens a burst from X (``design_review.rst``, R9).
The twin tests compare two blocks that start from different random states (Twin bench, below).
The counts below are for the default plusargs and seed, and ``+frames=N`` scales most tests.
Most tests take a minute of wall time or less on one core. ``dv/long_tests.list`` names the longest, which ``make test`` starts first (``top_ber_d4`` took 1,178 s with coverage in the last full run of ``.ci/run``).

.. list-table::
   :header-rows: 1

   * - test
     - what it runs and checks
     - review
   * - ``top_smoke``
     - 15 carriers at 1 Msym/s, QPSK, roll-off 0.25, 96 to 320 symbols, half of them back to back, odd carriers 10 dB up, NCO offsets on odd carriers, 30% stalls on AW, W and B, two superframes. Every record and LLR sign, ID, STATUS after reset, PSLVERR outside the map
     - R1, R2
   * - ``top_reset``
     - reset during a write burst with the memory's channels reset too, an APB read of ID that starts in the first clock after reset, then a clean checked run
     - R4
   * - ``top_quiesce``
     - RUN cleared in mid-plan, open bursts finish, STATUS.IDLE with no write outstanding, every record of the first run checked, block reset alone, then a clean checked run
     - R4
   * - ``top_miss``
     - a third of the apertures without signal give missed records in order, with payload-rule and overlap drops mixed in
     - none (record order)
   * - ``top_axi_drop``
     - carrier 2 at 3.2 Msym/s 8PSK with four 600 to 700-symbol bursts and a 2 KB ring. AXI held from inside burst 1 until after burst 2's header, so burst 2 must be dropped for LLR space, and burst 3 must be detected in the space that RING_NEXT hands back. Six slow carriers continue, carrier 12 has no ring (LLR space drops), one SLVERR on an LLR write of carrier 5 (one bus-error drop) and one DECERR on a record write. CNT_BUS_ERROR is 2
     - C5
   * - ``top_plan_switch``
     - switch requested after the decision for superframe 1, so it applies at superframe 2, with a 400-symbol burst straddling the boundary (finishes under the old bank), a rate change with a long gap (no drop), a rate change opening under the old burst (plan conflict), PSLVERR while pending, a repeated request without effect, STATUS.BANK and SWITCH_PENDING in each superframe, SF_COUNT, PLAN_SWITCHED. Three plan errors per superframe of the new bank (aperture 17, start past the superframe, foreign carrier in a segment), CNT_PLAN_ERROR exactly 6 and PLAN_ERROR set
     - C3, R2 (bursts across the boundary)
   * - ``top_b2b``
     - every burst back to back with no guard, A = 16, 96 symbols, 3.2 and 2 Msym/s on all 15 carriers, mostly warm openings
     - R1, R6, C1
   * - ``top_edge``
     - every true UW start at S - A or S + A, rates of 32 to 320 clocks per symbol, so d = 0, 1, 2 and 4 share a lane
     - C2
   * - ``top_walk``
     - QPSK at 16 dB with a 61-degree phase walk over each 512-symbol payload, both window modes, no slip and no bit error
     - R5
   * - ``top_ber``
     - target, below
     - R7
   * - ``top_detect``
     - target, below
     - R8
   * - ``top_phase``
     - target, below
     - none
   * - ``top_power``
     - target, below
     - R10
   * - ``top_power_short``
     - target, below
     - R10
   * - ``top_rates``
     - carrier c at rate c mod 8 of 3.2, 2.5, 1.6, 1.0, 0.8, 0.5, 0.3 and 0.2 Msym/s, so lane 0 holds all eight (d = 0 to 4) and lane 1 seven, every modulation, roll-off and UW length, 4-bit and 6-bit LLRs, odd carriers 10 dB up, gain steps, two superframes of 131,072 clocks
     - C3
   * - ``top_early_open``
     - an entry at S = 0 with A = 16 on every carrier at 3.2, 1.0, 0.4 and 0.2 Msym/s, which opens up to 11,520 clocks before its superframe starts. The switch applies at superframe 2, so the first entries of the new bank open during the last superframe of the old one, and the entries at S = 0 of superframe 4 open before RUN is cleared at its start and still finish
     - R2
   * - ``top_drop_run``
     - 15 carriers at 3.2 and 2 Msym/s with 64 to 128-symbol bursts, an 8-record ring, and software that stops reading records from the middle of superframe 1 to the middle of superframe 2, across a plan switch. Queues fill and drop runs form on several carriers at once. Every drop-run record is checked by sequence, status, reason and fields, none lost or repeated, and while no record can leave a carrier's tickets never leave its run once one has joined it (sticky run)
     - R3, C5, C6
   * - ``top_ext_strobe``
     - SF_EXT with SF_DELAY 20,000: superframes of 65,536, 40,000 (next strobe early, entries past its end are plan errors), 95,536 (next strobe late) and 20,000 clocks (a strobe in the start clock of the previous superframe), a strobe before the announced start (ignored, one plan error), a switch requested between a strobe and its bank decision. SF_COUNT and STATUS in each superframe, CNT_PLAN_ERROR exactly
     - R2, C4
   * - ``top_late_corr``
     - every carrier at 3.2 Msym/s (roll-off 0.2, NCO 0) with back-to-back 96-symbol QPSK bursts and the 64-symbol UW, A = 0, in 31 groups whose UWs end together, so that eight detections of lane 0 queue at its estimator and the last correction of each group arrives after its payload has ended (late corrections, below). Every record and LLR sign, and every payload symbol of sd_est (lane tap) against the tapped sd_mf items: the cubic at the header's timing for a burst without a seam and before a seam, the on-time item after it, and at the seam the on-time item or, after a negative step, the seam polynomial. CNT_LATE_CORR must equal the detected bursts without a seam, LATE_CORRECTION must be set and drive o_irq alone, and both are cleared by their writes
     - R6
   * - ``top_est_overflow``
     - past one rule of the specification, below. Carrier 3 at SYM_PERIOD 20 with SYM_INC set for 30 clocks per symbol and sent at that rate, a 1,024-symbol burst whose feed ends a third of the payload early, a 512-symbol burst that waits for its handoff, and six openings without signal. Carriers 1, 5, 6 and 7 at 3.2 Msym/s detect one burst each during the wait, and before and after it, while lane 1 runs a drawn plan. Dropped records with reason ring overflow (ID valid, modulation and width, estimates given, no LLRs, RING_NEXT with or without the burst's allocation), at least one of them on a carrier that keeps the rules, CNT_DROPPED and DROPPED, and CNT_LATE_CORR equal to the detected bursts without a seam. Every other record of the carriers that keep the rules is detected, with its LLR signs, estimates and sd_est payload symbols checked as in ``top_late_corr``. Carrier 3's own records are checked for order and identity only
     - none
   * - ``top_apb``
     - a write in the first clock after a reset with the memory and after a block reset alone, every strobe pattern on eleven registers (fields kept, reserved bits 0), PLAN_SWITCH without the strobe of byte 0, plan words merged by strobes, partial writes to the settings and segment windows ignored, a plan written byte by byte and run, REC_RD and LLR_RD rewritten continuously so that writes meet record responses and LLR beats in the same clock, IRQ_STATUS cleared by the strobed byte only, a counter cleared by a partial write
     - none
   * - ``top_axi_stall_all``
     - 15 carriers, 8PSK bursts of 400 to 900 symbols at 3.2 Msym/s on even carriers and 0.5 Msym/s on odd ones, AXI held for 12,000 clocks. Fast bursts across the hold may drop for LLR overflow, and the test requires a drop while a slow burst across the hold is detected
     - C5
   * - ``top_switch_mid``
     - 15 carriers with 200 to 500-symbol bursts and a plan switch at superframe 2. The last entry of every carrier in the old bank is a 200-symbol QPSK burst that ends 24 symbols into the next superframe, so every carrier has a burst that opens under the old bank and ends under the new one, and the test requires them
     - C3
   * - ``top_apb_access``
     - writes with every strobe pattern, none included, to every global read-only register and LLR_WR of three carriers (no PSLVERR, values kept, the time base runs on; FE_POWER and FE_DC take one random strobe pattern and are not compared, as they move on their own), to the read-write registers that ``top_apb`` leaves out, and to five plan entries. Then the whole setup, both banks and the segment and settings windows written in strobed parts with garbage in the bytes not strobed (and partial writes of garbage ahead of every window word), and a run of three superframes with a switch at superframe 2. While it runs, random writes to read-only registers and CTRL writes without the strobe of RUN, and strobed window writes while the switch is pending (PSLVERR, no effect). Every record, LLR, counter and interrupt checked
     - none
   * - ``top_ring_race``
     - 15 carriers at 3.2 and 2 Msym/s, a record ring of 6 records and LLR rings of 128 bytes (carrier 12), of exactly the largest burst plus 8 bytes (carrier 6) and of 1 to 4 KB. The host moves LLR_RD of a carrier eight bytes per write, up to eight writes, as that carrier's LLR burst is accepted on AW, and REC_RD as a record write is accepted, so the writes land among the hardware's beats, and it frees nothing in two stretches of 30,000 and 12,000 clocks. At the ports: records only into the slot after the last, never into the slot before REC_RD, no LLR beat into space held by a record in memory that software has not freed. From the records: a detected burst's allocation fits the space that LLR_RD left at its record, and a burst dropped for LLR space did not fit the space left at its opening. REC_RING_FULL set after the ring filled and not before. Outcomes as predicted, except that a detected burst may instead be dropped for LLR space (checked as above) and, from 20,000 clocks before a stretch to 30,000 after it, for queue full (drop runs)
     - none
   * - ``top_reset_access``
     - TIME_LO read in the first clock after the power-on reset, then eight resets of 1 to 6 clocks in mid-traffic while a write burst is in flight (memory reset too), each with one access in the first clock after it (STATUS, REC_WR and TIME_LO reads, writes to a plan word, a settings word, IRQ_ENABLE, LLR_RD and a UW word), reset values checked after each, then a clean checked run
     - R4
   * - ``top_reg_rules``
     - the register points of ``interface.rst`` (Register map, Run, superframes and plan switch): every bit of SF_LEN and SF_DELAY, the alignment bits of REC_BASE and of LLR_BASE, LLR_SIZE and LLR_RD reading 0, PLAN_SWITCH taking bit 0 only with its strobe and reading 0, the switch with RUN clear (STATUS set up at w + 1 and w + 2 shows SWITCH_PENDING and the old bank, at w + 3 the new one, window writes refused exactly while pending), RUN cleared with a switch pending (switch in w + 2), PLAN_SWITCHED after a switch of each kind. An internal-mode run with strobes on the input (ignored, not counted) and LLR bases written with their alignment bits, then W1C writes that clear only strobed bytes and counter writes with any strobes. An external-mode run with strobes while RUN is clear, a strobe in the clock of the RUN write (ignored) and one in the next clock (superframe 0), and strobes after RUN is cleared (ignored, not counted)
     - none
   * - ``top_switch_again_int``, ``top_switch_again_ext``
     - a second PLAN_SWITCH request after a first, in internal mode (SF_LEN 16,384) and in external mode (SF_DELAY 20,000, strobes 20,001 clocks apart), without a plan. With RUN clear (and SF_EXT set in the external-mode test) one sequence per access phase of the second request from w + 2 to w + 6 of the first (switch in w + 3). With RUN set the first request comes 200 clocks before the bank decision of a superframe, and the second in one of the five clocks before its start, the start clock or the three after it, or two, three or about 8,300 clocks after the first, one sequence each. Two more sequences repeat the request every second clock over the whole pending span, one on odd and one on even distances. The expected switches follow the rules of ``interface.rst``: a request while one is pending has no effect, and any other switches in its clock w + 3 with RUN clear, or with RUN set at the first superframe whose bank decision comes at least two clocks after it. A STATUS read is set up in each switch clock, except the first one when the second request's access phase lies in it or in one of the two clocks after it, because that request then holds the bus (w + 3 to w + 5 with RUN clear). These reads and those next to each switch, where the bus is free, give BANK and SWITCH_PENDING, PLAN_SWITCHED is read and cleared after each switch, and STATUS and PLAN_SWITCHED are read again in the next three superframes, where no further switch may come
     - none
   * - ``top_switch_decision``
     - a PLAN_SWITCH request with its access phase 3, 2 and 1 clocks before the bank decision of a superframe and in the decision clock, one sequence each, in internal mode (SF_LEN 16,384, where the decision falls in the start clock of the superframe before, and 20,000) and external mode (SF_DELAY 16,384, where the decision falls in the strobe's clock, and 20,000), without a plan. Requests 2 or more clocks ahead switch at that superframe and later ones at the next (``design.rst``, Plan and apertures). STATUS is read at w + 1, around the superframe start that does not switch and around the one that does, PLAN_SWITCHED once after the switch and not before, and CNT_PLAN_ERROR is 0 at the end
     - none
   * - ``top_switch_window``
     - window writes and reads at the edges of a pending switch while RUN is set (SF_LEN 20,000, no plan), on a plan word, a segment word and a settings word of a disabled carrier, with the words of both banks kept in the testbench. A write set up at w + 1 of the request and one set up in the clock before the switch get PSLVERR and change neither bank, a write set up in the switch clock is taken into the new shadow bank, a read set up five clocks before the switch returns the old shadow's word, one in the clock before returns either bank's word and one in the switch clock the new shadow's word. With RUN cleared while a switch is pending, a write set up at c + 1 of that CTRL write is refused and one at c + 2 taken into the new shadow. Both banks are read back by switches with RUN clear after each part
     - none
   * - ``top_run_stop_open``
     - RUN cleared by a CTRL write whose access phase w is aimed at a clock, with nine carriers (no signal, integer symbol periods of 21 to 64 clocks) opening their only entry 40, 9, 2 and 1 clocks before w, in clock w, and 1, 2, 9 and 40 clocks after it. RUN is in effect up to clock w, so the first five must end in missed records and the others take no ticket, and no carrier of the second group may become active. Six more carriers have 400-symbol bursts with signal open across the clear, which must be detected. Then, in external mode with superframe 0 announced and not started, RUN is cleared by a write with a strobe in its clock w, which is taken and counted as a plan error, and again with the strobe in clock w + 1, which is ignored (CNT_PLAN_ERROR 1 and 0)
     - none
   * - ``top_uw_rewrite``
     - 15 carriers at 2.67, 2 and 1 Msym/s, two superframes, and 12 aimed rewrites of a UW entry's symbols and threshold, with its length kept, inside the UW span of a burst that uses it, restored 300 to 3,000 clocks later. Bursts of that entry open at any time of a rewrite may end detected or missed, with LLRs and estimates unchecked. Every other record is checked in full, and every ticket must end in one record in order with the counters equal to the records (``interface.rst``, UW table). A detection with the restored entry is required
     - none
   * - ``top_llr_ring_move``
     - 15 carriers at 2.67 and 2 Msym/s, two superframes, and three ring changes in the payload of a burst in superframe 1: carrier 3's LLR_BASE moves by 512 KB, carrier 10's LLR_SIZE doubles and carrier 15's LLR_SIZE is cut below its LLR_WR (to 1,664 bytes at an LLR_WR of 2,584, a size at which each later burst's fit does not depend on when the host frees space). Records of bursts in flight are checked for order, identity and outcome only, and their placement is free. The later bursts of all three carriers are checked in full, with their LLR beats exactly in their allocations inside the ring as written, RING_NEXT and LLR_WR below LLR_SIZE, and carrier 15's first allocation at offset 0. Every ticket must end in one record and the block must reach IDLE (``interface.rst``, Ordering and races)
     - none
   * - ``top_llr_ring_cut_idle``
     - two superframes, then RUN cleared, IDLE and every record read, and three rings changed: carrier 6's moved and cut below LLR_WR (6,048 to 1,592 bytes) with LLR_RD written 0, carrier 5's cut below LLR_WR (to 2,144 bytes) with LLR_RD left at its old value, and carrier 14's cut to just above LLR_WR with LLR_RD written with LLR_WR. The same plan runs again, and every later burst must be detected with its first allocation at offset 0 (at LLR_WR for carrier 14), its LLR beats exactly in its allocation inside the new ring (wraps included), RING_NEXT and LLR_WR below LLR_SIZE and its LLRs and record checked in full. IDLE at the end
     - none
   * - ``top_rec_ring_cut_idle``, ``top_rec_ring_cut_idle_rd_kept``
     - REC_SIZE 256, twelve records written and read, RUN cleared, IDLE, REC_SIZE cut to 8 with REC_RD written 0 (in the second test left at 12, and REC_BASE moved too), then three superframes with the host away for one of them, so that the ring fills. Every record must go to REC_BASE + 32 * k with k the next index below 8, never into a full ring, REC_RING_FULL must be set when the ring is full and not before, and REC_WR must end below 8 with the block IDLE
     - none
   * - ``top_ring_cut_running``
     - the plan of ``top_llr_ring_move``, with the LLR rings of carriers 2, 9 and 13 cut below their LLR_WR in the payload of one of their bursts and the record ring cut from 256 to 8 records at a REC_WR of 134, without waiting for IDLE. The host takes each record as it was written on the bus. Bursts in flight at a change are checked for order and outcome only. Every later burst is checked in full, its LLR beats exactly in its allocation inside the ring as written and its record at the next index of the ring of 8, never into a full ring. IDLE at the end, with REC_WR at the index after the last record written
     - none
   * - ``top_llr_base_page_sweep``
     - carrier 4 alone, an 8PSK burst of 4,000 symbols at 3.2 Msym/s with 6-bit LLRs and then a short burst. At ten points of the long payload B is held until four writes are outstanding and a chunk waits, and LLR_BASE is written so that the chunk's 16 beats would reach past a page end (64 bytes, then 8 bytes before it), the new base holding from two clocks before to two clocks after the chunk's AWVALID. Every AW is checked against the 4 KB rule, each point must issue the waiting chunk within two clocks of the new base, the in-flight burst's beats lie at their ring offset from a base already written, and the short burst lies in the ring at the last base. Both records and all LLRs are checked in full
     - none
   * - ``top_random_1`` to ``top_random_8``
     - a plan drawn from ``+seed``: eight rates (3.2 and 0.2 Msym/s and six uniform), lengths, apertures, back to back, bursts without signal, payload-rule and overlap drops, phase walks (on QPSK and pi/2-BPSK payloads of 400 symbols or more, as the specification sets no walk rate for the tracker), 4 and 6-bit LLRs, strong carriers, aperture edges, AXI stalls, an AXI hold (LLR overflow allowed across it) and a plan switch, each by chance. The test seeds its own thread with ``+seed`` before its first draw, so the plan, the bursts and the stalls follow it, while the UW table follows the simulator seed of the run script
     - none
   * - ``top_carrier0``
     - carrier 0 at 0 Hz (NCO 0, no frequency offset) at 200 ksym/s and 3.2 Msym/s, alone and between carriers 1 and 15 sent 10 dB stronger, every modulation at Es/N0 20 dB, an ADC DC offset of 3% and -2.5% of full scale that the model adds, FE_CTRL at its reset value. Four runs of one superframe of 524,288 clocks with bursts in its second half only, after the DC loop's acquisition from reset. Every record, estimate and LLR sign checked
     - none (DC removal)
   * - ``top_opening``
     - carriers 3 and 12 at 3.2 Msym/s with back-to-back 64-symbol bursts (UW 32) at A = 16 and every UW at the late edge, so that two bursts of the carrier are open at each detection; then the same on every carrier but 0 (3.2 and 2 Msym/s in turn), and short bursts (64 to 100 symbols, half back to back) at random positions on the same carriers, all at Es/N0 27 dB so that any wrong bit is the chain's. Start offsets and LLRs checked against the model, detection instants printed from the lane tap
     - R1, C1, C2
   * - ``top_seam_8psk``
     - the bit error of ``top_plan_switch`` carrier 15 seq 4 reduced: carriers 4 and 15 at 1 Msym/s, 8PSK at Es/N0 20 dB, UW 32, A = 10, cold openings, true starts -0.42 symbol off the opening grid, so that every correction is a negative step of about 0.45 symbol. Strict bit count, and every burst with an error is printed symbol by symbol at the unit boundaries (sd_mf items around the seam, sd_est and sd_trk outputs, sd_map LLRs) against the model's matched filter
     - R6
   * - ``top_gate_mix``
     - carriers 2 and 5 (lane 0) and 10 and 13 (lane 1) at 3.2 Msym/s, 6-bit LLRs on carriers 2 and 10 and 4-bit LLRs on 5 and 13, three 128-symbol bursts per carrier with the 64-symbol UW that take pi/2-BPSK, QPSK and 8PSK in turn (plan knob ``modulation_turns``), Es/N0 20 dB without gain steps, 10% stalls on AW, W and B, one superframe of 16,384 clocks (the shortest SF_LEN). Every record and LLR sign, counters and interrupts, STATUS.IDLE with no write outstanding and every active bit low at the end. The bursts are counted per lane, modulation and LLR width, and the test fails if a lane carries no burst of a modulation or of an LLR width. It ends after 0.54 ms of simulated time (about 35,000 clocks), against 2 ms for ``top_smoke``, and it is the default test of the gate-level runs
     - none
   * - ``top_gardner_level``
     - carrier 5 at 3.2 Msym/s, ten 4,096-symbol QPSK bursts at levels of -10, -5, 0, 5 and 10 dB around nominal with the noise scaled alike (Es/N0 10.01 dB), the symbol clock 100 ppm off the plan's period (sign alternating), random fractional timing and frequency offset. BER against the target and no slip on any burst
     - R7
   * - ``top_trk_phase``
     - target, below
     - none
   * - ``top_ber_d2``, ``top_ber_d4``, ``top_detect_d4_1`` to ``top_detect_d4_3``
     - targets at the lower rates, below
     - R7, R8
   * - ``top_loop_trk_2`` to ``top_loop_trk_9`` (seeds 2, 3, 5, 6, 8 and 9)
     - the plan and the measurement of ``top_trk_phase`` at the model's loop gains, with the plan and the noise drawn from the seed. The RMS phase error must meet the target, and no burst may slip, by the scoreboard's check or by a phase beyond 45 degrees over any 16 symbols of the tap
     - none
   * - ``top_loop_gardner_2`` to ``top_loop_gardner_6`` (seeds 2, 3, 5 and 6)
     - the bursts of ``top_gardner_level`` at the model's loop gains, drawn from the seed. BER against the target, no slip, and the sampling instant of every payload fitted from the tap (Loop gains, below)
     - R7
   * - ``top_loop_ber_2`` to ``top_loop_ber_6`` (seeds 2, 3, 5 and 6)
     - the plan of ``top_ber`` at the model's loop gains, drawn from the seed
     - R7
   * - ``top_fe``
     - no bursts. The ADC gets a DC offset plus alternating samples whose amplitude changes every 16 samples, so every DC block sums to its offset. FE_DC and FE_POWER are read at random instants and compared exactly with a front-end model written from ``units/fe.rst`` (``fe_model``), which steps every sample with the FE_CTRL value in effect from clock w + 1 of its write. FE_CTRL is written clear of window starts and block ends. Windows of 4,096, 64, 16 (POWER_LOG2 3, clamped to 4) and 1,024 samples, POWER_READY set only after a window end, o_irq with IRQ_ENABLE 0, 0x3bf and 0x40, DC_FREEZE while the offset moves, release with DC_SHIFT 8 (the next block's mean taken whole), then a reset in mid-window and the reset values again
     - none
   * - ``top_window``
     - QPSK at Es/N0 28 dB with a payload phase walk of 0.08 cycles (29 degrees), WIN_TAN 0 on even carriers and 30 degrees on odd ones, both window modes. sd_trk's output symbols (lane tap) against the model's matched filter output from the same ADC samples, which has the walk removed, over the last 64 payload symbols. A window of 0 accepts only errors of exactly 0, so the walk must remain, 0.6 to 1.4 of it on average over the bursts (a single burst also carries the drift of its UW frequency estimate). With 30 degrees at most 8 degrees may remain on any burst. Every record checked. A run with a window of 1 degree left 0.82 of the walk on average (5 to 38 degrees of 27 on single bursts), because errors inside 1 degree still reach the loop's integrator at this SNR, so that setting does not tell the window from a slow loop
     - none
   * - ``top_aperture_out``
     - 15 carriers at 3.2 to 0.5 Msym/s, every modulation, no back to back, 40% of the bursts sent with the UW start 4 symbols before S - A or after S + A, at Es/N0 20 dB and 30 dB. Those must be missed and the others detected (scoreboard outcomes). CARRIER_ACTIVE is read every 100 to 700 clocks and must equal ``o_carrier_active`` of the access clock or the one before, and at idle each LLR_WR must equal the ring offset after the carrier's last allocation
     - none
   * - ``top_llr_scale``
     - QPSK and pi/2-BPSK (and 8PSK, not measured) at Es/N0 5 dB, UW 64, both LLR widths. For every payload bit the model's LLR is 2 Es/N0 / q times the max-log metric of the matched filter output from the same ADC samples. The slope of the block's LLRs on the model's, over bits within 0.6 of full scale, must lie within 0.71 to 1.41 (the Es/N0 estimate's fixed tolerance of 1.5 dB) for each width and modulation
     - none
   * - ``top_est_acc_10``, ``top_est_acc_18``
     - 15 carriers at 3.2 and 2 Msym/s in turn (NCO 0, roll-off drawn per carrier), 96-symbol bursts at Es/N0 10 or 18 dB, half of them back to back, apertures of 0 to 16, offsets within 1% of Rs, five superframes. The entries of each carrier take six kinds in turn (UW of 32, 48 or 64 symbols over all eight UW entries, QPSK or 8PSK payload), about 300 bursts of each. Frequency and phase of every record against the sent burst (phase after one constant per carrier), RMS and mean per kind beside the Cramer-Rao bound of L known symbols, and the same estimates from the model's matched filter at the true timing by the sd_est rule and by maximum likelihood. Fails if a kind's RMS frequency error or RMS phase error at the first UW symbol exceeds twice the bound's deviation (our limit, as the specification sets none), if a kind has fewer than 200 bursts, if a burst is missed, or if a burst slips (the scoreboard's check, and at every Es/N0 a run of 8 payload symbols decided turned alike). Results in ``units/est.rst`` (Accuracy at the top)
     - none
   * - ``top_ber_8psk_1e2``, ``top_ber_8psk_1e3``
     - the plan of ``top_ber`` with 8PSK payloads at Es/N0 12.06 and 14.78 dB, where exact Gray 8PSK theory gives 1.00e-2 and 1.00e-3. The loss is the test's Es/N0 less the Es/N0 at which the theory gives the measured rate, and it must stay within 0.5 dB, the margin of the QPSK target, as the requirements set none for 8PSK. At least 100 and 50 bit errors, no slip (as above)
     - R7
   * - ``top_plan_full``
     - both plan banks filled to their 1,024 entries. 15 carriers at 3.2 Msym/s (even) and 2 Msym/s (odd), superframes of 131,072 clocks, 64-symbol bursts with the 32-symbol UW (the shortest legal length), every modulation, apertures 0 to 16, about half of them back to back, 5% without signal, Es/N0 24 dB. Each carrier's share of the 1,024 entries follows the bursts it can hold. The first bank is written and read back (2,048 plan words and 16 segment words) before RUN and runs superframe 0. The second, with new entries and the same settings, is written and read back during superframe 0, ahead of the decision of superframe 1, and takes over there. Every record and LLR sign, STATUS.BANK and SF_COUNT, CNT_PLAN_ERROR 0, and from the records of each superframe exactly one ticket for each of the 1,024 entries of its bank. The log counts the entries programmed and the tickets seen
     - none
   * - ``top_uw_reserved``
     - UW entry 7 written with LENGTH 3 (reserved). Nine carriers run a drawn plan that takes UW entries at random, and carriers 3 and 11 hold hand-placed entries with UW 7: the first and the last of a segment, one whose payload would be too short behind a 48 or 64-symbol UW, and valid entries that start inside their spans. Two superframes of 65,536 clocks with every opening in the first 40,960 clocks, RUN cleared before the bank decision of the third. Every record checked, no record for an entry with UW 7, CNT_PLAN_ERROR equal to twice the UW 7 entries and PLAN_ERROR set. Then UW 7 is rewritten to 48 symbols while RUN is clear, and the same plan runs again without a reset: those entries take tickets (detected, plan conflict or payload rule), CNT_PLAN_ERROR stays 0 and PLAN_ERROR clear. The hand-placed entries keep at most three tickets of a carrier without a record, because the model does not follow the queue
     - none
   * - ``top_queue_fate``
     - carriers 3, 6 and 12 at 3.2 Msym/s, each with a 1,000-symbol burst and three entries that overlap it, so the three plan-conflict tickets wait behind the burst and the queue of four is full while it is on air. The next ticket meets the full queue: an entry that would open (carrier 3), one that breaks the payload rule (carrier 12), and one with a plan conflict followed by another (carrier 6). Each must end in a drop-run record (dropped, queue full, ID_VALID 0), and an entry 1,100 symbols after the long burst is detected (below)
     - none
   * - ``top_detect_uw32``, ``top_detect_uw48``
     - the plan of ``top_detect`` with the 32- or 48-symbol UW and the shortest bursts (64 or 80 symbols) back to back at A = 16, 30% of the apertures without signal, four superframes of 65,536 clocks. Records checked as in ``top_detect``, and the detection rate reported with its 95% interval, by sampling phase and by the UW's place in the aperture, without a limit (Detection of the shorter UWs, below)
     - none
   * - ``top_full_scale``
     - the top of the input range. ``interface.rst`` gives the 12-bit ADC word but no largest level, and the channelizer saturates only for channel content above full scale (``units/chan.rst``), so we take the ADC's full scale. Bursts sit in 36 slots that never overlap on air: carriers 5, 6 and 7 (lane 0) and 9, 10 and 14 (lane 1) alone, and carriers 2 and 12 between neighbours (1 and 3, 11 and 13) sent 10 dB stronger. Each slot is scaled so that its noise-free sum peaks at 1,954 LSB per rail (2,047 less 5.5 times the noise rms per rail, -0.41 dBFS), and every other burst of a carrier takes a gain step of 1 to 4 dB below that. Every modulation, UW length and LLR width at full scale in both lanes, d = 0 to 4, Es/N0 30 to 60 dB at the default noise. Every record, estimate and LLR sign, amplitude and phase after one gain and constant per carrier, no ADC sample clipped. The ADC peak and the largest sd_mf item of each lane (lane tap) are reported, and a burst whose frequency is out of tolerance is printed with the model's estimates at sampling offsets and the detector metrics' vertex recomputed from the tapped sd_mf items. ``+backoff_db`` and ``+noise_sigma`` move the level and the noise for comparison. In ``make test-top_full_scale`` the ADC peaked at 2,000 LSB (-0.21 dBFS) with no sample clipped, the largest sd_mf item was 32,768 in lane 0 (two items at a rail's limit) and 32,197 in lane 1, and the largest amplitude field 22,024. The test fails on one frequency at Es/N0 43 dB, where every UW sample at the peak saturates the detector word and sd_est's timing goes to its clamp (``dv/known_failing.list``). At 6 dB below full scale, or at full scale with the noise at 96 LSB rms, the same plan passes. Simulator seeds 101 and 102 give six and seven frequencies out of tolerance at Es/N0 43 to 60 dB, each with every UW sample at the peak clipped, and seed 102 one phase, with every record detected and no bit wrong at either seed (README, Known issues)
     - none
   * - ``top_slip_qpsk_uw32``
     - the invariant of no cycle slip where the loop model is weakest. QPSK bursts of 544 symbols (the 32-symbol UW and 512 payload symbols) at Es/N0 10 dB without gain steps on all 15 carriers, 3.2 Msym/s on even and 2 Msym/s on odd ones, NCO 0, random phase, fractional timing and offset within 1% of Rs, GAINS 0x0000A5D4, half of them back to back, four superframes of 524,288 clocks. The last two run a second bank with the same entries and every carrier's window mode turned over, so each mode carries half of the bursts. Fails on any slip by the scoreboard's check, below 2,000 bursts, or if a mode carries less than 45% of them (Slips after the 32-symbol UW, below)
     - R5
   * - ``top_twin_miss``, ``top_twin_b2b``, ``top_twin_plan_switch``, ``top_twin_axi_drop``, ``top_twin_drop_run``, ``top_twin_gate_mix``
     - the stimulus and checks of ``top_miss``, ``top_b2b``, ``top_plan_switch``, ``top_axi_drop``, ``top_drop_run`` and ``top_gate_mix`` on the twin bench, which also requires a second block from its own random start to give the same outputs in every clock (Twin bench, below)
     - R9

The lane tap (``dv/top/sd_top_lane_tap.sv``) is bound into every ``sd_lane`` and records, per carrier and sequence number, the opening item after sd_mf, the detection, sd_est's header and output symbols, sd_trk's output symbols, sd_map's LLRs, and every sd_mf item with its seam.
It only observes unit ports, and every expected value still comes from the model.
``+tap`` on any top test prints this view for every burst with a bit error.
With ``+dump_carrier=N`` added, the tap also writes the sd_chan, sd_tune and sd_mf streams of carrier N to files in the run folder, and the diagnosis of a burst of that carrier with a bit error writes its ADC samples (the burst's own signal and that of all other bursts apart) and its parameters.
``scripts/lane_dump.py`` compares these streams with floating-point models of each stage and with the model's matched filter, for carriers at 2 Msym/s.

Slips after the 32-symbol UW
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``top_slip_qpsk_uw32`` sends the bursts on which the loop model of ``units/trk.rst`` (Wider gains at the start of the payload) slips most at the phase target's operating point.
The model slips on 143 of 10,000 such bursts, 142 of them in fixed window mode, so the test's 2,168 bursts expect 31 slips without a gear and leave no chance of a pass.
With the gear of that section the model slips on 2 in 10,000, which gives 0.43 expected slips here, so a loop that has the gear still fails on about one draw in three.
A run without a slip bounds the rate below 0.14% (95% confidence), a tenth of the rate without the gear, but it cannot confirm the geared rate.
It took 265 s of CPU time without coverage (``make test-top_slip_qpsk_uw32``, 317 s of wall time on the shared machine) and 306 s with coverage (``dv/bin/run_tests`` with ``SD_COVERAGE=1``), and about 570 MB, so ``dv/long_tests.list`` starts it beside the d = 4 detection parts.

The verdict is the scoreboard's slip check, unchanged.
A slip turns the rest of the payload, so its run rule (8 payload symbols turned alike) sees every slip that leaves 8 or more symbols of the 512 turned, and only a slip in the last 7 symbols goes unseen.
The loop model counts slips by the same run, so no second rule is needed.
The scoreboard keeps the carrier and sequence number of each slip for the log.
Beside the verdict, the test runs the loop model on the sd_est output of every burst (lane tap), once from sd_est's header and once from the true phase and frequency, and prints a ``SLIP`` line for every burst where sd_trk or either run slips.
The line gives the window mode, the rate, the superframe, the header's phase and frequency error at the first payload symbol, and the turned runs.
``+trace`` adds a ``HEADER`` line for every burst.

On the RTL before sd_trk's gear (``make test-top_slip_qpsk_uw32``) 45 of the 2,168 bursts slipped, all in fixed mode (45 of 1,084, 4.2%), and none of the 1,084 in tracking mode.
The loop model on the same sd_est output slips on 46 bursts, 45 of them those of sd_trk, and from the true phase and frequency on none.
The slipped bursts had header frequency errors of 1.42e-3 to 2.47e-3 cycles per symbol (2.1 to 3.6 bound deviations), and their turned runs start at payload symbols 121 to 460, after the end of the 96-symbol bursts of ``top_est_acc_10``.
The slips therefore follow the loop on the chain's own headers.
Their count lies 2.5 standard deviations above the model's 31, and the chain's UW frequency error is 1.07 bound deviations RMS here against 1.05 in the model.
The excess comes from the tails of the chain's UW estimate.
In the ``+trace`` run, 66 of the 1,084 fixed-mode headers were more than 1.4e-3 cycles per symbol off, where a Gaussian error of the model's RMS gives about 54.
Started from the header errors of that run (200 noise draws each, with the ``track`` function of ``scripts/trk_slip_mc.py`` called from a short script that is not kept), the loop in AWGN expects 46.8 slips in fixed mode (standard deviation 2.6) and 0.2 in tracking mode, against the 45 and 0 seen.
``scripts/trk_slip_mc.py --trace`` reads only the 8PSK ``TRACE`` lines of ``top_est_acc``, so it does not give this figure itself.

With the gear (``make test-top_slip_qpsk_uw32`` on this revision) one burst of the 2,168 slips, carrier 14 seq 25 in fixed mode, after a header 2.295e-3 cycles per symbol (3.37 bound deviations) and 18.3 degrees off.
sd_trk turns from payload symbol 299, and the loop model from the same header turns at the same symbol, while from the true phase and frequency it does not slip.
The UW frequency error was 1.07 bound deviations RMS, as before the gear, and the test still fails.

Twin bench
^^^^^^^^^^

The twin bench (``dv/top_twin``) builds the top-level testbench with ``SD_TWIN`` defined.
It places a second ``sd_bdm`` (``u_twin``) beside the DUT on the same input nets: reset, ADC samples, strobe, APB, and the AXI ready and B signals of the one memory model, which serves the DUT.
Verilator gives every flop and RAM model of each instance a random start of its own (``--x-initial unique`` with ``+verilator+rand+reset+2``), so the two blocks begin in different states.
From the second clock of the first reset the testbench compares the twin's outputs with the DUT's in every clock:

* PREADY, AWVALID, WVALID, BREADY, o_irq and o_carrier_active in every clock;
* the AW fields while AWVALID is high, the W fields while WVALID is high, PSLVERR in an access phase with PREADY high, and PRDATA there on a read.

A payload outside those clocks is free under AXI4 and APB4, and it is only counted.
Datapath flops are not reset, so payloads of the two blocks do differ while their valid is low, in 22,000 to 29,000 clocks of each twin test (the count is in the log).
The first difference fails the test and prints every differing output with both values, the clock and the inputs of that clock.
Equal outputs through a run show that no output of that run was formed from state that neither reset nor an opening had set, which is what design review finding R9 asks of recursive state.

The check is two-state.
Both starts are random 0 and 1, never X, so a state used before it is set is caught only where the two random values differ in a way that reaches an output, and ``make test`` runs each test on one simulator seed.
It is not a run from X, and that case of R9 stays open (README, Known issues).

The scoreboard, the record monitor and the lane tap see the DUT alone.
The lane tap is bound into every ``sd_lane``, and under ``SD_TWIN`` the taps inside ``u_twin`` find ``u_twin`` in their own instance path and stay silent.
The port checker is bound into both blocks, so the twin's ports are checked against the same rules.
``top_gate_mix`` with ``+tap +dump_carrier=2`` wrote the same stream files on the twin bench as on ``dv/top``.

The six twin tests take the plans of their namesakes, which between them give cold and warm openings (``top_b2b`` nearly all warm), detections and misses, plan-conflict and payload-rule drops (``top_miss``), LLR-space, LLR-overflow and bus-error drops (``top_axi_drop``), drop runs at full queues across a plan switch (``top_drop_run``), a plan switch with bursts across it (``top_plan_switch``), and every modulation in both lanes with both LLR widths (``top_gate_mix``).
No twin test has ring-overflow drops, a mid-traffic reset or the external superframe strobe.
``make test-top_twin`` ran them in 41, 39, 69, 39, 55 and 8 s of one core (``top_twin_miss`` to ``top_twin_gate_mix`` in the order of the list) on the shared machine under load, after a bench build of about 8 minutes on two cores.
With the same binary run directly at simulator seeds 31 and 101, all six passed as well (7 to 62 s each).

We also checked that the compare can fail, on a copy of the bench at simulator seed 31 with ``+test=gate_mix``.
With the twin's first REC_BASE write taken away (PSEL held low for it), the test failed in that write's access phase on o_pready (DUT 1, twin 0).
With bit 12 of that write's data inverted for the twin during its setup and access phases, it failed 22,170 clocks after reset at the first record write, on o_awaddr (DUT 0x10000000, twin 0x10001000).
The same copy without a fault passed at that seed.

Seed sweep
^^^^^^^^^^

We ran the randomized top-level tests on seeds that CI does not use, with the binary and plusargs of ``dv/bin/run_tests``.
The runs were:

* ``top_random`` with ``+seed=100`` to ``139`` at simulator seed 7, and seeds 100 to 103 again at simulator seeds 31 to 34 (44 runs);
* ``top_smoke``, ``top_miss``, ``top_b2b``, ``top_walk``, ``top_edge``, ``top_plan_switch``, ``top_axi_drop``, ``top_axi_stall_all``, ``top_switch_mid``, ``top_drop_run``, ``top_rates`` and ``top_early_open``, which draw their plans from the simulator seed, at simulator seeds 101, 102 and 103 (36 runs);
* ``top_random_1`` to ``top_random_8``, and ``top_switch_mid`` at simulator seeds 7 and 101 to 105 after the change below.

Every run ended with its own verdict, in 31 s on average, and none reached the watchdog.

.. list-table::
   :header-rows: 1

   * - runs
     - passed
     - failed
   * - ``top_random``, 44
     - 44
     - none
   * - the twelve plan tests, 36
     - 32
     - ``top_b2b`` at 102 (bit errors), ``top_switch_mid`` at 101 (a bit error), 102 and 103 (required cover point)
   * - ``top_random_1`` to ``top_random_8``, 8
     - 8
     - none
   * - ``top_switch_mid`` after the change, 6
     - 5
     - 101 (a bit error)

``top_switch_mid`` at 102 and 103 reached no burst across the switch, because the generator places the last burst of a carrier by chance.
The test now ends the old bank of every carrier with a burst that runs into the next superframe, and all six runs after the change reached 15 such bursts.

The two bit-error failures are kept as ``top_b2b_102`` and ``top_switch_mid_101``, listed as known failures.
In ``top_b2b_102`` the model's matched filter on the same ADC samples decides every bit right, while sd_est's frequency estimate is 4.2 bound deviations off and its payload drifts past the 8PSK decision boundary.
Every lane stage matches its floating-point model on that burst, and the error comes from a timing estimate 0.08 symbols late, which the UW metric gives at this burst's frequency offset (sd_est notes, Timing at a large frequency offset).
In ``top_switch_mid_101`` the model's matched filter at the true timing, frequency and phase decides the same symbol wrong, so the strict bit check fails on an error that the ideal receiver shares.

The CI seeds of ``top_random`` reach neither ``detected_phase_walk`` nor ``detected_walk_past_pi_over_m``, and only seed 6 reaches ``detected_aperture_edge``.
We added ``top_random_117`` and ``top_random_134`` (phase walks past pi/M, the second with a plan switch and 54% back to back) and ``top_random_138`` (aperture-edge starts with a plan switch, an AXI hold and 59% back to back).
No ``top_random`` run, old or new, dropped a burst for LLR overflow, so that reason is reached only by ``top_axi_drop`` and ``top_axi_stall_all``.

Late corrections and ring overflow
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A correction comes late when the estimator's queue delays it past the payload end of its burst.
The payload is at least 32 symbols, which at 3.2 Msym/s leaves 640 clocks after the UW end, and a lane holds at most eight carriers, so at most seven detections can be served ahead of one.
At the specification's 160 clocks per detection the eighth correction of an aligned group would leave about 1,120 clocks after the first detection and miss any 32-symbol payload.
The block's estimator is faster, so we measured it with the lane tap: the clock from each detection to the seam item of its burst, and to the on-time item of its payload end.

.. list-table::
   :header-rows: 1

   * - plan (every carrier at 3.2 Msym/s, UWs ending together, back to back)
     - lane 0, detection to seam of the first to the last in time
     - detection to payload end
     - last correction of lane 0
   * - 64-symbol bursts, UW 32 (``top_late_corr`` with ``+late_len=64 +late_uw=0``)
     - 51 to 501 clocks, 64 clocks per detection
     - 626 clocks
     - in time, seam 6 symbols before the payload end, 0 of 600 late
   * - 80-symbol bursts, UW 48 (``top_late_corr`` with ``+late_len=80 +late_uw=1``)
     - 51 to 564 clocks, 73 clocks per detection
     - 570 clocks
     - in time, seam 3 symbols before the payload end, 0 of 570 late
   * - 96-symbol bursts, UW 64 (``top_late_corr``)
     - 51 to 564 clocks for seven, 85 clocks per detection
     - 627 clocks
     - discarded in all 31 groups

Lane 1 has seven carriers, and its last seam came 3 symbols before the payload end.
The queue order follows the channel order of the lane (carriers 0, 4, 2, 6, 1, 5, 3, 7), so carrier 7 is served last.
Eight carriers of a lane at 3.2 Msym/s and roll-off 0.2 leave 0.16 MHz between adjacent bands, less than the 0.3 MHz that the plan generator keeps, and the specification allows it.

The sample ring of sd_est is not overrun by any plan within the specification's limits:

* A carrier's readout takes a symbol at least every 14 clocks, and at most one arrives every 20.
* A lane writes the ring at most 0.4 times per clock (one write per symbol, eight carriers at 20 clocks per symbol), and the readout needs one read per payload symbol plus at most 33 UW reads per detection, within the 0.6 read clocks left.
* A handoff waits only while its carrier's previous burst is in readout. With A at most 16 and a UW of at least 32 symbols, the next UW of a carrier ends no earlier than the last symbol of the burst before it, so that wait lasts a few symbols.
* The estimator delays a handoff by seven detections and one post-processing step at most, under 1,000 clocks in the measurements above, which is 50 of the ring's 256 symbols at 3.2 Msym/s.

Going past the rate limit does not change this, because SYM_INC is below one half symbol per sd_mf input sample, so a carrier writes at most one symbol per 16 clocks and a lane 0.5 per clock, which still leaves a read clock for every payload symbol.
``top_est_overflow`` therefore breaks the rule that SYM_INC equals 16 * 2^d / SYM_PERIOD on one carrier.
The feed after a detection is sized from SYM_PERIOD (20 clocks), so with symbols every 30 clocks it ends after about two thirds of the payload and the burst stays in readout until the carrier's next opening feeds it again.
The carrier's next burst then waits for its handoff and holds the lane's estimator, and the bursts detected behind it are overrun.
On this revision it gives three ring-overflow drops (the waiting burst of carrier 3 and the held bursts of carriers 6 and 7), while the held bursts of carriers 1 and 5 are still delivered and checked.

Detection of the shorter UWs
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The requirements set a detection rate for the 64-symbol UW only, so ``top_detect_uw32`` and ``top_detect_uw48`` report the rate and set no limit.
The interval is the 95% Wilson score interval of the count.
A detection counts when its record says detected, and every detected burst also placed its UW start within the bound of the start offset check.

.. list-table::
   :header-rows: 1

   * - UW, T
     - make target
     - top level
     - unit (``units/det.rst``)
   * - 32, 2056
     - ``make test-top_detect_uw32``
     - 1,544 of 1,672 (0.923, 0.910 to 0.935), 0 false detections in 720 noise-only apertures
     - 953 of 1,000 (0.938 to 0.964), ``det_pd_uw32``
   * - 48, 1051
     - ``make test-top_detect_uw48``
     - 1,315 of 1,316 (0.9992, 0.996 to 1.000), 0 false detections in 604 noise-only apertures
     - 1,000 of 1,000 (0.996 to 1.000), ``det_pd_uw48``

The 48-symbol UW agrees with the unit.
The 32-symbol UW detects about 3 points fewer bursts at the top than in the unit, and the two intervals do not overlap.
The difference is the sampling phase of the UW.
The unit bench places its on-time samples exactly on the symbol instants.
At the top, sd_mf samples the UW on its own on-time grid, which a cold opening sets to within half an input sample of the opening instant and which a warm opening takes over from the carrier's loop (``design.rst``, Carrier lanes).
The nearer of the two samples per symbol then lies up to a quarter symbol from the symbol instants, where the matched filter's output is smaller and carries intersymbol interference.
The 32-symbol UW at its threshold sits on the steep part of its curve, so it loses several points, while the 48- and 64-symbol UWs stay near 100% (``top_detect_uw48``: 848 of 848 on the grid of a detected burst, 467 of 468 at a random phase).

With ``+detect_dump`` the test writes every opened burst (what was sent, the record, the tapped opening and detection), every sd_mf item and the UW table, and ``scripts/detect_split.py`` splits the run from those files.
It runs the detector of ``units/det.rst`` on the tapped sd_mf items and measures the vertex of the full-precision metric around each sent UW, which in the model stream places the UW to 0.056 symbols RMS at 2 dB.
``scripts/detect_phase_mc.py`` gives the rate of a full-precision detector on a matched-filter stream of the same bursts (RRC 0.2 on both sides, random symbols around the UW, frequency offset within 1% of the symbol rate) against the sampling phase.
The figures below are from one run of each at the test's seed and 4,000 model bursts per step:

.. code-block:: sh

   make test-top_detect_uw32
   cd build/out/top_detect_uw32
   ../../bench/top/Vtb +verilator+rand+reset+2 +verilator+seed+7 +test=detect_uw32 +detect_dump
   python3 ../../../scripts/detect_split.py .
   python3 ../../../scripts/detect_phase_mc.py 32 2.0 4000

We found the following:

* The detector is not the cause. At 9 bits it gives the record's outcome at all 2,392 openings (1,672 with signal, 720 without), and at full precision it detects 1,547 bursts against the 1,544 of the block.
* The chain ahead of the detector shows no SNR loss. Bursts whose vertex lies within 0.05 symbols of a sample have a mean peak C / (L P) of 0.6234 at the top and 0.6228 to 0.6233 in the model stream at 2 dB. The standard error of the top's mean is 0.0024, about 0.05 dB.
* In the model stream the rate falls from 0.957 at the symbol instant (full precision in ``det_pd_uw32``: 0.956) to 0.929 at 0.1 symbols and 0.821 at a quarter symbol, and a uniform sampling phase gives 0.902.
* A burst that continues the symbol grid of a detected burst of its carrier is sampled where that burst's timing estimate left the grid, because a 32-symbol payload ends before the Gardner loop tracks. Every other burst meets the grid at a random phase. The test prints both groups. The timing error that sd_est leaves is not known, so the model draws it from a normal distribution whose RMS is chosen to match the spread of the top's vertices.

.. list-table::
   :header-rows: 1

   * - bursts at the top
     - sampling phase
     - top level
     - model stream
   * - continuing the grid of a detected burst
     - that burst's timing error
     - 980 of 1,047 (0.936)
     - 0.946
   * - after a cold opening or on a new grid
     - uniform, 0 to 0.25 symbols
     - 564 of 625 (0.902)
     - 0.902
   * - all
     -
     - 1,544 of 1,672 (0.923)
     - 1,554 expected (0.929)

.. list-table::
   :header-rows: 1

   * - vertex from the nearest sample (symbols)
     - top level
     - model stream, uniform phase
   * - 0 to 0.05
     - 725 of 760 (0.954)
     - 0.965
   * - 0.05 to 0.10
     - 436 of 460 (0.948)
     - 0.934
   * - 0.10 to 0.15
     - 207 of 237 (0.873)
     - 0.905
   * - 0.15 to 0.20
     - 110 of 125 (0.880)
     - 0.853
   * - 0.20 to 0.26
     - 66 of 90 (0.733)
     - 0.771

The bursts at a random phase detect as often as in the model (0.902 in both).
Of the bursts on a detected burst's grid, 15.4% have their vertex beyond 0.1 symbols.
Timing errors of 0.05 and 0.07 symbols RMS give 12.4% and 18.2% in the model and both detect 0.946, while an error of 0.09 symbols RMS gives 25.1% and 0.939.
These bursts detect 10 fewer than the model expects (1.4 standard deviations of that count), and a timing error large enough to explain that would spread their vertices wider than the top's.
Over all bursts the top detects 10 fewer than the model expects, which is about one standard deviation of the count.
The frequency offset costs both levels alike (0.961 at the top and 0.943 in the model with a uniform phase below 0.25% of the symbol rate, 0.858 and 0.843 from 0.75 to 1%).
The rate does not depend on the symbol rate (0.923 at 3.2 and 0.924 at 2 Msym/s), the lane (0.919 and 0.928) or the UW's place in the aperture (731 of 801 within 12 symbols of S, 813 of 871 beyond).
The loss is therefore that of detection on two samples per symbol, which the specification sets, and the requirements give no rate for the 32-symbol UW.
The 64-symbol UW meets its 99% at the top with the same sampling (``top_detect``).

Plan conflicts at a full queue
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A ticket that meets a full queue starts a drop run, whatever fate sd_btp gave it, and every later ticket of the carrier joins the run while it is pending (``design.rst``, Bursts, tickets and records).
sd_btp ranks plan conflict and payload rule ahead of queue full, so such a ticket can arrive with any of the three reasons, and its run record says queue full because the run keeps no reason.
``top_queue_fate`` builds that case on three carriers.
At the full queue, carrier 3 has an entry that would open, carrier 12 one that breaks the payload rule, and carrier 6 two plan conflicts.
Every record is the one expected, the three runs included (dropped, queue full, ID_VALID 0).
The concurrent assertion ``a_run_takes_drops`` of sd_dma_seq requires a dropped ticket with one of the three reasons of issue at a busy carrier, and it holds at all four tickets.
The unit test ``dma_sticky_run`` sends two plan-reason drops to a busy carrier, and the random tickets of the sd_dma bench and of ``formal/dma`` send more.
The case was first met in the second run of an earlier ``top_uw_reserved``, whose carrier 3 held a 400-symbol burst with two plan conflicts and an open burst behind it when a further conflict opened.

Unit tests
^^^^^^^^^^

The tests of each unit are listed with their stimulus and result in the Verification section of that unit's document.
Six tests of sd_est are listed here instead.

.. list-table::
   :header-rows: 1

   * - test
     - what it runs and checks
   * - ``est_vertex``
     - four bursts per carrier at Es/N0 20 dB with the three detection metrics moved onto a rounding tie of the vertex division, halfway between two entries of the offset table. Every timing step is checked against the testbench's own table lookup to one LSB
   * - ``est_overrun_mix``
     - four carriers at 8 clocks per symbol whose detections come 180 symbols late, so that their payloads are overrun in the ring, while four carriers at 40 clocks per symbol keep the estimator busy, with every correction discarded. At least one overrun carrier must wait behind a handoff or a UW read, and the slow carriers lose no burst
   * - ``est_opening``
     - four carriers with back-to-back 64-symbol bursts, each with a 32-symbol UW at the late edge of A = 16 and detected 40 to 130 symbols late (30 more per carrier), so that detections arrive after a later opening of their carrier. At least one such detection is required, and every payload symbol is checked as in the other tests
   * - ``est_high_snr``
     - one carrier, 64 bursts with 32-symbol UWs at Es/N0 drawn from 25 to 28 dB and frequency offsets of 0.9 to 1 % of the symbol rate. Each reported Es/N0 must lie within 3 dB of the ideal data-aided estimator on the same UW (interpolated at the true timing, derotated with the true frequency and phase) and, for bursts sent above 25 dB, above 25 dB less 1.5 dB and five standard deviations of the estimate (4.343 / sqrt(L) dB each), with the mean difference within 0.5 dB. With the slope fit of the noise estimate the mean difference is +0.19 dB and every burst lies within -0.64 to +1.54 dB
   * - ``est_freq_bound``
     - 200 bursts for each UW length (32, 48, 64) at Es/N0 10 and 18 dB. The RMS frequency error must be at most 1.3 times the Cramer-Rao bound of L known symbols and within 0.1 of the bound of the same estimator in real arithmetic on the same interpolated samples, and the centre phase is reported against its bound beside a maximum-likelihood estimate
   * - ``est_reset_seam``
     - four carriers reset once each carrier's first seam has reached sd_est, then ticket 0 again with a 64-symbol UW at the late edge of A = 16, with corrections discarded on two carriers and late seams on the other two. Every carrier must read an interpolated payload symbol at or after its old seam before its own seam arrives, and every payload symbol is checked against the model

Model self-test
^^^^^^^^^^^^^^^

The model runs alone in ``dv/model_selftest`` (``make test``, no RTL).

.. list-table::
   :header-rows: 1

   * - test
     - check
   * - ``model_map``
     - QPSK and 8PSK Gray labels against ``interface.rst``, neighbours of 8PSK differ in one bit, pi/2-BPSK rotation, UW points, decisions invert the maps
   * - ``model_pulse``
     - RRC pulses have unit energy and intersymbol interference below 3e-3 after the matched filter
   * - ``model_noiseless``
     - 15 carriers of every modulation and mixed rates, odd carriers 10 dB up, one with a phase walk, quantized to 12 bits: the model's matched filter at the true timing, frequency and phase recovers every bit
   * - ``model_awgn``
     - QPSK at Eb/N0 4 dB over 38,400 bits within 15% of theory, noise power within 2% of its setting
   * - ``model_predict``
     - a hand-worked plan scheduled one superframe at a time: sequence numbers, superframes, entry indices, back to back, overlap, payload rule, no signal, a disabled carrier, a burst running past the superframe end, eight plan errors of four kinds, opening time, cold openings
   * - ``model_scoreboard``
     - ideal records and LLRs encoded per the interface pass, and flipped bits, a wrong sequence number, a wrong RING_NEXT, a UW start two symbols late and missing records are caught
   * - ``model_plan``
     - 300 rate and offset draws of four kinds are spectrally clean, and 20 power plans load every carrier to 25% with lengths in range, the payload rule kept, no overlap, no opening in the quiet start and no burst past the superframe

Known failures
^^^^^^^^^^^^^^

A failing test that stays in the suite is listed in ``dv/known_failing.list`` with its reason and the lines of its log that record the failure.
``dv/bin/run_tests`` reports it as KNOWN, and ``make test`` passes with it, only when all of these hold:

* the test ran to its own verdict and printed ``TEST FAILED``,
* every error line of its log (one that starts with ``ERROR`` or ``FAIL``, or holds ``%Error`` or ``%Fatal``) matches a recorded line, and at least one recorded error line occurs,
* every other recorded line occurs.

A recorded line matches exactly, except that ``*`` stands for any text.
The entries of the top-level tests record each error line up to the modulation of its burst, so the carrier, sequence number, check and figures must stay the same.
They also record the lines that count failed checks by kind and errors by source, so an error beyond the 30 that the scoreboard prints still changes a count.
Any other error line, a changed count, a missing verdict, a build error or a time-out makes the test FAIL, as for a test that is not listed.
Each run is repeatable on its fixed seed, so a change of the RTL or the testbench that moves a listed failure needs its entry recorded again.
A mutant's run stops at its first failure that is not recorded (``scripts/run_mutants``), so a mutant that breaks another check of a listed test counts as killed.

``make known-check``, which ``.ci/run`` calls, runs ``top_reg_rules`` with ``+expect_w3_refused`` from ``dv/known_check.d``.
That plusarg is a deliberate test bug, which expects the plan write at w + 3 of a switch request to be refused, and the target passes only when the runner reports FAIL for the test with that line as its one unrecorded error.

Targets
-------

Each target prints one line ``FIGURE name value target``.
The measured figures are given once, in the README's results table, with the runs they come from.
The last column gives only figures that the README does not carry.

.. list-table::
   :header-rows: 1

   * - target
     - figure and make target
     - how it is measured
     - measured
   * - uncoded QPSK BER at Eb/N0 7 dB no worse than theory at 6.5 dB (1.40e-3)
     - ``top_ber_qpsk_ebn0_7db``, ``make test-top_ber``
     - 15 carriers at 2 Msym/s, 64-symbol UW and 512-symbol payloads, random phase, fractional timing and offset within 1% of Rs. The odd carriers are measured at Es/N0 10.01 dB while the even ones are 10 dB stronger. Two superframes of 131,072 clocks give about 100,000 measured bits
     - README (9.77e-4 at the previous gains 6, 12, 4 and 9)
   * - 99% detection at Es/N0 2 dB with a 64-symbol UW, at most 2 false detections in 2,000 noise-only apertures
     - ``top_detect_pd_esn0_2db`` and ``top_detect_false`` (per 2,000), ``make test-top_detect``
     - 96-symbol bursts back to back with A = 16 at 3.2 and 2 Msym/s on all carriers, 60% of the apertures without signal, nine superframes giving 1,584 bursts and 2,070 noise-only apertures on this revision. A run with fewer than 2,000 noise-only apertures fails
     - README
   * - residual phase error at most 3 degrees RMS on QPSK at Es/N0 10 dB
     - ``top_phase_uw_rms_deg_esn0_10db``, ``make test-top_phase``
     - phase of the UW estimate at the UW centre against the sent phase, after each carrier's constant, NCO 0 on every carrier. Cycle slips and bit errors are counted from the LLR signs
     - README
   * - residual phase error at most 3 degrees RMS on QPSK at Es/N0 10 dB
     - ``top_trk_phase_rms_deg_esn0_10db``, ``make test-top_trk_phase``
     - the plan of ``top_phase`` (FE_CTRL at its reset value) with the carrier loop gains 2^-5 and 2^-11, chosen for this SNR (``+car_kp`` and ``+car_ki`` set others). Every payload symbol leaving sd_trk (lane tap) against the model's matched filter output at the true timing, frequency and phase from the same ADC samples, which is the sent symbol plus the same noise, so the angle between them is the chain's phase error without the noise's own angle (13.2 degrees RMS at this SNR). The UW figure of ``top_phase`` is printed beside it as ``top_trk_phase_uw_rms_deg_esn0_10db``
     - README. At timing gains 6 and 12 it read 2.97 (peak 21.0), and 3.27 with carrier gains 2^-4 and 2^-9 as well (every carrier 2.9 to 3.7), before sd_est's slope fit
   * - residual phase error at most 3 degrees RMS on QPSK at Es/N0 10 dB, at the model's loop gains
     - ``top_loop_trk_rms_deg_esn0_10db``, ``make test-top_loop_trk_N`` for N = 2, 3, 5, 6, 8, 9
     - as ``top_trk_phase``, with the plan and the noise drawn from the seed. The peak, the share of symbols beyond 6 degrees and the largest phase over 16 symbols are reported (Loop gains)
     - README
   * - uncoded QPSK BER over levels with a symbol clock offset, at the model's loop gains
     - ``top_loop_gardner_ber_qpsk_ebn0_7db``, ``top_loop_gardner_slips`` and ``top_loop_gardner_timing_rms_sym``, ``make test-top_loop_gardner_N`` for N = 2, 3, 5, 6
     - as ``top_gardner_level``, drawn from the seed, with the sampling instant fitted from the tap (Loop gains)
     - README
   * - uncoded QPSK BER at Eb/N0 7 dB, at the model's loop gains
     - ``top_loop_ber_qpsk_ebn0_7db``, ``make test-top_loop_ber_N`` for N = 2, 3, 5, 6
     - as ``top_ber``, drawn from the seed
     - 8.5e-4, 9.0e-4, 9.5e-4, 1.05e-3, no slip, from the runs of the gain choice (Loop gains)
   * - uncoded QPSK BER at d = 2 and d = 4
     - ``top_ber_d2_qpsk_ebn0_7db``, ``make test-top_ber_d2``; ``top_ber_d4_qpsk_ebn0_7db``, ``make test-top_ber_d4``
     - as ``top_ber`` at 0.8 Msym/s (three superframes of 262,144 clocks) and at 0.2 Msym/s (five superframes of 524,288 clocks), through the halfband cascade. ``top_ber_dN_bits`` gives the measured bits
     - README (9.93e-4 and 1.09e-3 at the previous gains)
   * - uncoded QPSK BER over levels with a symbol clock offset
     - ``top_gardner_level_ber_qpsk_ebn0_7db`` and ``top_gardner_level_slips``, ``make test-top_gardner_level``
     - see the test list. 80,640 measured bits, every burst checked for slips
     - README (8.19e-4 at the previous gains)
   * - detection at d = 4
     - ``top_detect_d4_N_pd_esn0_2db`` and ``top_detect_d4_N_false``, ``make test-top_detect_d4_N`` for N = 1, 2, 3
     - as ``top_detect`` at 0.2 Msym/s on all carriers, 70% of the apertures without signal, three superframes of 2,097,152 clocks, one per test (below). ``top_detect_d4_N_bursts`` and ``top_detect_d4_N_noise_apertures`` give the counts of the part, and ``top_detect_d4_N_noise_apertures_all`` those of the three superframes, where fewer than 2,000 fail
     - 327 of 327 and 0 false in 693 in each part, README for the three
   * - active bit on at most 35% of cycles at a 25% plan load
     - ``top_power_active_64sym_max`` and ``top_power_active_max``, ``make test-top_power``
     - seven carriers at 3.2 Msym/s with lengths drawn from 64 to 4,096 (one burst of each end included) and apertures from 0 to 16 (both ends included), each loading exactly 25% of one superframe of 524,288 clocks. The active cycles of that superframe's bursts, counted until the last active bit falls after the stop, over the superframe's length. Eight carriers at 2 Msym/s with 64-symbol bursts only at the same load give ``top_power_active_64sym_max``, measured against the same target, because the requirement names no burst length. The test fails only on ``top_power_active_max``
     - README: ``top_power_active_64sym_max`` does not meet the target
   * - active bit on at most 35% of cycles at a 25% plan load, 64-symbol bursts
     - ``top_power_short_active_mean``, ``make test-top_power_short``
     - all 15 carriers at rates drawn from 20 to 40 clocks per symbol in steps of 2 (3.2 to 1.6 Msym/s, d = 0 and 1), NCO 0, roll-off 0.2, 64-symbol bursts with the 32-symbol UW loading 24.4 to 25% of carrier time with random gaps, apertures drawn from 0 to 16, every modulation, Es/N0 20 dB with gain steps. Four plans of two superframes of 262,144 clocks each, every record checked by the scoreboard. Active cycles are counted as in ``top_power`` over both superframes, and their mean over the carriers of all four plans is held to the target. Each carrier's share and the split of the active time (below) are printed
     - 41.3% (38.2 to 44.1% per carrier, 41.1 to 41.4% per plan), not met (known failing)

The LLRs of a QPSK burst at 10 dB sit at or near saturation in both widths, so the tracker's own phase error cannot be read from them at the ports.
``top_phase`` therefore measures the estimator, which sets the tracker's starting point, and not the tracker's loop jitter.
The power plan puts the full-range carriers at the highest rate, where the fill time, the window and the pipeline cost the most cycles per symbol.
Its 64-symbol carriers run at 2 Msym/s, because two adjacent carriers at 3.2 Msym/s cannot keep the 0.3 MHz gap.

The detection run at d = 4 needs three superframes (6.3 M clocks) to reach 2,000 noise-only apertures, and as a single test it set the length of the CI test stage.
It is therefore split into ``top_detect_d4_1``, ``top_detect_d4_2`` and ``top_detect_d4_3``, which together run the cases of the single run:

* Every part draws the plan and the bursts of all three superframes as the single run did, from the same simulator seed, and then simulates only superframe N - 1, moved to superframe 0.
  Each part prints the ticket count and a hash of the draws of every superframe, and the three logs must agree on them (they did in the runs of this revision).
* The carrier phase of every moved burst is advanced by the shift, so the ADC carries the same signal as in the single run.
  The noise and the AXI stalls follow each part's own run, so parts 2 and 3 see new draws of the same distributions.
* The first opening of each carrier in parts 2 and 3 is cold, where in the single run it followed the last burst of the superframe before too closely to count as cold (15 per part, 30 of 3,060 tickets, printed by each part).
* Each superframe holds 1,020 tickets, 327 bursts and 693 noise-only apertures, so the parts hold the 981 bursts and 2,079 noise-only apertures of the single run.
* A part simulates 33 to 34 ms, a third of the single run's 99 ms, and took 274 to 281 s of CPU time without coverage (``make test-top_detect_d4_N``, one at a time on the shared machine).

Each part applies the detection and false-detection limits to its own bursts, which is at least as strict as the limits over the whole set, because three passing parts imply a passing whole.
A part may miss 3 of its 327 bursts, which gives the 9 of 981 that the whole set allows.
A part allows no false detection in its 693 apertures, where the whole set allowed 2 in 2,079.
At the rate of about 0.25 false detections per 2,000 apertures that the model's threshold gives, a part fails this limit with a probability of about 8% on a new noise draw, so the split adds false failures that the single run would not have had.
The count of at least 2,000 noise-only apertures is judged over the three superframes, and each part checks that its own records hold the apertures of its superframe.

Power on short bursts
^^^^^^^^^^^^^^^^^^^^^

The requirement names no burst length, so ``top_power_short`` holds the target on the shortest bursts, where the fixed cost of each burst weighs most.
It misses the target.
The test splits the active time of every burst whose active bit rises at its own opening and falls before the next opening of its carrier (3,351 of the 4,346 bursts), in the burst's own symbols.
The other bursts share part of their active time with a neighbour.

.. list-table:: ``make test-top_power_short``
   :header-rows: 1

   * - rate (Msym/s)
     - bursts
     - opening to S - A
     - S - A to the UW on air
     - burst
     - last symbol on air to the fall
     - total
   * - 3.20
     - 312
     - 19.95
     - 7.59
     - 64
     - 21.91
     - 113.46
   * - 2.46
     - 595
     - 19.96
     - 7.99
     - 64
     - 17.89
     - 109.84
   * - 2.00
     - 195
     - 19.97
     - 7.73
     - 64
     - 15.36
     - 107.06
   * - 1.68
     - 80
     - 19.97
     - 8.93
     - 64
     - 13.77
     - 106.68
   * - 1.60 (d = 1)
     - 270
     - 19.97
     - 8.09
     - 64
     - 18.23
     - 110.29
   * - all 11 rates
     - 3,351
     - 19.96
     - 7.97
     - 64
     - 17.91
     - 109.84

The tail was split further on the same run by a monitor of sd_btp's notes, burst ends and feed bits, added to a copy of the testbench outside ``make``:

* The last LLR leaves sd_map 13.6 symbols after the last symbol on air on average, from 9.0 at 1.68 Msym/s to 18.9 at 3.2 Msym/s, and 13.4 at 1.6 Msym/s (d = 1).
  This is the chain's own latency: 122 clocks of sd_fe and sd_chan, sd_tune's block (118 clocks at d = 0, 131 at d = 1), sd_mf's group delay and the readout.
* The feed runs on for 4.3 symbols after that (3.0 at 3.2 Msym/s, 4.8 at 1.6 Msym/s), because a detection keeps it for the payload plus 4 symbols from the detection clock.
  The active bit falls one clock after the feed.

From the recorded events we replayed the active bits under changed rules to estimate what each change could reach, as the mean over carriers and plans against the 41.3% measured:

* The feed ends when the last LLR leaves sd_map, a change of sd_btp alone: 39.8%.
* The active bit rises when the marked sample reaches sd_tune, 117 to 124 clocks after a cold opening: 39.8%, and 38.4% together with the first.
  Nothing of a cold carrier enters the chain before its mark, so sd_btp could do this alone, but it would need sd_tune's mark delay (``CHAN_DELAY``, ``MARK_OFFSET`` and ``CHAN_SLOT``) and keep its own active state for the cold test and the plan conflict.
* A fill time that only flushes sd_mf's delay line and the Farrow history (35 samples, 280 x 2^d clocks) ahead of the window margin (2 symbols), 9 to 16 symbols in all, reaches 38.8% alone and 35.9% with both changes above.
  It drops the detector's scale measurement (items 18 to 33) ahead of the window.
  Keeping that measurement on settled samples needs at least 10 symbols plus 280 x 2^d clocks, which is more than 20 symbols at 3.2 and 1.6 Msym/s, where the fill stays at 20.
  That gives 41.1% alone and 38.2% with both changes above.
  The fill time also sets sd_det's armed positions and scale items and sd_est's start offset, so any change of it reaches those units too.
* No fill time at all, with the feed ending at the last LLR, would give 32.7%.

So no change that keeps the fill, the window from S - A and the chain's latency reaches 35% on this plan.
The burst, the aperture before the UW (8.0 symbols on average) and the chain's latency after the last symbol (13.6) alone take 85.6 symbols, 1.34 times the burst, and a fill that settles sd_mf adds 7 to 14 more at d = 0.
The enables are therefore unchanged, and ``top_power_short`` is listed as known failing.

Loop gains
----------

``interface.rst`` has GAINS read 0 after reset, which is no working value, so we chose the model's gains by measurement at the top level, and ``interface.rst`` now recommends them (0x0000A5D4).
The figures of this section come from the runs of that choice, before sd_est's slope fit, seam interpolation and weighted cross products of 8-symbol blocks.
Of them only the carrier loop at the model's gains was measured again (``top_loop_trk_N``), and the README's results table gives those figures.
Each loop test row adds ``+seed=N +verilator+seed+N``, so the plan, the bursts and the noise all follow N.
The carrier loop tests send 64-symbol UWs only, where the gear of QPSK bursts does not act.
``top_loop_trk_N`` printed the same figures on the RTL with and without the gear (2.69 to 2.91 degrees, the README's results table).
The same rows with ``+car_kp``, ``+car_ki``, ``+tim_kp`` and ``+tim_ki`` appended give the other settings below.
Seeds 1 and 4 were left out while the port checker's ``in_reset`` flag started from the random initial state, which made ``a_reset_quiet`` fail in the first clock at those simulator seeds (and at 11 and 12).
The flag now starts at 0, and ``top_smoke`` passes at simulator seeds 1 and 4. The loop rows have not been rerun at those seeds.
A ``top_loop_trk_N`` or ``top_loop_ber_N`` row takes one to two minutes, and a ``top_loop_gardner_N`` row 3.5 to 9 minutes of one core on a loaded machine, like ``top_gardner_level``.
With GAINS at 0, the value an unwritten settings word reads, ``top_loop_trk_2`` detects 20 of 26 bursts, every one of them slips, and the phase error is 103 degrees RMS.

Carrier loop, RMS phase error in degrees (``top_loop_trk_N``):

.. list-table::
   :header-rows: 1

   * - CAR_KP, CAR_KI (TIM_KP, TIM_KI)
     - seed 2
     - seed 3
     - seed 5
     - seed 6
     - seed 8
     - seed 9
   * - 4, 9 (6, 12)
     - 3.19
     - 3.25
     - 3.12
     - 3.24
     - 3.34
     - 3.33
   * - 4, 9 (4, 13)
     - 3.16
     - 3.20
     - 3.11
     - 3.22
     -
     -
   * - 4, 10 (6, 12)
     - 2.997
     - 3.18
     - 3.10
     - 3.24
     - 3.26
     - 3.18
   * - 5, 10 (6, 12)
     - 2.85
     - 2.95
     - 2.69
     - 2.95
     - 3.002
     - 2.98
   * - 5, 10 (4, 13), the model's gains
     - 2.83
     - 2.89
     - 2.65
     - 2.92
     - 2.97
     - 2.92
   * - 5, 11 (6, 12)
     - 2.69
     - 3.02
     - 2.81
     - 3.12
     - 3.11
     - 2.92
   * - 6, 11 (6, 12)
     - 2.92
     - 3.12
     - 2.73
     - 3.08
     - 3.12
     - 3.04
   * - 6, 12 (6, 12)
     - 2.97
     - 3.75
     -
     -
     -
     -
   * - 5, 12 (6, 12)
     - 3.07
     - 9.48, 2 slips
     -
     -
     -
     -
   * - 6, 13 (6, 12)
     - 3.82
     - 12.5, 4 slips
     -
     -
     -
     -

* CAR_KP 5 with CAR_KI 10 is the only setting within 3 degrees on all six seeds, and its margin is small.
  The previous default of 4 and 9 misses the target on every seed.
* At the model's gains ``top_seam_8psk`` lost one bit with the earlier seam rule of sd_est, which took the mid sample before the seam or the seam item, whichever lay nearer the corrected instant.
  The seam symbol of its carrier 4 seq 2 left sd_est 18 degrees off the model, on the 8PSK decision boundary, and sd_trk left it there (-22.5 degrees against -4.5).
  With the seam symbol interpolated across the step (``units/est.rst``, Seam) the test passes with no bit error.
* Narrower loops fail by slipping: at 5, 12 and at 6, 13 carrier 6 of seed 3 turns by a quarter cycle, because the integrator pulls in the estimator's residual frequency error too slowly.
* The figure is phase error and not an artefact of the metric.
  Weighting each symbol by its power gives 2.60 to 2.94, and the angle to the sent symbols less the noise's own angle 2.74 to 2.90 (``top_loop_trk_weighted_rms_deg``, ``top_loop_trk_sent_rms_deg``).
* At the model's gains the largest single-symbol error is 14.0 to 18.1 degrees and 2.3% to 4.5% of the symbols lie beyond 6 degrees.
  The phase of the sum of 16 consecutive products peaks at 8.9 to 11.8 degrees, in four of six seeds within the first 32 payload symbols, where the estimator's starting error has not yet decayed.
  Neither the scoreboard's slip check nor the tap finds a slip on any seed, so the peaks are loop noise and the starting error.
  The phase budget in the architecture notes (Targets and how they are measured) puts the peak within plus or minus 6 degrees, the limit for under 1 dB on QPSK in Digital Ultrafast Carrier Recovery for Interactive Transmission Systems (section II.D).
  A Gaussian error of 2.9 degrees RMS lies beyond 6 degrees on 3.9% of symbols, so that peak cannot hold symbol by symbol at this SNR at any setting that meets 3 degrees RMS.
  The tests report the peak and do not check it.

Timing loop (``top_loop_gardner_N`` with carrier gains 4 and 9, and ``top_loop_ber_N`` with the model's carrier gains):

.. list-table::
   :header-rows: 1

   * - TIM_KP, TIM_KI
     - BER over levels, seeds 2, 3, 5, 6
     - sampling instant RMS and worst, symbols
     - BER of the ``top_ber`` plan, seeds 2, 3, 5, 6
   * - 6, 12
     - 1.15e-3, 1.07e-3, 1.19e-3, 1.07e-3
     - 0.024 to 0.028, worst 0.066
     - 8.5e-4, 8.5e-4, 9.7e-4, 1.08e-3
   * - 4, 13
     - 1.03e-3, 1.02e-3, 1.15e-3, 1.02e-3
     - 0.017 to 0.018, worst 0.053
     - 8.5e-4, 9.0e-4, 9.5e-4, 1.05e-3

No burst slipped at either setting.
The sampling instant is fitted from the tap in blocks of 32 on-time items of sd_mf, as z = a m + b m' against the model's matched filter m and its derivative m' at the true instants, with the block's phase rotation taken out and a free, so the block lies Re(b / a) symbols late.
The spread is taken from payload symbol 256 on.
At 6 and 12 the instant swings by about 0.04 symbols either way with a period of 2,000 to 2,500 symbols on most bursts, which is the poorly damped loop that the unit notes predict. At 4 and 13 it wanders less and more slowly.
The BER of 512-symbol payloads hardly depends on the timing gains, because the loop tracks for under 500 symbols there.
We therefore set TIM_KP 4 and TIM_KI 13.

Line and branch coverage
------------------------

``make coverage`` merges the ``coverage.dat`` files of ``make test COVERAGE=1`` (Verilator ``--coverage-line``) with ``verilator_coverage --write-info``, and ``scripts/coverage_report.py`` counts the line and branch points of every file under ``rtl``.
The goal is 90% of the lines and 90% of the branches.
A point counts as reached when any instance of its line reaches it.
``dv/coverage_exclusions.list`` may leave out whole files, each with a reason, and it names none.
A figure below the goal prints an ``ERROR`` line and fails the target, unless the entry ``coverage`` of ``dv/known_failing.list`` records that line (Known failures).

Verilator 5.052 places no line or branch point in the functions of ``sd_pkg`` (``decim_of``, ``uw_symbols``, ``lane_of``, ``map_hdr_of`` and ``dma_hdr_of``), nor in those of ``sd_btp_pkg``, ``sd_det_pkg`` and ``sd_mf_pkg``, and none in type or constant declarations.
These functions therefore do not enter the figure, although their files are measured, and they are checked only through the units that call them.
The two functions of ``sd_tune_pkg`` do carry points, and ``chan_slots`` never counts a hit, because it only sets a constant.
We found this on a coverage build of ``top_reg_rules``, ``tune_rate_d0``, ``btp_plan``, ``dma_random``, ``est_accuracy``, ``mf_gardner`` and ``trk_mods`` (``SD_COVERAGE=1 dv/bin/run_tests``), whose merged data hold no record of those package files, and on small test designs that call ``decim_of`` from ``sd_pkg``. We have not found why the functions of ``sd_tune_pkg`` differ.

Cover points
------------

The scoreboard counts cover points and prints them as ``COVER name count``:

* every status and reason seen, and drop-run records;
* detected bursts per modulation, decimation d, roll-off, UW length and LLR width;
* detected bursts with aperture 0, aperture 16, a start at the aperture edge, a phase walk, an NCO offset, the fixed window reference;
* detected bursts back to back, after a plan switch, and straddling a superframe boundary;
* LLR ring wrap and record ring wrap;
* detected bursts per rate, beside a strong neighbour, at S = 0 with A = 16, opening in the previous superframe, opening under the new bank in the last superframe of the old one, and running across a plan switch;
* a phase walk of more than pi/M in total, a drop run that takes tickets of both banks, drop runs on three or more carriers, late corrections, same-clock REC_RD and LLR_RD writes, strobed APB writes and accesses in the first clock after each kind of reset;
* a full record ring, LLR-space drops on a full ring and on a ring that the burst never fits, and the switch and strobe rules of ``interface.rst`` (Run, superframes and plan switch).

The tests name their own points from ``dv/top/sd_top_port_tests.svh`` (``require_plan_covers``), so every point below is required by the tests that exist for it.

A test can require cover points, and it fails when one of them is not reached.
The corner cases of the requirements require theirs:

.. list-table::
   :header-rows: 1

   * - corner case
     - test
     - required cover point
   * - bursts back to back with no guard
     - ``top_b2b``
     - ``detected_back_to_back``
   * - a burst at the edge of its aperture
     - ``top_edge``
     - ``detected_aperture_edge``
   * - a phase walk across pi/M
     - ``top_walk``
     - ``detected_walk_past_pi_over_m``, ``detected_window_fixed``
   * - an AXI stall that forces a drop while other carriers continue
     - ``top_axi_drop``, ``top_axi_stall_all``
     - ``axi_stall_drop_while_others_detect``
   * - a plan switch in the middle of a burst
     - ``top_plan_switch``, ``top_switch_mid``
     - ``detected_across_plan_switch``

Cover-point audit
-----------------

We ran every top-level test except the target runs (``top_ber``, ``top_ber_d2``, ``top_ber_d4``, ``top_detect``, ``top_detect_d4_1`` to ``top_detect_d4_3``, ``top_phase``, ``top_trk_phase``, ``top_gardner_level``) on the default plusargs and seed through ``dv/bin/run_tests``, and read the ``COVER`` lines.
Most counts were taken on revisions from before the last merges of this branch (``top_late_corr`` and ``top_est_overflow`` on a later one than the rest), and ``top_reg_rules``, ``top_apb_access`` and ``top_ring_race`` were run on this revision, which has the register rules of Run, superframes and plan switch.
The table gives the tests that require each point and the counts they reached.
Points that other tests reach by chance are only counted, as they are not required there.
A point that a test checks once, such as a strobe sweep or an access after a reset, counts 1.
``top_reset_access`` stopped at an assertion after a one-clock reset on an earlier revision, so its counts come from a run with ``+reset_cycles=2``. It passes with its default plusargs on this revision.

.. list-table::
   :header-rows: 1

   * - cover point
     - required by
     - reached at the top (count)
   * - ``status_0_reason_0``
     - ``top_random_1`` to ``top_random_8``, ``top_smoke``
     - ``top_random_1`` to ``top_random_8`` 603 together, ``top_smoke`` 100, 25 other tests
   * - ``status_1_reason_0``
     - ``top_miss``
     - ``top_miss`` 24, 11 other tests
   * - ``status_2_reason_1``
     - ``top_miss``, ``top_plan_switch``
     - ``top_miss`` 10, ``top_plan_switch`` 1, 6 other tests
   * - ``status_2_reason_2``
     - ``top_miss``
     - ``top_miss`` 2, 8 other tests
   * - ``status_2_reason_3``
     - ``top_drop_run``
     - ``top_drop_run`` 188, 1 other test
   * - ``status_2_reason_4``
     - ``top_axi_drop``, ``top_ring_race``
     - ``top_axi_drop`` 2, ``top_ring_race`` 21
   * - ``status_2_reason_5``
     - ``top_axi_drop``, ``top_axi_stall_all``
     - ``top_axi_drop`` 1, ``top_axi_stall_all`` 10
   * - ``status_2_reason_6``
     - ``top_est_overflow``
     - ``top_est_overflow`` 3
   * - ``ring_overflow_other_carrier``
     - ``top_est_overflow``
     - ``top_est_overflow`` 1
   * - ``status_2_reason_7``
     - ``top_axi_drop``
     - ``top_axi_drop`` 1
   * - ``drop_run_record``
     - ``top_drop_run``
     - ``top_drop_run`` 188, 1 other test
   * - ``detected_mod_0``
     - ``top_carrier0``, ``top_rates``
     - ``top_carrier0`` 24, ``top_rates`` 26, 27 other tests
   * - ``detected_mod_1``
     - ``top_carrier0``, ``top_rates``, ``top_smoke``, ``top_walk``
     - ``top_carrier0`` 25, ``top_rates`` 30, ``top_smoke`` 100, ``top_walk`` 34, 28 other tests
   * - ``detected_mod_2``
     - ``top_carrier0``, ``top_rates``, ``top_seam_8psk``
     - ``top_carrier0`` 27, ``top_rates`` 30, ``top_seam_8psk`` 32, 28 other tests
   * - ``detected_decim_0``
     - ``top_edge``, ``top_rates``
     - ``top_edge`` 20, ``top_rates`` 24, 29 other tests
   * - ``detected_decim_1``
     - ``top_edge``, ``top_rates``
     - ``top_edge`` 28, ``top_rates`` 32, 19 other tests
   * - ``detected_decim_2``
     - ``top_edge``, ``top_rates``
     - ``top_edge`` 6, ``top_rates`` 22, 9 other tests
   * - ``detected_decim_3``
     - ``top_rates``
     - ``top_rates`` 4, 10 other tests
   * - ``detected_decim_4``
     - ``top_edge``, ``top_rates``
     - ``top_edge`` 10, ``top_rates`` 4, 10 other tests
   * - ``detected_rolloff_0``
     - ``top_rates``
     - ``top_rates`` 46, 31 other tests
   * - ``detected_rolloff_1``
     - ``top_rates``, ``top_smoke``
     - ``top_rates`` 24, ``top_smoke`` 100, 24 other tests
   * - ``detected_rolloff_2``
     - ``top_rates``
     - ``top_rates`` 16, 20 other tests
   * - ``detected_uw_32``
     - ``top_rates``, ``top_seam_8psk``
     - ``top_rates`` 28, ``top_seam_8psk`` 32, 31 other tests
   * - ``detected_uw_48``
     - ``top_rates``
     - ``top_rates`` 36, 30 other tests
   * - ``detected_uw_64``
     - ``top_rates``
     - ``top_rates`` 22, 31 other tests
   * - ``detected_llr4``
     - ``top_rates``
     - ``top_rates`` 28, 12 other tests
   * - ``detected_llr6``
     - ``top_rates``
     - ``top_rates`` 58, 33 other tests
   * - ``detected_aperture_0``
     - ``top_power``
     - ``top_power`` 24, 23 other tests
   * - ``detected_aperture_16``
     - ``top_b2b``, ``top_opening``, ``top_power``
     - ``top_b2b`` 360, ``top_opening`` 892, ``top_power`` 34, 28 other tests
   * - ``detected_aperture_edge``
     - ``top_edge``, ``top_opening``
     - ``top_edge`` 64, ``top_opening`` 568, 1 other test
   * - ``detected_phase_walk``
     - ``top_walk``
     - ``top_walk`` 34
   * - ``detected_nco_offset``
     - ``top_smoke``
     - ``top_smoke`` 58, 31 other tests
   * - ``detected_window_fixed``
     - ``top_walk``
     - ``top_walk`` 18, 31 other tests
   * - ``detected_back_to_back``
     - ``top_b2b``, ``top_opening``, ``top_smoke``
     - ``top_b2b`` 330, ``top_opening`` 698, ``top_smoke`` 50, 29 other tests
   * - ``detected_after_plan_switch``
     - ``top_apb_access``, ``top_early_open``, ``top_ext_strobe``, ``top_plan_switch``, ``top_switch_mid``
     - ``top_apb_access`` 15, ``top_early_open`` 15, ``top_ext_strobe`` 13, ``top_plan_switch`` 9, ``top_switch_mid`` 15, 7 other tests
   * - ``detected_straddles_superframe``
     - ``top_plan_switch``
     - ``top_plan_switch`` 6, 22 other tests
   * - ``llr_ring_wrap``
     - ``top_axi_drop``, ``top_ring_race``
     - ``top_axi_drop`` 1, ``top_ring_race`` 46
   * - ``record_ring_wrap``
     - ``top_drop_run``, ``top_ring_race``
     - ``top_drop_run`` 78, ``top_ring_race`` 58, 20 other tests
   * - ``detected_rate_3200ksym``
     - ``top_b2b``, ``top_carrier0``, ``top_power``, ``top_rates``
     - ``top_b2b`` 168, ``top_carrier0`` 64, ``top_power`` 28, ``top_rates`` 8, 21 other tests
   * - ``detected_rate_2500ksym``
     - ``top_rates``
     - ``top_rates`` 16
   * - ``detected_rate_2000ksym``
     - ``top_b2b``
     - ``top_b2b`` 192, 17 other tests
   * - ``detected_rate_1600ksym``
     - ``top_rates``
     - ``top_rates`` 16
   * - ``detected_rate_1000ksym``
     - ``top_rates``, ``top_smoke``
     - ``top_rates`` 16, ``top_smoke`` 100, 14 other tests
   * - ``detected_rate_800ksym``
     - ``top_rates``
     - ``top_rates`` 12
   * - ``detected_rate_500ksym``
     - ``top_rates``
     - ``top_rates`` 10, 4 other tests
   * - ``detected_rate_300ksym``
     - ``top_rates``
     - ``top_rates`` 4
   * - ``detected_rate_200ksym``
     - ``top_carrier0``, ``top_early_open``, ``top_rates``
     - ``top_carrier0`` 12, ``top_early_open`` 20, ``top_rates`` 4, 10 other tests
   * - ``detected_beside_strong_neighbour``
     - ``top_carrier0``, ``top_rates``, ``top_smoke``
     - ``top_carrier0`` 19, ``top_rates`` 40, ``top_smoke`` 42, 9 other tests
   * - ``detected_s0_a16``
     - ``top_early_open``
     - ``top_early_open`` 75
   * - ``detected_opening_prev_superframe``
     - ``top_early_open``
     - ``top_early_open`` 75
   * - ``detected_opening_across_plan_switch``
     - ``top_early_open``
     - ``top_early_open`` 15
   * - ``detected_across_plan_switch``
     - ``top_plan_switch``, ``top_switch_mid``
     - ``top_plan_switch`` 2, ``top_switch_mid`` 2, 7 other tests
   * - ``detected_walk_past_pi_over_m``
     - ``top_walk``
     - ``top_walk`` 34
   * - ``drop_run_across_plan_switch``
     - ``top_drop_run``
     - ``top_drop_run`` 8
   * - ``drop_runs_on_several_carriers``
     - ``top_drop_run``
     - ``top_drop_run`` 1
   * - ``late_correction``
     - ``top_late_corr``
     - ``top_late_corr`` 1, 1 other test
   * - ``rec_rd_write_at_record_response``
     - ``top_apb``
     - ``top_apb`` 1
   * - ``llr_rd_write_at_llr_beat``
     - ``top_apb``
     - ``top_apb`` 1
   * - ``ring_pointer_race_rec_rd``
     - ``top_ring_race``
     - ``top_ring_race`` 112
   * - ``ring_pointer_race_llr_rd``
     - ``top_ring_race``
     - ``top_ring_race`` 11
   * - ``record_ring_full``
     - ``top_ring_race``
     - ``top_ring_race`` 1
   * - ``llr_space_ring_full``
     - ``top_ring_race``
     - ``top_ring_race`` 7
   * - ``llr_space_never_fits``
     - ``top_ring_race``
     - ``top_ring_race`` 14
   * - ``apb_register_strobes``
     - ``top_apb``
     - ``top_apb`` 1
   * - ``apb_window_strobes``
     - ``top_apb``
     - ``top_apb`` 1
   * - ``apb_read_only_strobes``
     - ``top_apb_access``
     - ``top_apb_access`` 1
   * - ``apb_read_write_strobes``
     - ``top_apb_access``
     - ``top_apb_access`` 1
   * - ``apb_plan_window_strobes``
     - ``top_apb_access``
     - ``top_apb_access`` 1
   * - ``apb_plan_strobes_refused_pending``
     - ``top_apb_access``
     - ``top_apb_access`` 1
   * - ``apb_strobed_programming``
     - ``top_apb_access``
     - ``top_apb_access`` 1
   * - ``strobes_w1c_wc``
     - ``top_reg_rules``
     - ``top_reg_rules`` 1
   * - ``reg_widths_and_alignment``
     - ``top_reg_rules``
     - ``top_reg_rules`` 1
   * - ``apb_first_clock_after_power_on``
     - ``top_reset_access``
     - ``top_reset_access`` 1
   * - ``apb_first_clock_after_reset``
     - ``top_apb``
     - ``top_apb`` 1
   * - ``apb_first_clock_after_traffic_reset``
     - ``top_reset_access``
     - ``top_reset_access`` 8
   * - ``apb_first_clock_after_block_reset``
     - ``top_apb``
     - ``top_apb`` 1
   * - ``switch_with_run_clear``
     - ``top_reg_rules``
     - ``top_reg_rules`` 1
   * - ``switch_at_run_clear``
     - ``top_reg_rules``
     - ``top_reg_rules`` 1
   * - ``strobes_with_run_clear``
     - ``top_reg_rules``
     - ``top_reg_rules`` 1
   * - ``ext_strobe_ignored``
     - ``top_ext_strobe``
     - ``top_ext_strobe`` 1
   * - ``ext_plan_errors``
     - ``top_ext_strobe``
     - ``top_ext_strobe`` 1
   * - ``axi_stall_drop_while_others_detect``
     - ``top_axi_drop``, ``top_axi_stall_all``
     - ``top_axi_drop`` 2, ``top_axi_stall_all`` 1

In these counts every point of the plan is reached at the top.
They were taken before the estimator's slope fit and seam interpolation, and no count has been taken on the RTL of this revision.
A test fails when a point that it requires is not reached, so a passing run of a test shows that its own points were reached, though not how often.
``status_2_reason_6`` is reached only past the SYM_INC consistency rule (below), and ``late_correction`` counts 1 because the test reads CNT_LATE_CORR once.

Features at the top level
-------------------------

We checked every feature and requirement line against the top-level tests by reading each test, and ran the tests listed below the table.
A feature is listed with the test that checks it at the ports and with the kind of check: the scoreboard against the model (records, LLR signs and estimates), a testbench counter, a register read against the model or the specification, or a port assertion of ``sd_tb_port_checker``.
"Scoreboard" alone means that every record of the run is compared with the model's prediction (Checks, above).

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - feature
     - test
     - check
   * - DC removal (sd_fe)
     - ``top_carrier0``, ``top_fe``
     - scoreboard on carrier 0 at 0 Hz with an ADC offset of 3% and -2.5%; FE_DC against the front-end model, exact, through a freeze and a release
   * - band power meter, POWER_LOG2 and its clamp
     - ``top_fe``
     - FE_POWER against the front-end model, exact, at windows of 16 (POWER_LOG2 3), 64, 1,024 and 4,096 samples
   * - channelizer, 15 carriers, channel 8 unused
     - ``top_smoke``, ``top_rates``
     - scoreboard on carriers 0 to 7 and 9 to 15; port assertion that carrier 8 is never active
   * - adjacent carriers 10 dB stronger
     - ``top_smoke``, ``top_rates``, ``top_carrier0``
     - scoreboard, cover point ``detected_beside_strong_neighbour`` required
   * - NCO offsets up to 2 MHz
     - ``top_smoke``, ``top_random_1`` to ``8``
     - scoreboard, ``detected_nco_offset`` required by ``top_smoke``
   * - run-time rates, d = 0 to 4
     - ``top_rates``, ``top_edge``
     - scoreboard, ``detected_decim_0`` to ``4`` required; both lanes hold every rate at once in ``top_rates``
   * - roll-off 0.2, 0.25, 0.35
     - ``top_rates``
     - scoreboard, ``detected_rolloff_0`` to ``2`` required
   * - Gardner loop held until the correction, then tracking
     - ``top_gardner_level``, ``top_loop_gardner_N``, ``top_ber``
     - BER and slip count over levels of -10 to +10 dB with a 100 ppm symbol clock offset (FIGURE lines)
   * - UW detection with 1% frequency offset, threshold, maximum search
     - ``top_detect``, every test
     - scoreboard: outcome, start offset within its bound, metric at least T L / 2; detection and false-detection counts
   * - UW lengths 32, 48, 64
     - ``top_rates``, ``top_detect_uw32``, ``top_detect_uw48``
     - scoreboard, ``detected_uw_32``, ``48`` and ``64`` required. Detection rates of the 32 and 48-symbol UW at Es/N0 2 dB, overall and by sampling phase (FIGURE, no limit)
   * - detector armed only in the aperture
     - ``top_aperture_out``, ``top_detect``
     - UWs sent 4 symbols before S - A or after S + A must end missed (scoreboard outcome); false detections in noise-only apertures
   * - estimates of frequency, phase, timing, amplitude, Es/N0
     - every test, ``top_est_acc_10``, ``top_est_acc_18``
     - scoreboard, each estimate within its tolerance; RMS frequency and phase error per UW length and modulation against the Cramer-Rao bound (FIGURE)
   * - first payload symbol corrected, seam and late corrections
     - ``top_late_corr``, ``top_est_overflow``, ``top_seam_8psk``
     - every payload symbol of sd_est against the model's interpolation of the tapped sd_mf items (lane tap); LLR signs from payload symbol 0 in every test
   * - tracker window m, programmable
     - ``top_window``
     - phase of sd_trk's output against the model's matched filter (lane tap): a window of 0 leaves a walk of 29 degrees, one of 30 degrees follows it
   * - fixed and tracking window reference
     - ``top_walk``
     - no slip and no bit error, ``detected_window_fixed`` required, tracking mode drawn on the other bursts
   * - phase walk across pi/M
     - ``top_walk``
     - no slip and no bit error, ``detected_walk_past_pi_over_m`` required
   * - modulations pi/2-BPSK, QPSK, 8PSK
     - ``top_rates``, ``top_carrier0``
     - scoreboard, ``detected_mod_0`` to ``2`` required
   * - 4 and 6-bit LLRs, packing
     - ``top_rates``
     - LLR length, offset and signs from memory, ``detected_llr4`` and ``detected_llr6`` required
   * - LLR scale K / q from the SNR estimate
     - ``top_llr_scale``
     - slope of the LLRs on the model's LLRs from the same ADC samples, per width and modulation, within 0.71 to 1.41
   * - burst lengths 64 to 4,096
     - ``top_power``, ``top_gardner_level``, ``top_opening``
     - scoreboard; ``top_power`` holds one burst of each end
   * - plan of two banks, segment table, entry fields
     - every test, ``top_apb_access``, ``top_plan_full``
     - scoreboard identity (superframe, entry, bank); entries 0, 1, 511, 512 and 1,023 written and read back with strobes; both banks filled to 1,024 entries, read back and run, one ticket per entry and superframe
   * - aperture edge
     - ``top_edge``
     - scoreboard, ``detected_aperture_edge`` required
   * - back-to-back bursts
     - ``top_b2b``, ``top_opening``
     - scoreboard, ``detected_back_to_back`` required
   * - openings in the previous superframe, S = 0 with A = 16
     - ``top_early_open``
     - scoreboard, ``detected_s0_a16`` and ``detected_opening_prev_superframe`` required
   * - AXI stall that forces a drop while others continue
     - ``top_axi_drop``, ``top_axi_stall_all``
     - scoreboard outcomes, ``axi_stall_drop_while_others_detect`` required
   * - plan switch mid-burst
     - ``top_plan_switch``, ``top_switch_mid``
     - scoreboard (old bank's identity), ``detected_across_plan_switch`` required
   * - external superframe strobe
     - ``top_ext_strobe``, ``top_reg_rules``
     - SF_COUNT and STATUS per superframe, CNT_PLAN_ERROR exact, scoreboard
   * - drop runs, queue full
     - ``top_drop_run``, ``top_queue_fate``
     - drop-run records field by field, sticky run checked from the records; a full queue met by an entry that would open, a plan conflict and a payload-rule drop
   * - record ring, LLR rings, RING_NEXT
     - ``top_ring_race``, ``top_axi_drop``, every test
     - record monitor and scoreboard (offsets, RING_NEXT, ring full), port rules on slots and free space
   * - bus errors
     - ``top_axi_drop``
     - one bus-error drop, CNT_BUS_ERROR 2, IRQ_STATUS.BUS_ERROR set
   * - per-carrier enables, at most 35% at 25% load
     - ``top_power``, ``top_power_short``
     - testbench counter of active cycles per carrier (FIGURE), every active bit low after the stop
   * - CARRIER_ACTIVE
     - ``top_aperture_out``, ``top_reset_access``
     - register read against ``o_carrier_active`` of the same or the previous clock; reset value
   * - ID, CTRL, STATUS, SF_LEN, SF_DELAY, SF_COUNT, PLAN_SWITCH
     - ``top_smoke``, ``top_plan_switch``, ``top_reg_rules``, ``top_apb``, ``top_apb_access``
     - register reads against ``interface.rst``, every bit of SF_LEN and SF_DELAY, switch timing to the clock
   * - TIME_LO, TIME_HI
     - ``top_apb_access``, ``top_reset_access``
     - TIME_LO within 2 clocks of the testbench's time base, 0 or 1 in the first clock after reset. TIME_HI reads 0 in every test, because no test runs 2^32 clocks; its latch is checked in the unit only
   * - FE_CTRL, FE_POWER, FE_DC
     - ``top_fe``
     - reset value, fields against the front-end model, exact
   * - REC_BASE, REC_SIZE, REC_RD, REC_WR, LLR_BASE, LLR_SIZE, LLR_RD, LLR_WR
     - every test, ``top_ring_race``, ``top_reg_rules``, ``top_aperture_out``
     - record monitor, alignment bits, reset values; LLR_WR at idle against the ring offset after each carrier's last allocation
   * - counters
     - every test, ``top_plan_switch``, ``top_ext_strobe``, ``top_late_corr``, ``top_axi_drop``, ``top_apb``
     - CNT_DETECTED, CNT_MISSED and CNT_DROPPED against the records of every test, the others exact where named, clearing by any write. Saturation at 2^32 - 1 is checked in the unit only
   * - UW table, carrier settings, segment and plan windows
     - every test, ``top_apb``, ``top_apb_access``, ``top_uw_reserved``
     - scoreboard, strobes and partial writes, refused writes while a switch is pending, reserved UW words, a reserved UW length (``top_uw_reserved``). WIN_TAN other than 30 degrees only in ``top_window``
   * - interrupts REC_WRITTEN, DETECTED, MISSED, DROPPED
     - every test
     - set after the run, o_irq high, cleared by W1C
   * - interrupts REC_RING_FULL, PLAN_SWITCHED, PLAN_ERROR, LATE_CORRECTION, BUS_ERROR
     - ``top_ring_race``, ``top_plan_switch``, ``top_reg_rules``, ``top_late_corr``, ``top_axi_drop``, ``top_uw_reserved``
     - set by their events, PLAN_ERROR clear in a run without plan errors; LATE_CORRECTION drives o_irq alone
   * - interrupt POWER_READY, IRQ_ENABLE masking
     - ``top_fe``, ``top_reg_rules``
     - POWER_READY set exactly after window ends, o_irq follows its enable alone
   * - reset in mid-traffic with the memory
     - ``top_reset``, ``top_reset_access``
     - clean checked run after the reset, reset values after eight resets of 1 to 6 clocks
   * - reset of the block alone after the quiesce sequence
     - ``top_quiesce``
     - STATUS.IDLE with no write outstanding, every record of the first run, clean run after
   * - first access after reset
     - ``top_reset``, ``top_reset_access``, ``top_apb``
     - APB read or write in the first clock after each kind of reset completes with the right data
   * - ports quiet in reset
     - every test
     - port assertions on PREADY, AWVALID, WVALID and BREADY
   * - one record per scheduled burst, in order
     - every test
     - scoreboard (order, none missing at the end), port assertion on consecutive sequence numbers per carrier
   * - no tracker update outside its window
     - ``top_window``, every test
     - the effect at the ports (``top_window``), and the concurrent assertion ``a_update_in_window`` inside sd_trk in every test
   * - no cycle slip at the target SNR
     - every test, ``top_loop_trk_N``, ``top_est_acc_10``, ``top_est_acc_18``, ``top_ber_8psk_1e2``, ``top_ber_8psk_1e3``, ``top_slip_qpsk_uw32`` (QPSK at 10 dB after the 32-symbol UW, 512-symbol payloads, both window modes)
     - scoreboard slip check where BER(Es/N0 - 2 dB) is below 1%, and in the four tests named last also a run of 8 payload symbols decided turned alike at any Es/N0
   * - BER target
     - ``top_ber``, ``top_ber_d2``, ``top_ber_d4``, ``top_loop_ber_N``
     - FIGURE against theory at 6.5 dB (Targets)
   * - 8PSK BER against theory
     - ``top_ber_8psk_1e2``, ``top_ber_8psk_1e3``
     - FIGURE of the loss against exact Gray 8PSK theory, at most 0.5 dB
   * - detection target
     - ``top_detect``, ``top_detect_d4_1`` to ``top_detect_d4_3``
     - FIGURE, at least 2,000 noise-only apertures
   * - phase target
     - ``top_trk_phase``, ``top_loop_trk_N``
     - FIGURE, sd_trk's output against the model's matched filter (lane tap)
   * - power target
     - ``top_power``, ``top_power_short``
     - FIGURE of the active-cycle counter

Runs behind the table, one at a time with ``dv/bin/run_tests`` and the default plusargs:

* ``top_fe``, ``top_window``, ``top_aperture_out``, ``top_llr_scale``, ``top_axi_drop`` (with the BUS_ERROR check) and ``top_smoke`` on this revision before the seam interpolation of sd_est was merged.
  ``top_fe`` made 134 exact register checks.
  ``top_window`` left 0.865 of the walk on average with a window of 0 (16 bursts) and at most 0.4 degrees with 30 degrees (16 bursts).
  ``top_aperture_out`` sent 26 UWs outside the window (14 early, 12 late), and all were missed while the 52 bursts inside were detected. It compared 363 CARRIER_ACTIVE reads with the port, 308 of them with a carrier active.
  ``top_llr_scale`` gave slopes of 1.103 and 1.054 (4-bit, pi/2-BPSK and QPSK) and 0.946 and 1.016 (6-bit).
  After the seam interpolation of sd_est, ``top_fe``, ``top_window``, ``top_llr_scale`` and ``top_aperture_out`` passed again with the same figures, except the pi/2-BPSK slopes (1.101 and 0.945).
* The top-level tests that the design review names, on the revision before the size defines of sd_chan, sd_mf and sd_est were merged (they leave the default sizes unchanged): ``top_smoke``, ``top_reset_access``, ``top_b2b``, ``top_early_open``, ``top_ext_strobe``, ``top_drop_run``, ``top_reset``, ``top_quiesce``, ``top_walk``, ``top_late_corr``, ``top_plan_switch``, ``top_switch_mid``, ``top_axi_drop``, ``top_axi_stall_all``, ``top_rates``, ``top_edge``, ``top_ber``, ``top_power``, ``top_ber_d2``, ``top_gardner_level``, ``top_detect`` and ``top_ber_d4`` passed, with the figures of the Targets table.
  ``top_detect_d4``, the d = 4 detection run before its split into three parts, was stopped by the 1,200 s time-out of ``dv/bin/run_tests`` on the loaded machine and gave no result.
  ``top_opening`` and ``top_seam_8psk`` failed as listed in the known issues of that revision. Neither was run again after the seam interpolation of sd_est.
* ``top_plan_full`` (97 s), ``top_uw_reserved`` (65 s), ``top_detect_uw32`` (75 s) and ``top_detect_uw48`` (55 s) passed with ``make test-<name>``, two at a time, on the revision before the rule for tickets of a busy carrier (Plan conflicts at a full queue).
* With that rule ``top_queue_fate`` (31 s), ``top_smoke`` (69 s), ``top_miss`` (61 s), ``top_b2b`` (62 s) and ``top_plan_switch`` (109 s) passed, two at a time, and so did every unit test of sd_dma and sd_btp.
* ``top_switch_decision`` (19 s), ``top_switch_window`` (7 s), ``top_run_stop_open`` (4 s), ``top_uw_rewrite`` (6 s) and ``top_llr_ring_move`` (5 s) passed with ``make test-<name>``, two at a time on the shared machine, and so did ``top_switch_again_int`` (30 s) and ``top_switch_again_ext`` (39 s) with the bank decision rule of ``design.rst`` in their model. On a copy of the bench that expected a request one clock before the decision to switch at that superframe, a window write set up in the clock before a switch to be taken, and an opening two clocks after w to take a ticket, the first three tests failed on exactly those checks.
* After the rule for rings cut below their pointers (``interface.rst``, Memory), ``top_llr_ring_move`` (23 s), ``top_llr_ring_cut_idle`` (44 s), ``top_rec_ring_cut_idle`` (37 s), ``top_rec_ring_cut_idle_rd_kept`` (34 s), ``top_ring_cut_running`` (32 s), ``top_ring_race``, ``top_drop_run``, ``top_axi_drop``, ``top_apb_access``, ``top_quiesce`` and ``top_twin_axi_drop`` passed, two at a time, and so did every unit test of sd_dma but the two known failing ones (``dma.rst``, Verification).
  With the RTL of sd_dma from before that rule and the same testbench, ``top_llr_ring_cut_idle`` failed (carrier 6's first burst after the cut dropped for LLR space with RING_NEXT 6,048 in a ring of 1,592 bytes), ``top_rec_ring_cut_idle`` failed (REC_RING_FULL with an empty ring of 8, no record written, the block not idle and the cycle watchdog) and ``top_ring_cut_running`` failed (carrier 9's burst at offset 1,456 of a ring of 728 bytes).
* With the LLR write address registered beside its chunk length in sd_dma_axi, ``top_llr_base_page_sweep`` (10 s) passed, and so did ``top_ring_cut_running``, ``top_llr_ring_move``, ``top_ring_race``, ``top_axi_drop``, ``top_axi_stall_all``, ``top_twin_axi_drop``, ``top_llr_ring_cut_idle``, ``top_rec_ring_cut_idle``, ``top_rec_ring_cut_idle_rd_kept`` and ``top_random_1``, and every unit test of sd_dma but the known failing ones.
  On the RTL before, the sweep failed at both points whose new base holds from the clock before the chunk's AWVALID, with a 16-beat burst at 0x20460FC0 across 0x20461000 and one at 0x20461FF8, and ``dma_base_flip`` failed with 24 page crossings (on 16 of 16 seeds from 41 to 56, where the present RTL passed 16 of 16).
* Not run for this table: the other top-level tests and the other unit tests.

The first version of ``top_aperture_out`` also sent 8PSK, and with the earlier seam rule of sd_est one 8PSK bit of a seam symbol was wrong (carrier 11 seq 7 at 3.2 Msym/s and Es/N0 21.8 dB, LLRs 31, -32 and -32 for sent bits 0, 0 and 1), as in ``top_seam_8psk`` then. For a while the test sent QPSK only. With the seam interpolation of sd_est it sends every modulation again and passes: 33 UWs outside the window (12 early, 21 late), all missed, 37 bursts detected inside with no bit error in 9,884, and 365 CARRIER_ACTIVE reads, 294 of them with a carrier active.

Not covered at the top level
----------------------------

* Ring overflow in sd_est is reached only past the SYM_INC consistency rule (``top_est_overflow``), because no plan within the limits overruns the ring (late corrections and ring overflow, above).
* The record sequencer's rule that busy covers every ticket accepted before the current clock (the second counterexample of ``make model``) is left to its own tests, because a ticket on the clock of a queue change cannot be aimed at from the ports.
* The tracker's window test is internal to sd_trk, and no port shows an accepted update, so the feature tests check "no tracker update outside its window" only through its effect: a walk that a window of 0 must leave in place (``top_window``), and no cycle slip and no bit error in ``top_walk`` and wherever the strict bit check applies.
* TIME_HI above 0 and its latch, and counter saturation at 2^32 - 1, are checked in the sd_regs unit test only, because no top-level run lasts 2^32 clocks.
* A counter cleared, or an IRQ_STATUS bit written 1, in the clock of its event is checked in the sd_regs unit test (``regs_map``) only. At the top no test aims a clearing write at the clock of an event.
* No test writes REC_BASE or REC_SIZE while the block is not idle. The port checker follows REC_BASE from the APB writes, so a record of a burst in flight written at the old base would read to it as a lost record, and the specification does not say where such a record may go.
* No test changes a UW entry's LENGTH under an open burst, because a length change also moves the payload rule and the LLR count of entries that are prefetched but not yet open, which the specification does not cover.
* Entries that open in the same clock are issued one per clock in carrier order. The order is not visible at the ports, and the delay it causes is checked in ``btp_open_pile`` only.
* A ticket's place frees before its record's write address is issued, so a ticket opened after that AW must not join a drop run unless one is pending. ``top_drop_run``, ``top_ring_race`` and ``top_queue_fate`` allow queue full inside wide windows and do not check this bound.
* While RUN is set, a second PLAN_SWITCH write at every spacing from the first write's access phase to three clocks past the switch, each pair in a pending span of its own, runs in the joined sd_regs and sd_btp bench only (``regs_btp_switch_again_1`` to ``_12`` and ``regs_btp_switch_again_ext_1`` to ``_8``, ``units/regs.rst``), because every pair takes one or two superframes. ``top_switch_again_int`` and ``top_switch_again_ext`` take every spacing with RUN clear, and while running the nine clocks from five before the switch to three after it, two and three clocks after the first request, one clock about halfway, and two sequences of requests every second clock over a pending span each.

Formal
------

``make formal`` runs the SymbiYosys proofs of sd_btp and of the record sequencer, and the equivalence proof of every mutant that ``dv/mutants_proved.list`` gives a ``formal-equiv-<id>`` target.
The frame, ticket-bank and ordering harnesses first run their properties as concurrent assertions in Verilator, eight seeds under random stimulus that meets their assumptions (50,000 clocks per seed for the frame and ordering harnesses, 200,000 for the ticket banks in ``formal/btp/btp_switch_sim.sv``), and any failure stops the target.
A result other than PASS (FAIL, UNKNOWN, ERROR or a time-out) fails the target too.
Every proof below is unbounded, except the ticket-bank check itself, which ``make formal`` bounds to depth 24 (task ``bmc``).

.. list-table::
   :header-rows: 1

   * - proof
     - design and sizes
     - properties
     - engine
     - run time
   * - plan switch (``formal/btp/btp_frame.sby``, task ``prove``)
     - ``sd_btp_frame`` and ``sd_btp_bank``, both modes, bank lead of 4 clocks instead of 16,384, SF_LEN and SF_DELAY free below 16, plan and settings RAMs with free read data
     - decisions and starts at the reference's clocks, active bank, request flag, decided superframe and bank and its table entry equal to the reference's, a switch only at the superframe of the first decision after the request (or at once while RUN is clear), every switch using up one request made outside a pending span (a request in the switch clock has no effect), the flag clear in the clock after a switch, no accepted window write while the switch is pending, one announced superframe at a time
     - PDR (abc pdr)
     - 34 s (the ``make formal-btp`` run after the switch-clock rule)
   * - ticket banks (``formal/btp/btp_switch.sby``, tasks ``timer``, ``adv`` and ``bmc``; ``prove`` is open)
     - the whole ``sd_btp`` at full widths, both modes, bank lead of 64 clocks, SF_LEN and SF_DELAY free 8-bit values, carriers 0 and 1 enabled with at most two entries per superframe and the other 14 disabled in both banks, plan and settings RAMs with free read data
     - every ticket carries the bank decided for its superframe, a pointer of a used carrier trails the latest decision by two superframes at most, and the invariants listed below
     - k-induction (smtbmc bitwuzla), depth 1 for ``timer``, 11 for ``adv``; bounded model check to depth 24 (abc bmc3) for ``bmc``
     - 34 s (``timer``), 86 s (``adv``), 313 s (``bmc``, load near 15), 232 s (``prove``, before the wrap-safe compares)
   * - record ordering (``formal/dma/seq.sby``)
     - ``sd_dma_seq`` at two carriers with a full queue of 4, 16-bit sequence numbers, a record ring of 3 records, at most 7 tickets of a carrier without a record
     - records of a carrier leave in sequence order, the queue and the drop run hold every ticket without a record, an open ticket stays in its queue slot, a ready head leaves when the ring has room and the pipeline is free
     - k-induction (smtbmc yices), depth 4
     - 37 s
   * - mutant M22 (``formal/equiv/M22``)
     - ``sd_mf_loop`` against its copy with the mutant applied, both started from the same unknown state under reset
     - every register but ``mark_cold_r`` equal, ``mark_cold_r`` equal wherever ``run_r`` is set, so the outputs are equal in every clock
     - k-induction (smtbmc bitwuzla), depth 1
     - 22 s
   * - mutant M23 (``formal/equiv/M23``)
     - ``sd_regs`` against its copy with the mutant applied, same inputs, every output compared, reset in the first clock and free after it
     - every output equal in every clock
     - register correspondence and PDR (yosys-abc ``&scorr``, ``pdr``)
     - 34 s

Run times are the wall-clock times that SymbiYosys reports for each task (for the mutants, of the whole make target), from one run of ``make formal-btp``, ``make formal-dma``, ``make formal-equiv-M22`` and ``make formal-equiv-M23`` on the shared build machine, while synthesis and layout jobs held its load average near 30 on 8 cores.
In that run ``make formal-btp`` took 502 s and ``make formal-dma`` 89 s, each with its Verilator runs, one target after the other.
CI runs ``make -j$(nproc) formal``, in which the Verilator runs and the proof of each harness are separate targets, so on eight cores the stage lasts about as long as its longest target, the task ``bmc``.
Run one at a time under a load average near 30 on 8 cores, the nine targets took 907 s together and the task ``bmc`` (``make formal-btp-switch``) 496 s of them, with every proof passing (``make -j2 formal`` had taken 600 s under a similar load).
A proof of a mutant's equivalence is kept until a file of ``rtl``, ``dv/mutants.tsv`` or the proof's folder changes, so ``make mutants`` reuses the proofs of ``make formal``.

The sizes keep the structure of the design.
Two carriers are the fewest at which the sequencer's round robin, two queues, the prefetch engine's pick and the due selection meet, and a short lead lets decisions, starts, strobes, requests and window writes fall into the same clock in every order that the full lead allows.
The ordering harness strengthens its properties with invariants that are proved with them: the queue count is at most 4, exactly the slots of the queue window are taken, an open ticket sits in its own slot of the window, the run and the harness's own count are bounded, and one record at most is in the record pipeline.
The plan switch harness needs none, because PDR finds its own.

Ticket banks
^^^^^^^^^^^^

A ticket's bank is the one its carrier's pointer took from the four-entry superframe table when it moved to the ticket's superframe, so the property holds only while no pointer trails the decisions by so many superframes that the table has moved on.
The proof therefore covers the timing of the prefetch engine as well as its bookkeeping.
It keeps the widths of ``sd_pkg`` (16 carriers, 48-bit time, 24-bit superframe numbers, 1024-entry banks), because those are the port types of every module, and shrinks the unit through the bank lead, which is a parameter of ``sd_btp``, and through the plan that it may hold.
No RTL was changed for it.
A lead of 64 clocks lies above the longest time that a used pointer needs to leave its superframe once the next one has started (46 clocks in the budget below).
Superframe K is a free value held for the run, and the harness keeps the bank decided at the latest decision of K, so the bank of every superframe is checked without a table of its own.

The harness assumes:

* RUN rises once, at least three clocks after reset, and stays set, and SF_EXT, SF_LEN and SF_DELAY hold from the start,
* window requests hold until answered,
* carriers 2 to 15 are disabled in both banks and the segments of carriers 0 and 1 hold at most two entries,
* the time base stays below 2^47 clocks (about 25 days at 64 MHz),
* every converted entry opens no later than its start.

The last assumption holds at the full lead for every symbol period that the specification allows, because the opening advance is at most 36 symbols of 320 clocks, 11,520 clocks, and the first superframe starts 16,384 clocks after RUN.
At the reduced lead it also excludes an early entry of the first superframe at a slow rate, whose opening instant would lie before the time base's 0.

The invariants are proved in three tasks, so that no task assumes what a later one proves.
The task ``timer`` (depth 1) proves those of the superframe timer alone:

* decisions since RUN, the decided superframe, and the bank of K in the superframe table while K is among the four latest decided superframes,
* the registered settings and the three start sums, the start of the decided superframe equal to the time base plus the lead count while it waits, successive starts at least the lead apart, and the next start equal to the time base plus the gap count (internal mode) or the wait count (external mode, after a strobe).

The task ``adv`` (depth 11) proves the shapes of the prefetch engine and the wait before a job:

* pointers that have not yet moved since RUN, disabled carriers that never read, a pipeline that holds one entry per carrier in ``PTR_BUSY`` with matching one-hot copies and superframe tags, a picked pointer equal to its carrier's pointer and one-hot due selects,
* every slot opens no later than its start, and a used carrier has at most one entry left,
* a used pointer waits at most 12 clocks in ``PTR_ADV`` for its job, which needs the depth of 11 because the wait is counted clock by clock.

The task ``prove`` (depth 1) assumes all of these and proved the property with the rest, until the due test and the slot checks of sd_btp became wrap-safe:

* the banks that the pointers and the candidate hold for K,
* a slot whose start lies at or beyond the start of the next superframe (external mode, before the strobe) is within the scan's reach well ahead of that start,
* once the superframe after a pointer's own has started, the pointer leaves its superframe within a budget that falls by one every clock and stays below the lead: 12 clocks at most in ``PTR_ADV``, 9 clocks through the pipeline and 1 clock at most behind a lower carrier's due slot, for each of at most two entries,
* a pointer trails by two superframes only while the latest decided superframe has not started, so it has left before the next decision.

The task ``cover`` (depth 24, not in ``make formal``, 622 s under the same load) reaches a ticket of bank 1 on carrier 1 in each mode (step 22) and a ticket of bank 0 on carrier 0 in external mode (step 23).
Switches while RUN is set and tickets of later superframes lie beyond the depth that the cover task reaches in reasonable time at this lead.
They are checked by the plan switch proof above and by the unit tests (``btp_switch``, ``btp_ext_strobe``).
The property is also checked in simulation, because the unit testbench compares every ticket, bank included, with its reference model in every clock.

sd_btp now compares two instants by the sign of their difference modulo 2^48, so that the time base may wrap (``btp_wrap_plan``, ``btp_wrap_ext`` and ``btp_wrap_open_late`` run across the wrap).
With that compare the induction step of ``prove`` fails at the harness assertion that a slot which lost the due selection to a lower carrier is picked in the next clock, because in an unreachable start state a slot almost 2^47 clocks overdue is no longer due, and no invariant bounds how long a waiting slot is overdue.
An invariant that keeps every waiting slot less than 2^46 clocks overdue was tried in ``adv`` and was not proved at depth 11.
``make formal`` therefore runs the task ``bmc``, which asserts every invariant and the property from reset to depth 24 in both modes, while ``timer`` and ``adv`` still prove their invariants without a bound.
Tickets first appear at steps 22 and 23, so the bounded check sees only the first tickets of each mode.
The proofs also leave out the conversion of entry times, which the unit tests check, and any plan with more than two entries per superframe on a carrier.

``make formal-btp-switch-sim`` (part of ``make formal-btp``) runs every assertion of this harness as a concurrent assertion in Verilator (``formal/btp/btp_switch_sim.sv``), on the same ``sd_btp`` at a lead of 64 clocks with the RAM models, and checks the five assumptions above on its own random stimulus.
Instead of one superframe K it keeps 16 at a time, each moving on by 16 superframes once the decisions are 8 past it, so the bank of every superframe of the run is checked.
Each of eight seeds runs 200,000 clocks, odd seeds in external mode and even seeds in internal mode, with SF_LEN and SF_DELAY below, at and above the lead or free, symbol periods of 1/32 to 1 clock, entries that start at least 51 symbols into their superframe (so none opens before its superframe's start), random plan writes through the window, and a switch request about every 2,000 clocks.
Notes and burst ends come only for opened bursts, because the assertions of ``sd_btp_issue``, which the proof leaves out, require it.
In one run each seed passed through 767 to 3,118 superframes and 152 to 173 switches with RUN set and issued tickets of both carriers in both banks.
Pointers trailed by two superframes and were overdue only in internal mode, and no pointer waited more than 5 clocks in ``PTR_ADV``.
The 24-bit superframe number and the time base do not wrap within the run, and the superframe table's two-bit tag wraps every four superframes.
On a copy of the RTL, two one-line faults failed every seed and the task ``bmc``: a pointer that takes the bank of its own superframe's table entry instead of the next one's, and a decision that writes the previous decision's bank into the table.
The target took 78 s, build included, under a load average near 15.

The mutant equivalence flow was checked against a mutant that is not equivalent (reset value of ``running_r``), for which PDR finds a counterexample in two clocks.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants.tsv`` to a copy of the RTL (``scripts/run_mutants``) and runs the unit's test list named in the row.
The rows are deliberate test bugs, one line each, drawn by ``scripts/draw_mutants.py``, and the product files are never changed.
A row counts as killed only when a test fails a check or stops at its testbench's cycle watchdog.
A build error or the run script's time-out is not a kill.
M22 and M23 are proved equivalent (Formal, above), and no row is waived.
The run starts no further test of a row after a failure, so the table names the test that failed first.

.. list-table:: Outcome of every row in the ``.ci/run`` of this revision's final RTL (``make mutants``)
   :header-rows: 1

   * - row
     - outcome
   * - M01
     - killed by ``btp_window``
   * - M03
     - killed by ``btp_open_pile``
   * - M04
     - killed by ``btp_plan``
   * - M05
     - killed by ``btp_rate_switch``
   * - M06
     - killed by ``btp_feed_rate``
   * - M07
     - killed by ``chan_tones``
   * - M09
     - killed by ``det_curve``
   * - M10
     - killed by ``dma_random``
   * - M11
     - killed by ``dma_random``
   * - M12
     - killed by ``dma_random``
   * - M13
     - killed by ``dma_random``
   * - M14
     - killed by ``est_opening``
   * - M15
     - killed by ``est_vertex``
   * - M17
     - killed by ``est_overrun_mix``
   * - M18
     - killed by ``est_accuracy``
   * - M19
     - killed by ``est_accuracy``
   * - M21
     - killed by ``fe_dc``
   * - M22
     - proved equivalent (``make formal-equiv-M22``)
   * - M23
     - proved equivalent (``make formal-equiv-M23``)
   * - M24
     - killed by ``trk_phase_track``
   * - M25
     - killed by ``trk_mods``
   * - M26
     - killed by ``tune_rate_d0``
   * - M27
     - killed by ``tune_random``
   * - M28
     - killed by ``tune_rate_d0``
   * - M29
     - killed by ``tune_rate_d0``
   * - M31
     - killed by ``btp_plan``
   * - M32
     - killed by ``btp_plan``
   * - M33
     - killed by ``mf_gardner``
   * - M34
     - killed by ``tune_rate_d0``
   * - M35
     - killed by ``est_reset_seam``

M35 sets the seam valid flag of sd_est's even-ticket slot at reset, so the seam that the slot held before the reset stays valid.
Tickets and symbol numbers restart at 0 with the reset, so a carrier's first burst after it has ticket 0 again.
The stale seam is taken only when that burst's payload lies at or after the old seam symbol and is read before the burst's own seam arrives, which happens whenever the burst starts later in the carrier's symbol count than the burst before the reset (a longer UW, a later start in its window) and its seam comes late or not at all.
The reset tests before ``est_reset_seam`` never arranged this, so M35 survived.
``est_reset_seam`` (``units/est.rst``) resets after the seams of every carrier's ticket 0, sends ticket 0 again with a 64-symbol UW at the late edge of a 16-symbol aperture instead of a 32-symbol UW at its nominal start, and discards the corrections of two carriers after the reset.
On the other two, at 200 ksym/s, the seam comes up to a symbol after the correction, so the first payload symbols are read before it.
With M35 applied, the test fails on 234 payload symbols of all four carriers, read straight where the model interpolates them, and the other est tests pass.
