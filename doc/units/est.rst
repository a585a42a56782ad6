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

A queue entry keeps the detection's peak, metrics, power and s0 and, of its descriptor, only the fields that sd_est reads or sends on (``det_entry_t`` and ``est_desc_t`` in ``sd_est_pkg``).
The UW index and aperture stay in the entry, and the estimate takes the other kept fields to the readout.
The remaining descriptor fields (superframe, entry, bank, enable, NCO frequency, symbol period, roll-off and timing gains) arrive as zero from sd_det (``design.rst``, Burst header), which an assertion checks, and are not stored.

.. list-table::
   :header-rows: 1

   * - fields
     - bits
     - read by
   * - UW index, aperture
     - 3 + 5
     - timing and UW stages
   * - symbol increment
     - 24
     - readout (seam in the gap)
   * - carrier, sequence number, length
     - 4 + 16 + 12
     - timing stage (correction), readout and header
   * - modulation, UW length, LLR width, carrier loop gains, window tan(m) and mode
     - 2 + 2 + 1 + 8 + 16 + 1
     - header (the UW length also by the timing and UW stages, the LLR width by post-processing)

An entry thus holds 94 descriptor bits instead of the 204 of ``burst_desc_t``, and the estimate 86 instead of 204.
In ``make synth-sd_est_calc_lc2uw4_rest``, which holds the 2-entry queue of the reduced run, the cells went from 40,322 to 39,155 (532,876 to 509,942 um2), the flops from 2,641 to 2,421 and the worst setup slack at the slow corner from 3.88 to 3.98 ns.
In ``make synth-sd_est_post_lc2uw4_rest``, which holds the estimate, the flops went from 3,156 to 3,038 and the area from 518,270 to 511,364 um2, with 38,270 and 38,324 cells. The RTL only lost flops there, so the 54 more cells come from ABC mapping the run differently.
``make synth-sd_est_lc2uw4_rest`` holds no descriptor and gives the same 42,158 cells and 1,838 flops before and after.
Counted from the RTL, the chip's 8-entry queue saves 880 flops per lane and the estimate 118.

.. list-table::
   :header-rows: 1

   * - stage
     - work
     - clocks
   * - timing
     - vertex ``|Cl - Ce| / (2 (2 Cp - Ce - Cl))`` by an 8-bit restoring divider on 46-bit operands, correction table, u0 and tau, correction to sd_mf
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
Ce + Cl is formed when the stage takes its entry, the denominator and ``|Cl - Ce|`` in the next clock, and the second half of the clamp test (``|Cl - Ce|`` >= the denominator) beside the first quotient step, so each clock has one add of at most 46 bits.
With p = 2 (peak - L + 1) + peak phase + 2 x offset in half symbols, u0 is the on-time symbol nearest to the UW start and tau = p/2 - u0 lies in (-0.5, 0.5].
The correction (ticket, step tau, payload end u0 + length - 1) leaves as soon as the timing stage ends, so it reaches sd_mf within about 15 clocks of the detection when the queue is empty.

**Frequency and phase.**
With D_j the sums over blocks of 8 UW symbols and nsub = L / 8, the weighted cross products of neighbouring blocks give Omega = 2 arg(sum of w_j D_j+1 conj D_j), the phase advance over 16 symbols.
The weights w_j = (j + 1) (nsub - 1 - j) are 3 4 3, 5 8 9 8 5 and 7 12 15 16 15 12 7.
Each is 2^a plus 0, 1 or 4, or 2^a less 1, so one adder behind two shift multiplexers applies it to the product in a stage of its own, and one more adder adds the result to the real or the imaginary sum.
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

**Post-processing steps.**
``sd_est_post`` keeps what comes with a detection (slot, L, the UW energy sums, timing, start offset, u0, the last UW symbol), the operand registers of the shared CORDIC, the shared multiplier and the result register.
The work itself is done by five step modules that run one after another:

.. list-table::
   :header-rows: 1

   * - module
     - work
     - shared units
   * - ``sd_est_post_frequency``
     - weighted cross products of neighbouring blocks, Omega and pi omega, the shift of the block sums to the CORDIC width
     - multiplier, CORDIC
   * - ``sd_est_post_rotation``
     - block registers, rotation of D_j to the UW centre, centre phase and magnitude, derotated block energies, block loss and 1/g^2
     - multiplier, CORDIC
   * - ``sd_est_post_amplitude``
     - amplitude and a^2, the two header phases, coherent and noise energy, b1 and b2
     - multiplier
   * - ``sd_est_post_noise``
     - log2 of a^2, b1, b2, C and P, b1^2 / b2 taken from the noise, log2 of the noise
     - none (own log2)
   * - ``sd_est_post_scale``
     - Es/N0, LLR scale and metric
     - multiplier

The steps hand over with a start and done pair:

