// Unit testbench of sd_tune: drives a lane, logs inputs and outputs for check.py.
module tb;

  import sd_pkg::*;
  import tb_pkg::*;

  localparam int unsigned WATCHDOG_DEFAULT = 400_000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;
  chan_item_t chan;
  open_req_t open;
  logic [LANE_CHANNELS-1:0] feed;
  logic [LANE_CHANNELS-1:0] active;
  tune_item_t item;
  burst_desc_t desc;

  always #5 clk = !clk;

  sd_tune #(
      .LANE(0)
  ) u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_chan  (chan),
      .i_open  (open),
      .i_feed  (feed),
      .i_active(active),
      .o_item  (item),
      .o_desc  (desc)
  );

  // ---------------------------------------------------------------------------
  // STIMULUS STATE
  // ---------------------------------------------------------------------------
  tone_source source[LANE_CHANNELS];
  desc_gen descs;
  longint unsigned sample_count[LANE_CHANNELS];
  int align;
  bit bit_reversed;  // channel order of sd_chan's FFT output
  int unsigned cycle;  // clocks since reset release
  longint unsigned total_cycles;
  int unsigned watchdog;
  int log_fd;
  int errors;
  string case_name;

  logic [LANE_CHANNELS-1:0] feed_next;
  logic [LANE_CHANNELS-1:0] active_next;
  open_req_t open_queue[$];
  burst_desc_t expect_desc[LANE_CHANNELS][$];
  logic expect_cold[LANE_CHANNELS][$];
  int unsigned opens_out[LANE_CHANNELS];
  longint unsigned mark_taken[LANE_CHANNELS];  // cycle of the marked sample
  bit mark_pending[LANE_CHANNELS];
  int mark_decim[LANE_CHANNELS];
  // A request marks the first sample taken at or after its arming clock, and
  // a cold one stops the channel's intake until then.
  bit mark_waiting[LANE_CHANNELS];
  longint unsigned mark_arm[LANE_CHANNELS];
  longint unsigned mark_request[LANE_CHANNELS];
  open_req_t mark_req[LANE_CHANNELS];
  longint unsigned marker_latency[5];
  int unsigned items_out[LANE_CHANNELS];

  // ---------------------------------------------------------------------------
  // DRIVER AND LOG
  // ---------------------------------------------------------------------------
  // Everything is driven at the falling edge in one process, so the log holds
  // a sample taken in the clock of a request before that request.
  always @(negedge clk) begin
    int channel;
    total_cycles++;
    if (total_cycles > watchdog) begin
      $display("TEST FAILED: watchdog after %0d cycles", total_cycles);
      $fatal(1);
    end

    feed   <= rst_n ? feed_next : '0;
    active <= rst_n ? active_next : '0;

    channel = channel_at(cycle);
    chan.valid <= 1'b1;
    chan.channel <= LANE_CH_W'(channel);
    chan.data <= source[channel].sample(sample_count[channel]);
    if (rst_n && feed_next[channel] && active_next[channel]) begin
      cplx_t value;
      bit held;
      held = 1'b0;
      if (mark_waiting[channel]) begin
        if (cycle >= mark_arm[channel]) begin
          mark_waiting[channel] = 1'b0;
          mark_pending[channel] = 1'b1;
          $fdisplay(log_fd, "O %0d %0d %0d %0d", mark_req[channel].desc.carrier,
                    mark_req[channel].cold, decim_of(mark_req[channel].desc.cfg.sym_period),
                    $signed(mark_req[channel].desc.cfg.nco_freq));
        end else if (mark_req[channel].cold && cycle > mark_request[channel]) begin
          held = 1'b1;
        end
      end
      if (!held) begin
        if (mark_pending[channel]) begin
          mark_taken[channel]   = total_cycles;
          mark_pending[channel] = 1'b0;
        end
        value = source[channel].sample(sample_count[channel]);
        $fdisplay(log_fd, "I %0d %0d %0d", channel, int'(value.re), int'(value.im));
      end
    end
    sample_count[channel]++;

    if (rst_n && open_queue.size() > 0) begin
      open_req_t request;
      request = open_queue.pop_front();
      open <= request;
      expect_desc[request.desc.carrier[LANE_CH_W-1:0]].push_back(request.desc);
      expect_cold[request.desc.carrier[LANE_CH_W-1:0]].push_back(request.cold);
      mark_waiting[request.desc.carrier[LANE_CH_W-1:0]] = 1'b1;
      mark_request[request.desc.carrier[LANE_CH_W-1:0]] = cycle;
      mark_arm[request.desc.carrier[LANE_CH_W-1:0]] =
          cycle + mark_delay(request.desc.carrier[LANE_CH_W-1:0],
                             int'(decim_of(request.desc.cfg.sym_period))) - request.late;
      mark_req[request.desc.carrier[LANE_CH_W-1:0]] = request;
      mark_decim[request.desc.carrier[LANE_CH_W-1:0]] = int'(decim_of(request.desc.cfg.sym_period));
    end else begin
      open.valid <= 1'b0;
    end
    if (rst_n) cycle++;
  end

  // Output monitor
  always @(negedge clk) begin
    if (rst_n && item.valid) begin
      int channel;
      channel = int'(item.carrier[LANE_CH_W-1:0]);
      items_out[channel]++;
      $fdisplay(log_fd, "Y %0d %0d %0d %0d %0d", channel, item.open, item.cold, int'(item.data.re),
                int'(item.data.im));
      if (item.carrier[CARRIER_W-1] !== 1'b0) begin
        $display("ERROR: item for carrier %0d outside lane 0", item.carrier);
        errors++;
      end
      if (!item.open && item.cold) begin
        $display("ERROR: cold without open on carrier %0d", channel);
        errors++;
      end
      if (item.open) begin
        opens_out[channel]++;
        if (total_cycles - mark_taken[channel] > marker_latency[mark_decim[channel]]) begin
          marker_latency[mark_decim[channel]] = total_cycles - mark_taken[channel];
        end
        if (expect_desc[channel].size() == 0) begin
          $display("ERROR: unexpected opening marker on carrier %0d", channel);
          errors++;
        end else begin
          burst_desc_t want;
          logic want_cold;
          want = marker_desc(expect_desc[channel].pop_front());
          want_cold = expect_cold[channel].pop_front();
          if (desc !== want) begin
            $display("ERROR: descriptor mismatch on carrier %0d: %h, expected %h", channel, desc,
                     want);
            errors++;
          end
          if (item.cold !== want_cold) begin
            $display("ERROR: cold flag %0d on carrier %0d, expected %0d", item.cold, channel,
                     want_cold);
            errors++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COVERAGE
  // ---------------------------------------------------------------------------
  // State paths taken by the blocks of each halfband stage
  int unsigned cover_cont[4];
  int unsigned cover_reuse[4];
  int unsigned cover_read[4];
  int unsigned cover_init[4];
  int unsigned cover_out_peak;

  for (genvar s = 0; s < 4; s++) begin : g_cover
    always @(posedge clk) begin
      if (rst_n && u_dut.g_stage[s].u_stage.rp == 3'd1 && u_dut.g_stage[s].u_stage.load_r.valid) begin
        if (u_dut.g_stage[s].u_stage.load_r.init) cover_init[s]++;
        else if (u_dut.g_stage[s].u_stage.cont_new) cover_cont[s]++;
        else if (u_dut.g_stage[s].u_stage.reuse_new) cover_reuse[s]++;
        else cover_read[s]++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_dut.out_count_r > cover_out_peak) cover_out_peak = u_dut.out_count_r;
  end

  // Clocks from block completion until its half is free again
  longint unsigned busy_since[LANE_CHANNELS][2];
  longint unsigned cover_busy_peak;

  always @(posedge clk) begin
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      for (int h = 0; h < 2; h++) begin
        if (u_dut.u_collect.busy_nxt[c][h] && !u_dut.u_collect.busy_r[c][h]) begin
          busy_since[c][h] = total_cycles;
        end
        if (!u_dut.u_collect.busy_nxt[c][h] && u_dut.u_collect.busy_r[c][h] && rst_n
            && total_cycles - busy_since[c][h] > cover_busy_peak) begin
          cover_busy_peak = total_cycles - busy_since[c][h];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SCENARIO HELPERS
  // ---------------------------------------------------------------------------
  task automatic wait_clocks(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Wait until the given channel's sample is the next one driven
  function automatic int channel_at(input int unsigned at);
    int channel;
    channel = (int'(at) + align) % LANE_CHANNELS;
    if (bit_reversed) channel = {channel[0], channel[1], channel[2]};
    return channel;
  endfunction

  task automatic wait_channel(input int channel);
    do @(posedge clk); while (channel_at(cycle) != channel);
  endtask

  task automatic request(input int channel, input bit cold, input int decim, input real freq_hz,
                         input int late = 0);
    open_req_t req;
    req.valid = 1'b1;
    req.cold  = cold;
    req.late  = OPEN_LATE_W'(late);
    req.desc  = descs.make(carrier_t'(channel), decim, freq_hz);
    open_queue.push_back(req);
  endtask

  task automatic start_carrier(input int channel, input int decim, input real freq_hz);
    request(channel, 1'b1, decim, freq_hz);
    wait_clocks(2);
    active_next[channel] = 1'b1;
    feed_next[channel]   = 1'b1;
  endtask

  task automatic stop_carrier(input int channel);
    feed_next[channel]   = 1'b0;
    active_next[channel] = 1'b0;
  endtask

  // Tones inside the carrier's passband plus one outside it
  task automatic carrier_tones(input int channel, input int decim, input real freq_hz);
    real band;
    band = 0.27 * CHANNEL_RATE / real'(1 << decim);
    source[channel].clear();
    source[channel].add(freq_hz + 0.4 * band * (real'($urandom_range(0, 200)) / 100.0 - 1.0),
                        9000.0);
    source[channel].add(freq_hz - 0.3 * band, 4000.0);
    source[channel].add(-freq_hz + 0.7 * (real'($urandom_range(0, 100)) / 100.0) * 2.0e6, 2000.0);
  endtask

  function automatic real random_freq();
    return (real'($urandom_range(0, 3600)) - 1800.0) * 1.0e3;
  endfunction

  // Clocks from the opening instant to the first clock whose sample carries
  // it, from the sd_chan timing: a channel sample leaves 121.5 + slot clocks
  // after its signal instant, the opening time is truncated to a clock, and
  // the halfband cascade moves a cold mark back by 0, 0, 2, 2 and 10 channel
  // samples, which the rate offset centres. A request presented late clocks
  // after the opening instant arms that much sooner.
  function automatic int mark_delay(input int channel, input int decim);
    int slot  [8] = '{0, 4, 2, 6, 1, 5, 3, 7};
    int offset[5] = '{-4, -4, 12, 12, 76};
    return 122 + offset[decim] + slot[channel];
  endfunction

  function automatic int random_decim();
    return int'($urandom_range(0, 4));
  endfunction

  task automatic do_reset(input int unsigned length);
    @(posedge clk);
    rst_n <= 1'b0;
    feed_next   = '0;
    active_next = '0;
    open_queue.delete();
    $fdisplay(log_fd, "R");
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      expect_desc[c].delete();
      expect_cold[c].delete();
      mark_pending[c] = 1'b0;
      mark_waiting[c] = 1'b0;
    end
    wait_clocks(length);
    cycle = 0;
    rst_n <= 1'b1;
  endtask

  task automatic flush();
    feed_next = '0;
    wait_clocks(600);
  endtask

  // ---------------------------------------------------------------------------
  // CASES
  // ---------------------------------------------------------------------------
  // One carrier at one rate, with a warm opening in the middle
  task automatic case_rate(input int decim);
    real freq;
    freq = random_freq();
    carrier_tones(2, decim, freq);
    start_carrier(2, decim, freq);
    wait_clocks(30_000 + 6_000 * (1 << decim));
    request(2, 1'b0, decim, freq);
    wait_clocks(20_000 + 4_000 * (1 << decim));
  endtask

  // Carrier 0 at d = 0 and carrier 1 at d = 4 in one lane
  task automatic case_mixed();
    real freq[2];
    freq[0] = random_freq();
    freq[1] = random_freq();
    carrier_tones(0, 0, freq[0]);
    carrier_tones(1, 4, freq[1]);
    start_carrier(0, 0, freq[0]);
    start_carrier(1, 4, freq[1]);
    wait_clocks(90_000);
    request(0, 1'b0, 0, freq[0]);
    request(1, 1'b0, 4, freq[1]);
    wait_clocks(40_000);
  endtask

  // All eight carriers, at d = 0 or at every rate
  task automatic case_full(input bit random_rates);
    int  decim[LANE_CHANNELS];
    real freq [LANE_CHANNELS];
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      decim[c] = random_rates ? c % 5 : 0;
      freq[c]  = random_freq();
      carrier_tones(c, decim[c], freq[c]);
    end
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      request(c, 1'b1, decim[c], freq[c]);
    end
    wait_clocks(LANE_CHANNELS + 2);
    feed_next   = '1;
    active_next = '1;
    wait_clocks(40_000);
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      wait_clocks(int'($urandom_range(0, 9)));
      request(c, 1'b0, decim[c], freq[c]);
    end
    wait_clocks(40_000);
  endtask

  // Blocks of one carrier in adjacent slots (continue) and two slots apart
  // (swap buffer reuse). Feeds change on block boundaries.
  task automatic case_back_to_back();
    int  decim[LANE_CHANNELS];
    real freq [LANE_CHANNELS];
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      decim[c] = (c >= 6) ? c - 3 : random_decim();
      freq[c]  = random_freq();
      carrier_tones(c, decim[c], freq[c]);
      request(c, 1'b1, decim[c], freq[c]);
    end
    wait_clocks(LANE_CHANNELS + 2);
    active_next = '1;
    for (int round = 0; round < 3; round++) begin
      // All eight for one block, then channels 6 and 7 alone for eight blocks
      wait_channel(0);
      feed_next = '1;
      wait_clocks(56);
      wait_channel(0);
      feed_next[5:0] = '0;
      wait_clocks(64 * 8 - 8);
      // All eight for one block, then channel 7 alone for eight blocks
      wait_channel(0);
      feed_next = '1;
      wait_clocks(56);
      wait_channel(0);
      feed_next[6:0] = '0;
      wait_clocks(64 * 8 - 8);
    end
    wait_channel(0);
    feed_next = '1;
    wait_clocks(30_000);
  endtask

  // All eight carriers due in one clock and presented one per clock, as the
  // second lane sees them behind seven first-lane openings, then warm
  // openings due together with one far behind its instant.
  task automatic case_late();
    int  decim[LANE_CHANNELS];
    real freq [LANE_CHANNELS];
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      decim[c] = c % 5;
      freq[c]  = random_freq();
      carrier_tones(c, decim[c], freq[c]);
    end
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      request(c, 1'b1, decim[c], freq[c], LANE_CHANNELS - 1 + c);
    end
    wait_clocks(LANE_CHANNELS + 2);
    feed_next   = '1;
    active_next = '1;
    wait_clocks(40_000);
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      request(c, 1'b0, decim[c], freq[c], (c == 3) ? 62 : c);
    end
    wait_clocks(40_000);
  endtask

  // Warm openings at random points inside blocks, every rate
  task automatic case_open_mid();
    real freq[LANE_CHANNELS];
    for (int c = 0; c < 5; c++) begin
      freq[c] = random_freq();
      carrier_tones(c, c, freq[c]);
      start_carrier(c, c, freq[c]);
    end
    for (int k = 0; k < 12; k++) begin
      int c;
      wait_clocks(4_000 + $urandom_range(0, 999));
      c = int'($urandom_range(0, 4));
      if (expect_desc[c].size() == 0) request(c, 1'b0, c, freq[c]);
    end
    wait_clocks(20_000);
  endtask

  // Warm opening with a running NCO, then a cold restart of the same carrier
  task automatic case_warm_cold(input bit cold);
    real freq;
    freq = 1.37e6;
    carrier_tones(5, 2, freq);
    start_carrier(5, 2, freq);
    wait_clocks(15_000);
    request(5, 1'b0, 2, freq);
    wait_clocks(15_000);
    if (cold) begin
      // Stop in the middle of a block, so a partial block is dropped
      wait_clocks(8 * 3);
      stop_carrier(5);
      wait_clocks(3_000);
      freq = -0.61e6;
      carrier_tones(5, 1, freq);
      start_carrier(5, 1, freq);
      wait_clocks(20_000);
      stop_carrier(5);
      wait_clocks(2_000 + 8 * 5);
      start_carrier(5, 3, freq);
      wait_clocks(40_000);
    end
  endtask

  // Feed bits dropping and rising at random, active held
  task automatic case_feed_toggle();
    real freq [LANE_CHANNELS];
    int  decim[LANE_CHANNELS];
    for (int c = 0; c < 4; c++) begin
      decim[c] = c + 1;
      freq[c]  = random_freq();
      carrier_tones(c, decim[c], freq[c]);
      start_carrier(c, decim[c], freq[c]);
    end
    for (int k = 0; k < 60; k++) begin
      int c;
      wait_clocks(500 + $urandom_range(0, 1500));
      c = int'($urandom_range(0, 3));
      feed_next[c] = !feed_next[c];
    end
    feed_next[3:0] = '1;
    wait_clocks(20_000);
  endtask

  // Reset in mid-traffic, traffic again from the first clock after reset
  task automatic case_reset();
    for (int pass = 0; pass < 3; pass++) begin
      int  decim[LANE_CHANNELS];
      real freq [LANE_CHANNELS];
      for (int c = 0; c < LANE_CHANNELS; c++) begin
        decim[c] = random_decim();
        freq[c]  = random_freq();
        carrier_tones(c, decim[c], freq[c]);
        request(c, 1'b1, decim[c], freq[c]);
      end
      wait_clocks(1);
      feed_next   = '1;
      active_next = '1;
      wait_clocks(12_000 + $urandom_range(0, 4000));
      do_reset(3 + $urandom_range(0, 20));
    end
    for (int c = 0; c < 3; c++) begin
      carrier_tones(c, 1, 0.2e6);
      request(c, 1'b1, 1, 0.2e6);
    end
    active_next[2:0] = '1;
    feed_next[2:0]   = '1;
    wait_clocks(20_000);
  endtask

  // Tones on the bands that fold onto the carrier band, and one in it
  task automatic case_alias(input int decim);
    real tones[LANE_CHANNELS];
    if (decim == 1) tones = '{0.5e6, 2.92e6, 3.2e6, 3.5e6, 3.95e6, -2.92e6, -3.3e6, -3.7e6};
    else tones = '{0.05e6, 0.365e6, 0.635e6, 0.9e6, 1.1e6, 1.635e6, 2.5e6, -0.4e6};
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      source[c].clear();
      source[c].add(tones[c], 20000.0);
      $fdisplay(log_fd, "P alias %0d %0d %f 20000", c, decim, tones[c]);
      request(c, 1'b1, decim, 0.0);
    end
    wait_clocks(LANE_CHANNELS + 2);
    feed_next   = '1;
    active_next = '1;
    wait_clocks((decim == 1) ? 40_000 : 120_000);
  endtask

  // Constant input, so the output of each carrier is its NCO at 16 bits
  task automatic case_nco();
    real freqs[4] = '{0.3141592e6, -1.7320508e6, 1.99e6, -0.0123e6};
    for (int c = 0; c < 4; c++) begin
      source[c].clear();
      source[c].add(0.0, 30000.0);
      source[c].phase[0] = 0.0;
      $fdisplay(log_fd, "P nco %0d %f 30000", c, freqs[c]);
      request(c, 1'b1, 0, freqs[c]);
    end
    wait_clocks(6);
    feed_next[3:0]   = '1;
    active_next[3:0] = '1;
    wait_clocks(70_000);
  endtask

  // Random rates, openings, feed drops, cold restarts
  task automatic case_random();
    int  decim[LANE_CHANNELS];
    real freq [LANE_CHANNELS];
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      decim[c] = random_decim();
      freq[c]  = random_freq();
      carrier_tones(c, decim[c], freq[c]);
      start_carrier(c, decim[c], freq[c]);
    end
    for (int k = 0; k < 150; k++) begin
      int c;
      wait_clocks(400 + $urandom_range(0, 1600));
      c = int'($urandom_range(0, LANE_CHANNELS - 1));
      case ($urandom_range(
          0, 3
      ))
        0: if (expect_desc[c].size() == 0 && active_next[c]) request(c, 1'b0, decim[c], freq[c]);
        1: if (active_next[c]) feed_next[c] = !feed_next[c];
        2: begin
          // A carrier stops only after its last marker has left, as the
          // feed of an opened burst outlasts the tuner delay.
          if (active_next[c] && expect_desc[c].size() == 0) begin
            stop_carrier(c);
          end else if (!active_next[c]) begin
            decim[c] = random_decim();
            freq[c]  = random_freq();
            carrier_tones(c, decim[c], freq[c]);
            start_carrier(c, decim[c], freq[c]);
          end
        end
        default: ;
      endcase
    end
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      if (active_next[c]) feed_next[c] = 1'b1;
    end
    wait_clocks(20_000);
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    int decim;
    string log_name;
    if (!$value$plusargs("case=%s", case_name)) case_name = "rate";
    if (!$value$plusargs("decim=%d", decim)) decim = 0;
    if (!$value$plusargs("align=%d", align)) align = 1;
    bit_reversed = $test$plusargs("bit_reversed");
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = WATCHDOG_DEFAULT;
    descs = new();
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      source[c] = new();
      source[c].add(0.1e6 * real'(c), 1000.0);
    end
    log_fd = $fopen("tune_log.txt", "w");
    $fdisplay(log_fd, "C %s %0d", case_name, decim);

    rst_n = 1'b0;
    feed_next = '0;
    active_next = '0;
    feed = '0;
    active = '0;
    open = '0;
    chan = '0;
    cycle = 0;
    wait_clocks(5);
    @(posedge clk);
    rst_n <= 1'b1;
    wait_clocks(3);

    case (case_name)
      "rate": case_rate(decim);
      "mixed": case_mixed();
      "full_d0": case_full(1'b0);
      "full_mixed": case_full(1'b1);
      "back_to_back": case_back_to_back();
      "open_mid": case_open_mid();
      "late": case_late();
      "warm": case_warm_cold(1'b0);
      "cold": case_warm_cold(1'b1);
      "feed_toggle": case_feed_toggle();
      "reset": case_reset();
      "alias": case_alias(decim);
      "random": case_random();
      "nco": case_nco();
      default: begin
        $display("TEST FAILED: unknown case %s", case_name);
        $fatal(1);
      end
    endcase
    flush();

    for (int c = 0; c < LANE_CHANNELS; c++) begin
      $display("carrier %0d: %0d items, %0d opening markers", c, items_out[c], opens_out[c]);
    end
    for (int s = 0; s < 4; s++) begin
      $display(
          "stage %0d blocks: %0d from RAM, %0d continued, %0d from swap buffer, %0d initialized",
          s + 1, cover_read[s], cover_cont[s], cover_reuse[s], cover_init[s]);
    end
    $display("output queue peak: %0d", cover_out_peak);
    $display("block buffer half busy for at most %0d clocks", cover_busy_peak);
    for (int d = 0; d < 5; d++) begin
      if (marker_latency[d] != 0) begin
        $display("marker latency d=%0d: %0d clocks from marked sample to its output", d,
                 marker_latency[d]);
      end
    end
    $fclose(log_fd);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED %s", case_name);
    $finish;
  end

endmodule
