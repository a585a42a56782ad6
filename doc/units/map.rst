sd_map demapper
===============

sd_map turns each derotated symbol into max-log LLRs, scales them by the burst's ``llr_mant`` and ``llr_exp`` and saturates them to 6 or 4 bits.
It is a seven-stage pipeline with one symbol per clock and no stall.
The modulation, width and scale of a carrier are taken from the header with the first symbol and held per carrier.
The stages M5 and M7 read them by the item's carrier, so an item needs only its carrier and flags as a tag.
This is safe because the settings of a carrier are not replaced while an older item of that carrier is still in M1 to M5.
sd_est sends the symbols of one carrier at least 14 clocks apart and sd_trk keeps that spacing, while sd_map needs 6 clocks from an item to the next first item of its carrier.

sd_map keeps no header of its own.
sd_trk holds the header on its ``o_hdr`` from a first item until the next first item, and sd_est sends first items at least 11 clocks apart.
``o_hdr`` is wired to the 145 bits of ``i_hdr`` that sd_dma reads (``dma_hdr_t``, the header without the carrier and the LLR scale).
A first item leaves seven clocks after it arrives, so its header is still on ``o_hdr`` when first items arrive at least 8 clocks apart.
``o_hdr`` changes when the next first item arrives, which can be before that item leaves, and sd_dma reads it only with ``first``.
Assertions check both spacings, and that the fields passed to ``o_hdr`` stay unchanged from a first item's arrival until the item leaves.

The stage registers, the tags and the data fields of the outputs load in every clock and are read only while their valid flag, which is reset, is set.
Only the per-carrier settings hold their values.
SG13G2 has no flop with an enable, so every held register gets a feedback mux and, in layout, a hold buffer on that loop.
Between items the stages reload the last item, which sd_trk holds on its output, so an idle lane does not toggle them.
The per-carrier settings (24 bits for each of 8 carriers) are read by two stages in one clock, so they stay in flops, and the smallest SRAM macro (64 x 64) would also be about five times their area.

Metrics
-------

With x + jy the symbol, s = (x + y)/sqrt(2) and d = (x - y)/sqrt(2), the max-log values for unit points are

.. list-table::
   :header-rows: 1

   * - modulation
     - Lambda
   * - pi/2-BPSK
     - L0 = 2s
   * - QPSK
     - L0 = s + d, L1 = s - d
   * - 8PSK
     - L0 = max A + min A with A = {x, s, y, -d}; L1 = max B + min B with B = {x, s, -y, d}; L2 = ``max(|x|, |d|) - max(|s|, |y|)``

The 8PSK forms follow from the Gray labels, because the points with b0 = 1 (or b1 = 1) are the negatives of a set with b0 = 0 (or b1 = 0).
The LLR is floor(Lambda llr_mant 2^-llr_exp + 1/2), saturated to -32..31 or -8..7.
Rounding is done as floor(P 2^-(e+7)), saturated to 8 bits, then plus one and halved, which gives the same result with a short adder.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - M1
     - input, burst settings
   * - M2
     - x + y and x - y
   * - M3
     - both times 2^24/sqrt(2) (11,863,283) for s and d, truncated to 8 fraction bits, and x and y again as half their sum and difference
   * - M4
     - pairwise maxima and minima, magnitudes, s + d and s - d
   * - M5
     - Lambda per bit, 27 bits with 8 fraction bits, llr_mant of the carrier
   * - M6
     - Lambda times llr_mant, 44 bits, of which the 37 above the lowest 7 are kept
   * - M7
     - shift, round, saturate, pack; o_llr and o_end registered

The metric error is below 0.0094 sample LSB (truncation of s and d and the coefficient), so an LLR can differ from the exact rounding only when the scaled value lies within 0.0094 llr_mant 2^-llr_exp of a half-integer.

