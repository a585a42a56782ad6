sd_chan: polyphase channelizer
==============================

sd_chan splits the 64 Msps complex input into 16 channels of 8 Msps on a 4 MHz grid.
It is a 2x oversampled polyphase filter bank: a 192-tap prototype in 16 branches of 12 taps, decimation 8, and a 2-parallel radix-2 MDC 16-point FFT.
Both lanes get one item per clock.
Lane 0 carries channels 0 to 7 and lane 1 carries channels 8 to 15, with the channel field giving k and k - 8.
Channel 8 (Nyquist) is unused, and its slot leaves with valid low.

Definition
----------

For channel k and output frame n the unit computes::

   y_k[n] = sum_{m=0}^{191} h[m] x[8n - m] exp(-j 2 pi k (8n - m) / 16)

where x[s] is the s-th valid input after reset and h is the prototype with a DC gain of exactly one.
Channel k is centred on 4k MHz for k <= 7 and on 4(k - 16) MHz for k >= 9.
A tone at f MHz above the centre of channel k leaves that channel as exp(+j 2 pi f n / 8).
The exp(-j 2 pi k 8n / 16) = (-1)^(kn) factor is the odd-frame rotation of the 2x oversampled structure, and it is applied inside the unit, so every channel leaves at baseband.

Structure
---------

With m = 8j + p (p = 0..7, j = 0..23) the sum splits into eight delay chains.
Chain p holds x[8n - p - 8j] and shifts once per frame, when input 8n - p arrives, so each chain register loads once every eight clocks.
The even taps of chain p form branch p and the odd taps form branch p + 8.
The item of frame phase t (input 8n + t) reads chain -t mod 8, in the same clock that shifts it, so chain 0 takes its newest tap straight from the input register.
One clock therefore needs 24 taps, 24 coefficients h[8j + p] and 24 coefficient-by-complex products, giving the pair (v_p, v_{p+8}) in the order p = 0, 7, 6, ..., 1.

Writing the FFT input as u_i = v_{-i mod 16} turns the channel sum into a plain forward DFT of u, and the pair read at phase t is (u_t, u_{t+8}) in natural order except that the two values are exchanged for t >= 1.
The odd-frame rotation is the same exchange, because swapping v_p and v_{p+8} negates every odd channel.
Both are folded into one swap bit that flips the sign of the first butterfly's difference, so they cost no multiplier.

The FFT is a radix-2 decimation-in-frequency MDC with two paths.
Stage s pairs items 8 / 2^s apart through a commutator with delay lines of 4, 2 and 1 items.
Stages 1 and 2 multiply the difference path by W16^t and W16^(2t), stage 3 rotates by -j inside its butterfly and stage 4 has no twiddle.
The pairs leave in bit-reversed order with channel k on the upper path and k + 8 on the lower path, which matches the lane split.

The twiddle sums are rounded by adding one to the sum in units of half an LSB and dropping that bit, which keeps one add per stage and gives the same result as adding the rounding constant.

Registers
---------

Only the registers that must hold a value across clocks have a load enable.
The delay chains and the commutator lines advance per item, not per clock, and the frame counters count items, so a gap in i_valid holds every item in place.
Every other register loads every clock.
Each of them is read only in the clock that its valid marks, and in that clock it holds the item loaded from its sources one clock before, whatever it holds in between.
The output therefore still follows in item time.
SG13G2 has no enable flop, and every enable costs a multiplexer and, in layout, about one hold buffer per flop.

.. list-table::
   :header-rows: 1

   * - registers
     - class
     - load
   * - frame phase, frame parity, fill count
     - control state, reset
     - per item
   * - branch chains (``chain_r``)
     - delay line, must hold between the loads of its chain
     - once per frame, per chain
   * - commutator lines of FFT stages 2 to 4, with their tags
     - delay line in item time
     - per item
   * - valid bits and their copies, chain load, tap select
     - control, valid bits reset
     - every clock
   * - input register, tag copies, tap and coefficient selects
     - pipeline
     - every clock
   * - products, adder tree, branch outputs
     - pipeline
     - every clock
   * - butterflies, twiddle selects, twiddle products and sums
     - pipeline
     - every clock
   * - ``o_lane`` channel and data
     - pipeline
     - every clock
   * - ``o_lane`` valid
     - control, reset
     - every clock

