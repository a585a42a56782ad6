sd_trk carrier tracker
======================

sd_trk derotates each payload symbol with a per-carrier NCO and runs a second-order decision-directed loop whose updates pass a phase window.
The NCO of a carrier starts at the header's ``phase_payload`` and ``freq`` on the burst's first symbol.
Every later symbol is derotated by the phase that the previous symbol's update left, so the loop has no delay inside it.
For pi/2-BPSK, (index mod 4) quarter cycles are added to the table phase, so the output already lies at plus or minus exp(j pi/4).

Loop
----

For symbol z with decision d (unit point) the loop computes

* the phase error e = Im(z conj d) / (2 pi a) in cycles, with a the header's amplitude,
* the window vector w = z conj(d) exp(j delta), where delta is the tracked phase minus the window reference,
* the window test ``|Im w| <= tan(m) Re w`` by one product and one compare.

An accepted symbol updates nu' = nu + 2^-ki e, theta' = theta + nu' + 2^-kp e and delta' = delta + 2^-kp e.
A rejected symbol only advances theta' = theta + nu.
In tracking mode delta is held at 0, so the reference is the tracked phase.
In fixed mode the reference moves by nu alone, because delta collects exactly the proportional corrections.

tan(m) is ``win_tan`` clamped when the header arrives: to 16383 (below 1.0) for QPSK and to 6786 (below tan(22.5 deg) = 6786.4 LSB) for 8PSK.
pi/2-BPSK keeps the register value, at most 65535 (about 76 degrees).

The gain 1 / (2 pi a) comes from a six-stage pipeline (``sd_trk_gain``) started by the header.
It normalizes a to m 2^p with m in [1, 2), seeds 1/m with 24/17 - 8/17 m, refines it by one Newton step (error under 0.4 %) and scales it by 2^18 / (2 pi) and by 2^18 / (2 pi sqrt 2).
The second gain serves odd decisions, whose error is formed as Im(u (1 - j)) and carries a sqrt(2).
The exponent p is added to kp and ki once per burst, so each error term is one arithmetic shift.

On QPSK bursts the loop starts in a wider gear.
While the symbol's index from the UW start is below 64, the two shifts kp + p and ki + p are reduced by 1 and 2, floored at 0, so the gains are 2^-(kp - 1) and 2^-(ki - 2).
This covers the first 32 payload symbols after a 32-symbol UW, the first 16 after a 48-symbol UW and none after a 64-symbol UW.
pi/2-BPSK and 8PSK bursts keep kp and ki throughout.
The floor limits a gain to 2^p, and it acts only at amplitudes below 4 with kp = 0 or ki below 2, where the loop does not work anyway.
The reasons for the gear and its setting are given in Slips after a short UW and Wider gains at the start of the payload below.

Pipeline
--------

Stages are numbered by the clock edge after arrival.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - S1
     - NCO read, table index of theta (plus the BPSK quarter turns), rounded to 10 bits
   * - S2
     - quarter-wave table (257 entries, 32767 full scale, ``gen_trk_sine.py``)
   * - S3
     - derotation products
   * - S4
     - derotation sums, kept with one bit below the 18-bit LSB
   * - S5
     - rounding to 18 bits; output register, saturated to 16 bits; slicer products; gear bit (QPSK and index below 64)
   * - S6
     - decision k (point at k pi/4), delta read from the carrier's state and rounded to a 10-bit table index
   * - S7
     - v = z conj(d), exact quarter turns and (1 - j) for odd k, cos and sin of delta from the table
   * - S8
     - products v exp(j delta) and Im v times the gain
   * - S9
     - w rounded to 21 bits; shifts reduced by the gear; 2^-kp e and 2^-ki e, saturated to a quarter cycle
   * - S10
     - tan(m) Re w
   * - S11
     - window compare, rejected errors zeroed, phase step nu + 2^-kp e + 2^-ki e (nu alone when rejected)
   * - edge 12
     - per-carrier theta, nu and delta written, one add each

The output latency is 5 clocks and the loop latency is 12 clocks, within the 14 clocks that separate two symbols of one carrier.
Rounding at S5 rather than at S4 gives the same values, because (floor(x / 2^14) + 1) / 2 rounded down equals (x + 2^14) / 2^15 rounded down.
The phase step reads nu of the carrier at S10, which is safe because the carrier's previous symbol wrote it at least two clocks earlier.
The carrier's delta is read for S6 rather than on arrival for the same reason, and no first item of the carrier can clear it in between, because no item of a carrier arrives while its previous one is in the loop.
Reading it late saves carrying its cosine and sine (32 bits) from S2 to S7 and gives the same values, and every test of the unit's list printed the same log with delta read on arrival.

Registers
---------

