sd_est estimator and payload readout
====================================

sd_est keeps the last 256 symbols of every carrier of its lane in a sample ring, turns each detection into the burst estimates of ``burst_hdr_t`` and the timing correction for sd_mf, and reads the payload back out of the ring for sd_trk.
The estimator works on the UW as it sits in the ring, read through the same cubic interpolator as the payload, so the estimates and the first payload symbol share one sampling grid.
Three stages (timing, UW sums, post-processing) work on three detections at once, so a queue of detections is served at the pace of the slower of the last two stages.

Ring
----

The ring holds 8 carriers of 256 symbols, both samples of each, in two 1024 x 64 single-port macros (``sd_ram_sp``).
Symbol n of carrier c sits in macro n[0] at address {c, n[7:1]}, with the on-time sample in bits 31:0 and the mid sample in bits 63:32.
The on-time sample of a carrier waits in a flop until its mid sample arrives, and the pair is then written in one clock to one macro.
A read drives both macros, with the address of the other macro moved on by one where needed, and returns symbols n and n + 1 two clocks later.

* Writes never wait. A read is issued only in a clock without a write, which leaves at least 0.6 read clocks per clock at the lane's peak of 0.4 symbols per clock.
* A read of symbol n is allowed when the carrier's last written symbol w satisfies w - n >= 0 (w - n >= 1 if n + 1 is needed), and n is overwritten when w - n >= 256, both modulo 2^16.
* The seam store keeps, per carrier and per ticket parity, the last seam item (ticket and symbol number), so the seam of the next burst can arrive while the previous one is still read out.
* The start offset is counted from the opening symbol s0 that the detection carries (``open_sym``). Opening markers on the lane stream are not used, because the markers of later bursts of the carrier can pass before a detection arrives.

Estimator
---------

Detections enter an 8-entry queue, which also holds the entries of the three stages until their result has been handed to the readout.
The queue overflows only if more than 8 detections of a lane are queued or in work, which the assertions report.
A finished UW stage keeps its sums in its own accumulators until post-processing copies them, and starts the next detection in that clock.
No copy sits in between, because post-processing copies the sums as soon as it is idle, so the slower of the two stages sets the pace either way.

.. list-table::
   :header-rows: 1

   * - stage
     - work
     - clocks
   * - timing
     - vertex |Cl - Ce| / (2 (2 Cp - Ce - Cl)) by an 8-bit restoring divider on 46-bit operands, correction table, u0 and tau, correction to sd_mf
     - 12
   * - UW sums
     - pair reads from u0 - 1 to u0 + L, at most one every other clock, two interpolations per pair, each with its slope s, sums of z conj(u) and s conj(u) over 8-symbol blocks, and of abs(z)^2, Re(z conj(s)) and abs(s)^2
     - 40 (L = 32) to 80 (L = 64)
   * - post-processing
     - frequency, phase, amplitude, noise with its slope fit, logarithms and scales, one step per clock with a shared 16-stage CORDIC, a shared 25 x 25 multiplier and a two-clock log2
     - about 118 (L = 32) to 136 (L = 64)

**Timing.**
The parabola through the metrics one half symbol before, at and after the peak gives a vertex offset in half symbols, clamped to plus or minus one half.
A 129-entry table (``gen_est_lut.py``) maps the parabola's offset to the offset of the expected metric of raised-cosine pulses at roll-off 0.25, including the ISI of a random UW, because the parabola alone underestimates it by up to 0.036 symbols.
The roll-off changes the mapping by less than 0.003 symbols.
Ce + Cl is formed when the stage takes its entry, the denominator and |Cl - Ce| in the next clock, and the second half of the clamp test (|Cl - Ce| >= the denominator) beside the first quotient step, so each clock has one add of at most 46 bits.
With p = 2 (peak - L + 1) + peak phase + 2 x offset in half symbols, u0 is the on-time symbol nearest to the UW start and tau = p/2 - u0 lies in (-0.5, 0.5].
The correction (ticket, step tau, payload end u0 + length - 1) leaves as soon as the timing stage ends, so it reaches sd_mf within about 15 clocks of the detection when the queue is empty.