The lane's channel and data fields change while its valid is low, which sd_tune ignores.
The only state that is reset is the frame phase, the frame parity, a fill count and the valid and tag bits, because the rest are pipeline registers and delay lines.

The remaining enables and selects are registered in copies, each driving a bounded group of flops.
Each chain has six copies of its load enable (four taps each), and every tap has its own copy of the select.
The MAC hands four valid copies to the FFT, and each FFT stage passes them on, so that each copy loads the commutator line of one rail and path (lower and upper, real and imaginary).
All copies of a signal load in the same clock, so the latency is the same for every consumer.
Every copy is its own instance of ``sd_chan_copy``, because Yosys merges identical flops inside a module.
``make synth`` keeps the hierarchy, so the copies stay apart.

The chains stay in flops.
All 24 taps of a chain are read in the same clock, so a RAM would need one read port per tap: 24 two-port 64 x 32 macros, 1.26 mm2 by their Liberty area, against about 0.41 mm2 for the 6,144 chain flops and their enable multiplexers.
The commutator lines are read one word per clock, but they are only 4, 2 and 1 items deep, far below the 64 words of the smallest macro, so they stay in flops too.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - clock
     - step
   * - 1
     - input register, chain shift
   * - 2
     - tap and coefficient select
   * - 3
     - 48 real products
   * - 4 to 7
     - two 12-term adder trees, rounding to the branch format
   * - 8 to 10
     - stage 1: butterfly, twiddle products, twiddle sums
   * - 11 to 13
     - stage 2 (commutator delay 4 items)
   * - 14
     - stage 3 (commutator delay 2 items)
   * - 15
     - stage 4 (commutator delay 1 item)
   * - 16
     - output rounding and saturation into o_lane

Output slot s of frame n (s = 0..7, channel bitrev(s) on lane 0) leaves 16 clocks after input 8n + s + 7 was presented on i_data.
With continuous input this is 23 + s clocks after x[8n] was presented, so channels 0 and 8 come 23 clocks after x[8n] and channels 7 and 15 come 30 clocks after it.
The slot order is 0, 4, 2, 6, 1, 5, 3, 7 on lane 0 and the same plus 8 on lane 1.
sd_fe delays the ADC sample by 3 clocks, so channel k of frame n leaves in clock 8n + 26 + s of the time base, where s is the slot of k.

The first frame with valid outputs after reset is n = 24, the first whose 192 taps were all written after reset (x[1] to x[192]).
Earlier slots leave with valid low.

Fixed-point formats
-------------------

.. list-table::
   :header-rows: 1

   * - signal
     - format
   * - input x
     - signed 16 bits per rail
   * - prototype h
     - signed 16 bits, 18 fraction bits, sum exactly 2^18
   * - product and branch sum
     - 32 bits, 18 fraction bits, never rounded, added modulo 2^32
   * - branch output v
     - signed 18 bits, 4 fraction bits, round half up
   * - twiddles
     - signed 16 bits, 14 fraction bits, products rounded half up
   * - FFT stage outputs
     - 19, 20, 21 and 22 bits, 4 fraction bits
   * - output y
     - signed 16 bits per rail, round half up then saturate to -32768..32767

The generator checks that no branch can overflow its 18 bits: the largest sum of absolute coefficients of one branch is 0.140, so a branch output stays below 0.140 x 32768 x sqrt(2) = 6490 in magnitude, under the 8192 that the format holds.
The same bound lets the adder trees add modulo 2^32, because the exact sum then fits in the 32 bits up to the top of the branch output and the wrapped sum has the same bits.
Simulation checks the exact sum of every tree against that range (``a_branch_fits``).
Each FFT stage adds one bit, which covers the growth of its butterfly.
The output saturates only for inputs whose channel content exceeds full scale (the sum of absolute coefficients is 1.65).

