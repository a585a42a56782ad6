sd_fe: DC removal and power meter
=================================

sd_fe conditions the ADC samples for the channelizer.
It places each 12-bit sample in the top of a 16-bit word, subtracts a tracked DC estimate per rail and measures the mean band power over windows of 2^k samples.
It runs every clock and has no input valid.

DC loop
-------

Each rail keeps an estimate dc, a signed 32-bit value with 16 fraction bits on the 16-bit scale.
Every ADC sample x (12 bits) is corrected with the current estimate::

   y = sat16(16 x - floor(dc / 2^16 + 1/2))

The estimate is updated once per block of 256 samples with the block's sum B of x::

   dc_new = dc + floor((2^12 B - dc) / 2^g)

where 2^12 B is the block mean on the estimate's scale and g is the gear in use.
Blocks are back to back from the first sample after reset.
An update first corrects the sample presented 3 clocks after the block's last sample.
Each update is one 33-bit subtraction and one 32-bit addition in consecutive clocks, so the loop stays within one add per stage.

The loop's time constant is 2^s samples, where s is ``dc_shift`` clamped to 8..24, and the gear that reaches it is s - 8.
After reset the gear is 0 and climbs by one after every 2^g updates at gear g, until it reaches s - 8.
The first block's mean is therefore taken whole, and the estimate then behaves like a running mean of everything since reset until the time constant is reached.
At the reset value s = 21 the climb takes 8191 updates (2.1 million samples, 33 ms).
A lower s takes effect at the next update, and a higher one is reached by the same climb.
The gear, its dwell count and the update use the ``dc_shift`` and ``dc_freeze`` that came with the block's last sample.
While ``dc_freeze`` is set at that sample the block is discarded, the estimate and the gear hold, and the output is still corrected with the held value.
The estimate, the gear and the block count are 0 after reset.

Choice of the time constant
---------------------------

Carrier 0 sits at 0 Hz, so the loop subtracts the part of its signal that falls inside the loop bandwidth.
In steady state the loop is a one-pole high-pass with a corner of fs / (2 pi 2^s) and a noise bandwidth of fs / 2^(s+1).
A carrier of symbol rate Rs has a flat spectrum of density P / Rs around 0 Hz, so the loop removes a share fs / (2^(s+1) Rs) of its power, which the estimators see as added noise.
We size s against the slowest carrier (200 ksym/s) and the highest Es/N0 at which the Es/N0 estimate is checked exactly (25 dB), where the added noise must stay a small part of the 1.5 dB fixed term of the estimator's tolerance.

.. list-table::
   :header-rows: 1

   * - s
     - corner (Hz)
     - share removed at 200 ksym/s
     - Es/N0 bias at 25 dB
   * - 12 (old top-level setting)
     - 2487
     - 3.9e-2
     - 11.3 dB
   * - 18
     - 38.9
     - 6.1e-4
     - 0.77 dB
   * - 21 (reset value)
     - 4.86
     - 7.6e-5
     - 0.10 dB
   * - 24
     - 0.61
     - 9.5e-6
     - 0.01 dB

At 3.2 Msym/s the share is 16 times smaller.
A burst that is short against 2^s samples loses less than the steady-state share, because the loop has no time to follow it.
Note that during the climb after reset the loop is faster than its final setting: a carrier 0 burst T samples after reset loses about fs / (2 Rs T), which is 1.6e-3 (1 dB at Es/N0 22 dB) for a 200 ksym/s burst 100,000 samples after reset.
This is the price of removing an ADC offset within the first block.

Power meter
-----------

The meter sums yi^2 + yq^2 over 2^k consecutive output samples, where k is ``power_log2`` clamped to 4..20.
Windows are back to back from the first output after reset.
The k of a window is the one that came with its first sample, so a change takes effect at the next window start.
At the end of a window ``o_power`` is loaded with floor(sum / 2^k) and ``o_power_ready`` pulses for one clock.
``o_power`` holds that value until the next window ends and is 0 after reset.
A square is at most 2^30, so the mean is at most 2^31 and always fits the 32-bit port.
The sum is 52 bits wide.

Registers
---------

The sample path and the power meter take a sample in every clock from the first clock after reset, so their pipeline registers load in every clock and have no enable.
Only state that must hold between rarer events keeps an enable.
SG13G2 has no flop with an enable, so every such flop becomes a flop with a feedback mux, which is a short path that takes a hold buffer in layout.

