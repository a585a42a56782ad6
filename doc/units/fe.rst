sd_fe: DC removal and power meter
=================================

sd_fe conditions the ADC samples for the channelizer.
It places each 12-bit sample in the top of a 16-bit word, subtracts a tracked DC estimate per rail and measures the mean band power over windows of 2^k samples.
It runs every clock and has no input valid.

DC loop
-------

Each rail keeps an estimate dc, a signed 32-bit value with 16 fraction bits on the 16-bit scale.
For the input sample x (12 bits) we form x16 = 16 x and compute::

   y      = sat16(x16 - floor(dc / 2^16 + 1/2))
   dc_new = dc + floor((x16 * 2^16 - dc) / 2^s)

where s is ``dc_shift`` and values below 4 act as 4.
The output uses the estimate from before the sample's own update.
While ``dc_freeze`` is set the estimate holds, and the output is still corrected with the held value.
The estimate is 0 after reset.

The loop is written as dc + ~(dc >>> s) + 16 x 2^(16 - s), plus one when the s bits shifted out of dc are all zero.
The term in x has no fraction to lose, so this equals the floor above exactly and leaves a single carry-propagate adder (behind a carry-save level) in the one-clock recursion.

Power meter
-----------

The meter sums yi^2 + yq^2 over 2^k consecutive output samples, where k is ``power_log2`` clamped to 4..20.
Windows are back to back from the first output after reset.
The k of a window is the one that came with its first sample, so a change takes effect at the next window start.
At the end of a window ``o_power`` is loaded with floor(sum / 2^k) and ``o_power_ready`` pulses for one clock.
``o_power`` holds that value until the next window ends and is 0 after reset.
A square is at most 2^30, so the mean is at most 2^31 and always fits the 32-bit port.
The sum is 52 bits wide.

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
     - floor(dc / 2^16) after the update by the sample on o_data, per rail
   * - o_power, o_power_ready
     - mean power, updated 4 clocks after the last sample of a window left on o_data

The ADC sample of the first clock after reset (time base 0) leaves on ``o_data`` in clock 3, and ``o_valid`` stays high from then until the next reset.
During reset ``o_valid`` and ``o_power_ready`` are low.
Reset clears the estimate, the window count and the running sum.
The control state (valid bits, settings, estimate, window count, running sum, ``o_power``) is reset, and the sample registers are not.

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
     - offsets of 300 and -517 ADC LSB with noise, s stepped through 0..15, then a tone on a new offset
     - exact, and the mean estimate over 2000 samples at s = 7 must lie within 12 of the applied offset (4794 and -8274 against 4800 and -8272)
   * - fe_freeze
     - freeze set while the offset moves, random shift and freeze changes
     - exact
   * - fe_power
     - k set to 0, 4, 5, 7, 10, 3 and 12, then 30 random changes inside windows, then 20 and 31 (clamped to 20)
     - exact, 84 windows
   * - fe_saturation
     - estimate frozen at plus and minus 1500 ADC LSB with full-scale input, then full-scale swings with the loop running
     - exact, 2819 outputs saturated high and 2765 low
   * - fe_reset
     - six resets of 1 to 4 clocks in mid-traffic
     - exact, including the first sample after each reset

These were measured by ``make test`` (tests fe_*).
