  // ---------------------------------------------------------------------------
  // LOOP GAINS
  // ---------------------------------------------------------------------------
  // Loop gains of every carrier from +tim_kp, +tim_ki, +car_kp and +car_ki,
  // the model's defaults otherwise
  function void loop_gains(plan_bank b);
    carrier_setting d = new();
    int tim_kp = d.tim_kp;
    int tim_ki = d.tim_ki;
    int car_kp = d.car_kp;
    int car_ki = d.car_ki;
    void'($value$plusargs("tim_kp=%d", tim_kp));
    void'($value$plusargs("tim_ki=%d", tim_ki));
    void'($value$plusargs("car_kp=%d", car_kp));
    void'($value$plusargs("car_ki=%d", car_ki));
    for (int c = 0; c < 16; c++) begin
      b.cfg[c].tim_kp = tim_kp;
      b.cfg[c].tim_ki = tim_ki;
      b.cfg[c].car_kp = car_kp;
      b.cfg[c].car_ki = car_ki;
    end
    $display("loop gains: timing 2^-%0d and 2^-%0d, carrier 2^-%0d and 2^-%0d, seed %0d", tim_kp,
             tim_ki, car_kp, car_ki, seed);
  endfunction

  // Plan, bursts and stalls follow +seed. The noise follows the simulator
  // seed, so a row sets both.
  function void loop_seed();
    if ($test$plusargs("seed=")) process::self().srandom(seed);
  endfunction

  function real ratio(longint num, longint den);
    return (den > 0) ? real'(num) / real'(den) : 1.0;
  endfunction

  // ---------------------------------------------------------------------------
  // CARRIER LOOP
  // ---------------------------------------------------------------------------
  // The plan of top_trk_phase at the carrier gains of the row. Every payload
  // symbol leaving sd_trk against the model's matched filter output at the
  // true timing, frequency and phase from the same ADC samples, so the angle
  // between them is the chain's phase error without the noise's own angle.
  task automatic loop_trk();
    localparam int WINDOW = 16;  // symbols of the windowed phase
    plan_knobs k = all_carriers();
    rec_item r[$];
    tx_burst t[$];
    real sum = 0.0;
    real sum_weighted = 0.0;
    real weight = 0.0;
    real sum_sent = 0.0;
    real sum_noise = 0.0;
    real peak = 0.0;
    real peak_window = 0.0;
    string peak_at = "";
    string peak_window_at = "";
    longint n = 0;
    longint over_budget = 0;
    int missing = 0;
    int tap_slips = 0;
    real rms;
    real rms_weighted;
    real rms_sent;
    real sum_carrier[16];
    int n_carrier[16];
    real freq_worst[16];  // largest estimate error of the carrier's bursts
    loop_seed();
    k.periods = '{32.0, 64.0};
    k.modulation = 1;
    k.uw_len_code = 2;
    k.len_min = 576;
    k.len_max = 576;
    k.max_bursts = 3;
    k.nco_random = 1'b0;
    env.bk.esn0_db = 10.0;
    env.bk.gain_step_db = 0.0;
    env.bk.strong_mask = 0;
    env.sb.strict_bits = 1'b0;
    env.reset(8, 1'b1);
    lane_tap::clear();
    lane_tap::enabled = 1'b1;
    env.sig.keep = 1'b1;
    begin
      plan_gen g = new(k, env.sf_len);
      plan_bank b = g.make(env.uw);
      loop_gains(b);
      bank_run(b, (frames > 0) ? frames : 2);
    end
    detected(0, r, t);
    foreach (r[i]) begin
      tap_burst tb;
      real window_re[$];
      real window_im[$];
      real sum_re = 0.0;
      real sum_im = 0.0;
      real burst_peak = 0.0;
      if (!lane_tap::has(r[i].carrier, r[i].seq)) begin
        missing++;
        continue;
      end
      tb = lane_tap::get(r[i].carrier, r[i].seq);
      if (fabs(tb.freq - t[i].f_off) > fabs(freq_worst[r[i].carrier]))
        freq_worst[r[i].carrier] = tb.freq - t[i].f_off;
      for (int s = t[i].uw_len; s < t[i].nsym; s++) begin
        real yr;
        real yi;
        real prod_re;
        real prod_im;
        real e;
        real w;
        if (!tb.trk_re.exists(s)) begin
          missing++;
          break;
        end
        ideal_demod::kept_symbol(env.sig, t[i], s, yr, yi);
        prod_re = tb.trk_re[s] * yr + tb.trk_im[s] * yi;
        prod_im = tb.trk_im[s] * yr - tb.trk_re[s] * yi;
        e = $atan2(prod_im, prod_re) * 180.0 / PI;
        w = yr * yr + yi * yi;
        sum += e * e;
        sum_weighted += w * e * e;
        weight += w;
        n++;
        sum_carrier[r[i].carrier] += e * e;
        n_carrier[r[i].carrier]++;
        if (fabs(e) > 6.0) over_budget++;
        if (fabs(e) > peak) begin
          peak = fabs(e);
          peak_at = $sformatf("carrier %0d seq %0d payload symbol %0d (model symbol magnitude %.2f)",
                              r[i].carrier, r[i].seq, s - t[i].uw_len, $sqrt(w));
        end
        e = $atan2(tb.trk_im[s] * t[i].sym_re[s] - tb.trk_re[s] * t[i].sym_im[s],
                   tb.trk_re[s] * t[i].sym_re[s] + tb.trk_im[s] * t[i].sym_im[s]);
        sum_sent += e * e;
        e = $atan2(yi * t[i].sym_re[s] - yr * t[i].sym_im[s], yr * t[i].sym_re[s] + yi * t[i].sym_im[s]);
        sum_noise += e * e;

        // Phase of the last WINDOW products, weighted by their magnitude
        window_re.push_back(prod_re);
        window_im.push_back(prod_im);
        sum_re += prod_re;
        sum_im += prod_im;
        if (window_re.size() > WINDOW) begin
          sum_re -= window_re.pop_front();
          sum_im -= window_im.pop_front();
        end
        if (window_re.size() == WINDOW) begin
          e = fabs($atan2(sum_im, sum_re) * 180.0 / PI);
          if (e > burst_peak) burst_peak = e;
          if (e > peak_window) begin
            peak_window = e;
            peak_window_at = $sformatf("carrier %0d seq %0d payload symbols %0d to %0d",
                                       r[i].carrier, r[i].seq, s - t[i].uw_len - WINDOW + 1,
                                       s - t[i].uw_len);
          end
        end
      end
      if (burst_peak > 45.0) tap_slips++;
    end
    rms = (n > 0) ? $sqrt(sum / n) : 999.0;
    rms_weighted = (weight > 0.0) ? $sqrt(sum_weighted / weight) : 999.0;
    rms_sent = (n > 0 && sum_sent > sum_noise) ? $sqrt((sum_sent - sum_noise) / n) * 180.0 / PI : 0.0;
    $display("sd_trk output: %0d symbols of %0d bursts, %0d bursts without a full tap", n, r.size(),
             missing);
    $display("phase error %.2f degrees RMS, %.2f weighted by the symbol power, %.2f from the sent symbols less the noise",
             rms, rms_weighted, rms_sent);
    $display("peak %.1f at %s", peak, peak_at);
    $display("%.2f%% of symbols beyond 6 degrees; largest phase over %0d symbols %.1f degrees at %s, %0d bursts beyond 45 degrees",
             100.0 * ratio(over_budget, n), WINDOW, peak_window, peak_window_at, tap_slips);
    for (int c = 0; c < 16; c++)
      if (n_carrier[c] > 0)
        $display("carrier %0d: %.2f degrees RMS over %0d symbols, largest frequency estimate error %.2e cycles per symbol",
                 c, $sqrt(sum_carrier[c] / n_carrier[c]), n_carrier[c], freq_worst[c]);
    $display("scoreboard: %0d bursts checked for slips, %0d slips, %0d bit errors in %0d bits",
             env.sb.slip_checked, env.sb.slip_bursts, env.sb.bit_errors, env.sb.bits_total);
    env.figure("top_loop_trk_rms_deg_esn0_10db", rms, "<=3");
    env.figure("top_loop_trk_weighted_rms_deg", rms_weighted, "reported");
    env.figure("top_loop_trk_sent_rms_deg", rms_sent, "reported");
    env.figure("top_loop_trk_peak_deg", peak, "budget_+-6_reported");
    env.figure("top_loop_trk_over_6deg_fraction", ratio(over_budget, n), "reported");
    env.figure("top_loop_trk_peak_window_deg", peak_window, "reported");
    env.figure("top_loop_trk_slips", env.sb.slip_bursts + tap_slips, "0");
    env.figure("top_loop_trk_ber", ratio(env.sb.bit_errors, env.sb.bits_total), "reported");
    if (missing > 0) env.error($sformatf("%0d bursts without their sd_trk symbols", missing));
    if (n < 15000) env.error($sformatf("only %0d symbols measured", n));
    if (env.sb.slip_checked != r.size()) env.error("slip check not applied to every burst");
    if (tap_slips > 0) env.error($sformatf("%0d bursts with a slip in the tap", tap_slips));
    if (rms > 3.0) env.error($sformatf("residual phase error %.2f degrees RMS", rms));
  endtask

  // ---------------------------------------------------------------------------
  // TIMING LOOP
  // ---------------------------------------------------------------------------
  // Sampling instant of a burst's payload, fitted in blocks of BLOCK on-time
  // items of sd_mf: z = a m + b m' against the model's matched filter m at the
  // true instants (derivative m' by central difference), so the block is
  // b / a symbols late. Phase and gain of the chain are free per block.
  localparam int BLOCK = 32;
  localparam int SETTLE = 256;  // payload symbols left out of the spread

  function void timing_blocks(tx_burst b, tap_burst t, ref real offsets[$], ref real spread_sum,
                              ref int spread_n, ref real worst);
    int u0;
    u0 = int'($floor((2.0 * (t.peak_sym - b.uw_len + 1) + t.peak_mid) / 2.0 - t.timing + 0.5));
    for (int first = b.uw_len; first + BLOCK <= b.nsym; first += BLOCK) begin
      real smm = 0.0;  // sums of the normal equations
      real sdd = 0.0;
      real cmd_re = 0.0;  // sum conj(m) d
      real cmd_im = 0.0;
      real cmz_re = 0.0;  // sum conj(m) z
      real cmz_im = 0.0;
      real cdz_re = 0.0;  // sum conj(d) z
      real cdz_im = 0.0;
      real det;
      real a_re;
      real a_im;
      real b_re;
      real b_im;
      real late;
      int  used = 0;
      for (int s = first; s < first + BLOCK; s++) begin
        int  key = b.carrier * 131072 + 2 * ((u0 + s) & 16'hffff);
        real ph = -TWO_PI * b.phase_at(real'(s));
        real zr;
        real zi;
        real mr;
        real mi;
        real late_re;  // model at +0.02 and -0.02 symbols
        real late_im;
        real early_re;
        real early_im;
        real dr;
        real di;
        if (!lane_tap::mf_re.exists(key)) continue;
        zr = lane_tap::mf_re[key] * $cos(ph) - lane_tap::mf_im[key] * $sin(ph);
        zi = lane_tap::mf_re[key] * $sin(ph) + lane_tap::mf_im[key] * $cos(ph);
        ideal_demod::kept_at(env.sig, b, real'(s), mr, mi);
        ideal_demod::kept_at(env.sig, b, real'(s) + 0.02, late_re, late_im);
        ideal_demod::kept_at(env.sig, b, real'(s) - 0.02, early_re, early_im);
        dr = (late_re - early_re) / 0.04;
        di = (late_im - early_im) / 0.04;
        smm += mr * mr + mi * mi;
        sdd += dr * dr + di * di;
        cmd_re += mr * dr + mi * di;
        cmd_im += mr * di - mi * dr;
        cmz_re += mr * zr + mi * zi;
        cmz_im += mr * zi - mi * zr;
        cdz_re += dr * zr + di * zi;
        cdz_im += dr * zi - di * zr;
        used++;
      end
      if (used < BLOCK / 2) continue;

      // [smm cmd; conj(cmd) sdd] [a; b] = [cmz; cdz]
      det = smm * sdd - (cmd_re * cmd_re + cmd_im * cmd_im);
      if (det <= 0.0) continue;
      a_re = (sdd * cmz_re - (cmd_re * cdz_re - cmd_im * cdz_im)) / det;
      a_im = (sdd * cmz_im - (cmd_re * cdz_im + cmd_im * cdz_re)) / det;
      b_re = (smm * cdz_re - (cmd_re * cmz_re + cmd_im * cmz_im)) / det;
      b_im = (smm * cdz_im - (cmd_re * cmz_im - cmd_im * cmz_re)) / det;
      late = (b_re * a_re + b_im * a_im) / (a_re * a_re + a_im * a_im);
      offsets.push_back(late);
      if (first - b.uw_len >= SETTLE) begin
        spread_sum += late * late;
        spread_n++;
        if (fabs(late) > fabs(worst)) worst = late;
      end
    end
  endfunction

  // One carrier at 3.2 Msym/s, 4,096-symbol QPSK bursts at levels from
  // -10 dB to +10 dB with the noise scaled alike (Es/N0 10.01 dB), the symbol
  // clock 100 ppm off the plan's period, at the timing gains of the row
  task automatic loop_gardner();
    real levels[5] = '{-10.0, -5.0, 0.0, 5.0, 10.0};
    int c = 5;
    int bursts = (frames > 0) ? frames : 10;
    plan_bank b = new();
    real bound = qpsk_ber(6.5);
    real measured;
    real spread_sum = 0.0;
    int spread_n = 0;
    real worst = 0.0;
    real spread;
    int n = 0;
    loop_seed();
    // Tap keys hold 65,536 symbol numbers of sd_mf, about 14 bursts
    if (bursts > 12) env.error("at most 12 bursts, because the tap keys wrap");
    b.cfg[c].enable = 1'b1;
    b.cfg[c].set_period(20.0);
    b.cfg[c].rolloff = 0;
    b.cfg[c].set_nco_hz(0.0);
    for (int i = 0; i < bursts; i++) b.add(mk(c, 120 + i * (4096 + 600), 4096, 1, 2, irange(0, 16)));
    b.build();
    loop_gains(b);
    env.sf_len = 65536 * ((120 + bursts * 4696) * 20 / 65536 + 2);
    env.bk.esn0_db = 7.0 + db(2.0);
    env.bk.gain_step_db = 0.0;
    env.bk.strong_mask = 0;
    env.bk.clock_ppm = 100.0;
    env.sb.strict_bits = 1'b0;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    env.reset(8, 1'b1);
    lane_tap::clear();
    lane_tap::enabled = 1'b1;
    env.sig.keep = 1'b1;
    program_lane();
    env.start_plan(b, 1);
    foreach (env.pred.expected[c][i]) begin
      tx_burst t = env.pred.expected[c][i].burst;
      real level = levels[i%5];
      if (t == null) continue;
      t.amp *= 10.0 ** (level / 20.0);
      env.sig.noise_step_t.push_back(t.t_open - 40.0 * t.period);
      env.sig.noise_step_scale.push_back(10.0 ** (level / 20.0));
    end
    env.stop_at_frame(1);
    env.wait_idle();
    env.sb.final_check(1'b1);
    begin
      int d;
      int m;
      int x;
      env.record_counts(0, d, m, x);
      env.check_counters(d, m, x);
      n = d;
    end

    // Sampling instants per burst
    foreach (env.pred.expected[c][i]) begin
      tx_burst t = env.pred.expected[c][i].burst;
      real offsets[$];
      real burst_sum = 0.0;
      int burst_n = 0;
      real burst_worst = 0.0;
      real settled_mean = 0.0;
      string trace = "";
      if (t == null || !lane_tap::has(c, i)) continue;
      timing_blocks(t, lane_tap::get(c, i), offsets, burst_sum, burst_n, burst_worst);
      foreach (offsets[j]) begin
        if (j * BLOCK >= SETTLE) settled_mean += offsets[j];
        if (j % 16 == 0) trace = {trace, $sformatf(" %.3f", offsets[j])};
      end
      settled_mean = (burst_n > 0) ? settled_mean / burst_n : 0.0;
      $display("burst %0d: level %.0f dB, symbol clock %.0f ppm, %0d blocks, timing error from payload symbol %0d: RMS %.4f, mean %.4f, worst %.4f symbols; every 16th block:%s",
               i, levels[i%5], t.clock_ppm, offsets.size(), SETTLE,
               (burst_n > 0) ? $sqrt(burst_sum / burst_n) : 0.0, settled_mean, burst_worst, trace);
      spread_sum += burst_sum;
      spread_n += burst_n;
      if (fabs(burst_worst) > fabs(worst)) worst = burst_worst;
    end
    spread = (spread_n > 0) ? $sqrt(spread_sum / spread_n) : 1.0;
    measured = ratio(env.sb.errors_measured, env.sb.bits_measured);
    $display("Gardner over levels: %0d errors in %0d bits, %0d bursts detected, %0d checked for slips, %0d slips",
             env.sb.errors_measured, env.sb.bits_measured, n, env.sb.slip_checked,
             env.sb.slip_bursts);
    env.figure("top_loop_gardner_ber_qpsk_ebn0_7db", measured, $sformatf("%.3e", bound));
    env.figure("top_loop_gardner_slips", env.sb.slip_bursts, "0");
    env.figure("top_loop_gardner_timing_rms_sym", spread, "reported");
    env.figure("top_loop_gardner_timing_worst_sym", worst, "reported");
    if (n != bursts) env.error($sformatf("%0d of %0d bursts detected", n, bursts));
    if (env.sb.slip_checked != n) env.error("slip check not applied to every burst");
    if (spread_n == 0) env.error("no timing block measured");
    if (measured > bound) env.error($sformatf("BER %.3e above %.3e", measured, bound));
  endtask

  // ---------------------------------------------------------------------------
  // BER AT THE ROW'S GAINS
  // ---------------------------------------------------------------------------
  // The plan of top_ber: 15 carriers at 2 Msym/s, 512-symbol QPSK payloads,
  // odd carriers measured at Eb/N0 7 dB beside even ones 10 dB stronger
  task automatic loop_ber();
    plan_knobs k = all_carriers();
    real measured;
    real bound = qpsk_ber(6.5);
    loop_seed();
    k.periods = '{32.0};
    k.modulation = 1;
    k.uw_len_code = 2;
    k.len_min = 576;
    k.len_max = 576;
    k.max_bursts = 8;
    k.b2b_percent = 60;
    k.load = 0.85;
    env.sf_len = 131072;
    env.bk.esn0_db = 7.0 + db(2.0);
    env.bk.gain_step_db = 0.0;
    env.bk.strong_mask = 16'h5555;
    env.sb.measure_mask = 16'haaaa;
    env.sb.strict_bits = 1'b0;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    env.reset(8, 1'b1);
    begin
      plan_gen g = new(k, env.sf_len);
      plan_bank b = g.make(env.uw);
      int first = env.mon.items.size();
      int d;
      int m;
      int x;
      int n_frames = (frames > 0) ? frames : 2;
      loop_gains(b);
      env.program_common();
      env.start_plan(b, n_frames);
      env.stop_at_frame(n_frames);
      env.wait_idle();
      env.sb.final_check(1'b1);
      env.record_counts(first, d, m, x);
      env.check_counters(d, m, x);
    end
    measured = ratio(env.sb.errors_measured, env.sb.bits_measured);
    $display("BER at Eb/N0 7 dB: %0d errors in %0d bits, %0d bursts checked for slips, %0d slips",
             env.sb.errors_measured, env.sb.bits_measured, env.sb.slip_checked,
             env.sb.slip_bursts);
    env.figure("top_loop_ber_qpsk_ebn0_7db", measured, $sformatf("%.3e", bound));
    env.figure("top_loop_ber_slips", env.sb.slip_bursts, "0");
    if (env.sb.bits_measured < 50000) env.error("fewer than 50,000 bits measured");
    if (measured > bound) env.error($sformatf("BER %.3e above %.3e", measured, bound));
  endtask