* ``i_start`` is a one-clock pulse and is accepted only while the step is idle.
* ``o_done`` is high for one clock, in the last clock of the step, and is the start of the next step, so no clock is lost between steps and the schedule is that of one state machine.
* The first step starts with ``o_start`` of ``sd_est_post``, and the done of the last one moves ``sd_est_post`` to the handover of the result.
* A step holds its results in its own registers until it runs again for the next detection, after the later steps have read them.

Two hand-overs go beyond the pair.
The rotation takes its first angle from the CORDIC output in the clock of its start, which is the clock in which the frequency step takes Omega, so it doubles the angle of the block cross products there as the frequency step does.
The block registers sit in the rotation module but take the UW stage's sums in any clock in which ``sd_est_post`` is idle, and the frequency step reads the block sums D_j from them.

**Shared multiplier.**
Products that are needed once per detection, or once per block pair, go through one signed 25 x 25 multiplier (``sd_est_post_multiplier``) whose operands are registered, so each product is ready two clocks after its operands.
It has one operand port with a valid for each step that uses it (frequency, rotation, amplitude and scale).
Because the steps run one at a time, at most one port is valid, and the operand registers take that port's operands as an AND-OR of the ports and hold them otherwise.
Every step reads the one product bus, and the Es/N0 of the header is the product that is left on it when the scale step ends.
The operands are sign-extended by hand to the 50-bit product, because Verilator 5.052 at -O2 mis-evaluates signed multiplies that write a wider result.
The products are:

* the block cross products, one real product per clock,
* omega^2, x^2 and their constant factors for the block loss and 1/g^2, during the block steps,
* the amplitude, the block energy times 1/g^2 in two halves of 22 bits, the block-loss correction of the amplitude and a^2,
* f (L - 1) and f (L + 1) for the two phases, and the conversion of log2 to dB.

The 16 derotation and squaring products of the blocks keep their own multipliers, because they run one per clock.
With the slope fit and the shared multiplier, ``make synth-sd_est`` gives 280,461 cells and 15,756 flops, against 274,721 and 13,126 without the fit, and a worst setup slack of 2.68 ns at the slow corner before and after ``repair_design``.
With post-processing split into its step modules, ``make synth-sd_est`` gives 258,751 cells and 15,836 flops and a worst setup slack of 3.21 ns (a port path into the UW stage), against 293,891 cells, 15,828 flops and 1.63 ns for the same flow and constraints on the revision just before the split.
Post-processing without its CORDIC and log2 went from 101,379 to 65,632 cells, and the path from pi omega into the block cross products, its worst before the split, from 1.63 ns to 7.94 ns of slack.
The RTL does not explain the drop.
Read by Yosys up to its coarse cells (steps flattened, after ``wreduce``, ``alumacc`` and ``share``), both revisions have the same seven multipliers: the shared signed 25 x 25, two 24 x 21 for the block derotation, two 25 x 25 squarers, pi omega by its constant and the 18 x 5 of the first rotation angle.
Both have 179 adders, seven of them 54 bits wide, and 6,683 and 6,659 flop bits including the register arrays.
The single module already had one shared multiplier, so the split shared nothing new.
We synthesized both revisions at 2 channels and 4 blocks (``sd_est_post`` with ``SD_LANE_CHANNELS=2`` and ``SD_EST_UW_BLOCKS=4``, in the flow of ``make synth-<run>`` with a reduced-run entry added for it) and sorted the cells by type.
The single module gives 106,691 cells and the step modules 74,251, with 4,742 and 4,751 flops and a worst setup slack of 2.07 and 6.68 ns.
Of the difference, 35,885 cells are buffers (50,370 against 14,485), and the other cells grow by 3,445 with the split.
The buffers are inserted by ABC, and in the single module 15,322 of them sit between a gate and its only load, against one in the step modules.
Every data output of the step modules is read by a later step or by the result register (the busy outputs only by assertions), and the only undriven-wire warning in both synthesis logs is for the log2 table function inside ``sd_est_log2``, whose RTL the split did not change.
So nothing was optimized away, and the cells saved are ABC's buffers in the single module.
Why ABC buffers the single module so heavily has not been traced.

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
     - as ``burst_hdr_t``, amplitude saturated to 65535, Es/N0 to 0x7FFF and 0x8000 (127.996 and -128 dB)

Word lengths
------------

The UW interpolator rounds and saturates z and its slope s to 16 bits per rail, and that saturation bounds every sum behind it.
The specification's ADC samples are 12 bits, and sd_mf also saturates its output to 16 bits, so the bounds hold for every input that the ports can carry.
We take no tighter bound from the gains of the chain or from the specification's frequency range.
Each rail of z conj(u) or s conj(u) is the sum or difference of two 16-bit values, so its magnitude is at most 2^16.
The derotation multiplies the moments by pi omega, which is an 18-bit CORDIC angle times 51,472 / 2^13 and so at most 823,552.
With blocks of 8 symbols, at most 8 blocks and a UW of at most 64 symbols, the words of post-processing stay within these magnitudes (per rail where the rails are kept apart):

