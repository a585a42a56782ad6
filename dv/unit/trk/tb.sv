// Unit testbench of sd_trk.
module tb;
  import sd_pkg::*;
  import trk_model_pkg::*;
  import sd_tb_hdr_pkg::*;

  localparam int unsigned OUT_LATENCY = 5;
  localparam int unsigned LOOP_SPACING = 14;
  localparam int unsigned FIRST_GAP = 3;  // clocks between first items, as sd_est keeps them
  // rounding of theta and delta as the loop carries it moves w by up to 0.59 deg,
  // and by 0.72 deg in a burst that starts with the gear
  localparam real AMBIGUOUS_DEG = 0.6;
  localparam real AMBIGUOUS_GEAR_DEG = 0.75;
  // 10-bit table phase rounding as the loop carries it (0.49 deg with the gear), other
  // rounding 0.06 deg
  localparam real MODEL_TOL_DEG = 0.55;
  // The loop's 2^-kp e is held to the model's within 20 % where e is 0.02 cycles or more and the
  // symbol lies 1 degree or more from a decision boundary. One step of the gear is a factor 2.
  localparam real GAIN_MIN_ERROR = 0.02;
  localparam real GAIN_MIN_SLICE_DEG = 1.0;
  localparam real GAIN_TOL = 0.2;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  sym_item_t sym_in;
  burst_hdr_t hdr_in;
  logic [LANE_CHANNELS-1:0] active;
  sym_item_t sym_out;
  map_hdr_t hdr_out;

  always #5 clk = ~clk;

  sd_trk u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_sym   (sym_in),
      .i_hdr   (hdr_in),
      .i_active(active),
      .o_sym   (sym_out),
      .o_hdr   (hdr_out)
  );

  // ---------------------------------------------------------------------------
  // SCOREBOARD STATE
  // ---------------------------------------------------------------------------
  typedef struct {
    trk_burst burst;
    int position;
    longint sent;
  } expect_t;

  expect_t out_queue[LANE_CHANNELS][$];
  expect_t accept_queue[LANE_CHANNELS][$];
  trk_burst pending[LANE_CHANNELS][$];
  trk_burst current[LANE_CHANNELS];
  int next_item[LANE_CHANNELS];
  longint ready_at[LANE_CHANNELS];
  int outstanding[LANE_CHANNELS];

  longint cycle = 0;
  longint last_first = -100;
  int errors = 0;
  int checked = 0;
  int accept_checked = 0;
  int accept_ambiguous = 0;
  int accept_branched = 0;
  int accepts = 0;
  int rejects = 0;
  int gain_ratio_checked[4];  // geared QPSK, other QPSK, 8PSK, pi/2-BPSK
  int gain_size_checked[4];
  real max_model_deg = 0.0;
  real residual_sum = 0.0;
  int residual_count = 0;
  real residual_max = 0.0;
  real settled_max = 0.0;
  localparam int SETTLE = 64;
  real residual_fill_deg = 0.0;
  string test_name;
  int base_carrier = 0;
  int min_gap = LOOP_SPACING;
  int max_gap = LOOP_SPACING + 6;
  int send_percent = 60;
  bit keep_outputs = 0;
  int kept_re[$];
  int kept_im[$];

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, message);
  endtask

  function automatic real angle_deg(real re, real im);
    return $atan2(im, re) * 180.0 / PI;
  endfunction

  // ---------------------------------------------------------------------------
  // DRIVER
  // ---------------------------------------------------------------------------
  function automatic bit busy();
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      if (current[c] != null || pending[c].size() != 0 || outstanding[c] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void queue_burst(trk_burst burst);
    burst.generate_stimulus();
    pending[burst.carrier-base_carrier].push_back(burst);
  endfunction

  task automatic drive_cycle();
    int candidates[$];
    sym_item_t item;
    item = '0;
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      if (current[c] == null && pending[c].size() != 0 && ready_at[c] <= cycle) begin
        current[c]   = pending[c].pop_front();
        next_item[c] = 0;
      end
      if (current[c] != null && ready_at[c] <= cycle
          && (next_item[c] != 0 || cycle - last_first >= FIRST_GAP)) begin
        candidates.push_back(c);
      end
      active[c] <= (current[c] != null) || (outstanding[c] != 0) || (pending[c].size() != 0);
    end
    if (candidates.size() != 0 && $urandom_range(99, 0) < send_percent) begin
      int c;
      int i;
      trk_burst b;
      expect_t e;
      c = candidates[$urandom_range(candidates.size()-1, 0)];
      b = current[c];
      i = next_item[c];
      item.valid = 1'b1;
      item.carrier = carrier_t'(b.carrier);
      item.first = (i == 0);
      if (item.first) last_first = cycle;
      item.last = (i == b.items() - 1);
      item.dropped = (i == b.drop_at);
      item.index = 12'(b.index_of(i));
      if (!item.dropped) begin
        item.data.re = 16'(b.in_re[i]);
        item.data.im = 16'(b.in_im[i]);
      end else begin
        item.data = cplx_t'($urandom());
      end
      e.burst = b;
      e.position = i;
      e.sent = cycle;
      out_queue[c].push_back(e);
      if (!item.dropped) accept_queue[c].push_back(e);
      outstanding[c]++;
      active[c] <= 1'b1;
      hdr_in <= item.first ? header_of(b.hdr) : burst_hdr_t'({$urandom(), $urandom(), $urandom()});
      next_item[c]++;
      ready_at[c] = cycle + longint'($urandom_range(max_gap, min_gap));
      if (item.last) begin
        current[c]  = null;
        ready_at[c] = cycle + longint'($urandom_range(max_gap + 20, min_gap));
      end
    end
    sym_in <= item;
  endtask

  // ---------------------------------------------------------------------------
  // MONITOR
  // ---------------------------------------------------------------------------
  // Fields that sd_trk passes on to sd_map
  function automatic bit header_passed(map_hdr_t out, tb_hdr_t in);
    return out.carrier == in.desc.carrier && out.desc.seq == in.desc.seq
        && out.desc.modulation == in.desc.modulation && out.desc.length_m1 == in.desc.length_m1
        && out.desc.uw_length == in.desc.uw_length && out.desc.llr6 == in.desc.cfg.llr6
        && out.freq == in.freq && out.phase == in.phase && out.timing == in.timing
        && out.amplitude == in.amplitude && out.snr_db == in.snr_db && out.metric == in.metric
        && out.start_offset == in.start_offset && out.llr_mant == in.llr_mant
        && out.llr_exp == in.llr_exp;
  endfunction

  task automatic check_output();
    int c;
    expect_t e;
    trk_burst b;
    int i;
    if (!sym_out.valid) return;
    c = int'(sym_out.carrier) - base_carrier;
    if (c < 0 || c >= LANE_CHANNELS || out_queue[c].size() == 0) begin
      fail($sformatf("unexpected output for carrier %0d", sym_out.carrier));
      return;
    end
    e = out_queue[c].pop_front();
    outstanding[c]--;
    b = e.burst;
    i = e.position;
    checked++;
    if (cycle - e.sent != OUT_LATENCY + 1) fail($sformatf("output latency %0d", cycle - e.sent));
    if (sym_out.first != (i == 0) || sym_out.last != (i == b.items() - 1)
        || sym_out.dropped != (i == b.drop_at) || sym_out.index != 12'(b.index_of(
            i
        ))) begin
      fail($sformatf("flags of carrier %0d item %0d", b.carrier, i));
    end
    if (sym_out.first && !header_passed(hdr_out, b.hdr))
      fail($sformatf("header of carrier %0d", b.carrier));
    if (i == b.drop_at) return;
    begin
      real in_re;
      real in_im;
      real out_re;
      real out_im;
      real in_mag;
      real out_mag;
      real rotation;
      real diff;
      real residual;
      in_re  = real'(b.in_re[i]);
      in_im  = real'(b.in_im[i]);
      out_re = real'($signed(sym_out.data.re));
      out_im = real'($signed(sym_out.data.im));
      if (keep_outputs) begin
        kept_re.push_back(int'($signed(sym_out.data.re)));
        kept_im.push_back(int'($signed(sym_out.data.im)));
      end
      in_mag  = $sqrt(in_re * in_re + in_im * in_im);
      out_mag = $sqrt(out_re * out_re + out_im * out_im);
      if (out_mag - in_mag > 2.0 || in_mag - out_mag > 2.0 + in_mag * 1.0e-4) begin
        fail($sformatf("magnitude %f for %f, carrier %0d item %0d", out_mag, in_mag, b.carrier, i));
      end
      if (in_mag < 0.25 * b.amplitude) return;
      // derotation the design applied, in cycles
      rotation = $atan2(in_im * out_re - in_re * out_im, in_re * out_re + in_im * out_im) /
          (2.0 * PI);
      diff = wrap_cycles(rotation - b.m_rotation[i]) * 360.0;
      if ((diff < 0 ? -diff : diff) > max_model_deg) max_model_deg = (diff < 0 ? -diff : diff);
      if ((diff < 0 ? -diff : diff) > MODEL_TOL_DEG) begin
        fail($sformatf("carrier %0d item %0d derotation %f deg from the model", b.carrier, i, diff
             ));
      end
      if (b.modulation == MOD_BPSK) rotation -= 0.25 * real'(b.index_of(i) % 4);
      residual = wrap_cycles(b.truth[i] - rotation) * 360.0;
      residual_sum += residual * residual;
      residual_count++;
      if ((residual < 0 ? -residual : residual) > residual_max)
        residual_max = (residual < 0 ? -residual : residual);
      if (i >= SETTLE && (residual < 0 ? -residual : residual) > settled_max)
        settled_max = (residual < 0 ? -residual : residual);
    end
  endtask

  // Window decisions seen at the loop update, in symbol order per carrier
  task automatic check_accept();
    int c;
    expect_t e;
    if (!u_dut.s11_valid_r) return;
    c = int'(u_dut.s11_channel_r);
    if (accept_queue[c].size() == 0) begin
      fail($sformatf("unexpected loop update on channel %0d", c));
      return;
    end
    e = accept_queue[c].pop_front();
    if (u_dut.s11_accept_r) accepts++;
    else rejects++;
    if (u_dut.s11_accept_r) check_gain(e);
    if ((e.burst.m_margin[e.position] < 0 ? -e.burst.m_margin[e.position] : e.burst.m_margin[e.position])
        < (e.burst.has_gear() ? AMBIGUOUS_GEAR_DEG : AMBIGUOUS_DEG)) begin
      // Near the edge either decision is correct for the design's table phases.
      // The model then continues on the branch the design took.
      accept_ambiguous++;
      if (u_dut.s11_accept_r != e.burst.m_accept[e.position]) begin
        accept_branched++;
        e.burst.model_branch(e.position, u_dut.s11_accept_r);
      end
      return;
    end
    accept_checked++;
    if (u_dut.s11_accept_r != e.burst.m_accept[e.position]) begin
      fail($sformatf(
           "carrier %0d item %0d window decision %0b, model %0b (margin %f deg)",
           e.burst.carrier,
           e.position,
           u_dut.s11_accept_r,
           e.burst.m_accept[e.position],
           e.burst.m_margin[e.position]
           ));
    end
  endtask

  // Gains of an accepted symbol. Both errors are shifts of one product, so
  // 2^-ki e is exactly 2^-kp e shifted by the model's log2(Kp / Ki).
  task automatic check_gain(expect_t e);
    trk_burst b;
    int i;
    int kind;
    int step;
    longint kp_error;
    longint ki_error;
    real expected;
    real ratio;
    b = e.burst;
    i = e.position;
    kind = b.m_gear[i] ? 0 : (b.modulation == MOD_QPSK) ? 1 : (b.modulation == MOD_8PSK) ? 2 : 3;
    kp_error = longint'(u_dut.s11_kp_error_r);
    ki_error = longint'(u_dut.s11_ki_error_r);
    step = $rtoi($floor($ln(b.gain_p_of(i) / b.gain_i_of(i)) / $ln(2.0) + 0.5));
    gain_ratio_checked[kind]++;
    if (ki_error != (kp_error >>> step)) begin
      fail($sformatf("carrier %0d item %0d: Ki e %0d is not Kp e %0d shifted by %0d", b.carrier, i,
                     ki_error, kp_error, step));
    end
    if ((b.m_error[i] < 0.0 ? -b.m_error[i] : b.m_error[i]) < GAIN_MIN_ERROR
        || b.m_slice_margin[i] < GAIN_MIN_SLICE_DEG)
      return;
    gain_size_checked[kind]++;
    expected = b.gain_p_of(i) * b.m_error[i] * 4294967296.0;
    ratio = real'(kp_error) / expected;
    if (ratio < 1.0 - GAIN_TOL || ratio > 1.0 + GAIN_TOL) begin
      fail($sformatf("carrier %0d item %0d (index %0d): Kp e %0d, model %0.0f (gain 2^%0d)",
                     b.carrier, i, b.index_of(i), kp_error, expected,
                     $rtoi($floor($ln(b.gain_p_of(i)) / $ln(2.0) + 0.5))));
    end
  endtask

  bit reset_seen = 0;

  task automatic step();
    @(posedge clk);
    cycle++;
    if (rst_n) begin
      check_output();
      check_accept();
    end else if (reset_seen && (sym_out.valid || u_dut.s11_valid_r)) begin
      fail("valid item in reset");
    end
    reset_seen = !rst_n;
  endtask

  task automatic run_until_idle(longint limit);
    longint stop;
    stop = cycle + limit;
    while (busy()) begin
      if (cycle > stop) begin
        fail("watchdog: traffic did not drain");
        finish_test();
      end
      drive_cycle();
      step();
    end
    sym_in <= '0;
    repeat (20) step();
  endtask

  task automatic reset_all();
    rst_n  <= 1'b0;
    sym_in <= '0;
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      out_queue[c].delete();
      accept_queue[c].delete();
      pending[c].delete();
      current[c] = null;
      next_item[c] = 0;
      ready_at[c] = 0;
      outstanding[c] = 0;
    end
    active <= '0;
    repeat (4) step();
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // SCENARIOS
  // ---------------------------------------------------------------------------
  function automatic trk_burst new_burst(int carrier, mod_t modulation, int count);
    trk_burst b;
    b = new();
    b.carrier = carrier;
    b.modulation = modulation;
    b.count = count;
    b.phase0 = real'($urandom()) / 4294967296.0;
    b.freq = (real'($urandom()) / 4294967296.0 - 0.5) * 0.02;
    return b;
  endfunction

  // QPSK at 10 dB with estimate errors of a 64-symbol UW: residual phase error
  task automatic scenario_phase(bit track);
    for (int n = 0; n < 32; n++) begin
      trk_burst b;
      b = new_burst(base_carrier + (n % 8), MOD_QPSK, 512);
      b.track = track;
      b.phase_error = (real'($urandom()) / 4294967296.0 - 0.5) * 0.04;
      b.freq_error = (real'($urandom()) / 4294967296.0 - 0.5) * 8.0e-4;
      queue_burst(b);
    end
    run_until_idle(4_000_000);
  endtask

  // Noiseless bursts with outliers just outside and just inside the window
  task automatic scenario_window();
    mod_t mods[3] = '{MOD_QPSK, MOD_8PSK, MOD_BPSK};
    int   tans[3] = '{4390, 3000, 30000};  // 15, 10.4 and 61 degrees
    for (int n = 0; n < 12; n++) begin
      trk_burst b;
      real m_deg;
      b = new_burst(base_carrier + (n % 8), mods[n%3], 160);
      b.noiseless = 1;
      b.track = (n % 2 == 0);
      b.win_tan = tans[n%3];
      if (n % 6 == 1) b.win_tan = 16000;  // 44 degrees, clamped below 22.5 for 8PSK
      m_deg = $atan(window_tan(b.modulation, b.win_tan)) * 180.0 / PI;
      b.outlier = new[b.count];
      foreach (b.outlier[i]) begin
        real sign;
        sign = ($urandom_range(1, 0) == 1) ? 1.0 : -1.0;
        if (i % 5 == 2)
          b.outlier[i] = sign * (m_deg + 1.5 + real'($urandom_range(100, 0)) / 100.0) / 360.0;
        else if (i % 7 == 3) b.outlier[i] = sign * (m_deg - 1.5) / 360.0;
        else b.outlier[i] = 0.0;
      end
      queue_burst(b);
    end
    run_until_idle(2_000_000);
    if (rejects == 0 || accepts == 0)
      fail($sformatf("window not exercised: %0d accepted, %0d rejected", accepts, rejects));
  endtask

  // Phase walks across pi/M in both reference modes
  task automatic scenario_walk();
    trk_burst slow[2];
    trk_burst jump[2];
    for (int mode = 0; mode < 2; mode++) begin
      // slow walk: 60 degrees over the burst, quadratic in time
      slow[mode] = new_burst(base_carrier + mode, MOD_QPSK, 600);
      slow[mode].esn0_db = 25.0;
      slow[mode].freq = 0.0;
      slow[mode].track = (mode == 1);
      slow[mode].win_tan = 3640;  // 12.5 degrees
      slow[mode].walk = new[600];
      foreach (slow[mode].walk[i]) slow[mode].walk[i] = (60.0 / 360.0) * (real'(i) / 600.0) ** 2;
      queue_burst(slow[mode]);
      // outlier walk: 30 symbols drift to 70 degrees and come back, the carrier does not move
      jump[mode] = new_burst(base_carrier + 2 + mode, MOD_QPSK, 300);
      jump[mode].noiseless = 1;
      jump[mode].freq = 0.0;
      jump[mode].track = (mode == 1);
      jump[mode].win_tan = 6554;  // 21.8 degrees
      jump[mode].kp = 3;
      jump[mode].ki = 8;
      jump[mode].excursion = new[300];
      foreach (jump[mode].excursion[i]) begin
        if (i >= 100 && i < 130) jump[mode].excursion[i] = (70.0 / 360.0) * real'(i - 99) / 30.0;
        else jump[mode].excursion[i] = 0.0;
      end
      queue_burst(jump[mode]);
    end
    run_until_idle(2_000_000);
    // the model decides the outcome, the run above held the design to it
    for (int mode = 0; mode < 2; mode++) begin
      real end_slow;
      real end_jump;
      real peak_jump;
      end_slow  = wrap_cycles(slow[mode].truth[599] - slow[mode].m_theta[599]) * 360.0;
      end_jump  = wrap_cycles(jump[mode].truth[299] - jump[mode].m_theta[299]) * 360.0;
      peak_jump = 0.0;
      foreach (jump[mode].m_theta[i]) begin
        real d;
        d = wrap_cycles(jump[mode].m_theta[i] - jump[mode].truth[i]) * 360.0;
        if (d > peak_jump) peak_jump = d;
      end
      $display(
          "walk %s reference: slow walk ends %0.2f deg off, outlier walk moves the loop %0.2f deg and ends %0.2f deg off",
          mode ? "tracking" : "fixed", end_slow, peak_jump, end_jump);
      if (mode == 1 && (end_slow > 10.0 || end_slow < -10.0))
        fail("tracking reference lost the slow walk");
      if (mode == 0 && (peak_jump >= 45.0 || end_jump > 5.0 || end_jump < -5.0))
        fail("fixed reference followed the outlier walk");
      if (mode == 1 && peak_jump < 45.0) fail("tracking reference did not follow the outlier walk");
    end
  endtask

  // 8PSK and pi/2-BPSK bursts
  task automatic scenario_mods();
    for (int n = 0; n < 16; n++) begin
      trk_burst b;
      b = new_burst(base_carrier + (n % 8), (n % 2) ? MOD_8PSK : MOD_BPSK, 300);
      b.esn0_db = (n % 2) ? 18.0 : 8.0;
      b.track = (n % 4) < 2;
      b.win_tan = (n % 2) ? 5000 : 20000;
      b.phase_error = (real'($urandom()) / 4294967296.0 - 0.5) * 0.02;
      b.freq_error = (real'($urandom()) / 4294967296.0 - 0.5) * 4.0e-4;
      b.kp = 4;
      b.ki = 9;
      if (n == 5) b.drop_at = 120;
      queue_burst(b);
    end
    run_until_idle(2_000_000);
  endtask

  // One carrier at the minimum spacing and at a wide spacing gives the same symbols
  task automatic scenario_latency();
    trk_burst b;
    int first_re[$];
    int first_im[$];
    b = new_burst(base_carrier + 3, MOD_QPSK, 400);
    b.esn0_db = 12.0;
    b.phase_error = 0.01;
    b.freq_error = 3.0e-4;
    b.generate_stimulus();
    keep_outputs = 1;
    send_percent = 100;
    min_gap = LOOP_SPACING;
    max_gap = LOOP_SPACING;
    pending[3].push_back(b);
    run_until_idle(1_000_000);
    first_re = kept_re;
    first_im = kept_im;
    kept_re.delete();
    kept_im.delete();
    min_gap = 40;
    max_gap = 90;
    send_percent = 50;
    pending[3].push_back(b);
    run_until_idle(1_000_000);
    if (first_re.size() != b.count || kept_re.size() != b.count) fail("latency run lost symbols");
    else if (first_re != kept_re || first_im != kept_im) fail("symbols depend on the spacing");
  endtask

  // All eight carriers, random modulations, tight interleaving
  task automatic scenario_interleave();
    mod_t mods[3] = '{MOD_BPSK, MOD_QPSK, MOD_8PSK};
    send_percent  = 100;
    for (int n = 0; n < 40; n++) begin
      trk_burst b;
      b = new_burst(base_carrier + $urandom_range(7, 0), mods[$urandom_range(2, 0)],
                    $urandom_range(200, 32));
      b.esn0_db = (b.modulation == MOD_8PSK) ? 20.0 : 12.0;
      b.track = 1'($urandom());
      b.win_tan = (b.modulation == MOD_8PSK) ? 6000 : 12000;
      b.kp = 4;
      b.ki = 9;
      b.phase_error = (real'($urandom()) / 4294967296.0 - 0.5) * 0.01;
      if (n % 9 == 4) b.drop_at = $urandom_range(b.count - 2, 1);
      queue_burst(b);
    end
    run_until_idle(4_000_000);
  endtask

  // Reset with bursts in flight, then new bursts from the first clock after it
  task automatic scenario_reset();
    send_percent  = 100;
    for (int round = 0; round < 3; round++) begin
      for (int n = 0; n < 8; n++) begin
        trk_burst b;
        b = new_burst(base_carrier + n, (n % 3 == 0) ? MOD_8PSK : MOD_QPSK, 200);
        b.esn0_db = 20.0;
        queue_burst(b);
      end
      if (round < 2) begin
        repeat (300 + 500 * round) begin
          drive_cycle();
          step();
        end
        reset_all();
      end
    end
    run_until_idle(2_000_000);
  endtask

  // Gear: QPSK after 32- and 48-symbol UWs at 10 dB with wider gains up to
  // index 63, against QPSK after a 64-symbol UW, 8PSK and pi/2-BPSK without it
  task automatic scenario_gear();
    mod_t mods[8] = '{MOD_QPSK, MOD_QPSK, MOD_QPSK, MOD_QPSK, MOD_QPSK, MOD_QPSK, MOD_8PSK, MOD_BPSK};
    int   uws [8] = '{32, 32, 32, 48, 48, 64, 32, 32};
    for (int n = 0; n < 32; n++) begin
      trk_burst b;
      b = new_burst(base_carrier + (n % 8), mods[n%8], 128);
      b.uw_len = uws[n%8];
      b.track = (n / 8) % 2 == 1;
      b.phase_error = (real'($urandom()) / 4294967296.0 - 0.5) * 0.04;
      b.freq_error = (real'($urandom()) / 4294967296.0 - 0.5) * ((b.uw_len == 32) ? 2.0e-3 : 1.2e-3);
      if (b.modulation == MOD_8PSK) begin
        b.esn0_db = 18.0;
        b.win_tan = 5000;
      end
      if (b.modulation == MOD_BPSK) begin
        b.esn0_db = 8.0;
        b.win_tan = 20000;
      end
      queue_burst(b);
    end
    run_until_idle(2_000_000);
    foreach (gain_size_checked[k]) begin
      if (gain_size_checked[k] == 0) fail($sformatf("no gain of kind %0d checked", k));
    end
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  task automatic finish_test();
    $display(
        "checked %0d symbols, %0d window decisions (%0d near the edge, %0d of them against the model's), %0d accepted, %0d rejected",
        checked, accept_checked, accept_ambiguous, accept_branched, accepts, rejects);
    $display("largest derotation difference from the model %0.3f deg, limit %0.2f deg", max_model_deg,
             MODEL_TOL_DEG);
    $display(
        "loop gains of accepted symbols, shift between Kp e and Ki e (and size of Kp e): geared QPSK %0d (%0d), other QPSK %0d (%0d), 8PSK %0d (%0d), pi/2-BPSK %0d (%0d)",
        gain_ratio_checked[0], gain_size_checked[0], gain_ratio_checked[1], gain_size_checked[1],
        gain_ratio_checked[2], gain_size_checked[2], gain_ratio_checked[3], gain_size_checked[3]);
    if (residual_count != 0) begin
      $display(
          "residual phase error %0.3f deg RMS, peak %0.2f deg, peak after symbol %0d %0.2f deg, over %0d symbols",
          $sqrt(residual_sum / residual_count), residual_max, SETTLE, settled_max, residual_count);
    end
    if (checked == 0) fail("no symbol checked");
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "phase_track";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("base=%d", base_carrier));
    void'($urandom(seed));
    sym_in = '0;
    hdr_in = '0;
    active = '0;
    reset_all();
    case (test_name)
      "phase_track": scenario_phase(1'b1);
      "phase_fixed": scenario_phase(1'b0);
      "window": scenario_window();
      "walk": scenario_walk();
      "mods": scenario_mods();
      "latency": scenario_latency();
      "interleave": scenario_interleave();
      "reset": scenario_reset();
      "gear": scenario_gear();
      default: fail({"unknown test ", test_name});
    endcase
    if (test_name == "phase_track" || test_name == "phase_fixed") begin
      real rms;
      rms = $sqrt(residual_sum / residual_count);
      if (rms > 3.0) fail($sformatf("residual phase error %0.3f deg RMS above 3 deg", rms));
      if (residual_max >= 45.0) fail("cycle slip");
    end
    finish_test();
  end

  // Cycle watchdog
  initial begin
    int limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 3_000_000;
    repeat (limit) @(posedge clk);
    fail("watchdog expired");
    finish_test();
  end

endmodule
