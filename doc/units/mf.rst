sd_mf: matched filter and timing
================================

sd_mf takes the lane's tuner stream (at most one sample per clock, carriers interleaved, 2.5 to 5 samples per symbol) and delivers two items per symbol for each carrier, the on-time sample and the mid-symbol sample.
A folded 33-tap RRC filter runs on every input sample, a cubic Farrow interpolator runs on every strobe of the carrier's NCO, and a Gardner loop steers that NCO once the burst's timing correction has been applied.
All per-carrier state sits in flop arrays indexed by the lane channel (carrier bits 2:0), because every tap is read in the same clock.
Per-carrier state loads only for a valid item of its carrier while the carrier is active, or for a correction, and pipeline registers whose sources hold between items load in every clock (Registers).

Pipeline
--------

An input sample is accepted when ``i_item.valid`` is set and the carrier's ``i_active`` bit is high.
The output item for a strobe leaves 18 clocks after the input sample that completed it.

.. list-table::
   :header-rows: 1

   * - stage
     - clocks
     - work
   * - input
     - 1
     - capture, coefficient set from the descriptor at an opening or from the carrier's setting
   * - fold
     - 1
     - 33 taps from the carrier's delay line and the new sample, 16 pair sums, coefficient lookup
   * - multiply
     - 1
     - 17 products per rail
   * - adder tree
     - 4
     - 17 to 9 to 5 to 3 to 2
   * - round
     - 1
     - final sum, round, saturate to 16.2
   * - NCO
     - 1
     - phase update, strobe, symbol number, step, opening flag, hold and track state
   * - offset
     - 1
     - interpolation offset = overshoot times 1 / sym_inc, truncated
   * - Farrow
     - 8
     - cubic Lagrange in Horner form, one multiply or one add per stage
   * - Gardner
     - 8
     - operands, products, error, level scale, level shift, integrator, rate or normalizer, phase kick (after the output register)

Registers
---------

SG13G2 has no flop with an enable, so a flop that holds its value loops through a mux from its own output, and the flow adds a hold buffer to nearly every such loop.
A pipeline register of sd_mf therefore loads in every clock wherever its sources hold while its stage is idle, so it does not toggle then.
A register keeps its enable where it must hold, or where a source changes in clocks whose item the stage does not take.