.. list-table::
   :header-rows: 1

   * - register
     - loads
   * - ``accumulator_r``, ``unclamped_r``, ``o_data``, ``square_r``, ``energy_r``, ``sum_r``, the ``power_log2`` delay line
     - every clock
   * - ``step_gear_r``
     - every clock, because the gear and the block target do not change between a block's end and its update
   * - ``difference_r``
     - every clock, with zero outside the clock after a block's end, so that it does not follow the accumulator
   * - ``block_count_r``
     - every clock but the first after reset, whose sample was taken during reset
   * - ``count_r``, ``window_log2_r``
     - from the first output after reset
   * - ``block_target_r``
     - at a block's end without ``dc_freeze``
   * - ``dc_r``, ``gear_r``, ``dwell_r``
     - at an update
   * - ``o_dc``
     - two clocks after an update, when the first sample corrected with the new estimate reaches ``o_data``
   * - ``o_power``
     - in the clock after a window's end, from ``sum_r`` and ``window_log2_r``, which still hold that window's sum and length

The sample is corrected in the clock after its input register, with the estimate of that clock.
Updates are at least 256 clocks apart, so ``o_dc`` can follow the estimate two clocks late without a second copy of it.

Ports and timing
----------------

Settings are registered with the ADC sample, so a change of ``i_cfg`` applies from the sample presented in the same clock.

.. list-table::
   :header-rows: 1

   * - port
     - meaning
   * - o_data, o_valid
     - y of the ADC sample presented 3 clocks earlier
   * - o_dc
     - floor(dc / 2^16) of the estimate that corrected the sample on o_data, per rail
   * - o_power, o_power_ready
     - mean power, updated 4 clocks after the last sample of a window left on o_data

The ADC sample of the first clock after reset (time base 0) leaves on ``o_data`` in clock 3, and ``o_valid`` stays high from then until the next reset.
During reset ``o_valid`` and ``o_power_ready`` are low.
Reset clears the estimate, the gear, the block count, the window count and the running sum, and an update in flight is lost.
The control state (valid bits, settings, estimate, gear, dwell and block counts, window count, running sum, ``o_power``) is reset, and the sample, accumulator and difference registers are not.

Verification
------------

The testbench drives the ADC and ``i_cfg`` every clock from random initial state.
A reference model in the testbench applies the formulas above in 64-bit integer arithmetic and predicts every ``o_data``, ``o_dc``, ``o_power`` and the clock of every ``o_power_ready``.
All of them are compared exactly in every clock.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - result
   * - fe_dc
     - ADC offsets of 61 and -82 LSB (3 and 4 percent of full scale) with noise at the reset value s = 21, s stepped through 0..31, then a tone on a new offset
     - exact, and the mean estimate over samples 20,000 to 24,000 after reset lies within 4 of the offset (975 and -1312 against 976 and -1312)
   * - fe_corner
     - tones at 1, 8 and 1/4 times the corner, s = 14 and 15, after the loop has settled
     - exact, and the tone gain within 0.25 dB of the one-pole high-pass (worst -0.001 dB against -0.067 dB at 8 times the corner for s = 14)
   * - fe_narrowband
     - QPSK with rectangular pulses at 0 Hz, 400 LSB per rail, after the climb to s = 21: 4096 symbols at 3.2 Msym/s, then 2048 symbols at 200 ksym/s
     - exact, and the removed share at most 1e-6 and 1e-4 of the signal power (2.4e-8 and 5.7e-5), within 5 percent of an ideal one-pole loop plus the estimate's rounding
   * - fe_freeze
     - freeze set while the offset moves, 60 random shift and freeze changes across block ends
     - exact
   * - fe_power
     - k set to 0, 4, 5, 7, 10, 3 and 12, then 30 random changes inside windows, then 20 and 31 (clamped to 20)
     - exact, 84 windows
   * - fe_saturation
     - estimate frozen at plus and minus 1500 ADC LSB with full-scale input, then full-scale swings with the loop running
     - exact, 2786 outputs saturated high and 2865 low
   * - fe_reset
     - six resets of 1 to 4 clocks in mid-traffic at random s, then four resets 0 to 3 clocks after a block's last sample, with the update in flight
     - exact, including the first sample after each reset

These were measured by ``make test`` (tests fe_*).