SG13G2 has no flop with an enable, so a flop that holds its value loops through a mux from its own output, and the flow adds a hold buffer to nearly every such loop.
The stage registers behind S1 therefore load in every clock, and only their valid bits follow the items.
S1 loads with each item taken and holds between items, so every stage behind it keeps the values of its last item and does not toggle while the lane is idle.
A register keeps its enable where a source changes after its item has passed.

.. list-table::
   :header-rows: 1

   * - register
     - loads
   * - valid bits of S1 to S11 and of ``o_sym``
     - every clock, reset
   * - S1 tag, symbol and theta index
     - with an item of an active carrier, because theta and the open flag change after the item has passed
   * - S2 to S5, ``o_sym`` except ``valid``
     - every clock
   * - S6 channel, symbol, decision and gear bit, S7 to S10
     - every clock
   * - S6 delta index
     - with a symbol at S5 that updates the loop, because its own update changes delta afterwards
   * - S11 channel, accept flag and errors
     - every clock
   * - S11 phase step
     - with a symbol at S10, because its own update changes nu one clock later
   * - theta, nu, delta, modulation, mode, tan(m)
     - with the carrier's first item, and theta, nu and delta with its update
   * - gains and shifts
     - from ``sd_trk_gain``, with its result for the carrier's first item
   * - open flag
     - with the carrier's item, reset
   * - header FIFO entries and ``o_hdr``
     - with a first item arriving and leaving (``sd_hdr_fifo``)

S8, S9 and S10 read the gains, the shifts and tan(m) of the carrier whose symbol their stage holds.
These change only when a first item of that carrier arrives, so an idle stage can load once more at the start of a burst of the carrier that passed it last, while that carrier is active.
S5 to S11 also load items that the loop does not take (dropped items and items outside a burst), with their valid bits low.

Headers
-------

The header is not carried down the pipeline.
A first item writes it into a two-entry FIFO beside the pipeline and carries the entry's index in its tag, and the output register ``o_hdr`` loads it from there when the item reaches S5.
``o_hdr`` therefore changes in the same clocks as before, and it is valid with ``first`` on the output.
The FIFO holds the 170 bits of ``map_hdr_t``.
The loop settings and ``phase_payload`` are taken from ``i_hdr`` on the first item and are not stored with it, because no later unit reads them.
Two entries are enough when first items arrive at least 3 clocks apart, which sd_est guarantees (it hands out one header at a time, 11 clocks or more apart).
An assertion checks the spacing, and others check that the FIFO never overflows or underflows and that the popped entry is the one named by the item's tag.

Formats
-------

.. list-table::
   :header-rows: 1

   * - quantity
     - format
   * - theta, delta
     - unsigned 0.32 cycles
   * - nu
     - signed 0.32 cycles per symbol
   * - table phase
     - 10 bits (0.35 degrees)
   * - cos, sin
     - signed 1.15, 32767 full scale
   * - derotated symbol
     - 18 bits in sample LSBs, output saturated to 16 bits
   * - error gain
     - unsigned 16 bits, 2^18 / (2 pi m)
   * - tan(m)
     - unsigned 2.14

Per-carrier state (theta, nu, delta, modulation, mode, tan(m), gains and shifts) sits in flops indexed by the carrier's low three bits.
Each word is read for one carrier at a time, but the state of a lane is eight words of 157 bits, far below the smallest SRAM macro of the PDK (64 words), and theta, nu and delta can be written in one clock by a first item and by the update of another carrier.
A registered RAM read of theta would also add a clock to the output and the loop.
The state therefore stays in flops.
Its depth is ``LANE_CHANNELS`` of ``sd_pkg``, so the reduced form ``sd_trk_lc2`` (two channels per lane) holds two carriers indexed by the low bit and leaves the pipeline as it is.
The open flag of each carrier is reset, and the rest is written by the burst's first symbol before any use.
A non-first item of a carrier without an open burst still passes, with undefined data.

Area and hold repair
--------------------

The layout run ``sd_trk_lc2_rest`` is sd_trk with two channels per lane, without ``sd_trk_gain``.
Its flow synthesis with the gear gives 46,992 cells, and it passes every layout check with 1,662 hold buffers (3.5 %, ``syn.rst``, Runs).
``sd_trk_gain`` passes every layout check with 270 hold buffers (3.4 %).