Prototype
---------

The prototype is a 192-tap Parks-McClellan design with a passband to 2.4 MHz and a stopband from 5.6 MHz (64 MHz sample rate, stopband weight 30), normalized to a DC gain of one.
Everything from 5.6 MHz up aliases onto the passband at the 8 Msps output.
``rtl/chan/gen_chan_coeffs.py`` designs it, quantizes it to 16 bits, places the rounding residue on the two centre taps, checks ripple, rejection and branch gain, and writes ``rtl/chan/sd_chan_coeffs_pkg.sv`` with the twiddle table.
The unquantized design reaches about 165 dB of rejection, so the figure below is set by the 16-bit coefficients.
We use 16 bits because they leave 6 dB of margin on the 80 dB target (17 bits give 92.3 dB and 18 bits 97.0 dB), and the 48 products are the largest part of the unit.
The 13 outermost taps at each end quantize to zero, so the products of taps 0 and 23 of every chain are constant zero and synthesis removes them.

Reduced form
------------

Two defines size the unit for layout, and both default to the chip's size.
``SD_CHAN_BRANCH_TAPS`` (12 unless set) gives the taps per prototype branch.
The decimation equals ``LANE_CHANNELS`` of ``sd_pkg`` (define ``SD_LANE_CHANNELS``, 8 unless set), so the FFT has twice as many points as a lane has channels.
The chain count and length, the fill count, the FFT stages, the commutator delays and the stage widths follow from these two.
Every FFT stage but the last two multiplies by a twiddle from the same 8-entry table.
The first stage steps through it at a stride of 16 divided by the point count, and each later one at twice the stride of the stage before.
Each adder tree of the MAC keeps its five pipeline registers at any tap count and reads zeros past the end of a level.

A reduced prototype takes the central taps of the generated table, so the reduced unit is no channelizer to the figures of this page.
It is synthesized and laid out only, never checked against the model.
A lane of fewer than 4 channels is rejected at elaboration, because a 4-point FFT would need the swap and the -j rotation in one butterfly.
The layout run ``sd_chan_lc4t2`` and its figures are given in ``syn.rst`` (Runs).

The reduced form was synthesized with ``make synth-sd_chan_lc4t2`` before and after the enables were taken off the pipeline registers, and again after the adder trees were narrowed from 36 to 32 bits.
Slack is the worst setup slack at the slow corner against 15.625 ns, and multiplexers are the ``sg13g2_mux*`` cells in the run's ``stat.json``.

.. list-table::
   :header-rows: 1

   * - figure
     - with enables
     - pipeline without enables
     - and 32-bit adder trees
   * - cells
     - 38,675
     - 35,740
     - 35,652
   * - flops
     - 2,145
     - 2,131
     - 2,131
   * - multiplexers
     - 1,664
     - 994
     - 979
   * - cell area (um2)
     - 482,392
     - 452,927
     - 452,205
   * - setup slack, unbuffered netlist (ns)
     - 8.306
     - 8.375
     - 8.336
   * - setup slack, buffered netlist (ns)
     - 7.627
     - 7.278
     - 7.278

The flops removed are enable copies that no longer drive anything: the output enables of the taps, the valid copies per tap and the load enables of the adder trees.