.. list-table::
   :header-rows: 1

   * - register
     - loads
   * - ``in_ch_r``, ``in_data_r``, ``in_flush_r``, ``in_sel_r``, ``in_meta_r``
     - every clock, from the output register of sd_tune, which holds between items
   * - ``coef_r``
     - every clock, from ``in_sel_r``
   * - ``line_r``
     - the carrier's line, with a valid item
   * - ``pre_r`` (fold)
     - with a valid item, because the carrier's line has shifted in the next clock
   * - ``prod_r``, ``sum1_r`` to ``sum4_r``, filter output, ``fir_meta_r``
     - every clock
   * - ``tcorr_r`` except ``valid``
     - every clock, from the correction register of sd_est, which holds between corrections
   * - ``op_re_r``, ``op_im_r``, ``ted_ch_r[0]``, ``ted_epoch_r[0]``, ``ted_kind_r[0]``
     - with an on-time item that carries a level or an update, because the output items change with every strobe
   * - ``prod_re_r``, ``prod_im_r``, ``ted_r``, ``scaled_r``, ``norm_err_r``, ``prop_r``, ``exp_amount_r``, later ``ted_*_r``
     - every clock
   * - ``integ_new_r``
     - with its stage's item, because it reads the carrier's integrator, which the same stage writes
   * - ``nco_meta_r``, ``nco_oldest_r``, ``nco_over_r``, ``nco_far_r``
     - with a strobe, because the carrier's samples and phase change with every filter output
   * - ``o_strobe`` except ``valid``, ``out_meta_r``
     - every clock (the newer three taps straight from the carrier's history)
   * - per-carrier state (NCO, history, Gardner samples, loop, settings)
     - for its carrier's item, strobe, correction, update or opening
   * - ``sd_mf_farrow`` stages
     - with their item

The input and correction registers rely on sd_tune and sd_est holding their outputs between items, as both do.

A value that a later stage can read from state that holds is not copied down the pipeline.
The strobe carries only the low four bits of its symbol number and no ticket (Interpolator and symbol numbers).
The request stage reads the newer three Farrow taps from the carrier's history, which has shifted exactly once since the strobe, and only the oldest tap is kept aside in ``nco_oldest_r``.
It also reads the offset reciprocal from the carrier's settings, the integrator stage reads the timing gains there, and the product stage of the Gardner error reads the carrier's mid sample, which the next mid item of that carrier overwrites a clock later at the earliest.
A carrier's settings change only at a cold opening, which finds none of its items in the pipeline, because a warm opening with other settings is dropped as a plan conflict.
The valid bit of the filter pipeline is kept once, beside ``fir_meta_r``, and that of the output item is the valid output of ``sd_mf_farrow``.

Formats
-------

.. list-table::
   :header-rows: 1

   * - quantity
     - format
     - note
   * - input sample
     - signed 16
     - ``tune_item_t``
   * - coefficient
     - signed 0.14 in 14 bits
     - every tap is below 0.5
   * - product
     - LSB 2^-8, 26 bits
     - floor after the multiply
   * - filter output
     - signed 16.2, 18 bits
     - round half up, saturate
   * - NCO phase
     - unsigned 2.24 half symbols
     - two integer bits hold a strobe that is still due
   * - reciprocal 1 / sym_inc
     - unsigned 2.22
     - sym_period / (16 * 2^d), formed at the opening and kept per carrier
   * - interpolation offset
     - unsigned 0.16 samples
     - truncated, clamped to 1 - 2^-16
   * - Farrow work
     - LSB 2^-4, 24 bits
     - 1/6 as 43691 / 2^18
   * - output sample
     - signed 16
     - round half up, saturate
   * - Gardner error e
     - signed 34, output LSB squared
     - Re{mid * conj(on - previous on)}, positive when sampling late
   * - burst level P
     - 5-bit exponent, 4-bit mantissa
     - sum of floor(\|on\|^2 / 32) over 32 on-time items, about their mean
   * - normalized error
     - signed 28, LSB 2^-23
     - e / P, saturated at plus or minus 16
   * - integrator
     - signed 32, LSB 2^-28 half symbols per sample
     - saturating

Matched filter
--------------

The coefficient set is chosen by roll-off (0.2, 0.25, 0.35, the reserved code reads as 0.35) and by a bin of the symbol increment.
The bin is ``sym_inc[23:18]``, so a bin is 1/64 half symbols per sample wide, and bins 25 to 51 cover 0.4 < sym_inc <= 0.8.
Each bin is designed for the centre of its range (clipped to the legal range), so the time scale of the taps is off by at most 1.89% (limit 2.5%).
Values outside the legal range use the nearest end bin.

The taps are h[m] = g(m / sps_d) / sum g(k / sps_d)^2 for m = -16..16, where g is the unit-energy RRC pulse for a symbol period of one and sps_d the bin's design rate.
RRC-shaped symbols of amplitude a, sampled at sps_d, therefore give on-time samples of amplitude a (raised-cosine peak 1).
The table ``rtl/mf/sd_mf_coeffs_pkg.sv`` is generated by ``rtl/mf/gen_rrc_coeffs.py`` and formatted with Verible afterwards.

A cold opening clears the carrier's delay line, so the filter sees zeros ahead of the opening sample.
Output peaks above the 16-bit range (mid samples of strong carriers near full scale) saturate.

Interpolator and symbol numbers
-------------------------------

For each filter output y[n] of a carrier the NCO adds the current rate to its phase.
When the phase reaches one half symbol a strobe is issued and one is subtracted.
The strobe instant lies f = overshoot / sym_inc samples before y[n-1], and the Farrow stage interpolates between y[n-1] and y[n-2] from y[n-3]..y[n].
Strobes alternate on-time and mid.
On-time items carry the carrier's 16-bit symbol number (0 after reset, never restarted), and mid items carry the number of the on-time item before them.
The strobe takes only the low four bits of that number through the interpolator.
When the item leaves, the carrier's next on-time number n lies above the item's number and at most six above it, because in the 10 clocks from the NCO to the output the carrier issues at most one strobe per clock and every second one on time.
The upper bits are therefore those of n, less one where the item's low bits are not below those of n.
The offset uses the reciprocal of the nominal increment also while the loop has moved the rate, which errs by the loop's rate change (well below 1% of a sample).
The reciprocal is taken from the symbol period as sym_period / (16 * 2^d), with d from the period as in sd_tune, because the interface requires SYM_INC to equal 16 * 2^d / SYM_PERIOD within 2^-20.
No divider is needed, and inconsistent settings give wrong offsets but never a hang.

Openings
--------

The opening flag is counted through the filter and marks the output whose centre tap holds the opening sample.
At a cold opening that output sets the carrier's NCO so that the flagged sample itself is the next strobe, on time, at offset zero, and clears the loop (phase, integrator, kick, hold mode, pending correction).
At a warm opening nothing in the loop changes.
In both cases ``open`` and ``cold`` go with the first strobe at or after the flagged sample.
The carrier settings (sym_inc, the offset reciprocal formed from sym_period, roll-off and timing gains, 58 bits) are captured from the descriptor per carrier when the opening enters.
The rest of the descriptor is not kept, because sd_det takes it from sd_tune (Shelduck-BDM design, Carrier lanes, opening marker).

Timing correction
-----------------

The loop is held at the nominal rate from a cold opening, and from the end of a payload, until the burst's correction arrives.
``i_tcorr`` is registered, and a correction is discarded (one-clock pulse on ``o_late_corr``, two clocks after ``i_tcorr``) when the carrier is inactive or its next on-time symbol number would lie after ``payload_end`` (16-bit modulo compare).
Otherwise the carrier's rate is reset to nominal and the step waits for the next on-time strobe.
A positive step moves every later instant later by step * sps samples.
The step is applied in the sample where either the nominal or the stepped phase reaches the strobe, so a negative step can bring the strobe forward.
An instant that would lie before the current interpolation interval is clamped to its start, and the phase keeps the rest, so the strobe is emitted at once and later strobes are on the stepped grid.
The first on-time item after the step carries ``seam`` and the ticket.
The ticket is read from the carrier's correction register when the item leaves, 10 clocks after the strobe.
The next correction of a carrier belongs to its next burst, whose UW starts after the current payload has ended, so the register holds until then, and an assertion checks that no correction is accepted while a seam item of its carrier is on its way.

The seam item lies exactly at the corrected instant t_c (the old on-time instant plus step * sps samples) unless the clamp applies.
Let y_m be the first filter output at or after the mid item that precedes the seam.
The seam item lies at the later of t_c and y_m, so it is late only when t_c falls before y_m.
That needs a negative step with (0.5 + step) * sps below one input sample, and the seam item is then less than one input sample (1 / sps symbols) after t_c.
The mid item before it lies (0.5 + step) * sps samples before t_c, and whether y_m lies after t_c depends on the carrier's NCO phase, which is not visible at the ports.
Every later strobe lies on the stepped grid.
A second correction while one is pending overwrites it, and an assertion flags it.

Gardner loop
------------

The Gardner error Re{m_(k-1/2) * conj(y_k - y_(k-1))} grows with the square of the burst's amplitude, and bursts on one carrier come from different terminals.
We therefore divide it by the burst's own level before the loop filter, so that the loop bandwidth does not follow the terminal's power.

From the seam the loop first measures the level.
The seam item and the next 31 on-time items add floor(\|y\|^2 / 32) to the carrier's integrator register, which is free until tracking starts.
The sum P (the mean of \|y\|^2) is then turned into an exponent s and a 4-bit mantissa, and r = 2^7 / mantissa comes from a 16-entry table, so 1 / P is known within 3.1%.
These items pass through the same products and adders as the error, so the level costs no extra multiplier.
No update is issued until the normalizer is written, and the first update starts the integrator from zero.

Each later on-time item k gives e_k = Re{m_(k-1/2) * conj(y_k - y_(k-1))}, and the loop filter uses u = e * r * 2^16 / 2^s, which is e / P with 23 fraction bits.
For QPSK through the whole raised-cosine response the small-signal slope of e / P is 0.62, 0.78 and 1.08 per symbol of timing error at roll-off 0.2, 0.25 and 0.35.

* The proportional part u * 2^-(tim_kp_shift + 2), in 2^-24 half symbols, is a one-off phase kick added to the carrier's next sample, because a held rate would be overwritten by later updates before the carrier's next tuner block arrives.
  It moves the sampling instant by (e / P) * 2^-(tim_kp_shift + 4) symbols.
* The integrator adds u * 2^-tim_ki_shift and sets the rate to sym_inc + integrator * 2^-4 (in 2^-24 half symbols per sample), a rate step of (e / P) * 2^-(tim_ki_shift + 5) half symbols per sample.

A loop with tim_kp_shift 4 and tim_ki_shift 13 has a proportional gain of 0.0024 to 0.0042 per symbol and tracks a symbol clock offset of 100 ppm over a 4,096-symbol burst.
Settings of 6 and 12 give a four times smaller proportional gain with a twice stronger integrator, a poorly damped loop.
Bursts with a payload shorter than about 34 symbols after the seam end before tracking starts and keep the estimator's timing.

Updates and level items are tagged with a per-carrier epoch, and any item issued before a restart (cold opening, accepted correction, payload end) is dropped.
When an on-time item's number passes ``payload_end``, the integrator and kick are cleared and the loop is held again, also during the level measurement.

Area
----

``bash syn/synth_unit.sh sd_mf`` (slow corner, before placement, at 088871e) gives 296,937 cells, 18,401 flops, 3.95 mm^2 and a worst setup slack of +3.88 ns per lane.
The two filter rails hold 72% of the cells. Their size is set by the 33-tap filter with one output per clock: 8,192 flops of delay line, 34 multipliers of 17 by 14 bits, and the eight-way read of the delay lines.
The loop holds 13% (per-carrier NCO, Gardner and correction state), and each Farrow rail 6%.
The taps are 14 bits wide, because the filter and interpolator still give 75 dB SQNR against the 60 dB target.
The coefficient set is looked up per item from the carrier's settings. The top level of sd_mf (table, descriptors and item pipelines) is 10,509 cells with 2,536 flops, while holding the 17 taps of every carrier would take 1,904 flops and an eight-way read of them.

For layout the tap count can be lowered with the define ``SD_MF_TAPS`` (33 unless set, odd, from 3 to 33).
The filter then uses the centre taps of each generated set, so its gain is slightly off, and the opening flag still marks the output whose centre tap holds the opening sample.
The reduced runs are described in the synthesis notes (``syn.rst``, Layout runs).
The full-size figures above were taken before the pipeline registers lost their enables (Registers).
``make synth-sd_mf``, on the RTL whose pipelines no longer copy held state, gives 283,826 cells, 16,462 flops, 3.78 mm^2 and a worst setup slack of +4.30 ns.

Hold endpoints of the reduced run
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The layout run ``sd_mf_lc2t3_rest`` is sd_mf with two channels per lane and three taps, without ``sd_mf_farrow``, and it routes with no router DRC violation and no negative slack but takes 2,474 hold buffers (7.9 % of its cells), over the layout plan's 5 % (``syn.rst``, Runs).
``make synth-sd_mf_lc2t3_rest`` gives 31,419 cells, 2,278 flops, 413,395 um^2 and a worst setup slack of 6.391 ns at the slow corner.

To see where the repair puts its buffers without a layout run, we count hold endpoints on the netlist of ``make synth-sd_mf_lc2t3_rest``.
OpenSTA (outside ``make``) reads it with the fast libraries of ``SYNTH_FAST_LIBS`` and the SDC of that time, whose ports were timed against a virtual clock with the tree's latency, and gives ``clk`` a source latency of 0.36 ns in place of the tree.
Every endpoint whose hold slack is below the flow's 0.2 ns margin is counted once, as an output port, an SRAM input, a register pin that has a path below the margin from its own output (a holding mux loop), or otherwise by the start of its worst path, another register or an input port.
The count is a proxy, with ideal clocks and no wires, and gives no buffer count.
On an earlier netlist of the run (33,194 cells) it gave 3,002 endpoints, where the flow found 3,054 before repair at clock tree synthesis and placed 3,855 buffers.

.. list-table:: Hold endpoints of ``sd_mf_lc2t3_rest`` below 0.2 ns at the fast corner (proxy)
   :header-rows: 1

   * - endpoint
     - count
   * - output ports
     - 252
   * - register pins with a holding mux loop
     - 1,073
   * - register pins fed from another register
     - 709
   * - SRAM inputs, register pins fed from input ports
     - 0, 0
   * - all
     - 2,034 (6.5 % of cells)

The largest groups are the per-carrier state that holds (Farrow history 216, settings 116, delay lines 128, Gardner samples 128, integrator, NCO and rate registers), the strobe towards the left-out ``sd_mf_farrow`` (161 register pins and 176 output ports) and the item and filter pipelines (``out_meta_r`` 136, adder tree 170).
The ports towards ``sd_mf_farrow`` exist only because it is left out, and they are not in the whole unit.

Most of the pipeline endpoints sit on paths from one flop straight into the next.
Such a path is shorter than the 0.2 ns hold margin with or without an enable, so a pure delay line still takes one buffer per bit, although it has no feedback mux.
With three taps the levels of the adder tree after the first add only zero pad, so they are delay lines in this run, while in the 33-tap filter they hold real adders.

The same count on the full-size netlist of ``make synth-sd_mf`` is dominated by the delay lines, whose 8,192 holding flops have loop slacks of 0.18 to 0.20 ns, right at the margin.
How many of them fall below it depends on ABC's mapping.
The count is 13,156 at 0.2 ns (7,912 of them line flops), 8,567 below 0.19 ns and 2,535 below 0.15 ns, where the netlist before the pipelines stopped copying held state gave 11,990, 9,580 and 3,017.
In the reduced run, with two words of line per carrier, the count hardly depends on the threshold (2,034 at 0.2 ns, 2,006 below 0.19 ns).
Without an enable flop and without a layout change, every flop that holds or copies a neighbour stays an endpoint, so the rest can only fall with fewer flops.
Two more changes were weighed and are not built:

* A delay line written through a per-carrier pointer writes one word per sample instead of shifting 32, but every word still holds, so it takes as many hold buffers, and the 33 taps then need a rotation by the pointer (five levels of 2:1 muxes over 512 bits per rail at full size).
* Reading the integrator at the rate stage instead of keeping ``integ_new_r`` removes about 30 endpoints in this run, but at eight carriers the read takes an 8:1 mux of 32 bits, which is larger than the register.

Assertions
----------

sd_mf checks descriptor and cold flags on the input, that the opening marker is placed before the carrier's next opening, on-time and mid alternation and numbering per carrier, cold openings on on-time items, seams only on on-time items with a ticket, no seam or update after the payload end, one seam per ticket, no correction while one is pending or while a seam item of the carrier is on its way, that every strobe leaves the interpolator, and step magnitude at most 0.5.

Verification
------------

The testbench (``dv/unit/mf``) drives carriers with RRC-shaped QPSK generated in real arithmetic, in random or tuner-like block order, and checks the stream rules, opening flags, seams, tickets and late pulses itself.
``check.py`` rebuilds the filter (same structure, unquantized taps of the bin) and the Farrow at the instants the hardware reports, compares every output item, checks held instants against an exact NCO model to 2^-15 samples, checks flag placement and seam instants, and judges tracking on the last 200 payload symbols (at least 100 after the seam) against the true symbol instants.
The limits for tracking are bench criteria for noise-free input (RMS 0.02, mean 0.02 and peak 0.06 symbols), as the specification gives no jitter figure.
The testbench sets tim_kp_shift 2 and tim_ki_shift 12, except in ``mf_level``.

``mf_level`` runs three carriers at sps 2.6 (roll-off 0.2) and three at sps 4.4 (roll-off 0.35), each at -10, 0 and +10 dB around an amplitude of 2000, with 4,050-symbol payloads, a transmit symbol clock 100 ppm off the plan's period, random fractional timing and a residual step error of 0.12 symbols after the correction (tim_kp_shift 4, tim_ki_shift 13).
``check.py`` requires that no on-time item moves off its symbol (no slip), fits the gain scale of the step response against the ideal loop with the slope above (one symbol of delay, with integrator and drift), and requires it within 30% of the model and within a factor of two across the three levels of a rate.

.. list-table::
   :header-rows: 1

   * - test (``make test-<name>``)
     - covers
     - result
   * - mf_resp_r20, mf_resp_r25, mf_resp_r35
     - eight carriers, sps 2.5 to 4.9, held timing
     - SQNR 75.2 to 81.8 dB against the same-structure model (limit 60 dB)
   * - mf_gardner
     - five carriers with a timing offset, step and residual up to 0.1 symbols
     - tracked RMS at most 0.007 symbols
   * - mf_late_corr
     - discarded corrections and ``o_late_corr``
     - pass
   * - mf_two_rates
     - two carriers at sps 2.6 and 4.7
     - pass (tracked RMS at most 0.013 symbols over all timing tests)
   * - mf_level
     - loop gain and 100 ppm tracking at -10, 0 and +10 dB, two rates
     - gain 0.91 to 1.21 of the model, spread 1.33 (roll-off 0.2) and 1.14 (roll-off 0.35) across levels (limit 2), no slip, RMS error at most 0.004 symbols over the last 200 symbols
   * - mf_back_to_back
     - warm openings inside the previous payload, one correction per burst
     - pass
   * - mf_open_in_block
     - tuner block order, warm openings inside a block
     - pass
   * - mf_warm_open
     - warm opening while tracking, no correction for the second burst
     - pass
   * - mf_reset
     - reset while tracking, cold opening in the first clock after reset
     - pass

After the pipeline registers lost their enables, the eleven tests above were run again one by one with ``make test-<name>`` and gave the same figures, and ``top_smoke``, ``top_gardner_level`` and ``top_ber`` passed.
Mutant M33 (a logical instead of an arithmetic shift in the level scale) was run alone on a copy and is killed by ``mf_gardner``.

After the pipelines stopped copying the ticket, the symbol number, the Farrow taps and the mid sample (Registers), ``make test-unit/mf`` passed all eleven tests, and every output item and every interpolation instant that they wrote was the same, bit for bit, as with the RTL before the change.
``top_smoke``, ``top_gardner_level`` (BER 7.69e-4), ``top_loop_gardner_2`` and ``top_b2b`` passed, ``top_b2b_102`` failed as listed (the same 3 bit errors of carrier 11), ``make formal-equiv-M22`` proved M22 again with the miter's register list updated, and M33, whose line did not change, is still killed by ``mf_gardner``.

``make formal-equiv-M22`` proves that mutant M22 of the mutant table (reset value 1 instead of 0 for ``mark_cold_r``) is equivalent to ``sd_mf_loop``.
The miter in ``formal/equiv/M22`` holds the module and a copy with the mutant applied, starts both from the same unknown state under reset, and proves by induction (unbounded, bitwuzla) that every other register agrees and that ``mark_cold_r`` agrees wherever ``run_r`` is set.
The outputs are among the compared registers.
The cold start that sets ``run_r`` also sets ``mark_cold_r``, and ``mark_cold_r`` is read only while ``run_r`` is set, so the reset value is never seen.

The filter error against an exact-sps RRC filter (37 to 57 dB over the three roll-offs) is printed beside the SQNR. It contains the time-scale error of the bins and is not a limit.