On the RTL before the gear, ``make synth-sd_trk_lc2_rest`` gives 47,791 cells, 2,046 flops, 1,369 muxes (``sg13g2_mux*`` cells) and 570,131 um2, with a worst setup slack of 6.072 ns at the slow corner before buffering.
The latest trace of the hold buffers comes from a flow run up to clock tree synthesis on that RTL (outside ``make``, with the run's defines and left-out module from ``syn/runs.txt``) and with the same port timing as above.
It inserted 1,908 hold buffers (4.0 %) after finding 1,506 endpoints below the 0.2 ns margin, the worst (-0.278 ns in the repair log) on an entry of the header FIFO.
We followed the worst fast-corner hold path through each buffer in the repaired database (OpenSTA in the flow's ``run`` target, outside ``make``) and sorted it by its start and end.

.. list-table:: Hold buffers of ``sd_trk_lc2_rest`` by the worst hold path through them
   :header-rows: 1

   * - path
     - buffers
     - registers
   * - self loop of a held flop
     - 910
     - header FIFO entries 338 and ``o_hdr`` 170, per-carrier state 313, S1 55, S11 phase step 29, S6 delta index 5
   * - input port to register
     - 299
     - header FIFO 160, per-carrier state 91, S1 48
   * - register to register through logic
     - 307
     - header FIFO to ``o_hdr`` 140, S9 and S10 window and error words 73, S11 errors and phase step 70, per-carrier state 11, valid bits and others 13
   * - direct register to register
     - 219
     - S2 to S4 tags 66, S2 symbol 32, S10 errors 61, S6 symbol 36, ``o_sym`` 19, others 5
   * - output port
     - 173
     - ``o_sym`` 99, ``o_hdr`` 74

The header FIFO and ``o_hdr`` take 882 of the buffers, 46 %, because all 510 of their flops hold and ``o_hdr`` drives 170 ports.
The per-carrier state takes 415, the pipeline registers that keep an enable (S1, the delta index and the phase step) 144, and the output ports of ``o_sym`` 99.
The stage registers without enables take the other 368, on the tag, symbol and error words that pass from stage to stage with no logic to delay them (219) and on the low bits of the adders and of the zeroing of rejected errors.
The gear (Loop) adds four stage flops passed on directly from S5 to S8, about one hold buffer each by the counts above, and the two 5-bit subtractions at S9.

Assertions
----------

* no update is applied outside the window, and a rejected symbol applies no correction,
* tan(m) is within the clamp of the burst's modulation,
* the gear bit at S8 is set exactly for QPSK symbols whose index on arrival was below 64, and the shifts at S9 are the carrier's shifts less 1 and 2 (floored at 0) with the gear and the carrier's shifts without it,
* every data symbol reaches S11 exactly 11 clocks after its arrival and nothing else does, and no item of a carrier arrives while its previous one is still in the loop,
* the delta read for S6 equals the carrier's delta when the symbol arrived (0 for a first item),
* stream rules: items only for active carriers, first only outside a burst, dropped only with last, the header's carrier equals the item's, first items at least 3 clocks apart,
* header FIFO: no overflow, no underflow, the tag of the leaving first item equals the read pointer.

Verification
------------

The testbench (``dv/unit/trk``) drives bursts through a real-valued model of the loop above and compares the derotation of every symbol with the model.
The derotation of a symbol whose input lies above a quarter of the amplitude must be within 0.55 degrees of the model's, which is the bound of the design's rounding below with a small margin.

* The table phase is theta rounded to 10 bits, up to 0.176 degrees off.
  The loop takes that error into theta through its phase error, and for the linear loop the worst sign pattern over its impulse response gives 1 + 1.72 = 2.72 times 0.176, or 0.478 degrees, at kp = 5 and ki = 10 (2.44 times at kp = 4, ki = 9 and 2.28 times at kp = 3, ki = 8).
* The table values are rounded to 16 bits, which turns (cos, sin) by at most 0.0012 degrees, or 0.004 degrees after the loop.
* The output is rounded to whole LSBs, 0.020 degrees at a quarter of the amplitude of 8000.
* The loop's own 18-bit symbol changes the phase error by at most 0.005 degrees, 0.009 degrees after the loop.
* The gain is 0.14 % low at an amplitude of 8000, which moved theta by at most 0.018 degrees in a linear model of the loop with the noise, starting errors and gains of the tests (200 bursts for each pair of gains).

The sum is 0.53 degrees, and the 32-bit phase accumulator adds nothing of that order.
A QPSK burst that starts in the gear has a larger sum.
With gains 2^-4 and 2^-8 for the first 32 payload symbols and 2^-5 and 2^-10 after them, the worst sign pattern over the time-varying response gives 2.77 times 0.176, or 0.488 degrees, largest at payload symbol 78 (2.72 times with 16 geared symbols).
The gain error moved theta by at most 0.023 degrees in the linear model with the noise, starting errors and gear of trk_gear (2,000 bursts), so the sum is 0.54 degrees and the limit stays at 0.55.
The largest difference in the listed tests is 0.197 to 0.299 degrees (trk_walk), and each test prints its own.

It also compares every window decision at S11 with the model, except those within 0.6 degrees of the window edge, where the design's rounded phases can decide either way.
Where such a decision differs from the model's, the model runs the rest of the burst again from that symbol with the design's decision, so the later symbols of the burst are still held to the model.
Without this, one such decision in fixed mode leaves delta apart by 2^-kp e for the rest of the burst, and the derotation was seen to drift up to 3.2 degrees from the model on seeds 1 to 16 (2.4 degrees in tracking mode).
The band covers the worst case: by the same sum over the impulse response, the rounding of theta and delta moves w by up to 0.48 degrees in tracking mode and 0.59 degrees in fixed mode at kp = 5 and ki = 10.
In fixed mode a burst that starts in the gear reaches 0.72 degrees (0.69 with 16 geared symbols), so the band is 0.75 degrees for QPSK bursts after a 32- or 48-symbol UW.
It sends first items at least 3 clocks apart, as sd_est does, and any other item of any carrier in any clock.
In the window test outliers are placed against the model's own reference, 1.5 to 2.5 degrees outside or 1.5 degrees inside the edge.
An outlier is also kept 1.5 degrees inside the decision region of its point, and where that clamp would bring it within 1.5 degrees of the window edge it is moved to 1.5 degrees inside the edge.
This happens for 8PSK in fixed mode, whose window equals the decision region.
QPSK bursts of the phase tests run at Es/N0 10 dB with kp = 5, ki = 10 and m = 30 degrees, with phase errors of up to 7.2 degrees and frequency errors of up to 4e-4 cycles per symbol in the header.

Every accepted update is also held to the model's gains at S11.
Both errors are shifts of one product, so 2^-ki e must equal 2^-kp e shifted right by exactly log2 of the model's Kp / Ki (5 at kp = 5 and ki = 10, 4 in the gear).
Where the model's e is 0.02 cycles or more and the symbol lies 1 degree or more from a decision boundary, 2^-kp e must also be within 20 % of the model's, while one step of the gear is a factor of 2.
No test sets gains at which the floor of the gear acts, so no run has exercised it.

.. list-table::
   :header-rows: 1

   * - test (``make test-NAME``)
     - result
   * - trk_phase_track
     - 2.57 degrees RMS residual phase error, no cycle slip, peak 10.2 degrees, 16,379 symbols
   * - trk_phase_fixed
     - 2.46 degrees RMS, no cycle slip, peak 10.2 degrees
   * - trk_window
     - 320 rejected and 1,600 accepted decisions equal to the model, none near the edge
   * - trk_walk
     - slow walk to 60 degrees: tracking mode ends 0.07 degrees off; outlier walk to 70 degrees: fixed mode moves 16.5 degrees and returns, tracking mode follows it and slips by 90 degrees
   * - trk_mods, trk_interleave, trk_latency, trk_reset
     - 8PSK and pi/2-BPSK, eight interleaved carriers, minimum spacing equal to wide spacing bit for bit, reset with bursts in flight
   * - trk_gear
     - QPSK after UWs of 32, 48 and 64 symbols at Es/N0 10 dB (header errors up to 7.2 degrees and 1e-3 cycles per symbol after the 32-symbol UW, 6e-4 after the others), 8PSK and pi/2-BPSK after a 32-symbol UW, both window modes: 494 updates in the gear and 3,479 without it held to the model's gains (274 and 1,844 also by size), derotation within 0.228 degrees of the model
   * - trk_phase_track_s9, trk_phase_fixed_s3, _s6, trk_window_s2 to _s6, trk_mods_s3
     - the same tests on seeds (``+seed=N``) that failed before the model followed the design's decisions near the edge

Outside the list, all eight tests also pass on seeds 1 to 28 (``+seed=N``) at the 0.55-degree limit.
In those runs the derotation stays within 0.349 degrees of the model (trk_walk, 0.261 degrees at most in the other tests), and 1 to 16 of the 59 to 102 decisions near the edge in each phase test differ from the model's, in either direction.
We ran them again on the same seeds with the gain check added, and trk_gear on seeds 1 to 28, and every run passed (trk_gear within 0.248 degrees of the model).

Pull-in
-------

At kp = 5 and ki = 10 the loop is of second order with poles at 0.984 exp(plus or minus j 0.027), so a starting error decays with a time constant of about 64 symbols and a damping of 0.5.
A frequency error df of the header and the phase error it leaves at the first payload symbol are pulled in as the linear loop predicts.
In carrier 13's seventh burst of top_reg_rules (8PSK, L = 32, Es/N0 18.6 dB) the header was off by df = 5.6e-4 cycles per symbol before sd_est moved to weighted block cross products and by 4.9e-4 after it.
At payload symbol 23 the linear model leaves 4.4 and 4.0 degrees, and sd_trk left 4.2 and 3.8 degrees, the difference being noise.
That symbol's noise alone puts it 19.1 degrees off, so its decision fails either way (README, Known issues).
The tracker is started with the header's ``freq`` moved to the top of its 32-bit integrator and with ``phase_payload``, so no scaling error enters the pull-in.

The peak error of 10.2 degrees at 10 dB exceeds the plus or minus 6 degrees of the phase budget in the architecture notes (Targets and how they are measured).
It is loop jitter, not a slip, and a narrower loop lowers it at the cost of frequency pull-in.

Slips after a short UW
----------------------

The figures of this section and the next were taken before sd_trk had its gear (Loop), which changes nothing for 8PSK.

``top_est_acc_10`` sends 96-symbol bursts at Es/N0 10 dB with kp = 5 and ki = 10, and sd_trk slips by one 8PSK step (some by a second before the burst ends) on 27 of its 295 8PSK bursts with the 32-symbol UW and on 1 of the 300 with the 48-symbol UW.
We traced every burst of that test with ``+tap``, running the testbench that ``make test-top_est_acc_10`` builds with that target's plusargs and ``+tap`` added (``build/bench/top/Vtb +verilator+rand+reset+2 +verilator+seed+7 +test=est_acc +esn0_db=10 +tap``, from a folder of its own).
The trace runs the loop above in real arithmetic on the payload that sd_est handed to sd_trk, from the header, from the maximum-likelihood estimate on the model's matched filter and from the true phase and frequency, and prints one ``TRACE`` line per burst and one per burst kind.

The slips are pull-in failures after the largest errors of the UW estimate:

* The 27 bursts had header frequency errors of 1.0e-3 to 2.4e-3 cycles per symbol (1.5 to 3.5 bound deviations, 1.67e-3 RMS against 6.0e-4 for the other bursts of the kind) and phase errors at the first payload symbol of 3.0 to 17.5 degrees (11.1 degrees RMS against 4.1), of the same sign as the frequency error.
* None of the 244 bursts with a frequency error below 1.0e-3 slipped, against 14 of 36 from 1.0e-3 to 1.5e-3, 8 of 10 up to 2.0e-3 and all 5 above.
* The phase error passes 22.5 degrees at payload symbols 6 to 52 (median 24), inside the first time constant of the loop, while the frequency integrator is still catching up.
* Started from the same header on the same samples, the loop model slips on 28 bursts, 27 of them those of sd_trk, and it passes 22.5 degrees within one symbol of sd_trk. On the 28th, sd_trk passes 22.5 degrees as well, but its longest turned run is 5 symbols. With the 48-symbol UW the model and sd_trk each slip once, on different bursts whose longest turned runs lie near the limit of 8 symbols (6 to 10).
* Started from the maximum-likelihood estimate, the model slips on 20 of the 295 bursts. Started from the true phase and frequency, it slips on none of the 1,790 bursts, so no slip is driven by the payload's noise alone.

Before either crosses 22.5 degrees, the model's phase is within 0.3 degrees of sd_trk's on the median burst, the resolution of the 10-bit table phase.
On a few bursts per kind the two move up to 6.9 degrees apart, because a decision or window test near its edge goes the other way and the loop then follows a different path.
Taking sd_trk's decisions instead of its own, the model stays within 2.9 degrees of sd_trk at every symbol of every burst.
Where it still moves more than 1 degree away (47 of the 1,790 bursts), the 14 8PSK bursts in tracking mode, whose window never rejects, each have an sd_trk output within 0.26 degrees of a decision boundary one or two symbols before.
In the other 33 the window test can differ as well, because the model derotates by its own phase, and we did not locate the symbol that starts each of them.

``scripts/trk_slip_mc.py`` gives the rate that the algorithm should have.
It draws the UW estimate by sd_est's rule in AWGN at known timing and runs the loop over the payload, half the bursts in each window mode.

.. list-table:: Slips per burst of 96 symbols at Es/N0 10 dB without the gear (``python3 scripts/trk_slip_mc.py --no-gear``, 20,000 bursts per row)
   :header-rows: 1

   * - UW
     - 8PSK
     - QPSK
     - 8PSK from the true phase and frequency
   * - 32
     - 6.3 %
     - 0.02 %
     - 0
   * - 48
     - 0.14 %
     - 0
     - 0
   * - 64
     - 0
     - 0
     - 0

The test's 27 of 295 (9.2 %) lie 1.9 standard deviations above 6.3 %.
The chain's estimate is somewhat worse than the simulated rule (5.1 against 4.8 degrees RMS at the first payload symbol, 1.12 against 1.05 times the frequency bound), and the rate rises steeply as the SNR falls (7.8 % at 9.6 dB with ``--esn0-db 9.6``).
Started instead from the header errors that sd_est gave in the test (``python3 scripts/trk_slip_mc.py --trace LOG`` on the log of the ``+tap`` run, 1,000 payloads per header), the loop is expected to slip on 25.3 (standard deviation 2.7) of the 295 bursts with the 32-symbol UW and on 0.8 (0.8) of the 300 with the 48-symbol UW, against the 27 and 1 seen.

The slips are therefore a property of the loop and of a 32-symbol UW estimate at this SNR, and not a fault of sd_trk.
The requirements give their figures at Es/N0 10 dB for QPSK and set no operating point for 8PSK, whose uncoded symbol error rate at 10 dB is about 9 %.
The scoreboard's own slip check applies to 8PSK only from about 14.1 dB, where the bit error rate 2 dB lower is below 1 %.
A longer UW lowers the rate (0.14 % with 48 symbols in the simulation), and a wider loop at the start of the payload does not (next section).

The test's one QPSK failure without the gear had the same cause.
Carrier 12's burst 78 (UW 32, fixed window) had a header frequency error of 2.27e-3 cycles per symbol (3.3 bound deviations), and sd_trk ended it 43.6 degrees off with 10 of the 32 payload symbols from symbol 30 wrong, which the scoreboard counted as a slip.
Its longest turned run was 4 symbols, so the test's own check did not count it.
The loop model from the same header ended 43.6 degrees off as well, and from the true phase and frequency 2.6 degrees off.
With the gear this burst has no bit error in the second half of its payload (next section).

Wider gains at the start of the payload
---------------------------------------

Before building the gear we modelled a family of them: the loop runs with the gains 2^-(kp - A) and 2^-(ki - B) for the first N payload symbols of every modulation and with kp and ki after them (``scripts/trk_slip_mc.py --gear A B N``).
With ``--no-gear`` the script draws the same bursts and gives the same slip figures as above, and so does every ``--gear`` setting, because the gear draws no random numbers.
Without either option it runs sd_trk's gear.
It also counts the bursts whose phase error, summed over 16 symbols with the symbols' power as weights, passes half a decision step (45 degrees for QPSK, the tap check of ``top_loop_trk``), and it gives the RMS phase error of the derotation against the true phase over every payload symbol, as ``top_trk_phase`` and ``top_loop_trk`` measure it, with slipped bursts included.
All runs are at Es/N0 10 dB with kp = 5 and ki = 10, half of the bursts in each window mode.

.. list-table:: Slips per 96-symbol burst with a gear shift (``python3 scripts/trk_slip_mc.py --uw 32 48 --gear A B N``, 20,000 bursts per row and UW; last column ``--modulation qpsk --uw 32 48 --gear A B N --seed S`` for S = 1 to 10)
   :header-rows: 1

   * - A, B, N (none: ``--no-gear``)
     - 8PSK, UW 32
     - 8PSK, UW 48
     - 8PSK, UW 32, from the truth
     - QPSK, UW 32, run of 8 / past 45 degrees
     - QPSK, UW 32, 200,000 bursts
   * - none
     - 1,306 (6.5 %)
     - 29
     - 0
     - 4 / 13
     - 39 / 106
   * - 1, 1, 16
     - 1,081
     - 40
     - 2
     - 2 / 4
     - 19 / 35
   * - 1, 1, 32
     - 1,047
     - 46
     - 2
     - 2 / 2
     - 15 / 24
   * - 1, 2, 16
     - 1,019
     - 55
     - 27
     - 0 / 1
     - 4 / 8
   * - 1, 2, 32
     - 986 (4.9 %)
     - 70
     - 60
     - 0 / 0
     - 3 / 4
   * - 2, 2, 16
     - 1,110
     - 133
     - 83
     - 1 / 2
     - 7 / 14
   * - 2, 2, 32
     - 1,140
     - 227
     - 202
     - 1 / 0
     - 6 / 9
   * - 0, 2, 32
     - 966
     - 53
     - 29
     - 0 / 0
     - 1 / 2
   * - 1, 2, 48
     - 1,023
     - 88
     - 74
     - 0 / 0
     - 4 / 5
   * - 1, 3, 32
     - 1,300
     - 241
     - 470
     - 0 / 0
     - 0 / 0
   * - 2, 3, 32
     - 1,480
     - 461
     - 717
     - 0 / 0
     - 0 / 0

The last four rows lie outside the grid.
No QPSK burst with the 48-symbol UW slipped in any row (200,000 bursts each, both counts).

The 96-symbol bursts of ``top_est_acc`` end before most QPSK slips happen.
With 512-symbol payloads (``--modulation qpsk --uw L --length L+512 --bursts 10000`` and ``--gear A B N`` or ``--no-gear``, 10,000 bursts per cell) the nominal loop slips after 143 of the 10,000 bursts with the 32-symbol UW, 142 of them in fixed window mode.

.. list-table:: QPSK with 512-symbol payloads: slips past 45 degrees in 10,000 bursts, and RMS phase error over every payload symbol (degrees)
   :header-rows: 1

   * - A, B, N (none: ``--no-gear``)
     - UW 32
     - UW 48
     - UW 64
     - UW 64, from payload symbol N + 16
   * - none
     - 143, 13.0
     - 1, 2.77
     - 0, 2.44
     - 2.40
   * - 1, 1, 16
     - 111, 11.4
     - 0, 2.56
     - 0, 2.42
     - 2.37
   * - 1, 1, 32
     - 90, 10.3
     - 0, 2.54
     - 0, 2.43
     - 2.36
   * - 1, 2, 16
     - 16, 4.86
     - 0, 2.56
     - 0, 2.52
     - 2.46
   * - 1, 2, 32
     - 2, 3.08
     - 0, 2.60
     - 0, 2.57
     - 2.49
   * - 2, 2, 16
     - 91, 9.93
     - 0, 2.59
     - 0, 2.51
     - 2.41
   * - 2, 2, 32
     - 65, 8.28
     - 0, 2.62
     - 0, 2.56
     - 2.42
   * - 0, 2, 32
     - 1, 3.18
     - 0, 2.82
     - 1, 2.90
     - 2.85
   * - 1, 2, 48
     - 2, 3.12
     - 0, 2.64
     - 0, 2.61
     - 2.49
   * - 1, 3, 32
     - 18, 4.99
     - 29, 6.02
     - 18, 4.97
     - 5.06
   * - 2, 3, 32
     - 2, 3.17
     - 0, 2.88
     - 0, 2.86
     - 2.70

The slips in fixed mode follow from the window reference.
It moves by nu alone, so once the integrator has taken up a header frequency error df, the reference lies (kp / ki) df from the tracked phase.
In the noiseless linear loop this is 11.5 degrees per 1e-3 cycles per symbol at kp = 5 and ki = 10, so an error of 2e-3, which a 32-symbol UW leaves on about one burst in 200 (2.8 times its RMS of 7.1e-4), puts the reference 23 degrees away, near the 30-degree window edge.
The window then rejects the symbols on one side of the true phase, and the loop walks off.
A gear helps only where it lowers kp / ki during the pull-in (B above A).
Settings (1, 1) and (2, 2) keep the ratio and most of the slips, while (1, 2, 32) brings the offset to 6.7 degrees per 1e-3 and (0, 2, 32) to 2.4.
With B = 3 (ki = 2^-7) the integrator picks up so much noise that the loop slips from the true phase and frequency as well (8 to 20 bursts per cell).

We read the tables as follows:

* (1, 2, 32) is the grid point that slips least on QPSK after a 32-symbol UW: no slip in 20,000 bursts of 96 symbols, 3 and 4 (by the two counts) in 200,000 against 39 and 106, and 2 in 10,000 long payloads against 143. It does not remove the slips at the resolution of the larger runs.
* (2, 3, 32) and (1, 3, 32) had no QPSK slip in 200,000 short bursts, but the first slips on 2 of 10,000 long payloads as (1, 2, 32) does, with a higher RMS, and the second slips from the true phase and frequency.
* After a 48-symbol UW the nominal loop slips once in 10,000 long payloads, and (1, 2, 16) on none.
* After a 64-symbol UW (the plan of ``top_trk_phase`` and ``top_loop_trk``) the gears that cut the slips raise the model's RMS phase error, from 2.44 to 2.52 degrees with (1, 2, 16) and to 2.57 with (1, 2, 32), while (1, 1) leaves it at 2.42 to 2.43. ``top_loop_trk`` read 2.65 to 2.97 degrees at the nominal gains (``verification.rst``, Loop gains), so an added 0.13 degrees could put its seed 8 above 3 degrees (3.08 if the increase adds in power).
* With the 32-symbol UW the RMS stays above 3 degrees in every row (3.08 with (1, 2, 32), two slipped bursts included).
* No gear helps 8PSK at this SNR. The rate with the 32-symbol UW falls only from 6.5 % to 4.9 % to 5.7 %, it rises with the 48-symbol UW, and the loop slips from the true phase and frequency.

We built (1, 2) on QPSK bursts while the symbol's index from the UW start is below 64.
This gives (1, 2, 32) after a 32-symbol UW, (1, 2, 16) after a 48-symbol UW, with no slip in either table, and no gear after a 64-symbol UW, whose figures stay as they are.
pi/2-BPSK was not modelled, so it runs without the gear as well.
``python3 scripts/trk_slip_mc.py`` without options now runs this gear, and it gives the figures of (1, 2, 32) and (1, 2, 16) above on the same draws: no QPSK slip in 20,000 bursts of 96 symbols with either UW, and 2 slips in 10,000 payloads of 512 symbols after the 32-symbol UW at 3.08 degrees RMS, none after the 48-symbol UW at 2.56 degrees (``--modulation qpsk --uw L --length L+512 --bursts 10000``).

The gear needs no per-carrier counter, because every item carries its 12-bit index from the UW start in the tag up to S4.
The gear bit is formed at S5 and carried through S6 to S8 in four stage registers that load every clock.
At S9 it reduces the carrier's two shifts by 1 and 2, floored at 0, ahead of the shifters, which takes two 5-bit subtractions of a constant and their multiplexers on the shifters' select inputs.
The GAINS word and the per-carrier state stay as they are, and the loop latency stays at 12 clocks.
No stage gains a wide add, but we did not synthesize the changed RTL, so its S9 path has no measured slack (6.07 ns at the slow corner before the change, Area and hold repair).
A gear length N counted in payload symbols and set by a register would instead need a per-carrier end index, 3 bits when N and the UW lengths are multiples of 16 (24 flops for eight carriers, written by the first item), or a saturating payload counter of 6 bits for N up to 32 (48 flops, written by every item), as well as new GAINS fields carried through sd_btp, sd_mf and sd_est.

On the chain we ran ``make test-top_est_acc_10`` and its ``+tap`` trace (the command of Slips after a short UW) with the gear, and the listed top-level tests below on the RTL with and without it.
No QPSK burst slips with any UW, in sd_trk or in the trace's loop model, which has the gear as well, started from the same sd_est output.
Carrier 12's burst 78 ends 8.3 degrees off in sd_trk and 8.5 degrees in the model, which stays within 0.36 degrees of sd_trk over the burst.
Over the other QPSK bursts with the 32-symbol UW the model stays within 2.43 degrees of sd_trk, except on carrier 9's burst 81 (fixed mode), where it moves up to 5.66 degrees away from payload symbol 14 on.
sd_trk's outputs before that lie 12 degrees or more from a decision boundary, which points to a window test near its edge, but we did not locate the symbol.
The test's error count falls from 29 to 28, the scoreboard's slip of that burst, and every estimate figure and 8PSK slip stays as it was: sd_trk slips on 27 of 295 and 1 of 300 8PSK bursts, and the model on 28 (27 of them with sd_trk) and 1.
``top_smoke``, whose QPSK bursts take UWs of every length, passes with and without the gear, and ``top_est_acc_18``, ``top_trk_phase`` and ``top_loop_trk_N`` print the same figures with and without it.
``top_slip_qpsk_uw32`` sends 2,168 QPSK bursts with 512-symbol payloads after the 32-symbol UW, half in each window mode, and sees 1 slip with the gear against 45 without it, all in fixed mode (``verification.rst``, Slips after the 32-symbol UW).

The gear weakens outlier rejection while it acts.
In the loop model at the gains and window of ``trk_walk`` (kp = 3, ki = 8, 21.8 degrees), a noiseless outlier walk of 70 degrees over 30 symbols that starts at payload symbol 0 or 16 after a 32-symbol UW moves the fixed-mode loop 96 degrees, and it ends a quarter cycle off, where without the gear it moves 16.5 degrees and returns.
From payload symbol 32 on, and after a 64-symbol UW (``trk_walk``'s plan), the figures are those without the gear.
No test sends such a walk inside the gear's span. We ran this with ``--walk`` in a version of ``scripts/trk_slip_mc.py`` that is not kept.

The slips left in fixed mode come from the lag of its reference behind the tracked phase after a frequency pull-in.
With the same version of the script we modelled changes of the fixed-mode reference, each on 160,000 QPSK bursts of 544 symbols after the 32-symbol UW at 10 dB with the gear, in fixed mode:

* as built, 64 slips;
* re-centred on the tracked phase every 32 symbols, 6 slips, outlier rejection as built, 7 stage flops per lane;
* advanced also by half of each accepted proportional correction, 2 slips, no added logic, and the ``trk_walk`` outlier walk moves 27.2 degrees instead of 16.5 and returns;
* advanced by a quarter of it, 0 slips, but the outlier walk is followed (98.7 degrees).

Each keeps the RMS phase error after a 64-symbol UW between 2.38 and 2.48 degrees.
Any of them changes the rule of the fixed mode, and none is built.
