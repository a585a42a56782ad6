module tb;
  import sd_pkg::*;
  import sd_tb_math_pkg::*;

  localparam int unsigned LATENCY_AFTER_LAST = 16;  // clocks from input 8n + slot + 7 to the output
  localparam int unsigned FIRST_FRAME = 24;
  localparam int unsigned WATCHDOG_CLOCKS = 200_000;
  localparam real FS_MHZ = 64.0;
  localparam real PI = 3.14159265358979323846;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n;
  logic in_valid;
  cplx_t in_data;
  chan_item_t [NUM_LANES-1:0] lane;

  always #5 clk = ~clk;

  sd_chan dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_data (in_data),
      .o_lane (lane)
  );

  // STIMULUS
  class tone_t;
    real freq_mhz;
    real amplitude;
    real phase;
    function new(real freq_mhz, real amplitude, real phase);
      this.freq_mhz = freq_mhz;
      this.amplitude = amplitude;
      this.phase = phase;
    endfunction
  endclass

  class stimulus;
    string name;
    int samples = 2400;
    tone_t tones[$];
    real noise_rms = 0.0;
    real square_amplitude = 0.0;
    real square_mhz = 0.0;
    int idle_percent = 0;  // share of clocks with i_valid low
    int reset_at = -1;  // input index at which reset hits, -1 for none

    function automatic void add_tone(real freq_mhz, real amplitude);
      tone_t tone = new(freq_mhz, amplitude, 2.0 * PI * uniform());
      tones.push_back(tone);
    endfunction

    function automatic sample_t clip(real value);
      int rounded;
      if (value > 32767.0) rounded = 32767;
      else if (value < -32768.0) rounded = -32768;
      else rounded = $rtoi(value < 0.0 ? value - 0.5 : value + 0.5);
      return sample_t'(rounded);
    endfunction

    function automatic cplx_t sample (int index);
      real   re = 0.0;
      real   im = 0.0;
      cplx_t value;
      foreach (tones[t]) begin
        real angle = 2.0 * PI * tones[t].freq_mhz / FS_MHZ * real'(index) + tones[t].phase;
        re += tones[t].amplitude * $cos(angle);
        im += tones[t].amplitude * $sin(angle);
      end
      if (noise_rms > 0.0) begin
        re += noise_rms * gauss();
        im += noise_rms * gauss();
      end
      if (square_amplitude > 0.0) begin
        real angle = 2.0 * PI * square_mhz / FS_MHZ * real'(index);
        re += ($cos(angle) >= 0.0) ? square_amplitude : -square_amplitude;
        im += ($sin(angle) >= 0.0) ? square_amplitude : -square_amplitude;
      end
      value.re = clip(re);
      value.im = clip(im);
      return value;
    endfunction
  endclass

  function automatic real channel_mhz(int channel);
    return (channel <= 7) ? 4.0 * channel : 4.0 * (channel - 16);
  endfunction

  function automatic stimulus build(string name);
    stimulus stim = new();
    stim.name = name;
    case (name)
      "tones": begin
        for (int k = 0; k < 16; k++) begin
          if (k != UNUSED_CARRIER) stim.add_tone(channel_mhz(k) + 4.0 * (uniform() - 0.5), 2000.0);
        end
      end
      "edges_up", "edges_down": begin
        for (int k = 0; k < 16; k++) begin
          if (k != UNUSED_CARRIER)
            stim.add_tone(channel_mhz(k) + (name == "edges_up" ? 2.4 : -2.4), 2000.0);
        end
      end
      "nyquist": begin
        stim.add_tone(32.0, 20000.0);
        stim.add_tone(30.0, 4000.0);
      end
      "noise": stim.noise_rms = 6000.0;
      "bias": begin
        stim.noise_rms = 3000.0;
        stim.samples   = 4800;
      end
      "full_scale": stim.add_tone(channel_mhz(5) + 1.0, 32767.0);
      "saturate": begin
        stim.square_amplitude = 32767.0;
        stim.square_mhz = channel_mhz(3) + 0.5;
      end
      "small": begin
        for (int k = 0; k < 16; k++) begin
          if (k != UNUSED_CARRIER) stim.add_tone(channel_mhz(k) + 4.0 * (uniform() - 0.5), 1036.0);
        end
      end
      "stopband": stim.add_tone(channel_mhz(2) + 5.6, 30000.0);
      "gaps": begin
        for (int k = 0; k < 16; k++) begin
          if (k != UNUSED_CARRIER) stim.add_tone(channel_mhz(k) + 4.0 * (uniform() - 0.5), 2000.0);
        end
        stim.idle_percent = 30;
      end
      "reset": begin
        for (int k = 0; k < 16; k++) begin
          if (k != UNUSED_CARRIER) stim.add_tone(channel_mhz(k) + 4.0 * (uniform() - 0.5), 2000.0);
        end
        stim.reset_at = 1203;
      end
      default: $fatal(1, "unknown stimulus %s", name);
    endcase
    return stim;
  endfunction

  // SCOREBOARD
  // Input clocks are kept per segment. Output slot s of frame n is due 16
  // clocks after input 8n + s + 7 was presented, lane 0 with channel
  // bitrev(s) and lane 1 with bitrev(s) + 8 except in slot 0.
  int cycle;
  int segment_start;
  int input_cycle[$];
  int errors;
  int outputs_seen;
  int in_file;
  int out_file;
  int seg_file;
  bit checking;

  function automatic int bitrev3(int value);
    return ((value & 1) << 2) | (value & 2) | ((value >> 2) & 1);
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at clock %0d: %s", cycle, message);
  endfunction

  // Reset is synchronous, so outputs follow the level seen at the last edge.
  bit reset_released;

  always @(posedge clk) begin
    reset_released <= rst_n;
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) $fatal(1, "watchdog: %0d clocks", cycle);
  end

  // Compare what leaves in this clock with what the input history predicts.
  always @(negedge clk) begin
    int rel;
    int item;
    int channel;
    bit due;
    int due_slot;
    int due_frame;
    if (checking) begin
      rel = cycle - segment_start;
      due = 1'b0;
      due_slot = 0;
      due_frame = 0;
      // Find the input whose presentation makes an output due now.
      for (
          int back = input_cycle.size() - 1; back >= 0 && back >= input_cycle.size() - 64; back--
      ) begin
        if (input_cycle[back] + LATENCY_AFTER_LAST == rel) begin
          item = back - 7;
          if (item >= 0) begin
            due_slot = item % 8;
            due_frame = item / 8;
            due = due_frame >= FIRST_FRAME;
          end
          break;
        end
      end
      if (!reset_released) due = 1'b0;
      if (lane[0].valid !== due)
        fail($sformatf("lane 0 valid %b, expected %b", lane[0].valid, due));
      if (due) begin
        channel = bitrev3(due_slot);
        if (lane[0].channel !== LANE_CH_W'(channel))
          fail($sformatf("lane 0 channel %0d, expected %0d", lane[0].channel, channel));
        if (lane[1].valid !== (channel != 0))
          fail($sformatf("lane 1 valid %b in slot %0d", lane[1].valid, due_slot));
        if (lane[1].valid && lane[1].channel !== LANE_CH_W'(channel))
          fail($sformatf("lane 1 channel %0d, expected %0d", lane[1].channel, channel));
        $fdisplay(out_file, "%0d %0d %0d %0d %0d %0d %0d", due_frame, 0, channel,
                  int'(lane[0].data.re), int'(lane[0].data.im), rel, due_slot);
        if (channel != 0)
          $fdisplay(
              out_file,
              "%0d %0d %0d %0d %0d %0d %0d",
              due_frame,
              1,
              channel + 8,
              int'(lane[1].data.re),
              int'(lane[1].data.im),
              rel,
              due_slot
          );
        outputs_seen++;
      end else if (lane[1].valid !== 1'b0) begin
        fail("lane 1 valid outside a due slot");
      end
    end
  end

  // DRIVER
  task automatic open_segment(string name);
    in_file  = $fopen({name, ".in"}, "w");
    out_file = $fopen({name, ".out"}, "w");
    $fdisplay(seg_file, "%s", name);
    input_cycle.delete();
    segment_start = cycle + 1;
  endtask

  task automatic close_segment();
    $fclose(in_file);
    $fclose(out_file);
  endtask

  task automatic reset_dut(int clocks, bit close_first);
    checking = 1'b1;
    rst_n <= 1'b0;
    for (int i = 0; i < clocks; i++) begin
      // Inputs during reset must not count as samples.
      in_valid <= 1'($urandom);
      in_data  <= cplx_t'($urandom);
      @(posedge clk);
      if (i == 0 && close_first) close_segment();
    end
    rst_n <= 1'b1;
    in_valid <= 1'b0;
  endtask

  task automatic run(stimulus stim);
    int index = 0;
    int segment = 0;
    cplx_t value;
    reset_dut(5, 1'b0);
    open_segment(stim.name);
    while (index < stim.samples) begin
      if (stim.reset_at == index && segment == 0) begin
        segment++;
        reset_dut(3 + $urandom_range(0, 5), 1'b1);
        open_segment($sformatf("%s_after", stim.name));
      end
      if (stim.idle_percent > 0 && $urandom_range(0, 99) < stim.idle_percent) begin
        in_valid <= 1'b0;
        in_data  <= cplx_t'($urandom);
      end else begin
        value = stim.sample(index);
        in_valid <= 1'b1;
        in_data  <= value;
        $fdisplay(in_file, "%0d %0d %0d", input_cycle.size(), int'(value.re), int'(value.im));
        input_cycle.push_back(cycle + 1 - segment_start);
        index++;
      end
      @(posedge clk);
    end
    in_valid <= 1'b0;
    repeat (40) @(posedge clk);
    close_segment();
  endtask

  initial begin
    string   name;
    stimulus stim;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    cycle = 0;
    errors = 0;
    checking = 1'b0;
    if (!$value$plusargs("stim=%s", name)) $fatal(1, "no +stim given");
    seg_file = $fopen("segments.txt", "w");
    stim = build(name);
    @(posedge clk);
    run(stim);
    $fclose(seg_file);
    if (outputs_seen == 0) fail("no output seen");
    $display("stimulus %s: %0d output slots checked for timing and order", name, outputs_seen);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