**Frequency and phase.**
With D_j the sums over blocks of 8 UW symbols and nsub = L / 8, the weighted cross products of neighbouring blocks give Omega = 2 arg(sum of w_j D_j+1 conj D_j), the phase advance over 16 symbols.
The weights w_j = (j + 1) (nsub - 1 - j) are 3 4 3, 5 8 9 8 5 and 7 12 15 16 15 12 7, each a sum or difference of two powers of two, applied to the product in a stage of its own.
With them the angle is close to the least-squares slope of the block phases.
The frequency is Omega / 16 cycles per symbol and is unambiguous for plus or minus 1/32 cycles per symbol, three times the required 1%.
The cross products take four real products per block pair on the shared multiplier (below), so L = 32 needs 12 of them and L = 64 needs 28.
Each D_j is rotated by Omega (nsub - 1 - 2j) / 4, with nsub = L / 8, which moves its phase to the UW centre, and the angle of their sum is the phase at the centre.
The header's phase is that phase minus f (L - 1) / 2, and ``phase_payload`` adds f (L + 1) / 2 instead.

**Amplitude, noise and scales.**
The magnitude of the rotated sum, divided by sqrt(2) L and the CORDIC gain squared (one constant per L), is the amplitude.
It is raised by 1 + (8 pi f)^2 (1 - 1/64) / 6 for the loss inside the 8-symbol blocks, which is 2 % at 1% frequency offset.
Blocks of 8 rather than 16 symbols keep that correction small, because an error in it enters the noise estimate multiplied by the SNR.
The noise is taken from the block sums after a first-order derotation inside each block.
Besides the block sum D_j, each block keeps the moment M_j = sum (2 (k mod 8) - 7) z conj(u), and the derotated sum is D'_j = D_j - j (w/2) M_j with the estimated frequency w in radians per symbol.
The energy left after removing sum abs(D'_j)^2 / (16 g^2), with 1/g^2 = 1 - 2x + 4.75 x^2 (x the block-loss term above), is (L - L/8) N0 plus the error of the samples themselves.
Subtracting L a^2 from the UW energy instead left the signal-by-noise cross term along the phase ramp inside a block, which at 25 dB and 1% frequency offset reached half the noise term.

The largest sample error at high Es/N0 is the ISI of the timing error.
The timing comes from the detector's metrics, and at 1% frequency offset its error is 0.019 symbols RMS for L = 32 in est_high_snr, against 0.010 near 0 Hz.
The ISI of such an error lies about 25 dB below the signal, and counted as noise it took up to 4.6 dB off the estimate of a burst at 25 to 28 dB.
We therefore also fit the residual along the slope of the samples, which is their first-order change with the timing:

* the UW interpolator also gives s = (dy/dmu) / 2 of its cubic (one more multiply per rail, on mu rounded down to 9 fraction bits),
* the UW stage sums E_j = sum s conj(u) and its moment ME_j over each block, as for D_j and M_j, and Re(z conj(s)) and abs(s)^2 over the UW,
* post-processing derotates E'_j = E_j - j (w/2) ME_j, forms b1 = sum Re(z conj(s)) - sum Re(D'_j conj(E'_j)) / 16 and b2 = sum abs(s)^2 - sum abs(E'_j)^2 / 16, and removes b1^2 / b2 from the noise energy (through the logarithms, and nothing if b1 = 0 or b2 <= 0).

The slope of a rotating signal contains j (w/4) z, so E_j is derotated exactly as D_j is, or the two sums no longer belong to one projection.
Post-processing keeps E_j and ME_j interleaved with D_j and M_j in its block registers, so each block takes three steps through one derotation and one squarer: D'_j, E'_j, and D'_j + E'_j in the third step.
Half the sum of abs(D'_j + E'_j)^2 less abs(D'_j)^2 and abs(E'_j)^2 is the cross term, so the fit needs no multiplier of its own.
The CORDIC takes only the D_j steps.
The slope terms are not divided by g^2, which is at most 1.02 at 1% frequency offset and would take two wide multipliers.

The fit takes half a complex degree of freedom, so the noise energy is (L - L/8 - 1/2) N0, and the constant log2(L / (7L/8 - 1/2)) (56, 54 and 53 in 6.8 for L = 32, 48 and 64) is added before the log-domain steps.
Note that the payload symbols still carry that ISI, so at high Es/N0 the estimate lies above the signal-to-error ratio of the payload.
Es/N0 and the LLR scale follow in the log domain:

* snr_db = 10 log10(2) (log2(a^2) + log2(L) - log2(N0 L)),
* log2(llr_mant 2^-llr_exp) = 1 + log2(a) - log2(N0) - log2(q), with q = 0.25 for 6-bit and 1 for 4-bit LLRs,
* metric = C / (2P) = 2^(log2 C - log2 P - 1).

log2 uses a leading-one detector and a 64-entry table of log2(1 + (i + 0.5)/64), and the inverse a 64-entry table of 2^((i + 0.5)/64).
Both are accurate to 0.012 in log2, which is 0.034 dB of Es/N0.
A noise estimate of zero or less counts as 1 LSB^2.

**Shared multiplier.**
Products that are needed once per detection, or once per block pair, go through one signed 25 x 25 multiplier whose operands are registered, so each product is ready two clocks after its operands:

* the block cross products, one real product per clock,
* omega^2, x^2 and their constant factors for the block loss and 1/g^2, during the block steps,
* the amplitude, the block energy times 1/g^2 in two halves of 22 bits, the block-loss correction of the amplitude and a^2,
* f (L - 1) and f (L + 1) for the two phases, and the conversion of log2 to dB.

The 16 derotation and squaring products of the blocks keep their own multipliers, because they run one per clock.
With the slope fit and the shared multiplier, ``make synth-sd_est`` gives 280,461 cells and 15,756 flops, against 274,721 and 13,126 without the fit, and a worst setup slack of 2.68 ns at the slow corner before and after ``repair_design``.

**Start offset.**
The start offset is 2 (u0_peak - s0 - F - A) + peak phase, where u0_peak = peak - L + 1 is taken before the timing moves u0, so it is the half-symbol position of the detected peak.

Formats
-------

.. list-table::
   :header-rows: 1

   * - quantity
     - format
   * - UW products z conj(u) and s conj(u), block sums and moments
     - signed 24 bits in sample LSBs
   * - slope s
     - signed 16 bits in sample LSBs, half the change per unit of mu
   * - sums of Re(z conj(s)), abs(s)^2
     - signed 41 bits, unsigned 40 bits
   * - sum of abs(z)^2
     - unsigned 40 bits
   * - CORDIC data, angle
     - signed 20 bits, signed 0.18 cycles, 16 micro-rotations
   * - amplitude inside the estimator
     - unsigned 20.4 sample LSBs
   * - logarithms
     - unsigned 6.8
   * - interpolator position mu
     - unsigned 1.15, mu = 2 tau for tau >= 0 and 1 + 2 tau otherwise
   * - header fields
     - as ``burst_hdr_t``, amplitude saturated to 65535

Readout
-------

A finished estimate is handed over when its carrier has no burst in readout, 14 clocks have passed since the carrier's last symbol and the first payload symbol can be read.
The handoff issues the first symbol itself, together with the header, so the readout keeps only a small context per carrier (next symbol, index, last index, ticket, mu, the previous symbol's two samples and a 4-bit spacing counter).
A handoff that must wait holds the estimator's last stage, while the timing stage and the UW stage go on with later detections.

In every clock the readout takes, in this order: the handoff, the UW read of the estimator or a ready carrier (alternating when both wait), chosen round robin from the carrier after the last one served.
A carrier is ready when its spacing counter has reached 14 and its next symbol n is readable or has been overwritten.

For symbol n the readout reads symbols n and n + 1 and keeps symbol n - 1 from the previous read:

* n after the burst's seam symbol, with the seam's ticket equal to the burst's: the on-time sample of n, which lies on the corrected grid,
* n the seam symbol itself: the seam item, unless the step was negative and 0.5 + tau is under one sd_mf input sample (``sym_inc`` / 2 symbols), where the seam polynomial below is taken,
* otherwise, for tau >= 0: the Catmull-Rom cubic through mid(n - 1), on(n), mid(n), on(n + 1) at mu = 2 tau,
* otherwise, for tau < 0: the cubic through on(n - 1), mid(n - 1), on(n), mid(n) at mu = 1 + 2 tau.

The interpolator is a Farrow form of three multiply and three add stages, with coefficients at twice their value.
Its output is rounded and saturated to 16 bits.
The latency from the ring request to ``o_sym`` is 10 clocks.

**Seam.**
sd_mf clamps a seam instant that would lie before its current interpolation interval to the start of that interval, so after a negative step the seam item lies between the corrected instant and one input sample after the previous mid strobe.
The mid sample of n - 1 lies 0.5 + tau before the corrected instant.
When that is less than one input sample, the seam item can be late by up to one input sample minus 0.5 + tau, depending on the input phase, which is not seen in the ring.
The readout then does not use the seam item.
It interpolates the seam symbol across the step from the four samples around it whose instants are known: x0 = mid(n - 1) at -(0.5 + tau), and x1 = mid(n), x2 = on(n + 1) and x3 = mid(n + 1) at 0.5, 1 and 1.5 symbols after the instant.
The same Farrow stages evaluate y = x0 + mu (d1 + mu (d2 + mu d3)) at mu = 1 + 2 tau, with the weights in sixteenths below.
The choice is made from the step that sd_est sent and the header's ``sym_inc``.

.. list-table::
   :header-rows: 1

   * - coefficient
     - x0
     - x1
     - x2
     - x3
   * - 16 d1
     - -25
     - 42
     - -25
     - 8
   * - 16 d2
     - 24
     - -32
     - 11
     - -3
   * - 16 d3
     - -10
     - 11
     - -1
     - 0

The weights are a least-squares fit, cubic in mu, to the ideal interpolation of raised-cosine signals at roll-off 0.2, 0.25 and 0.35 over mu from 0 to 0.8, which is 0.5 + tau up to one input sample at 2.5 samples per symbol (``rtl/est/gen_est_seam.py``).
They are exact at mu = 0 and sum to one for every mu.
The design error is 1.4 to 1.8 % of the amplitude RMS at mu = 0.2 and 4.1 to 7.1 % at mu = 0.8, where the noise gain (sum of the squared weights) is 2.3.

If the next symbol of a carrier has been overwritten, the readout issues one item with ``dropped`` and ``last`` set and frees the carrier.
If the UW was overwritten before the estimator read it, the handoff issues that item with ``first`` and the header.

The header bus ``o_hdr`` is the estimator's result register itself.
The result is released when the burst's first item leaves, not at the handoff, so the header stays on the bus for that clock and the next one, and post-processing can already work on the next detection.
The next handoff waits until the previous first item has left, so two first items on ``o_sym`` are at least 11 clocks apart.
sd_trk and sd_map keep headers in two-entry FIFOs and need at least 3.

Assertions
----------

* the detection queue never overflows and its pointers stay ordered,
* every timed detection gives exactly one correction, and no correction leaves without one,
* UW reads return at most every other clock and are granted only on request, and a UW read of an overwritten symbol marks the burst,
* no readout read of an overwritten symbol, and no read in a write clock,
* a seam symbol is interpolated across the step only after a negative step,
* two symbols of one carrier leave at least 14 clocks apart,
* at most one ring request per clock,
* a first item only outside a burst of its carrier and every other item inside one,
* the header is not replaced before its first symbol has left, and first items leave at least 11 clocks apart,
* the seam of a later burst never replaces the seam of a burst still in readout,
* ring writes of a carrier come in symbol order.

Verification
------------

The testbench (``dv/unit/est``) generates each carrier's 2-sample-per-symbol stream in real arithmetic: raised-cosine pulses of the carrier's roll-off, a frequency and phase rotation, a fractional delay, and noise with the raised-cosine autocorrelation, quantized to 16 bits.
It stands in for the timing loop of sd_mf by shifting the sampling grid by the received step at the next on-time item, which it flags with the seam and the ticket, and it discards a correction whose payload has ended.
Detections are computed from the generated samples with the detector's own definitions (segment sums, C, P, largest C/P among the five positions around the true UW end, and the neighbouring metrics).
Symbol numbers start 1,500 below the 16-bit wrap.

Every payload symbol is compared with the model: straight symbols exactly, interpolated ones within 2.5 LSB of the model's cubic at the header's timing.
The model forms the seam symbol by the same rule as the readout, with ``sym_inc`` set from each carrier's rate.
In ``est_seam_step`` the stand-in also clamps the seam item after a negative step as sd_mf does, with a random input phase per carrier, and the seam symbol is compared with the sample that the stand-in would have delivered at the corrected instant.
Its limits (5 % of the amplitude RMS, 20 % for any symbol) are bench criteria, as the specification gives no figure for the seam symbol.
The header's timing is itself checked against the true timing.
The estimates are compared with the true burst parameters.
For frequency and phase the reference is the Cramer-Rao bound of a tone of L symbols.
For SNR and LLR scale it is a NumPy Monte Carlo of the ideal data-aided estimator with known timing and frequency (0.89, 0.71 and 0.61 dB, and 21.5 %, 16.4 % and 14.0 % RMS for L = 32, 48 and 64).

.. list-table::
   :header-rows: 1

   * - test (``make test-NAME``)
     - stimulus
     - result
   * - est_accuracy
     - 240 QPSK bursts on 8 carriers, Es/N0 10 dB, L of 32, 48 and 64, frequency within 1% of Rs, timing within 0.4 symbols
     - timing 0.022 symbols RMS, frequency 5.0e-4 cycles per symbol RMS (bound 4.9e-4), phase 0.0108 cycles RMS (bound 0.0107), amplitude -2.0 % bias and 4.2 % RMS, SNR +0.02 dB bias and 0.84 dB RMS, metric 0.6 % RMS, LLR scale +4 % bias and 20 % RMS
   * - est_seam
     - 56 bursts on lane 1, Es/N0 30 dB
     - every burst has interpolated symbols before its seam and straight ones after it
   * - est_seam_step
     - 64 bursts on 8 carriers at 2.5, 3.2, 4 and 5 samples per symbol, Es/N0 40 dB, timing within one input sample above -0.5 symbol, seam items clamped
     - 64 seam symbols interpolated across the step (30 items clamped), 2.9 % of the amplitude RMS and 9.7 % at most from the sample at the corrected instant
   * - est_discard
     - every correction discarded
     - 64 payloads delivered fully interpolated
   * - est_catchup
     - 8 aligned carriers, back-to-back bursts of 64 symbols (L = 32), 6 groups
     - 133.3 clocks per detection from the first detection to the eighth first symbol, all payloads delivered with 14-clock spacing
   * - est_freq_bound
     - 1,200 QPSK bursts on 8 carriers, 200 for each UW length (32, 48, 64) at Es/N0 10 and 18 dB
     - frequency RMS 0.99 to 1.07 times the bound, centre phase 0.96 to 1.11 times, see the table below
   * - est_backlog
     - one carrier at 6 clocks per symbol with back-to-back short bursts
     - 3 estimates waited for the readout of their carrier's previous burst, nothing lost
   * - est_overflow
     - one carrier at 4 clocks per symbol with detections 150 symbols late, one detection 300 symbols late
     - two payload overruns and one lost UW dropped, the other carrier unaffected
   * - est_high_snr
     - 64 bursts on one carrier, UW 32, Es/N0 25 to 28 dB, frequency offset 0.9 to 1% of Rs of either sign
     - reported Es/N0 0.19 dB above the reference estimate on average (limit 0.5 dB), -0.64 to +1.54 dB per burst (limit 3 dB), lowest 22.6 dB against the floor of 19.7 dB
   * - est_reset
     - reset with a detection queued and five carriers in readout
     - no output from the second clock of reset, every burst after reset delivered

The frequency of est_freq_bound is compared with the Cramer-Rao bound of a data-aided tone, var(f) = 3 / (2 pi^2 L (L^2 - 1) Es/N0), and with two estimators in real arithmetic on the same UW samples (the readout's cubic at the header's timing): the maximum of the periodogram of z conj(u), and the estimator of sd_est itself.
The test fails if the RMS frequency or centre phase error of a group exceeds 1.3 times its bound, or if sd_est differs from its own estimator in real arithmetic by more than 0.1 of the bound in RMS.
Both limits were set before the design was measured, from a NumPy Monte Carlo of the estimators, which gave 1.08 to 1.17 times the bound for the 16-symbol cross products used before.

.. list-table::
   :header-rows: 1

   * - UW, Es/N0
     - bound (cycles per symbol)
     - 16-symbol sums (before)
     - sd_est, weighted blocks
     - periodogram maximum
   * - 32, 10 dB
     - 6.8e-4
     - 1.09
     - 1.00
     - 0.97
   * - 48, 10 dB
     - 3.7e-4
     - 0.98
     - 0.99
     - 0.92
   * - 64, 10 dB
     - 2.4e-4
     - 1.09
     - 1.07
     - 1.03
   * - 32, 18 dB
     - 2.7e-4
     - 1.31
     - 1.02
     - 0.97
   * - 48, 18 dB
     - 1.5e-4
     - 1.10
     - 1.02
     - 0.98
   * - 64, 18 dB
     - 9.6e-5
     - 1.12
     - 1.05
     - 1.02

The column of 16-symbol sums is that estimator in real arithmetic on the same samples. Before the change, sd_est ran it and gave 1.03 to 1.30 times the bound in the same test.
In both versions sd_est matches its own estimator in real arithmetic to 4.5e-6 cycles per symbol RMS, which is the rounding of the header's 16 fraction bits, so the loss came from the estimator and not from word lengths, the CORDIC or the timing.
Cross products of 16-symbol sums weigh the phase of every segment equally, and for L = 32 they use two segments only.
Weighting the products of neighbouring 8-symbol blocks by (j + 1) (nsub - 1 - j) makes the angle close to the least-squares slope of the block phases.
This takes 8 (L = 32) to 16 (L = 64) more products on the shared multiplier and one shift-and-add stage of 54 bits, and the operands are now selected from the block arrays, so the 16-symbol sum registers are gone.
At Es/N0 2 dB the weighted blocks are 10 % worse than the 16-symbol sums for L = 48 and 64 in the NumPy Monte Carlo (1.17 and 1.25 times the bound against 1.10 and 1.14), which no target measures.

The amplitude carries the cubic interpolator's loss, up to 3 % near tau = plus or minus 0.25.
With the amplitude error entering the noise estimate, the SNR and LLR scale errors are 1.10 and 1.09 times those of the ideal estimator.
The reference of est_high_snr is the ideal data-aided estimator on the UW interpolated by the same cubic at the true timing and derotated with the true frequency and phase.
Without the slope fit the same test gave -1.07 dB on average and 20.3 dB at the lowest.
The frequency error of single bursts reaches 2.4e-3 cycles per symbol for L = 32 at 10 dB, which the tracker has to pull in.

Sizes
-----

The ring, the detection queue and the per-carrier readout state follow the channels per lane (``LANE_CHANNELS``).
The block sums follow ``EST_SUBS``, the number of 8-symbol blocks in the longest UW, which ``sd_est_pkg`` takes from the define ``SD_EST_UW_BLOCKS`` (8 unless set).
The reduced layout run ``sd_est_lc2uw4`` sets 2 channels and 4 blocks.

.. list-table::
   :header-rows: 1

   * - item
     - chip
     - ``sd_est_lc2uw4``
   * - carriers per lane
     - 8
     - 2
   * - ring macros
     - two 1024 x 64
     - two 256 x 64
   * - detection queue
     - 8 entries
     - 2 entries
   * - block sums D_j and E_j, moments M_j and ME_j
     - 8 of each, UW up to 64 symbols
     - 4 of each, UW up to 32 symbols
   * - 16-symbol sums S_k
     - 4
     - 2

The reduced form is built for layout only, and its UW table must hold 32-symbol UWs, because a longer UW has no block registers for its later symbols.
Post-processing steps through the 4 blocks that it holds, three steps each.

Notes
-----

* The symbol just before the seam is interpolated, as the specification requires for symbols written before the seam. For tau >= 0 its last tap is the seam sample, which lies on the corrected grid, so that one symbol carries a small extra error.
* The start offset follows the reading above. If the specification means u0 after the timing has moved it, the offset changes by one half symbol for peaks whose timing crosses to the next symbol.
* The queue counts detections in work, so 8 is the limit of detections waiting and in work together.