``make pnr`` routes every net of ``sd_chan_lc4t2`` with no router DRC violation and no negative slack at either corner, and fails only the layout plan's 5 % rule, with 1,998 hold buffers (5.6 %), 1,923 of them at clock tree synthesis (``syn.rst``, Runs).
Where they sit was counted on a flow run up to clock tree synthesis (outside ``make``) on the RTL with 36-bit adder trees (the second column above), which inserted 1,922.
By the hierarchy in each buffer's instance name, 734 are in ``sd_chan_poly`` (on the branch chains, whose flops hold between their loads, and on the tap selection that reads them), 384 in ``sd_chan_mac``, 560 in the FFT stages and 244 at the top (ports and ``o_lane``).
In the reduced form the second and third levels of each adder tree add zeros, so they are plain copies and need a hold buffer per bit.
The 32-bit adder trees (third column) take only 88 cells and no flop fewer than the 36-bit ones, because synthesis already removes the four top bits, which drive nothing.

Verification
------------

The testbench drives one stimulus per test from random initial state and checks every clock against the input history: valid, channel field, slot order, lane pairing and the Nyquist slot.
It writes inputs and outputs to files in the simulation directory.
``dv/unit/chan/check.py`` computes y_k[n] from the definition above in double precision with the committed coefficients, clips it to the output range, and requires at least 60 dB SQNR in every channel whose reference power is at least 60 dB above the output rounding noise (1/6 LSB^2).
A weaker channel cannot show 60 dB through a 16-bit output, so it is held to an error of at most 1 LSB rms instead.
For the stopband stimulus it also measures, from the hardware output, the rejection of the tone in every channel whose centre is at least 5.6 MHz away.
For the bias stimulus (Gaussian noise, chan_bias) it checks the mean error of every channel and rail, which must stay within 1/32 LSB plus five standard errors, because a rounding fault inside the FFT leaves a steady offset that the SQNR check lets through.

The figures below were measured by ``make test`` (tests chan_*), and a rerun after the enables were taken off the pipeline registers gave the same figures.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - channels held to 60 dB
     - worst SQNR (dB)
   * - chan_tones
     - one tone per used channel, random offset within 2 MHz, -24 dBFS each
     - 15
     - 73.4
   * - chan_edges_up
     - one tone per used channel at +2.4 MHz
     - 15
     - 72.4
   * - chan_edges_down
     - one tone per used channel at -2.4 MHz
     - 15
     - 74.8
   * - chan_nyquist
     - tones at 32 MHz (-4 dBFS) and 30 MHz
     - 2
     - 85.5
   * - chan_noise
     - complex Gaussian noise, 6000 rms per rail
     - 15
     - 76.4
   * - chan_full_scale
     - full-scale tone at 21 MHz
     - 2
     - 93.9
   * - chan_saturate
     - full-scale complex square wave at 12.5 MHz, output saturates
     - 15
     - 76.4
   * - chan_small
     - one tone per used channel, -30 dBFS each
     - 15
     - 67.3
   * - chan_stopband
     - tone at 13.6 MHz, -0.8 dBFS
     - 2
     - 92.5
   * - chan_gaps
     - as chan_tones with 30% of clocks idle
     - 15
     - 73.4
   * - chan_reset
     - as chan_tones with a reset after input 1203
     - 15 per segment
     - 73.1

In every test the channels below the 60 dB level stayed within 0.67 LSB rms of the reference.

.. list-table::
   :header-rows: 1

   * - figure
     - required
     - measured
   * - passband ripple to 2.4 MHz, committed coefficients
     - flat (checked against 0.01 dB)
     - 0.00035 dB peak to peak
   * - alias rejection from 5.6 MHz, committed coefficients
     - 80 dB
     - 86.0 dB
   * - stopband rejection at the hardware output (chan_stopband, worst channel)
     - 80 dB
     - 87.5 dB

In the stopband test, 4 of the 13 channels that lie 5.6 MHz or more from the tone gave an all-zero output, so only a bound (100.3 dB, set by the output LSB) is known for them.
The measured 87.5 dB comes from channel 14, and the other channels lie between 88.8 and 99.5 dB.

The small-signal case shows the limit of the 16-bit output: a tone at -30 dBFS gives about 68 dB, and one below about -38 dBFS cannot reach 60 dB, whatever the internal precision.