.. list-table::
   :header-rows: 1

   * - quantity
     - register
     - largest magnitude
     - width
   * - D_j and E_j
     - ``block_r``
     - 8 x 2^16 = 524,288
     - signed 24
   * - M_j and ME_j
     - ``block_r``
     - 32 x 2^16 = 2,097,152 (32 is the sum of abs(2k - 7))
     - signed 24
   * - pi omega
     - ``omega_pi_r``
     - 823,552
     - signed 22
   * - M_j pi omega 2^-22
     - ``blk_cross_re_r``, ``blk_cross_im_r``
     - 411,776
     - signed 24
   * - D'_j and E'_j
     - ``blk_derot_re_r``, ``blk_keep_re_r`` and their im
     - 524,288 + 411,776 = 936,064
     - signed 25
   * - D'_j + E'_j
     - ``blk_pair_re_r``, ``blk_pair_im_r``
     - 1,872,128, below 2^21
     - signed 25
   * - abs(D'_j + E'_j)^2
     - ``blk_sq_r``
     - 2 x 1,872,128^2 = 7.01e12, below 2^43
     - 44
   * - sum abs(D'_j)^2 and sum abs(E'_j)^2
     - ``blk_energy_r``, ``slope_energy_r``
     - 8 x 2 x 936,064^2 = 1.40e13, below 2^44
     - 44
   * - sum abs(D'_j + E'_j)^2
     - ``pair_energy_r``
     - 8 x 7.01e12 = 5.61e13, below 2^46
     - 46
   * - sum Re(z conj(s))
     - ``zs_r``
     - 64 x 2^31 = 2^37
     - signed 41
   * - 2 sum Re(D'_j conj(E'_j))
     - ``dot_twice_r``
     - 8 x 4 x 936,064^2 = 2.80e13
     - signed 47
   * - b1
     - ``fit_num_r``
     - 2^37 + 2.80e13 / 32 = 1.01e12, below 2^40
     - signed 42

So every word holds every value that its inputs can carry, and no word is widened.
The three summed energies use every bit of their widths, and the other words keep one to four bits to spare.
The bound of b1 takes the cross term as what it is, twice the sum of Re(D'_j conj(E'_j)), because the three energies are squares of the same D'_j and E'_j.
From the widths of the energies alone, b1 could need 43 bits.

The limits are in ``sd_est_post_pkg``, and concurrent assertions check them in every simulation, on the full-width values before they are stored.
``sd_est_post_rotation`` checks the block sums, moments and pi omega that enter the derotation, D'_j and E'_j, their sum, the squarer operands, each square and each addition to the summed energies (a sum that wrapped could end below its bound).
``sd_est_post_amplitude`` checks sum Re(z conj(s)), the cross term and b1.

