module tb;
  import sd_pkg::*;

  localparam int DATA_LATENCY = 3;  // ADC clock to o_data
  localparam int POWER_LATENCY = 7;  // ADC clock of a window's last sample to o_power_ready
  localparam longint WATCHDOG_CLOCKS = 3_000_000;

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
  typedef struct {
    longint due;
    int y[2];
    int dc[2];
  } data_expect_t;

  typedef struct {
    longint due;
    longint power;
  } power_expect_t;

  class fe_model;
    longint dc[2];
    longint sum;
    int count;
    int window_log2;
    data_expect_t data_queue[$];
    power_expect_t power_queue[$];

    function void reset(longint now);
      dc[0] = 0;
      dc[1] = 0;
      sum   = 0;
      count = 0;
      // Results that would leave after the reset edge are lost in the pipeline.
      while (data_queue.size() > 0 && data_queue[$].due > now) void'(data_queue.pop_back());
      while (power_queue.size() > 0 && power_queue[$].due > now) void'(power_queue.pop_back());
    endfunction

    static function int clamp(int value, int low, int high);
      return value < low ? low : value > high ? high : value;
    endfunction

    // One ADC sample presented in clock now, with the settings of that clock.
    function void sample (longint now, int adc[2], fe_cfg_t settings);
      data_expect_t item;
      int shift = clamp(int'(settings.dc_shift), 4, 15);
      item.due = now + DATA_LATENCY;
      for (int r = 0; r < 2; r++) begin
        longint x16 = longint'(adc[r]) * 16;
        longint rounded = (dc[r] + 32768) >>> 16;
        longint y = x16 - rounded;
        item.y[r] = int'(y > 32767 ? 32767 : y < -32768 ? -32768 : y);
        if (!settings.dc_freeze) dc[r] = dc[r] + ((x16 * 65536 - dc[r]) >>> shift);
        item.dc[r] = int'(dc[r] >>> 16);
      end
      data_queue.push_back(item);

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
    real tone_step = 0.013;
    int noise = 0;
    int full_scale_percent = 0;
    int index = 0;

    function int draw(int rail);
      real value = real'(offset[rail]);
      if (amplitude != 0) begin
        real angle = 6.283185307179586 * tone_step * real'(index);
        value += real'(amplitude) * (rail == 0 ? $cos(angle) : $sin(angle));
      end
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

  task automatic drive(int clocks);
    int adc[2];
    for (int i = 0; i < clocks; i++) begin
      adc[0] = stim.draw(0);
      adc[1] = stim.draw(1);
      stim.index++;
      adc_i <= adc_t'(adc[0]);
      adc_q <= adc_t'(adc[1]);
      cfg   <= settings;
      if (!in_reset) model.sample(cycle + 1, adc, settings);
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
    settings.dc_shift   = 4'(shift);
    settings.dc_freeze  = freeze;
    settings.power_log2 = 5'(log2);
  endtask

  // TESTS
  task automatic test_dc();
    int final_dc[2];
    // Convergence from reset at several shifts, including those below 4.
    stim.offset = '{300, -517};
    stim.noise  = 20;
    for (int shift = 0; shift < 16; shift++) begin
      set_cfg(shift, 1'b0, 8);
      drive(shift < 10 ? 600 : 3000);
    end
    // A slow loop must settle on the applied offset: the mean of o_dc over
    // 2000 samples after 2000 samples of settling.
    set_cfg(7, 1'b0, 8);
    drive(2000);
    dc_sum   = '{0, 0};
    dc_count = 0;
    drive(2000);
    for (int r = 0; r < 2; r++) final_dc[r] = int'(dc_sum[r] / dc_count);
    $display("mean DC after settling: %0d %0d for offsets %0d %0d (16-bit scale)", final_dc[0],
             final_dc[1], 16 * stim.offset[0], 16 * stim.offset[1]);
    for (int r = 0; r < 2; r++) begin
      if (final_dc[r] < 16 * stim.offset[r] - 12 || final_dc[r] > 16 * stim.offset[r] + 12)
        fail($sformatf("rail %0d did not settle: %0d", r, final_dc[r]));
    end
    // A tone on top of a changing offset.
    stim.amplitude = 900;
    stim.offset = '{-1000, 640};
    set_cfg(5, 1'b0, 8);
    drive(5000);
  endtask

  task automatic test_freeze();
    stim.offset = '{400, 250};
    stim.noise  = 10;
    set_cfg(4, 1'b0, 6);
    drive(500);
    set_cfg(4, 1'b1, 6);
    stim.offset = '{-600, 900};
    drive(1500);
    for (int i = 0; i < 40; i++) begin
      set_cfg($urandom_range(0, 15), 1'($urandom), 6);
      drive($urandom_range(1, 60));
    end
    set_cfg(6, 1'b0, 6);
    drive(1000);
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
      set_cfg($urandom_range(4, 9), 1'b0, $urandom_range(4, 8));
      drive($urandom_range(100, 1500));
      apply_reset($urandom_range(1, 4));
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