An item with ``dropped`` leaves with count 0, zero LLRs and ``last``.
LLR slots above the count are zero, and 4-bit LLRs are sign-extended to 6 bits.
``o_end`` is asserted with the carrier in the clock where an item with ``last`` leaves.

Area and hold repair
--------------------

``make synth-sd_map`` (the flow's synthesis, slow corner, before buffering) gives 19,422 cells, 874 flops, 234,436 um2 and a worst setup slack of 7.401 ns.
``make pnr`` lays the unit out whole and passes every check, with 576 hold buffers (3.0 % of its cells) and a worst setup slack of 3.866 ns at the slow corner (``syn.rst``, Runs).

``o_hdr`` is wired from ``i_hdr`` rather than registered, because a register loaded in every clock takes about three hold buffers on each of its 145 output ports and one on each input, while the wire takes about two a bit, since an input arrives later than a flop output.

The latest trace of the hold buffers comes from a flow run up to clock tree synthesis (outside ``make``) on the same RTL, with the ports captured at one virtual-clock latency for both corners, which inserted 771 (4.0 %).
We followed the worst fast-corner hold path through each buffer in the repaired database (OpenSTA in the flow's ``run`` target, outside ``make``).
Its log reports 543 endpoints below the margin before repair.

.. list-table:: Hold buffers at clock tree synthesis, by the worst path through them
   :header-rows: 1

   * - cause
     - buffers
   * - output ports
     - 378 (o_hdr 287, o_llr 80, o_end 11)
   * - self loops of held flops
     - 192 (settings: llr_mant 128, llr_exp 40, modulation 16, llr6 8)
   * - register to register
     - 161 (stage registers and tags)
   * - input to register
     - 40 (M1, the first tag and the settings)

The output ports are fixed by the interface to sd_dma, and a port driven from a flop (``o_llr``, ``o_end``) needs about 0.5 ns of delay at the fast corner (``syn.rst``, Hold repair).
The held flops are the per-carrier settings, which must last for a whole burst.
The register-to-register paths are the tag shift, the valid flags and the low bits of the adders and comparators, which have little or no logic to delay them.

Verification
------------

The testbench (``dv/unit/map``) sends first items at least 8 clocks apart and at least 6 clocks after the last item of their carrier, and other items of any carrier in any clock.
Like sd_trk, it changes ``i_hdr`` only with a first item, and it compares ``o_hdr`` with the burst's header in the clock of the first item on ``o_llr``.
It computes each LLR from the definition, by searching all labelled points of the constellation in real arithmetic, and demands an exact match except on a rounding edge as above.

.. list-table::
   :header-rows: 1

   * - test (``make test-NAME``)
     - result
   * - map_random
     - 56,006 LLRs, all exact, noisy points and full-range samples, back-to-back items of any carrier, 132 dropped items, 23 first items 8 clocks after the previous one
   * - map_gray
     - exact points of every label: 38,994 LLR signs equal to their Gray bits, carriers 8 to 15
   * - map_saturation
     - corner samples and random scales, 25,615 saturated among 41,956 LLRs, 184 on a rounding edge and the rest exact
   * - map_reset
     - four resets with items in flight, no output during reset, traffic from the first clock after it

The gaps of 8 and 6 clocks are the smallest that the design allows.
Copies of the testbench built outside ``make`` show that the assertions catch a smaller gap.
With a carrier gap of 5 clocks, all four tests stop on ``a_settings_kept``.
With first items 7 clocks apart, all four tests stop on ``a_first_spacing``, after the testbench has found a wrong ``o_hdr``.
With ``i_hdr`` changed on every item, map_random stops on ``a_header_held``.

At the top, top_smoke, top_llr_scale, top_aperture_out, top_ber_8psk_1e2 and top_b2b pass on this RTL (``make test-NAME``).
top_llr_scale finds LLR slopes of 0.93 to 1.08 against the model, and top_ber_8psk_1e2 971 bit errors in 75,264 (loss 0.42 dB), as in the results table of the README.