est_full_scale (``make test-est_full_scale``) drives UWs at twice full scale, so that nearly every UW sample clips, and reaches 0.999 of the block-sum bound.
It reaches 0.41 of the moment bound, 0.32 of the bound of D'_j + E'_j, 0.05 of the bound of its square and 0.003 of the bound of b1.
Those bounds assume pi omega at its largest, which is a phase step of half a cycle between neighbouring blocks (0.0625 cycles per symbol, twice the estimator's unambiguous range), together with moments at full scale, and the bound of b1 also assumes samples and slopes at full scale and in phase.
No UW within the specification gives that, so that part of the range rests on the derivation alone, and no run or proof has reached it.

The header's Es/N0 is 16 bits with 8 fraction bits.
When the noise estimate of a clipped, noise-free UW falls to zero or below and counts as 1 LSB^2, the ratio reaches about 131 dB, which would wrap to -125 dB in the header.
The product is therefore saturated to the ends of the field (0x7FFF and 0x8000), as the specification gives, by a check that the 21 bits above the field repeat its sign.
The block-loss term x and 1/g^2 are truncated to 16 fraction bits, which leaves the noise energy uncertain by up to about 5e-5 of the UW energy.
That is 0.3 dB of Es/N0 at about 30 dB, and above about 45 dB a figure says only that the burst is that clean or cleaner.

``make synth-sd_est_post_lc2uw4_rest`` gives 38,270 cells (518,270 um2), 3,156 flops and a worst setup slack at the slow corner of 6.81 ns with the saturation, against 38,697 cells (520,580 um2), 3,156 flops and 6.73 ns without it.
The saturation only adds gates, so the 427 fewer cells come from ABC mapping the whole run differently and do not measure it.
Synthesized as a module of its own (Yosys ``synth`` and ``abc`` on the slow-corner library, outside make), the saturation takes 49 cells and 446 um2, about 0.1 % of the run.
``make synth-sd_est_post_rotation_lc2uw4``, whose RTL gained only assertions, gives the same netlist before and after (36,281 cells, 1,563 flops, 3.62 ns).

Readout
-------

A finished estimate is handed over when its carrier has no burst in readout, 14 clocks have passed since the carrier's last symbol and the first payload symbol can be read.
The handoff issues the first symbol itself, together with the header, so the readout keeps only a small context per carrier (next symbol, index, last index, ticket, mu, the previous symbol's two samples and a 4-bit spacing counter).
The estimate carries the kept descriptor fields (``est_hdr_t``), and the header sent with the first symbol leaves out the symbol increment and keeps the fields that sd_trk, sd_map and sd_dma read (``burst_hdr_t``, ``design.rst``).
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
sd_trk keeps headers in a two-entry FIFO and needs at least 3, and sd_map reads the header that sd_trk holds and needs at least 8.

Assertions
----------

* the detection queue never overflows and its pointers stay ordered,
* a detection carries zero in every descriptor field that the queue does not keep,
* every timed detection gives exactly one correction, and no correction leaves without one,
* UW reads return at most every other clock and are granted only on request, and a UW read of an overwritten symbol marks the burst,
* no readout read of an overwritten symbol, and no read in a write clock,
* a seam symbol is interpolated across the step only after a negative step,
* two symbols of one carrier leave at least 14 clocks apart,
* at most one ring request per clock,
* a first item only outside a burst of its carrier and every other item inside one,
* the header is not replaced before its first symbol has left, and first items leave at least 11 clocks apart,
* the seam of a later burst never replaces the seam of a burst still in readout,
* ring writes of a carrier come in symbol order,
* the post-processing steps run one at a time and only while a detection is in post-processing, each starts only when idle, and at most one step drives the shared multiplier or the CORDIC in a clock,
* CORDIC and log2 results arrive only in a step that waits for them, and cross products and block energies are summed before their step ends,
* the block registers take no load during the rotation, and the copies of their step enable follow the rotation state,
* the block sums, moments, pi omega, derotated blocks, their sums, squares and energies, and the terms of b1 stay within the bounds of Word lengths.

Verification
------------

The testbench (``dv/unit/est``) generates each carrier's 2-sample-per-symbol stream in real arithmetic: raised-cosine pulses of the carrier's roll-off, a frequency and phase rotation, a fractional delay, and noise with the raised-cosine autocorrelation, quantized to 16 bits.
It stands in for the timing loop of sd_mf by shifting the sampling grid by the received step at the next on-time item, which it flags with the seam and the ticket, and it discards a correction whose payload has ended.
Detections are computed from the generated samples with the detector's own definitions (segment sums, C, P, largest C/P among the five positions around the true UW end, and the neighbouring metrics).
Symbol numbers start 1,500 below the 16-bit wrap.

Every payload symbol is compared with the model: straight symbols exactly, interpolated ones within 2.5 LSB of the model's cubic at the header's timing, saturated to 16 bits as the interpolator's output is.
The model forms the seam symbol by the same rule as the readout, with ``sym_inc`` set from each carrier's rate.
In ``est_seam_step`` the stand-in also clamps the seam item after a negative step as sd_mf does, with a random input phase per carrier, and the seam symbol is compared with the sample that the stand-in would have delivered at the corrected instant.
Its limits (5 % of the amplitude RMS, 20 % for any symbol) are bench criteria, as the specification gives no figure for the seam symbol.
The header's timing is itself checked against the true timing.
In est_full_scale the clipping moves the UW samples to the corners of the 16-bit range and loses most of the carrier's rotation, so there the frequency, phase, amplitude and Es/N0 are compared with sd_est's estimator in real arithmetic on the same samples instead of the sent values.
That estimator follows the steps of Estimator above, interpolates the UW at the timing that the bench derives from the detection metrics with its own vertex table, and saturates z and s to 16 bits, and the header's timing must match that timing within one LSB.
Its limits follow from the fixed-point steps (16 fraction bits of the header's frequency and phase, of x and of 1/g^2, log2 tables accurate to 0.012).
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
   * - est_full_scale
     - 64 QPSK bursts on 8 carriers at an amplitude of 90,000 to 100,000 (twice full scale on each rail), Es/N0 30 dB, L of 32, 48 and 64, frequency within 1% of Rs
     - timing within one LSB of the bench's vertex table, and against sd_est's estimator in real arithmetic on the same samples: frequency within 8.5e-6 cycles per symbol (limit 2e-5), phase within 4.7e-5 cycles (limit 2e-4), amplitude within 0.01 % (limit 0.5 %), Es/N0 within 0.19 dB (limit 0.3 dB up to 30 dB, at least 27 dB above it, where one burst reads 128 dB against 60 dB), largest block sum 0.999 of its bound
   * - est_reset
     - reset with a detection queued and five carriers in readout
     - no output from the second clock of reset, every burst after reset delivered
   * - est_reset_seam
     - 4 carriers (0 and 2 at 200 ksym/s, 1 and 3 at 3.2 Msym/s), reset once the seam of every carrier's ticket 0 has arrived and two of those bursts are in readout, then ticket 0 again on each carrier with its payload past the old seam, corrections of carriers 1 and 3 discarded after the reset
     - every payload symbol read before the burst's own seam is interpolated, of them 3, 89, 2 and 139 (carriers 0 to 3) at or after the old seam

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
Synthesized as one module before the split into step modules (``make synth-sd_est_post``), post-processing went from 117,463 to 121,252 cells (1.409 to 1.464 mm2) and from 5,676 to 5,546 flops, with a worst setup slack of 2.20 ns before and 2.50 ns after at the slow corner.
The weighting was first written as one case of shifted sums, which Yosys built as six adders of 52 to 54 bits beside three 54-bit ones for the two sums.
It now takes the one adder behind two shift multiplexers described above, the two sums share one adder, and the magnitudes of the block sums that set the CORDIC shift are negated at their own 24 bits instead of 54.
Results and clocks are unchanged.
Run with ``+trace``, every est test prints the same header for every burst in the same clock before and after, est_catchup still gives 133.3 clocks per detection, and a Yosys equivalence check (``equiv_make``, ``equiv_simple``, ``equiv_induct``) of the step against its previous RTL proves every register and output equal for 4 and 8 blocks.
In ``make synth-sd_est_post_lc2uw4_rest`` the frequency step went from 9,106 to 5,853 cells (101,930 to 72,683 um2) with the same 247 flops, and its worst setup slack at the slow corner from 6.68 ns to 8.65 ns.
Its worst path before the change, from the block sums into the CORDIC shift, was also the worst of the run.
The run as a whole went from 42,481 to 38,697 cells with 3,156 flops, and its worst slack from 6.68 to 6.73 ns (a port path into the amplitude step).
Between the two runs the CORDIC, amplitude and scale modules, whose RTL did not change, moved by -891, +275 and +85 cells, so differences of that size between runs do not come from the RTL.
The rotation step negated its rotated sums t_re and t_im at 54 bits in the same way, although they are 23-bit registers, and it now negates them at 23 bits.
Its block cross products are held at the 24 bits that the derotation reads instead of the whole 46-bit product, and the angle of the next block at 20 bits, because the two bits above it count whole turns.
Synthesis had already dropped those register bits and shared the repeated sign bits of the wide negations, so only a few gates go.
The same equivalence check proves every register and output equal for 4 and 8 blocks, with the shortened registers compared on the bits they keep.
In ``make synth-sd_est_post_rotation_lc2uw4`` the step went from 35,652 to 36,281 cells (415,039 to 428,618 um2) with 1,564 and 1,563 flops, and its worst setup slack at the slow corner from 4.33 to 3.62 ns, both times on a path from pi omega into the block cross products.
With the 23-bit negation alone the same run gave 34,683 cells and 4.06 ns, and a second run of the final RTL gave the same 36,281 cells.
The flow is therefore repeatable, but its count moves by several hundred cells when a few gates change, and these figures do not measure the change.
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
The reduced form ``sd_est_lc2uw4`` (``syn/runs.txt``) sets 2 channels and 4 blocks, and the layout runs of sd_est are its pieces (``syn.rst``, Layout runs).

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

The reduced form is built for layout only, and its UW table must hold 32-symbol UWs, because a longer UW has no block registers for its later symbols.
Post-processing steps through the 4 blocks that it holds, three steps each.

Notes
-----

* The symbol just before the seam is interpolated, as the specification requires for symbols written before the seam. For tau >= 0 its last tap is the seam sample, which lies on the corrected grid, so that one symbol carries a small extra error.
* The start offset follows the reading above. If the specification means u0 after the timing has moved it, the offset changes by one half symbol for peaks whose timing crosses to the next symbol.
* The queue counts detections in work, so 8 is the limit of detections waiting and in work together.

Timing at a large frequency offset
----------------------------------

The detector metric is a sum of 16-symbol segment powers, and a frequency offset turns the ISI terms of each segment against each other.
For a given UW and its neighbouring payload symbols, the metric's peak then moves away from the true UW start, and the parabola and table follow it.
The shift depends on the symbols, so it averages out over bursts but not within one.
A NumPy run of the noise-free metric (raised-cosine pulses at roll-off 0.2, 32-symbol UW, 200 random UWs and payloads) puts the peak 0.008 symbols RMS from the UW start at 0 Hz and 0.025 symbols RMS at 0.94% of Rs, with 1% of the bursts at 0.07 symbols or more.

The timing error also moves the UW samples that the frequency rule reads.
Their ISI, turned by the frequency offset, biases the frequency by about 1e-3 cycles per symbol for 0.08 symbols of timing error on the burst below, which is four times the deviation that the bound allows at 19 dB.
At high Es/N0 on 8PSK this takes the payload past the decision boundary, because the timing error remains on every straight payload symbol after the seam and the phase ramps with the frequency error.

``top_b2b_102`` (known failure) is such a burst: carrier 11, 8PSK at 19.0 dB, 2 Msym/s, UW 32, offset -0.94% of Rs.
We dumped its lane streams (``+tap +dump_carrier=11``) and compared them with ``scripts/lane_dump.py``:

.. list-table::
   :header-rows: 1

   * - quantity
     - result
   * - sd_chan against the floating-point channelizer
     - 64.9 dB
   * - sd_tune against sd_chan's output mixed by the NCO
     - 64.6 dB
   * - sd_mf before the seam against the 33-tap filter on sd_tune's output
     - 59.9 dB
   * - neighbours against the burst at the sd_mf output
     - -38.9 dB (noise -16.6 dB)
   * - sd_det shift after the cold opening
     - 3, measured on noise only
   * - sd_mf items against the model's matched filter, before and after the seam
     - 0.086 and 0.083 symbols late
   * - metric peak of the noise-free burst, with and without the offset
     - 0.070 and 0.010 symbols late
   * - frequency rule on the UW at the true timing and 0.083 symbols late
     - -0.00946 and -0.00853 (noise-free), sd_est -0.00844, sent -0.00944

So the lane up to sd_est works as designed here, and the error comes from the timing estimator.
A fix needs a timing estimate that does not depend on the frequency, for example from the UW samples after derotation by the estimated frequency, and has not been made.

Accuracy at the top
-------------------

We measured the frequency and phase estimates through the whole chain, from the ADC input to the burst records, against the offsets that the model sent.
Fifteen carriers at 3.2 and 2 Msym/s in turn (NCO 0, roll-off drawn per carrier) carry 96-symbol bursts with offsets within 1% of Rs, random phase and timing, apertures of 0 to 16 symbols and half of them back to back.
The entries of each carrier take six kinds in turn (UW of 32, 48 or 64 symbols over all eight UW table entries, QPSK or 8PSK payload), so five superframes give 295 to 300 bursts of each kind at each Es/N0.
The phase is compared after one constant per carrier, because the specification fixes no phase reference for the chain.
The bounds are those of a data-aided estimate from L known symbols:

* var(f) = 3 / (2 pi^2 L (L^2 - 1) Es/N0) in cycles per symbol squared,
* var(phase at symbol n) = 1 / (2 L Es/N0) + (2 pi (n - (L - 1) / 2))^2 var(f) in rad^2.

The record gives the phase at the first UW symbol (n = 0), and that is where the test applies its limit.
The UW centre and the first payload symbol (n = L, the record's phase advanced by its frequency) are reported beside it.
The specification sets no accuracy, so the tests use a limit of our own, set before the first run: the RMS error of every kind at most 2 x sqrt(CRB) for the frequency and for the phase at the first UW symbol.
A kind with fewer than 200 bursts, a missed burst or a slip also fails the test.
For reference the tests apply two estimators to the model's matched filter output at the true timing from the same ADC samples: the rule of sd_est (phase step between 16-symbol sums, L = 32 and 48 with one and two steps) and the maximum-likelihood frequency (peak of the UW periodogram).

Frequency error in cycles per symbol (``make test-top_est_acc_10`` and ``make test-top_est_acc_18``), measured before sd_est moved from 16-symbol sums to weighted block cross products (Verification, est_freq_bound); the two tests have not been run since:

.. list-table::
   :header-rows: 1

   * - Es/N0
     - UW
     - payload
     - bursts
     - RMS
     - bias
     - sqrt(CRB)
     - RMS / sqrt(CRB)
     - sd_est rule, model
     - ML, model
   * - 10 dB
     - 32
     - QPSK
     - 300
     - 8.59e-4
     - 1.6e-5
     - 6.81e-4
     - 1.26
     - 1.23
     - 1.03
   * - 10 dB
     - 48
     - QPSK
     - 300
     - 4.06e-4
     - -3.6e-5
     - 3.71e-4
     - 1.10
     - 1.10
     - 1.01
   * - 10 dB
     - 64
     - QPSK
     - 300
     - 2.74e-4
     - 3.8e-6
     - 2.41e-4
     - 1.14
     - 1.13
     - 1.00
   * - 10 dB
     - 32
     - 8PSK
     - 295
     - 8.72e-4
     - 2.1e-5
     - 6.81e-4
     - 1.28
     - 1.25
     - 1.03
   * - 10 dB
     - 48
     - 8PSK
     - 300
     - 4.12e-4
     - 9.1e-6
     - 3.71e-4
     - 1.11
     - 1.08
     - 1.04
   * - 10 dB
     - 64
     - 8PSK
     - 295
     - 2.72e-4
     - -1.8e-5
     - 2.41e-4
     - 1.13
     - 1.12
     - 1.04
   * - 18 dB
     - 32
     - QPSK
     - 300
     - 3.63e-4
     - 7.3e-6
     - 2.71e-4
     - 1.34
     - 1.24
     - 1.03
   * - 18 dB
     - 48
     - QPSK
     - 300
     - 1.65e-4
     - -1.8e-5
     - 1.48e-4
     - 1.12
     - 1.10
     - 1.01
   * - 18 dB
     - 64
     - QPSK
     - 300
     - 1.11e-4
     - 1.2e-6
     - 9.59e-5
     - 1.16
     - 1.13
     - 1.00
   * - 18 dB
     - 32
     - 8PSK
     - 295
     - 3.70e-4
     - 1.5e-5
     - 2.71e-4
     - 1.36
     - 1.25
     - 1.02
   * - 18 dB
     - 48
     - 8PSK
     - 300
     - 1.71e-4
     - 6.2e-6
     - 1.48e-4
     - 1.16
     - 1.08
     - 1.04
   * - 18 dB
     - 64
     - 8PSK
     - 295
     - 1.09e-4
     - -8.4e-6
     - 9.59e-5
     - 1.14
     - 1.11
     - 1.03

The last two columns are RMS / sqrt(CRB) of the two reference estimators.
The frequency error lies 1.10 to 1.36 times above the bound, and no mean exceeds 3.6e-5 cycles per symbol, which is within the spread of a mean over 300 bursts.
Most of the excess is the rule itself.
At high SNR the phase step between 16-symbol sums has 1.15, 1.06 and 1.09 times the bound's deviation for L = 32, 48 and 64, and on the model's matched filter it gives 1.08 to 1.25.
The maximum-likelihood estimate on the same samples reaches 1.00 to 1.04.
The chain adds 0 to 3% to the rule at 10 dB and 2 to 9% at 18 dB.

At 18 dB the 32-symbol UW loses most against its rule (1.34 and 1.36 against 1.24 and 1.25), and the loss comes from one UW table entry.
The frequency error of UW entry 0 (words 0x4fda2e47 and 0x8164e786, as the run script's seed draws them) grows with the offset: a least-squares slope of +0.0375 at 10 dB and +0.0362 at 18 dB (200 bursts each), so the estimate is 3.6% too large, which adds 2.1e-4 cycles per symbol RMS over offsets of plus or minus 1% of Rs.
The sd_est rule on the model's matched filter gives +0.0025 and +0.0006 for the same bursts, and every other UW entry lies within plus or minus 0.0073 at the top.
The cause lies in the chain and has not been found.

Phase error in degrees, RMS with the mean in parentheses at the first UW symbol, the reference point of the record:

.. list-table::
   :header-rows: 1

   * - Es/N0
     - UW
     - payload
     - first UW symbol
     - bound
     - UW centre
     - bound
     - first payload symbol
     - bound
     - centre and frequency errors combined
   * - 10 dB
     - 32
     - QPSK
     - 5.44 (-0.26)
     - 4.43
     - 2.25
     - 2.26
     - 5.42
     - 4.64
     - 5.58
   * - 10 dB
     - 48
     - QPSK
     - 3.95 (0.42)
     - 3.64
     - 1.86
     - 1.85
     - 4.00
     - 3.76
     - 4.04
   * - 10 dB
     - 64
     - QPSK
     - 3.65 (0.00)
     - 3.17
     - 1.58
     - 1.60
     - 3.41
     - 3.24
     - 3.58
   * - 10 dB
     - 32
     - 8PSK
     - 5.37 (0.02)
     - 4.43
     - 2.42
     - 2.26
     - 5.78
     - 4.64
     - 5.72
   * - 10 dB
     - 48
     - 8PSK
     - 3.94 (-0.13)
     - 3.64
     - 1.95
     - 1.85
     - 4.19
     - 3.76
     - 4.13
   * - 10 dB
     - 64
     - 8PSK
     - 3.38 (0.12)
     - 3.17
     - 1.71
     - 1.60
     - 3.76
     - 3.24
     - 3.61
   * - 18 dB
     - 32
     - QPSK
     - 2.23 (-0.11)
     - 1.76
     - 0.91
     - 0.90
     - 2.33
     - 1.85
     - 2.34
   * - 18 dB
     - 48
     - QPSK
     - 1.60 (0.17)
     - 1.45
     - 0.77
     - 0.74
     - 1.65
     - 1.50
     - 1.65
   * - 18 dB
     - 64
     - QPSK
     - 1.50 (0.01)
     - 1.26
     - 0.67
     - 0.64
     - 1.37
     - 1.29
     - 1.46
   * - 18 dB
     - 32
     - 8PSK
     - 2.21 (-0.01)
     - 1.76
     - 0.99
     - 0.90
     - 2.48
     - 1.85
     - 2.41
   * - 18 dB
     - 48
     - 8PSK
     - 1.62 (-0.08)
     - 1.45
     - 0.81
     - 0.74
     - 1.74
     - 1.50
     - 1.71
   * - 18 dB
     - 64
     - 8PSK
     - 1.38 (0.07)
     - 1.26
     - 0.70
     - 0.64
     - 1.50
     - 1.29
     - 1.46

The last column is sqrt(centre^2 + (180 (L + 1) f_rms)^2), the first payload symbol's error if the centre and frequency errors were independent.
The phase at the UW centre lies within 0.99 to 1.10 of its bound, and the error at both ends of the UW is set by the frequency error, so it follows the frequency table.
The error at the first payload symbol agrees with the centre and frequency errors combined to within 0.17 degrees, so sd_est's phase step from the centre to the payload adds nothing measurable.
The means are those after the carrier constant, so only differences between kinds could show, and none exceeds 0.42 degrees.
Every frequency and phase limit is met in both tests.

``top_est_acc_10`` still fails, because 39 of its 1,790 bursts slip in sd_trk: 33 8PSK bursts with the 32-symbol UW and 3 with the 48-symbol UW, and 3 QPSK bursts with the 32-symbol UW.
The three QPSK bursts had frequency errors of 3.4 to 4.3 bound deviations (2.3e-3 to 2.9e-3 cycles per symbol), which the rule gives on the model's samples as well (2.2e-3 to 2.8e-3), while the maximum-likelihood estimate was 1.4e-3 to 2.1e-3.
``top_est_acc_18`` has no slip and passes.

8PSK bit error rate against exact Gray 8PSK theory, with the plan of ``top_ber`` (2 Msym/s, 512-symbol payloads, UW 64, odd carriers measured beside even ones 10 dB up).
The loss is the test's Es/N0 less the Es/N0 at which theory gives the measured rate, and the tests allow 0.5 dB, the margin of the QPSK target:

.. list-table::
   :header-rows: 1

   * - test (``make test-NAME``)
     - Es/N0
     - theory
     - bits
     - errors
     - BER
     - loss
   * - ``top_ber_8psk_1e2``
     - 12.06 dB
     - 1.00e-2
     - 75,264
     - 960
     - 1.28e-2
     - 0.40 dB
   * - ``top_ber_8psk_1e3``
     - 14.78 dB
     - 1.00e-3
     - 150,528
     - 192
     - 1.28e-3
     - 0.22 dB
   * - ``top_ber`` (QPSK)
     - 10.01 dB (Eb/N0 7 dB)
     - 7.73e-4
     - about 100,000
     - not printed in its figure
     - 1.02e-3
     - 0.23 dB

At 1e-3 the 8PSK loss equals the QPSK loss of ``top_ber`` within the spread of 192 errors (about 0.08 dB).
At 1e-2 it is 0.40 dB, where the tracker's decisions are wrong on 4% of the symbols.

With the weighted block cross products the same tests give 971 errors (1.29e-2, loss 0.42 dB) and 197 errors (1.31e-3, loss 0.25 dB), within the spread of the error counts of the figures above (``make test COVERAGE=1`` of this revision).

After the weighted block cross products
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

We ran both tests again on the RTL with the weighted cross products of 8-symbol blocks (``make test-top_est_acc_10`` and ``make test-top_est_acc_18``, same seed and plan).
The figures above are kept as the record of the 16-symbol rule.

.. list-table:: RMS / sqrt(CRB), frequency and phase at the first UW symbol, with the weighted block cross products
   :header-rows: 1

   * - Es/N0
     - payload
     - frequency, UW 32 / 48 / 64
     - phase, UW 32 / 48 / 64
     - slips, UW 32 / 48 / 64
   * - 10 dB
     - QPSK
     - 1.10 / 1.05 / 1.03
     - 1.12 / 1.03 / 1.06
     - 0 / 0 / 0
   * - 10 dB
     - 8PSK
     - 1.12 / 1.10 / 1.10
     - 1.11 / 1.07 / 1.05
     - 27 / 1 / 0
   * - 18 dB
     - QPSK
     - 1.10 / 1.04 / 1.03
     - 1.11 / 1.03 / 1.06
     - 0 / 0 / 0
   * - 18 dB
     - 8PSK
     - 1.14 / 1.12 / 1.07
     - 1.11 / 1.10 / 1.03
     - 0 / 0 / 0

The slope of the frequency error on the offset of UW entry 0 falls from 0.0375 and 0.0362 to 0.0045 and 0.0095 at 10 and 18 dB, against -0.0051 to 0.0069 and -0.0036 to 0.0043 for the other seven entries, so most of the excess of that entry came from the 16-symbol rule.
top_est_acc_18 passes.
top_est_acc_10 still fails on the slips of 8PSK bursts with the 32- and 48-symbol UW (27 and 1).
They are pull-in failures of sd_trk after the largest frequency errors of the estimate (1.5 to 3.5 bound deviations), at the rate that the carrier loop has with these estimates at 10 dB (sd_trk notes, Slips after a short UW).
The test's own check finds no QPSK slip, but the scoreboard counted one QPSK burst, whose frequency error was 3.3 bound deviations, as a slip.
Since sd_trk widens its loop at the start of QPSK payloads (sd_trk notes, Loop), that burst has no bit error in the second half of its payload, while the 8PSK slips and every estimate figure above are unchanged (``make test-top_est_acc_10``).
