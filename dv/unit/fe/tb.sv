module tb;
  import sd_pkg::*;

  localparam int DATA_LATENCY = 3;  // ADC clock to o_data
  localparam int POWER_LATENCY = 7;  // ADC clock of a window's last sample to o_power_ready
  localparam longint WATCHDOG_CLOCKS = 6_000_000;
  localparam real TWO_PI = 6.283185307179586;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n;
  adc_t adc_i;
  adc_t adc_q;
  fe_cfg_t cfg;
  logic out_valid;
  cplx_t out_data;
  logic [31:0] out_power;
  logic out_power_ready;
  cplx_t out_dc;

  always #5 clk = ~clk;

  sd_fe dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_adc_i      (adc_i),
      .i_adc_q      (adc_q),
      .i_cfg        (cfg),
      .o_valid      (out_valid),
      .o_data       (out_data),
      .o_power      (out_power),
      .o_power_ready(out_power_ready),
      .o_dc         (out_dc)
  );

  // REFERENCE MODEL
  // Clean parts of one input sample on the 16-bit scale, for the loop measurements
  typedef struct {
    bit  on;
    real x16[2];
    real offset16[2];
    real signal16[2];
    real ideal_removed[2];  // what an ideal one-pole loop subtracts, offset excluded
    real tone_phase;
  } probe_t;

  typedef struct {
    longint due;
    int y[2];
    int dc[2];
    probe_t probe;
  } data_expect_t;

  typedef struct {
    longint due;
    longint power;
  } power_expect_t;

  class fe_model;
    localparam int BLOCK = 256;
    localparam int UPDATE_DELAY = 3;  // block's last sample to the first one it corrects
    longint dc[2];
    longint pending_dc[2];
    longint pending_from;
    bit pending;
    longint block_sum[2];
    int block_count;
    int gear;
    int dwell;
    longint sum;
    int count;
    int window_log2;
    data_expect_t data_queue[$];
    power_expect_t power_queue[$];

    function void reset(longint now);
      dc[0] = 0;
      dc[1] = 0;
      pending = 0;
      block_count = 0;
      gear = 0;
      dwell = 0;
      sum = 0;
      count = 0;
      // Results that would leave after the reset edge are lost in the pipeline.
      while (data_queue.size() > 0 && data_queue[$].due > now) void'(data_queue.pop_back());
      while (power_queue.size() > 0 && power_queue[$].due > now) void'(power_queue.pop_back());
    endfunction

    static function int clamp(int value, int low, int high);
      return value < low ? low : value > high ? high : value;
    endfunction

    // One loop update from a block sum of ADC values
    function void update(longint now, fe_cfg_t settings);
      int target = clamp(int'(settings.dc_shift), 8, 24) - 8;
      int step = gear < target ? gear : target;
      for (int r = 0; r < 2; r++) pending_dc[r] = dc[r] + ((block_sum[r] * 4096 - dc[r]) >>> step);
      pending = 1;
      pending_from = now + UPDATE_DELAY;
      if (gear >= target) begin
        gear  = target;
        dwell = 0;
      end else if (dwell == (1 << gear) - 1) begin
        gear++;
        dwell = 0;
      end else begin
        dwell++;
      end
    endfunction

    // One ADC sample presented in clock now, with the settings of that clock.
    function void sample (longint now, int adc[2], fe_cfg_t settings);
      data_expect_t item;
      if (pending && now >= pending_from) begin
        dc = pending_dc;
        pending = 0;
      end
      item.due = now + DATA_LATENCY;
      for (int r = 0; r < 2; r++) begin
        longint x16 = longint'(adc[r]) * 16;
        longint rounded = (dc[r] + 32768) >>> 16;
        longint y = x16 - rounded;
        item.y[r]  = int'(y > 32767 ? 32767 : y < -32768 ? -32768 : y);
        item.dc[r] = int'(dc[r] >>> 16);
        if (block_count == 0) block_sum[r] = 0;
        block_sum[r] += adc[r];
      end
      data_queue.push_back(item);
      block_count++;
      if (block_count == BLOCK) begin
        block_count = 0;
        if (!settings.dc_freeze) update(now, settings);
      end

      if (count == 0) window_log2 = clamp(int'(settings.power_log2), 4, 20);
      sum += longint'(item.y[0]) * item.y[0] + longint'(item.y[1]) * item.y[1];
      count++;
      if (count == (1 << window_log2)) begin
        power_expect_t result;
        result.due   = now + POWER_LATENCY;
        result.power = sum >> window_log2;
        power_queue.push_back(result);
        sum   = 0;
        count = 0;
      end
    endfunction
  endclass

  // SCOREBOARD
  fe_model model = new();
  longint cycle;
  int errors;
  longint data_checked;
  int windows_checked;
  longint last_power;
  longint dc_sum[2];
  longint dc_count;
  int saturated_high;
  int saturated_low;
  bit reset_released;
  real removed_energy;
  real ideal_energy;
  real mismatch_energy;
  real signal_energy;
  real tone_re;
  real tone_im;
  longint probe_count;

  function automatic void clear_probe();
    removed_energy = 0.0;
    ideal_energy = 0.0;
    mismatch_energy = 0.0;
    signal_energy = 0.0;
    tone_re = 0.0;
    tone_im = 0.0;
    probe_count = 0;
  endfunction

  function automatic void take_probe(probe_t probe, int y[2]);
    real removed[2];
    for (int r = 0; r < 2; r++) begin
      removed[r] = probe.x16[r] - probe.offset16[r] - real'(y[r]);
      removed_energy += removed[r] * removed[r];
      ideal_energy += probe.ideal_removed[r] * probe.ideal_removed[r];
      mismatch_energy += (removed[r] - probe.ideal_removed[r]) ** 2;
      signal_energy += probe.signal16[r] * probe.signal16[r];
    end
    tone_re += real'(y[0]) * $cos(probe.tone_phase) + real'(y[1]) * $sin(probe.tone_phase);
    tone_im += real'(y[1]) * $cos(probe.tone_phase) - real'(y[0]) * $sin(probe.tone_phase);
    probe_count++;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at clock %0d: %s", cycle, message);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    reset_released <= rst_n;
    if (cycle > WATCHDOG_CLOCKS) $fatal(1, "watchdog: %0d clocks", cycle);
  end

  always @(negedge clk) begin
    bit data_due;
    bit power_due;
    data_expect_t item;
    power_expect_t result;
    data_due  = model.data_queue.size() > 0 && model.data_queue[0].due == cycle;
    power_due = model.power_queue.size() > 0 && model.power_queue[0].due == cycle;
    if (!reset_released) begin
      if (out_valid !== 1'b0 || out_power_ready !== 1'b0) fail("output active in reset");
      if (data_due) void'(model.data_queue.pop_front());
      if (power_due) void'(model.power_queue.pop_front());
      last_power = 0;
    end else begin
      if (out_valid !== data_due) fail($sformatf("o_valid %b, expected %b", out_valid, data_due));
      if (data_due) begin
        item = model.data_queue.pop_front();
        if (int'(out_data.re) != item.y[0] || int'(out_data.im) != item.y[1])
          fail($sformatf(
               "o_data %0d %0d, expected %0d %0d",
               int'(out_data.re),
               int'(out_data.im),
               item.y[0],
               item.y[1]
               ));
        if (int'(out_dc.re) != item.dc[0] || int'(out_dc.im) != item.dc[1])
          fail($sformatf(
               "o_dc %0d %0d, expected %0d %0d",
               int'(out_dc.re),
               int'(out_dc.im),
               item.dc[0],
               item.dc[1]
               ));
        data_checked++;
        if (item.probe.on) take_probe(item.probe, '{int'(out_data.re), int'(out_data.im)});
        dc_sum[0] += int'(out_dc.re);
        dc_sum[1] += int'(out_dc.im);
        dc_count++;
        for (int r = 0; r < 2; r++) begin
          if (item.y[r] == 32767) saturated_high++;
          if (item.y[r] == -32768) saturated_low++;
        end
      end
      if (out_power_ready !== power_due)
        fail($sformatf("o_power_ready %b, expected %b", out_power_ready, power_due));
      if (power_due) begin
        result = model.power_queue.pop_front();
        last_power = result.power;
        windows_checked++;
      end
      if (longint'(out_power) != last_power)
        fail($sformatf("o_power %0d, expected %0d", out_power, last_power));
    end
  end

  // DRIVER
  class stimulus;
    int offset[2];
    int amplitude = 0;
    real tone_step = 0.013;  // cycles per sample
    int noise = 0;
    int full_scale_percent = 0;
    int symbol_period = 0;  // samples per QPSK symbol, 0 for none
    int symbol_amplitude = 0;
    int symbol[2];
    longint index = 0;
    real signal[2];
    real tone_phase;

    function int draw(int rail);
      real value = real'(offset[rail]);
      signal[rail] = 0.0;
      tone_phase   = TWO_PI * tone_step * real'(index);
      if (amplitude != 0)
        signal[rail] += real'(amplitude) * (rail == 0 ? $cos(tone_phase) : $sin(tone_phase));
      if (symbol_period != 0) begin
        if (rail == 0 && index % symbol_period == 0) begin
          symbol[0] = $urandom_range(0, 1) ? symbol_amplitude : -symbol_amplitude;
          symbol[1] = $urandom_range(0, 1) ? symbol_amplitude : -symbol_amplitude;
        end
        signal[rail] += real'(symbol[rail]);
      end
      value += signal[rail];
      if (noise != 0) value += real'($urandom_range(0, 2 * noise)) - real'(noise);
      if (full_scale_percent != 0 && $urandom_range(0, 99) < full_scale_percent)
        value = $urandom_range(0, 1) ? 2047.0 : -2048.0;
      if (value > 2047.0) value = 2047.0;
      if (value < -2048.0) value = -2048.0;
      return $rtoi(value < 0.0 ? value - 0.5 : value + 0.5);
    endfunction
  endclass

  stimulus stim = new();
  bit in_reset;  // level being driven on rst_n
  fe_cfg_t settings;  // value being driven on i_cfg
  bit probing;
  real ideal_gain;  // per-sample gain of the ideal loop, 2^-s
  real ideal_dc[2];  // ideal loop estimate, offset excluded
  int corner_shifts[] = '{14, 15};

  task automatic drive(int clocks);
    int adc[2];
    probe_t probe;
    for (int i = 0; i < clocks; i++) begin
      adc[0] = stim.draw(0);
      adc[1] = stim.draw(1);
      stim.index++;
      adc_i <= adc_t'(adc[0]);
      adc_q <= adc_t'(adc[1]);
      cfg   <= settings;
      if (!in_reset) begin
        model.sample(cycle + 1, adc, settings);
        probe.on = probing;
        probe.tone_phase = stim.tone_phase;
        for (int r = 0; r < 2; r++) begin
          probe.x16[r] = 16.0 * real'(adc[r]);
          probe.offset16[r] = 16.0 * real'(stim.offset[r]);
          probe.signal16[r] = 16.0 * stim.signal[r];
          probe.ideal_removed[r] = ideal_dc[r];
          ideal_dc[r] += ideal_gain * (probe.x16[r] - probe.offset16[r] - ideal_dc[r]);
        end
        if (probing) model.data_queue[$].probe = probe;
      end
      @(posedge clk);
    end
  endtask

  task automatic apply_reset(int clocks);
    rst_n <= 1'b0;
    in_reset = 1'b1;
    model.reset(cycle + 1);
    drive(clocks);
    rst_n <= 1'b1;
    in_reset = 1'b0;
  endtask

  task automatic set_cfg(int shift, bit freeze, int log2);
    settings.dc_shift   = 5'(shift);
    settings.dc_freeze  = freeze;
    settings.power_log2 = 5'(log2);
  endtask

  // TESTS
  task automatic test_dc();
    longint mean_dc[2];
    // ADC offsets of 3 and 4 percent of full scale, removed from reset at
    // the reset shift.
    stim.offset = '{61, -82};
    stim.noise  = 20;
    set_cfg(21, 1'b0, 8);
    drive(20000);
    dc_sum   = '{0, 0};
    dc_count = 0;
    drive(4000);
    for (int r = 0; r < 2; r++) mean_dc[r] = dc_sum[r] / dc_count;
    $display("mean DC estimate: %0d %0d for offsets %0d %0d (16-bit scale)", mean_dc[0],
             mean_dc[1], 16 * stim.offset[0], 16 * stim.offset[1]);
    for (int r = 0; r < 2; r++) begin
      if (mean_dc[r] < 16 * stim.offset[r] - 4 || mean_dc[r] > 16 * stim.offset[r] + 4)
        fail($sformatf("rail %0d did not settle: %0d", r, mean_dc[r]));
    end
    // Every setting, including those clamped to 8 and 24
    for (int shift = 0; shift < 32; shift++) begin
      set_cfg(shift, 1'b0, 8);
      drive(600);
    end
    // A tone on top of a changing offset
    stim.amplitude = 900;
    stim.offset = '{-1000, 640};
    set_cfg(12, 1'b0, 8);
    drive(20000);
  endtask

  // Gain of the high-pass for a tone at a multiple of the ideal one-pole
  // corner, measured over whole periods after the loop has settled.
  task automatic measure_tone(int shift, real corner_multiple);
    real alpha = 2.0 ** (-shift);
    real step = corner_multiple * alpha / TWO_PI;
    real omega = TWO_PI * step;
    real ideal;
    real measured;
    int  periods = corner_multiple < 1.0 ? 1 : $rtoi(corner_multiple * 2.0);
    // |1 - z^-1| / |1 - (1 - alpha) z^-1| on the unit circle
    ideal = 20.0 * $log10(
        $sqrt(
            2.0 - 2.0 * $cos(omega)
        ) / $sqrt(
            1.0 + (1.0 - alpha) ** 2 - 2.0 * (1.0 - alpha) * $cos(omega)
        )
    );
    stim.tone_step = step;
    stim.amplitude = 1000;
    drive(5 << shift);
    clear_probe();
    probing = 1'b1;
    drive($rtoi(real'(periods) / step + 0.5));
    probing = 1'b0;
    drive(DATA_LATENCY);
    measured = 20.0 * $log10(
        $sqrt(
            tone_re * tone_re + tone_im * tone_im
        ) / (real'(probe_count) * 16.0 * real'(stim.amplitude))
    );
    $display(
        "tone at %.3f x corner (%.1f Hz at 64 Msps), shift %0d: gain %.3f dB, one-pole %.3f dB",
        corner_multiple, 64.0e6 * step, shift, measured, ideal);
    if (measured < ideal - 0.25 || measured > ideal + 0.25)
      fail($sformatf("tone gain %.3f dB, one-pole loop %.3f dB", measured, ideal));
    stim.amplitude = 0;
  endtask

  task automatic test_corner();
    stim.offset = '{30, -20};
    stim.noise  = 4;
    foreach (corner_shifts[i]) begin
      set_cfg(corner_shifts[i], 1'b0, 10);
      drive((i == 0 ? 20 : 5) << corner_shifts[i]);
      measure_tone(corner_shifts[i], 1.0);
      measure_tone(corner_shifts[i], 8.0);
      measure_tone(corner_shifts[i], 0.25);
    end
  endtask

  // Share of a 0 Hz QPSK signal that the loop removes, against the ideal
  // one-pole loop of the same corner run on the same input.
  task automatic measure_burst(int period, int symbols, real limit);
    real removed;
    real ideal;
    real mismatch;
    stim.symbol_period = period;
    stim.symbol_amplitude = 400;
    stim.index = 0;
    clear_probe();
    probing = 1'b1;
    drive(period * symbols);
    probing = 1'b0;
    stim.symbol_period = 0;
    drive(DATA_LATENCY);
    removed = removed_energy / signal_energy;
    ideal = ideal_energy / signal_energy;
    mismatch = mismatch_energy / ideal_energy;
    $display(
        "%0d symbols at %0d samples per symbol: removed %.3g (%.1f dB), one-pole loop %.3g, mismatch %.3f of it",
        symbols, period, removed, 10.0 * $log10(removed), ideal, mismatch);
    if (removed > limit)
      fail($sformatf("loop removed %.3g of the signal, limit %.3g", removed, limit));
    // The estimate is rounded to the output LSB, which adds 1/12 per rail.
    if (mismatch_energy > 0.05 * ideal_energy + real'(probe_count) / 6.0)
      fail($sformatf("loop differs from the one-pole loop by %.3f", mismatch));
  endtask

  task automatic test_narrowband();
    stim.offset = '{50, -70};
    stim.noise  = 8;
    set_cfg(21, 1'b0, 12);
    // Gears 0 to 12 take 8191 updates of 256 samples.
    drive(8192 * 256 + 1000);
    ideal_gain = 2.0 ** (-21);
    measure_burst(20, 4096, 1.0e-6);
    measure_burst(320, 2048, 1.0e-4);
  endtask

  task automatic test_freeze();
    stim.offset = '{400, 250};
    stim.noise  = 10;
    set_cfg(8, 1'b0, 6);
    drive(1000);
    set_cfg(8, 1'b1, 6);
    stim.offset = '{-600, 900};
    drive(1500);
    for (int i = 0; i < 60; i++) begin
      set_cfg($urandom_range(0, 31), 1'($urandom), 6);
      drive($urandom_range(1, 600));
    end
    set_cfg(9, 1'b0, 6);
    drive(3000);
  endtask

  task automatic test_power();
    int settings[] = '{0, 4, 5, 7, 10, 3, 12};
    stim.offset = '{0, 0};
    stim.noise = 1500;
    stim.amplitude = 300;
    foreach (settings[i]) begin
      set_cfg(8, 1'b0, settings[i]);
      drive(3 * (1 << (settings[i] < 4 ? 4 : settings[i])) + 17);
    end
    // Changes inside a window take effect at the next window start.
    for (int i = 0; i < 30; i++) begin
      set_cfg(8, 1'b0, $urandom_range(0, 9));
      drive($urandom_range(1, 200));
    end
    // The longest window, once set directly and once through the clamp.
    set_cfg(8, 1'b0, 20);
    drive(1 << 20);
    set_cfg(8, 1'b0, 31);
    drive((1 << 20) + 100);
  endtask

  task automatic test_saturation();
    // Drive the estimate to a large offset, freeze it, then swing the input full scale.
    stim.offset = '{1500, -1500};
    stim.noise  = 0;
    set_cfg(4, 1'b0, 4);
    drive(800);
    set_cfg(4, 1'b1, 4);
    stim.offset = '{0, 0};
    stim.full_scale_percent = 100;
    drive(2000);
    stim.full_scale_percent = 0;
    stim.offset = '{-1500, 1500};
    set_cfg(4, 1'b0, 4);
    drive(800);
    set_cfg(4, 1'b1, 4);
    stim.full_scale_percent = 100;
    drive(2000);
    // Full-scale swings with the loop running.
    set_cfg(4, 1'b0, 10);
    stim.full_scale_percent = 50;
    stim.offset = '{0, 0};
    drive(3000);
    drive(DATA_LATENCY);
    $display("saturated outputs: %0d high, %0d low", saturated_high, saturated_low);
    if (saturated_high < 1000 || saturated_low < 1000) fail("saturation not reached on both sides");
  endtask

  task automatic test_reset();
    stim.offset = '{700, -300};
    stim.noise = 200;
    stim.amplitude = 500;
    for (int i = 0; i < 6; i++) begin
      set_cfg($urandom_range(0, 31), 1'b0, $urandom_range(4, 8));
      drive($urandom_range(100, 5000));
      apply_reset($urandom_range(1, 4));
    end
    // Resets with a loop update in flight, 0 to 3 clocks after a block's last sample
    for (int lag = 0; lag < 4; lag++) begin
      set_cfg(8 + lag, 1'b0, 6);
      drive(3 * 256);
      drive(256 - model.block_count + lag);
      apply_reset(1);
    end
    drive(2000);
  endtask

  initial begin
    string name;
    cycle = 0;
    errors = 0;
    rst_n = 1'b0;
    adc_i = '0;
    adc_q = '0;
    cfg = '0;
    settings = '0;
    if (!$value$plusargs("test=%s", name)) $fatal(1, "no +test given");
    @(posedge clk);
    apply_reset(4);
    case (name)
      "dc": test_dc();
      "freeze": test_freeze();
      "power": test_power();
      "saturation": test_saturation();
      "corner": test_corner();
      "narrowband": test_narrowband();
      "reset": test_reset();
      default: $fatal(1, "unknown test %s", name);
    endcase
    drive(20);
    if (data_checked == 0) fail("no output checked");
    $display("test %s: %0d samples and %0d power windows checked", name, data_checked,
             windows_checked);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
