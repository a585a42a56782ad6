// Top-level tests of the carrier lanes.
class lane_tests extends top_tests;
  int epoch_first;  // first monitor item of the last run

  function new(top_env env, string name);
    super.new(env, name);
  endfunction

  // ---------------------------------------------------------------------------
  // RUNS
  // ---------------------------------------------------------------------------
  // Common setup with FE_CTRL left at (or put back to) the value it had
  // after reset, so the front end runs at its reset settings
  task automatic program_lane();
    int unsigned at_reset;
    int unsigned v;
    env.apb.rd(REG_FE_CTRL, at_reset);
    env.program_common();
    env.apb.rd(REG_FE_CTRL, v);
    if (v != at_reset) env.apb.wr(REG_FE_CTRL, at_reset);
  endtask

  // One bank over a number of superframes, fully checked
  task automatic bank_run(plan_bank b, int n_frames);
    int first = env.mon.items.size();
    int d;
    int m;
    int x;
    epoch_first = first;
    program_lane();
    env.start_plan(b, n_frames);
    $display("plan: %0d entries, %0d tickets expected over %0d superframes", b.entries.size(),
             env.pred.total_expected(), n_frames);
    env.stop_at_frame(n_frames);
    env.wait_idle();
    env.sb.final_check(1'b1);
    env.record_counts(first, d, m, x);
    env.check_counters(d, m, x);
  endtask

  task automatic knob_run(plan_knobs k, int n_frames);
    plan_gen g = new(k, env.sf_len);
    plan_bank b = g.make(env.uw);
    bank_run(b, n_frames);
  endtask

  function plan_knobs carriers(int list[$]);
    plan_knobs k = new();
    k.carriers = list;
    return k;
  endfunction

  // Detected bursts with signal of the epoch, in record order
  function void detected(int from, output rec_item r[$], output tx_burst t[$]);
    r.delete();
    t.delete();
    for (int i = from; i < env.mon.items.size(); i++) begin
      rec_item item = env.mon.items[i];
      exp_record x;
      if (item.status != 0 || !carrier_valid(item.carrier)) continue;
      if (item.seq >= env.pred.expected[item.carrier].size()) continue;
      x = env.pred.expected[item.carrier][item.seq];
      if (x.burst == null || !x.burst.present) continue;
      r.push_back(item);
      t.push_back(x.burst);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // CARRIER 0 AT 0 HZ
  // ---------------------------------------------------------------------------
  // Carrier 0 alone and between its neighbours 1 and 15 (10 dB up), at
  // 200 ksym/s and 3.2 Msym/s, zero frequency offset, DC offset on the ADC
  task automatic carrier0();
    real periods[2] = '{320.0, 20.0};
    for (int with_neighbours = 0; with_neighbours < 2; with_neighbours++) begin
      foreach (periods[p]) begin
        plan_knobs k = with_neighbours ? carriers('{0, 1, 15}) : carriers('{0});
        int errors_before = env.sb.errors;
        k.periods = '{periods[p]};
        k.nco_zero_even = 1'b1;
        k.len_min = 96;
        k.len_max = (periods[p] > 100.0) ? 200 : 400;
        k.max_bursts = (periods[p] > 100.0) ? 4 : 16;
        k.b2b_percent = 30;
        k.load = 0.5;
        env.sf_len = 524288;
        env.bk.f_off_max = 0.0;
        env.bk.strong_mask = with_neighbours ? 16'h8002 : 0;
        env.sig.dc_re = 0.03 * 2048.0;
        env.sig.dc_im = -0.025 * 2048.0;
        env.mem.aw_stall = 10;
        env.mem.w_stall = 10;
        env.mem.b_stall = 10;
        env.reset(8, 1'b1);
        $display("carrier 0 %s at %.1f clocks per symbol, DC %.1f %.1f LSB",
                 with_neighbours ? "beside carriers 1 and 15" : "alone", periods[p], env.sig.dc_re,
                 env.sig.dc_im);
        // Bursts only in the second half of the superframe, so that the DC
        // loop has left its acquisition after reset
        begin
          plan_gen g = new(k, env.sf_len / 2);
          plan_bank b = g.make(env.uw);
          foreach (b.entries[i]) b.entries[i].start += int'($floor(env.sf_len / 2 / periods[p]));
          bank_run(b, 1);
        end
        carrier0_report(with_neighbours, periods[p], env.sb.errors - errors_before);
      end
    end
  endtask

  function void carrier0_report(bit with_neighbours, real period, int errors);
    int  n = 0;
    real worst = 0.0;
    for (int i = epoch_first; i < env.mon.items.size(); i++) begin
      rec_item r = env.mon.items[i];
      exp_record x;
      if (r.carrier != 0 || r.status != 0 || r.seq >= env.pred.expected[0].size()) continue;
      x = env.pred.expected[0][r.seq];
      if (x.burst == null || !x.burst.present || x.burst.period != period) continue;
      n++;
      if (fabs(r.snr_db - x.burst.esn0_db) > fabs(worst)) worst = r.snr_db - x.burst.esn0_db;
    end
    $display("carrier 0 %s at %.0f clocks per symbol: %0d bursts detected, worst Es/N0 error %.2f dB, %0d scoreboard errors in this run",
             with_neighbours ? "with neighbours" : "alone", period, n, worst, errors);
  endfunction

  // ---------------------------------------------------------------------------
  // OPENING SYMBOL OF A DETECTION
  // ---------------------------------------------------------------------------
  // One carrier per lane at 3.2 Msym/s with back-to-back 64-symbol bursts at
  // A = 16 and every UW at the late edge. Then the same on every carrier
  // (3.2 and 2 Msym/s in turn), and short bursts at random positions with
  // small gaps on every carrier, so that the estimator lags its detections.
  task automatic opening();
    for (int run = 0; run < 3; run++) begin
      // Carrier 0 at DC has its own test (carrier0)
      plan_knobs k = (run == 0) ? carriers('{3, 12}) :
          carriers('{1, 2, 3, 4, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15});
      k.periods = (run == 0) ? '{20.0} : '{20.0, 32.0};
      k.alternate = 1'b1;
      k.rolloff = 0;
      k.uw_len_code = 0;
      k.ap_min = 16;
      k.ap_max = 16;
      if (run < 2) begin
        k.len_min = 64;
        k.len_max = 64;
        k.b2b_percent = 100;
        k.load = 0.95;
        k.max_bursts = 40;
      end else begin
        k.len_min = 64;
        k.len_max = 100;
        k.b2b_percent = 50;
        k.load = 0.6;
        k.max_bursts = 30;
      end
      env.sf_len = 65536;
      // 8PSK at 25 dB or more, so that every bit is right unless the chain errs
      env.bk.late_edge = (run < 2);
      env.bk.esn0_db = 27.0;
      env.bk.strong_mask = 0;
      env.mem.aw_stall = 10;
      env.mem.w_stall = 10;
      env.mem.b_stall = 10;
      env.reset(8, 1'b1);
      lane_tap::clear();
      lane_tap::enabled = 1'b1;
      $display("%s", (run < 2) ? "back-to-back 64-symbol bursts, UW at the late edge" :
                                 "short bursts at random positions");
      knob_run(k, 1);
      opening_report();
    end
  endtask

  // Detection instants against the UW ends, from the tap
  function void opening_report();
    int  n = 0;
    real late_max = -1.0e9;
    int  outstanding_max = 0;
    for (int c = 0; c < 16; c++) begin
      foreach (env.pred.expected[c][i]) begin
        tx_burst b = env.pred.expected[c][i].burst;
        tap_burst t;
        real late;
        int open_before = 0;
        if (b == null || !b.present || !lane_tap::has(c, i)) continue;
        t = lane_tap::get(c, i);
        if (t.peak_sym < 0) continue;
        late = (real'(t.t_det) - (b.t0 + b.uw_len * b.period)) / b.period;
        if (late > late_max) late_max = late;
        foreach (env.pred.expected[c][j]) begin
          tx_burst o = env.pred.expected[c][j].burst;
          if (o != null && j >= i && o.t_open < real'(t.t_det)) open_before++;
        end
        if (open_before > outstanding_max) outstanding_max = open_before;
        n++;
      end
    end
    $display("%0d detections, at most %.1f symbols after the UW end, up to %0d bursts of the carrier open at a detection",
             n, late_max, outstanding_max);
  endfunction

  // ---------------------------------------------------------------------------
  // GARDNER LOOP OVER LEVELS
  // ---------------------------------------------------------------------------
  // One carrier at 3.2 Msym/s, 4,096-symbol QPSK bursts at levels from
  // -10 dB to +10 dB with the noise scaled alike (Es/N0 10.01 dB), the symbol
  // clock 100 ppm off the plan's period, random fractional timing
  task automatic gardner_level();
    real levels[5] = '{-10.0, -5.0, 0.0, 5.0, 10.0};
    int c = 5;
    int bursts = (frames > 0) ? frames : 10;
    plan_bank b = new();
    real bound = qpsk_ber(6.5);
    real measured;
    int n = 0;
    b.cfg[c].enable = 1'b1;
    b.cfg[c].set_period(20.0);
    b.cfg[c].rolloff = 0;
    b.cfg[c].set_nco_hz(0.0);
    for (int i = 0; i < bursts; i++) b.add(mk(c, 120 + i * (4096 + 600), 4096, 1, 2, irange(0, 16)));
    b.build();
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
    program_lane();
    env.start_plan(b, 1);
    // Levels per burst, the noise following from the opening's fill on
    foreach (env.pred.expected[c][i]) begin
      tx_burst t = env.pred.expected[c][i].burst;
      real level = levels[i%5];
      if (t == null) continue;
      t.amp *= 10.0 ** (level / 20.0);
      env.sig.noise_step_t.push_back(t.t_open - 40.0 * t.period);
      env.sig.noise_step_scale.push_back(10.0 ** (level / 20.0));
      $display("burst %0d: level %.0f dB, symbol clock %.0f ppm, start %.2f symbols", i, level,
               t.clock_ppm, t.delta + t.tau);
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
    measured = (env.sb.bits_measured > 0) ? real'(env.sb.errors_measured) / env.sb.bits_measured : 1.0;
    $display("Gardner over levels: %0d errors in %0d bits, %0d bursts detected, %0d checked for slips, %0d slips",
             env.sb.errors_measured, env.sb.bits_measured, n, env.sb.slip_checked,
             env.sb.slip_bursts);
    env.figure("top_gardner_level_ber_qpsk_ebn0_7db", measured, $sformatf("%.3e", bound));
    env.figure("top_gardner_level_slips", env.sb.slip_bursts, "0");
    if (n != bursts) env.error($sformatf("%0d of %0d bursts detected", n, bursts));
    if (env.sb.slip_checked != n) env.error("slip check not applied to every burst");
    if (measured > bound) env.error($sformatf("BER %.3e above %.3e", measured, bound));
  endtask

  // ---------------------------------------------------------------------------
  // RESIDUAL PHASE THROUGH THE CHAIN
  // ---------------------------------------------------------------------------
  // QPSK at Es/N0 10 dB, 512-symbol payloads. Each sd_trk output symbol is
  // compared with the model's matched filter output at the true timing,
  // frequency and phase from the same ADC samples, which is the sent symbol
  // plus the same noise, so the angle between the two is the chain's phase
  // error without the noise's own angle.
  task automatic trk_phase();
    plan_knobs k = all_carriers();
    rec_item r[$];
    tx_burst t[$];
    real sum_trk = 0.0;
    real sum_sent = 0.0;
    real sum_noise = 0.0;
    real peak = 0.0;
    string peak_at = "";
    longint n = 0;
    int missing = 0;
    real sum_carrier[16];
    int n_carrier[16];
    real sum_index[4];  // payload symbols 0, 1, 2 to 7, 8 on
    int n_index[4];
    real rms;
    real uw_rms;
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
      int kp = 5;
      int ki = 11;
      // Carrier loop gains for Es/N0 10 dB, or others on request. The
      // testbench's default of 2^-4 and 2^-9 gives 3.27 degrees RMS here.
      void'($value$plusargs("car_kp=%d", kp));
      void'($value$plusargs("car_ki=%d", ki));
      for (int c = 0; c < 16; c++) b.cfg[c].car_kp = kp;
      for (int c = 0; c < 16; c++) b.cfg[c].car_ki = ki;
      $display("carrier loop gains 2^-%0d and 2^-%0d", b.cfg[1].car_kp, b.cfg[1].car_ki);
      bank_run(b, (frames > 0) ? frames : 2);
    end
    detected(0, r, t);
    foreach (r[i]) begin
      tap_burst tb;
      if (!lane_tap::has(r[i].carrier, r[i].seq)) begin
        missing++;
        continue;
      end
      tb = lane_tap::get(r[i].carrier, r[i].seq);
      for (int s = t[i].uw_len; s < t[i].nsym; s++) begin
        real yr;
        real yi;
        real e;
        if (!tb.trk_re.exists(s)) begin
          missing++;
          break;
        end
        ideal_demod::kept_symbol(env.sig, t[i], s, yr, yi);
        e = $atan2(tb.trk_im[s] * yr - tb.trk_re[s] * yi, tb.trk_re[s] * yr + tb.trk_im[s] * yi);
        sum_trk += e * e;
        sum_carrier[r[i].carrier] += e * e;
        n_carrier[r[i].carrier]++;
        begin
          int bin = (s - t[i].uw_len < 2) ? s - t[i].uw_len : (s - t[i].uw_len < 8) ? 2 : 3;
          sum_index[bin] += e * e;
          n_index[bin]++;
        end
        if (fabs(e) > peak) begin
          peak = fabs(e);
          peak_at = $sformatf("carrier %0d seq %0d payload symbol %0d", r[i].carrier, r[i].seq,
                              s - t[i].uw_len);
        end
        e = $atan2(tb.trk_im[s] * t[i].sym_re[s] - tb.trk_re[s] * t[i].sym_im[s],
                   tb.trk_re[s] * t[i].sym_re[s] + tb.trk_im[s] * t[i].sym_im[s]);
        sum_sent += e * e;
        e = $atan2(yi * t[i].sym_re[s] - yr * t[i].sym_im[s],
                   yr * t[i].sym_re[s] + yi * t[i].sym_im[s]);
        sum_noise += e * e;
        n++;
      end
    end
    rms = (n > 0) ? $sqrt(sum_trk / n) * 180.0 / PI : 999.0;
    uw_rms = uw_phase_rms();
    $display("sd_trk output: %0d symbols of %0d bursts, %0d bursts without a full tap", n, r.size(),
             missing);
    $display("angle to the sent symbol %.2f degrees RMS, of which the noise alone %.2f; peak phase error %.1f degrees",
             $sqrt(sum_sent / ((n > 0) ? n : 1)) * 180.0 / PI,
             $sqrt(sum_noise / ((n > 0) ? n : 1)) * 180.0 / PI, peak * 180.0 / PI);
    $display("largest phase error at %s", peak_at);
    for (int c = 0; c < 16; c++)
      if (n_carrier[c] > 0)
        $display("carrier %0d: %.2f degrees RMS over %0d symbols", c,
                 $sqrt(sum_carrier[c] / n_carrier[c]) * 180.0 / PI, n_carrier[c]);
    for (int j = 0; j < 4; j++)
      if (n_index[j] > 0)
        $display("payload symbols %s: %.2f degrees RMS", (j == 0) ? "0" : (j == 1) ? "1" :
                 (j == 2) ? "2 to 7" : "8 on", $sqrt(sum_index[j] / n_index[j]) * 180.0 / PI);
    env.figure("top_trk_phase_rms_deg_esn0_10db", rms, "<=3");
    env.figure("top_trk_phase_uw_rms_deg_esn0_10db", uw_rms, "<=3");
    if (missing > 0) env.error($sformatf("%0d bursts without their sd_trk symbols", missing));
    if (n < 15000) env.error($sformatf("only %0d symbols measured", n));
    if (rms > 3.0) env.error($sformatf("residual phase error %.2f degrees RMS", rms));
  endtask

  // Phase of the UW estimate at the UW centre against the sent phase, after
  // each carrier's constant, as top_phase measures it
  function real uw_phase_rms();
    real sum = 0.0;
    int  n = 0;
    for (int c = 0; c < 16; c++) begin
      real sc = 0.0;
      real ss = 0.0;
      real constant;
      foreach (env.mon.items[i]) begin
        rec_item r = env.mon.items[i];
        exp_record x;
        if (r.carrier != c || r.status != 0) continue;
        x = env.pred.expected[c][r.seq];
        sc += $cos(TWO_PI * (r.phase - x.burst.phase0));
        ss += $sin(TWO_PI * (r.phase - x.burst.phase0));
      end
      constant = $atan2(ss, sc) / TWO_PI;
      foreach (env.mon.items[i]) begin
        rec_item r = env.mon.items[i];
        exp_record x;
        real centre;
        real err;
        if (r.carrier != c || r.status != 0) continue;
        x = env.pred.expected[c][r.seq];
        centre = (x.burst.uw_len - 1) / 2.0;
        err = wrap_half(r.phase + r.freq * centre - constant - x.burst.phase_at(centre));
        sum += (err * 360.0) ** 2;
        n++;
      end
    end
    return (n > 0) ? $sqrt(sum / n) : 999.0;
  endfunction

  // ---------------------------------------------------------------------------
  // TARGETS THROUGH THE HALFBAND CASCADE
  // ---------------------------------------------------------------------------
  // BER target as top_ber measures it, at 0.8 Msym/s (d = 2) or 0.2 Msym/s (d = 4)
  task automatic ber_rate(real period, int sf_len, int n_frames);
    plan_knobs k = all_carriers();
    real measured;
    real bound = qpsk_ber(6.5);
    string tag = $sformatf("d%0d", decim_of_period(int'(period * 65536.0)));
    k.periods = '{period};
    k.modulation = 1;
    k.uw_len_code = 2;
    k.len_min = 576;
    k.len_max = 576;
    k.max_bursts = 8;
    k.b2b_percent = 60;
    k.load = 0.85;
    env.sf_len = sf_len;
    env.bk.esn0_db = 7.0 + db(2.0);
    env.bk.gain_step_db = 0.0;
    env.bk.strong_mask = 16'h5555;  // even carriers 10 dB up, odd ones measured
    env.sb.measure_mask = 16'haaaa;
    env.sb.strict_bits = 1'b0;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    env.reset(8, 1'b1);
    knob_run(k, (frames > 0) ? frames : n_frames);
    measured = (env.sb.bits_measured > 0) ? real'(env.sb.errors_measured) / env.sb.bits_measured : 1.0;
    $display("BER at Eb/N0 7 dB, %.1f clocks per symbol: %0d errors in %0d bits, theory at 7 dB %.3e",
             period, env.sb.errors_measured, env.sb.bits_measured, qpsk_ber(7.0));
    env.figure($sformatf("top_ber_%s_qpsk_ebn0_7db", tag), measured, $sformatf("%.3e", bound));
    env.figure($sformatf("top_ber_%s_bits", tag), env.sb.bits_measured, ">=50000");
    if (env.sb.bits_measured < 50000) env.error("fewer than 50,000 bits measured");
    if (measured > bound) env.error($sformatf("BER %.3e above %.3e", measured, bound));
  endtask

  // Detection target as top_detect measures it, at 0.2 Msym/s (d = 4). The
  // plan and the bursts of all n_frames superframes are drawn as one run
  // would draw them, and only superframe `frame` is simulated, moved to
  // superframe 0. Each part applies the rate limits to its own bursts, and the
  // noise-only apertures are counted over all superframes.
  task automatic detect_rate(real period, int n_frames, int frame);
    plan_knobs k = all_carriers();
    real pd;
    int n = (frames > 0) ? frames : n_frames;
    int noise_all = 0;
    int noise_kept = -1;
    string tag = $sformatf("d%0d_%0d", decim_of_period(int'(period * 65536.0)), frame + 1);
    k.periods = '{period};
    k.rolloff = 0;
    k.uw_len_code = 2;
    k.len_min = 96;
    k.len_max = 96;
    k.max_bursts = 70;
    k.b2b_percent = 100;
    k.load = 0.95;
    k.ap_min = 16;
    k.ap_max = 16;
    k.no_signal_percent = 70;
    env.sf_len = 65536 * 32;
    env.bk.esn0_db = 2.0;
    env.bk.gain_step_db = 0.0;
    env.bk.strong_mask = 0;
    env.sb.strict_bits = 1'b0;
    env.sb.check_est = 1'b0;
    env.reset(8, 1'b1);
    begin
      plan_gen g = new(k, env.sf_len);
      plan_bank b = g.make(env.uw);
      program_lane();
      env.start_plan(b, n);
      for (int f = 0; f < n; f++) begin
        int tickets;
        int present;
        int noise;
        int unsigned hash;
        frame_digest(f, tickets, present, noise, hash);
        $display("superframe %0d of %0d: %0d tickets, %0d with signal, %0d without, draws %08x", f,
                 n, tickets, present, noise, hash);
        noise_all += noise;
        if (f == frame) noise_kept = noise;
      end
      if (frame >= n) env.error($sformatf("superframe %0d not among the %0d drawn", frame, n));
      keep_frame(frame);
      // Signal or noise decides the outcome statistically here
      for (int c = 0; c < 16; c++) begin
        foreach (env.pred.expected[c][i]) begin
          if (env.pred.expected[c][i].allowed == OK_DETECTED || env.pred.expected[c][i].allowed == OK_MISSED)
            env.pred.expected[c][i].allowed = OK_DETECTED | OK_MISSED;
        end
      end
      $display("plan: %0d entries, %0d tickets in superframe %0d of %0d", b.entries.size(),
               env.pred.total_expected(), frame, n);
      env.stop_at_frame(1);
      env.wait_idle();
      env.sb.final_check(1'b1);
    end
    pd = (env.sb.n_present > 0) ? real'(env.sb.n_detected_present) / env.sb.n_present : 0.0;
    $display("detected %0d of %0d bursts; %0d false detections in %0d noise-only apertures",
             env.sb.n_detected_present, env.sb.n_present, env.sb.n_false, env.sb.n_noise);
    env.figure($sformatf("top_detect_%s_pd_esn0_2db", tag), pd, ">=0.99");
    env.figure($sformatf("top_detect_%s_bursts", tag), env.sb.n_present, "-");
    env.figure($sformatf("top_detect_%s_false", tag),
               env.sb.n_false * 2000.0 / ((env.sb.n_noise > 0) ? env.sb.n_noise : 1),
               "<=2_per_2000");
    env.figure($sformatf("top_detect_%s_noise_apertures", tag), env.sb.n_noise, "-");
    env.figure($sformatf("top_detect_%s_noise_apertures_all", tag), noise_all, ">=2000");
    if (pd < 0.99) env.error($sformatf("detection probability %.4f", pd));
    if (env.sb.n_false * 2000.0 > 2.0 * env.sb.n_noise)
      env.error($sformatf("%0d false detections in %0d apertures", env.sb.n_false, env.sb.n_noise));
    if (env.sb.n_noise != noise_kept)
      env.error($sformatf("%0d noise-only apertures recorded, %0d sent", env.sb.n_noise,
                          noise_kept));
    if (noise_all < 2000)
      env.error($sformatf("only %0d noise-only apertures in %0d superframes, 2,000 needed",
                          noise_all, n));
  endtask

  // Tickets of one scheduled superframe and a hash of their draws, so that
  // the parts of a split run can be seen to share them
  function void frame_digest(int frame, output int tickets, output int present, output int noise,
                             output int unsigned hash);
    tickets = 0;
    present = 0;
    noise = 0;
    hash = 32'h811c_9dc5;
    for (int c = 0; c < 16; c++) begin
      foreach (env.pred.expected[c][i]) begin
        exp_record r = env.pred.expected[c][i];
        tx_burst b = r.burst;
        bit [63:0] words[5];
        if (r.superframe != frame) continue;
        tickets++;
        if (b == null) continue;
        if (b.present) present++;
        else noise++;
        words = '{64'(b.present), $realtobits(b.delta + b.tau), $realtobits(b.f_off),
                  $realtobits(b.phase0), $realtobits(b.esn0_db)};
        foreach (words[w]) hash = (hash ^ words[w][31:0] ^ words[w][63:32]) * 32'h0100_0193;
        foreach (b.bits[j]) hash = (hash ^ 32'(b.bits[j])) * 32'h0100_0193;
      end
    end
  endfunction

  // Predictor and signal cut down to one scheduled superframe, moved to
  // superframe 0 with its draws unchanged. The carrier phase is advanced by
  // the shift, so the ADC sees the same signal as in superframe `frame` of the
  // whole run. Only the first opening of each carrier differs, cold here
  // where the last burst of the superframe before left the lane warm.
  function void keep_frame(int frame);
    longint shift = longint'(frame) * env.sf_len;
    real dt = real'(shift);
    sf_span first = env.pred.frames[0];
    int turned_cold = 0;
    env.sig.clear();
    for (int c = 0; c < 16; c++) begin
      exp_record kept[$];
      tx_burst kept_bursts[$];
      real need = -1.0e30;
      foreach (env.pred.expected[c][i]) begin
        exp_record r = env.pred.expected[c][i];
        tx_burst b = r.burst;
        if (r.superframe != frame) continue;
        if (b == null) env.error({"a ticket without an opening cannot be moved: ", r.describe()});
        r.seq = kept.size();
        r.superframe = 0;
        r.t_open -= dt;
        if (b != null) begin
          b.seq = r.seq;
          b.superframe = 0;
          b.t_sf -= dt;
          b.t_s -= dt;
          b.t_open -= dt;
          b.t_end -= dt;
          b.need_end -= dt;
          b.t0 -= dt;
          b.t_first -= dt;
          b.t_last -= dt;
          b.phase0 = frac(b.phase0 + frac(b.fc_norm * dt));
          if (!b.cold && b.t_open >= need + LANE_DRAIN) turned_cold++;
          b.cold = b.t_open >= need + LANE_DRAIN;
          if (b.need_end > need) need = b.need_end;
          if (b.present && b.t_first <= real'(env.top.now))
            env.error($sformatf("carrier %0d seq %0d starts before the cut, at %.0f", c, r.seq,
                                b.t_first));
          if (b.present) env.sig.add(b);
        end
        kept.push_back(r);
        kept_bursts.push_back(b);
      end
      env.pred.expected[c] = kept;
      env.pred.bursts[c] = kept_bursts;
      env.pred.next_seq[c] = kept.size();
    end
    $display("superframe %0d moved to superframe 0, %0d openings cold here and warm in one run",
             frame, turned_cold);
    env.pred.frames = '{first};
    env.pred.scheduled = 1;
    env.frames_planned = 1;
  endfunction
  // Detection rate of the 48 or 32-symbol UW at Es/N0 2 dB, on the plan of
  // top_detect with the shortest bursts of that UW. The requirements give a
  // rate for the 64-symbol UW only, so the records are checked and the rate
  // is reported with its 95% Wilson interval, without a limit.
  task automatic detect_short_uw(int len_code);
    plan_knobs k = all_carriers();
    int uw_len = uw_length_of(len_code);
    int n_frames = (frames > 0) ? frames : 4;
    int on_peak = 0;
    int sent_grid[2];
    int detected_grid[2];
    int sent_place[2];
    int detected_place[2];
    int n;
    real pd;
    real z = 1.96;
    real centre;
    real half;
    rec_item r[$];
    tx_burst t[$];
    bit dump = $test$plusargs("detect_dump");
    k.periods = '{20.0, 32.0};
    k.alternate = 1'b1;
    k.rolloff = 0;
    k.uw_len_code = len_code;
    k.len_min = uw_len + PAYLOAD_MIN;
    k.len_max = uw_len + PAYLOAD_MIN;
    k.max_bursts = 60;
    k.b2b_percent = 100;
    k.load = 0.95;
    k.ap_min = 16;
    k.ap_max = 16;
    k.no_signal_percent = 30;
    env.sf_len = 65536;
    env.bk.esn0_db = 2.0;
    env.bk.gain_step_db = 0.0;
    env.bk.strong_mask = 0;
    env.sb.strict_bits = 1'b0;
    env.sb.check_est = 1'b0;
    env.reset(8, 1'b1);
    epoch_first = env.mon.items.size();
    if (dump) lane_tap::enabled = 1'b1;
    begin
      plan_gen g = new(k, env.sf_len);
      plan_bank b = g.make(env.uw);
      program_lane();
      env.start_plan(b, n_frames);
      // Signal or noise decides the outcome statistically here
      for (int c = 0; c < 16; c++) begin
        foreach (env.pred.expected[c][i]) begin
          if (env.pred.expected[c][i].allowed == OK_DETECTED || env.pred.expected[c][i].allowed == OK_MISSED)
            env.pred.expected[c][i].allowed = OK_DETECTED | OK_MISSED;
        end
      end
      $display("plan: %0d entries, %0d tickets over %0d superframes, UW %0d, T %0d", b.entries.size(),
               env.pred.total_expected(), n_frames, uw_len, default_threshold(uw_len));
      env.stop_at_frame(n_frames);
      env.wait_idle();
      env.sb.final_check(1'b1);
    end

    // UW start of each detection against the sent one, within the bound of
    // the scoreboard's start offset check
    detected(epoch_first, r, t);
    foreach (r[i]) begin
      real d_grid = $floor(r[i].start_offset / 2.0 - r[i].timing + 0.5) + r[i].timing;
      real bound = (t[i].cold ? env.sb.grid_tol(t[i]) : 1.0) + env.sb.timing_tol(t[i]);
      if (fabs(d_grid - (t[i].delta + t[i].tau)) <= bound) on_peak++;
    end

    // Sent bursts by sampling phase and by place in the aperture. A burst that
    // continues the symbol grid of the carrier's last sent burst, when that one
    // was detected, is sampled where its timing estimate left the grid. Every
    // other burst meets the on-time grid at a random phase.
    for (int c = 0; c < 16; c++) begin
      tx_burst last = null;
      bit last_hit = 1'b0;
      foreach (env.pred.expected[c][i]) begin
        tx_burst b = env.pred.expected[c][i].burst;
        bit hit = 1'b0;
        bit on_grid = 1'b0;
        bit far;
        if (b == null || !b.present || i >= env.sb.pos[c]) continue;
        for (int j = epoch_first; j < env.mon.items.size(); j++)
        if (env.mon.items[j].carrier == c && env.mon.items[j].seq == b.seq)
          hit = env.mon.items[j].status == 0;
        if (last != null) begin
          real gap = (b.t0 - last.t0 - last.nsym * last.sym_period()) / b.period;
          on_grid = last_hit && !b.cold && fabs(gap - $floor(gap + 0.5)) < 1.0e-6;
        end
        far = fabs(b.delta + b.tau) > 12.0;
        sent_grid[on_grid]++;
        sent_place[far]++;
        if (hit) begin
          detected_grid[on_grid]++;
          detected_place[far]++;
        end
        last = b;
        last_hit = hit;
      end
    end
    $display("UW on the grid of a detected burst: detected %0d of %0d", detected_grid[1], sent_grid[1]);
    $display("UW at a random sampling phase (cold opening or new grid): detected %0d of %0d",
             detected_grid[0], sent_grid[0]);
    $display("UW start within 12 symbols of S: detected %0d of %0d", detected_place[0], sent_place[0]);
    $display("UW start beyond 12 symbols from S: detected %0d of %0d", detected_place[1], sent_place[1]);
    if (env.sb.n_present == 0) env.error("no burst sent");
    n = (env.sb.n_present > 0) ? env.sb.n_present : 1;
    pd = real'(env.sb.n_detected_present) / n;
    centre = (pd + z * z / (2.0 * n)) / (1.0 + z * z / n);
    half = z * $sqrt(pd * (1.0 - pd) / n + z * z / (4.0 * n * n)) / (1.0 + z * z / n);
    $display("UW %0d: detected %0d of %0d bursts (%0d with the UW start within the start offset bound), 95%% interval %.4f to %.4f; %0d false detections in %0d noise-only apertures",
             uw_len, env.sb.n_detected_present, env.sb.n_present, on_peak, centre - half,
             centre + half, env.sb.n_false, env.sb.n_noise);
    env.figure($sformatf("top_detect_uw%0d_pd_esn0_2db", uw_len), pd, "-");
    env.figure($sformatf("top_detect_uw%0d_pd_low", uw_len), centre - half, "-");
    env.figure($sformatf("top_detect_uw%0d_pd_high", uw_len), centre + half, "-");
    env.figure($sformatf("top_detect_uw%0d_bursts", uw_len), env.sb.n_present, "-");
    env.figure($sformatf("top_detect_uw%0d_false", uw_len), env.sb.n_false, "-");
    env.figure($sformatf("top_detect_uw%0d_noise_apertures", uw_len), env.sb.n_noise, "-");
    env.figure($sformatf("top_detect_uw%0d_pd_on_grid", uw_len),
               real'(detected_grid[1]) / ((sent_grid[1] > 0) ? sent_grid[1] : 1), "-");
    env.figure($sformatf("top_detect_uw%0d_pd_random_phase", uw_len),
               real'(detected_grid[0]) / ((sent_grid[0] > 0) ? sent_grid[0] : 1), "-");
    if (dump) dump_detection(epoch_first);
  endtask

  // Every opened burst with what was sent and what the lane did, every sd_mf
  // item and the UW table, for scripts/detect_split.py (+detect_dump)
  function void dump_detection(int from);
    int fd = $fopen("detect_bursts.txt", "w");
    $fdisplay(fd, "carrier seq superframe period aperture uw uw_len length present cold delta tau f_off phase0 esn0_db t0 t_s t_open nsym status tap_s0 tap_cold peak_sym peak_mid have_hdr timing start_offset freq snr_db");
    for (int c = 0; c < 16; c++) begin
      foreach (env.pred.expected[c][i]) begin
        exp_record x = env.pred.expected[c][i];
        tx_burst b = x.burst;
        tap_burst t;
        int status = -1;
        if (b == null || i >= env.sb.pos[c]) continue;
        for (int j = from; j < env.mon.items.size(); j++)
        if (env.mon.items[j].carrier == c && env.mon.items[j].seq == x.seq)
          status = env.mon.items[j].status;
        t = lane_tap::has(c, x.seq) ? lane_tap::get(c, x.seq) : null;
        $fdisplay(fd,
                  "%0d %0d %0d %.6f %0d %0d %0d %0d %0d %0d %0d %.6f %.6f %.6f %.3f %.3f %.3f %.3f %0d %0d %0d %0d %0d %0d %0d %.6f %0d %.6f %.3f",
                  c, x.seq, b.superframe, b.period, b.entry.aperture, b.entry.uw, b.uw_len,
                  b.entry.length, b.present, b.cold, b.delta, b.tau, b.f_off, b.phase0, b.esn0_db,
                  b.t0, b.t_s, b.t_open, b.nsym, status, (t != null) ? t.s0 : -1,
                  (t != null) ? t.cold : 0, (t != null) ? t.peak_sym : -1,
                  (t != null) ? t.peak_mid : -1, (t != null) ? t.have_hdr : 0,
                  (t != null) ? t.timing : 0.0, (t != null) ? t.start_offset : 0,
                  (t != null) ? t.freq : 0.0, (t != null) ? t.snr_db : 0.0);
      end
    end
    $fclose(fd);

    fd = $fopen("detect_mf.txt", "w");
    foreach (lane_tap::mf_re[key])
    $fdisplay(fd, "%0d %0d %0d %0d %0d", key / 131072, (key % 131072) / 2, key % 2,
              int'(lane_tap::mf_re[key]), int'(lane_tap::mf_im[key]));
    $fclose(fd);

    fd = $fopen("detect_uw.txt", "w");
    foreach (env.uw[u]) begin
      string line = $sformatf("%0d %0d %0d", u, env.uw[u].length(), env.uw[u].threshold);
      for (int k = 0; k < env.uw[u].length(); k++) line = {line, $sformatf(" %0d", env.uw[u].sym[k])};
      $fdisplay(fd, "%s", line);
    end
    $fclose(fd);
  endfunction

  // ---------------------------------------------------------------------------
  // DIAGNOSIS AT THE UNIT BOUNDARIES
  // ---------------------------------------------------------------------------
  // Every payload symbol of a burst at each boundary, against the model: the
  // model's matched filter at the true timing, frequency and phase, sd_est's
  // output derotated by its own estimates, sd_trk's output, and sd_map's
  // LLRs against the max-log values of sd_trk's output
  function void diagnose(int c, int seq, bit all_symbols = 1'b0);
    exp_record x = env.pred.expected[c][seq];
    tx_burst b = x.burst;
    tap_burst t;
    int nb;
    if (b == null || !lane_tap::has(c, seq)) begin
      $display("DIAG carrier %0d seq %0d: nothing tapped", c, seq);
      return;
    end
    t = lane_tap::get(c, seq);
    nb = bits_per_symbol(b.entry.modulation);
    $display("DIAG carrier %0d seq %0d: %s", c, seq, env.sb.neighbours(b));
    $display("DIAG   opening s0 %0d cold %0d, peak symbol %0d phase %0d, start offset %0d, sent start %.3f",
             t.s0, t.cold, t.peak_sym, t.peak_mid, t.start_offset, b.delta + b.tau);
    $display("DIAG   estimates: freq %.5f (sent %.5f), timing %.4f (sent tau %.4f), Es/N0 %.2f (sent %.2f), amplitude %0d, llr %0d * 2^-%0d",
             t.freq, b.f_off, t.timing, b.tau, t.snr_db, b.esn0_db, t.amplitude, t.llr_mant,
             t.llr_exp);
    seam_report(b, t);
    if (c == lane_tap::dump_carrier) dump_scene(b, t);
    for (int s = b.uw_len; s < b.nsym; s++) begin
      real yr;
      real yi;
      real e_model;
      real e_est = 0.0;
      real e_trk = 0.0;
      real ph;
      int  model_bits[3];
      int  trk_bits[3];
      int  llr_bits[3];
      int  sent_bits[3];
      string llr_text = "";
      bit  show;
      int  k = (s - b.uw_len) * nb;
      ideal_demod::kept_symbol(env.sig, b, s, yr, yi);
      decide(b.entry.modulation, s, yr, yi, model_bits[0], model_bits[1], model_bits[2]);
      e_model = $atan2(yi * b.sym_re[s] - yr * b.sym_im[s], yr * b.sym_re[s] + yi * b.sym_im[s]);
      if (t.est_re.exists(s)) begin
        real zr;
        real zi;
        ph = -TWO_PI * (t.phase_payload + t.freq * (s - b.uw_len));
        zr = t.est_re[s] * $cos(ph) - t.est_im[s] * $sin(ph);
        zi = t.est_re[s] * $sin(ph) + t.est_im[s] * $cos(ph);
        e_est = $atan2(zi * b.sym_re[s] - zr * b.sym_im[s], zr * b.sym_re[s] + zi * b.sym_im[s]);
      end
      trk_bits = '{-1, -1, -1};
      // pi/2-BPSK leaves sd_trk rotated back by s quarter turns
      if (t.trk_re.exists(s)) begin
        int  q = (b.entry.modulation == 0) ? s % 4 : 0;
        real cr = $cos(PI / 2.0 * q);
        real sr = $sin(PI / 2.0 * q);
        real zr = t.trk_re[s] * cr - t.trk_im[s] * sr;
        real zi = t.trk_re[s] * sr + t.trk_im[s] * cr;
        e_trk = $atan2(zi * b.sym_re[s] - zr * b.sym_im[s], zr * b.sym_re[s] + zi * b.sym_im[s]);
        decide(b.entry.modulation, s, zr, zi, trk_bits[0], trk_bits[1], trk_bits[2]);
      end
      show = all_symbols;
      for (int j = 0; j < 3; j++) begin
        sent_bits[j] = (j < nb) ? b.bits[k+j] : 0;
        llr_bits[j]  = -1;
        if (j < nb && k + j < t.llr.size()) begin
          llr_bits[j] = (t.llr[k+j] < 0) ? 1 : 0;
          llr_text = {llr_text, $sformatf(" %0d", t.llr[k+j])};
        end
        if (j < nb && (llr_bits[j] != sent_bits[j] || trk_bits[j] != sent_bits[j] ||
                       model_bits[j] != sent_bits[j]))
          show = 1'b1;
      end
      if (show)
        $display("DIAG   symbol %0d: model %.1f deg, sd_est %.1f deg, sd_trk %.1f deg (%.0f %.0f), LLRs%s; bits sent %0d%0d%0d model %0d%0d%0d sd_trk %0d%0d%0d sd_map %0d%0d%0d",
                 s, e_model * 180.0 / PI, e_est * 180.0 / PI, e_trk * 180.0 / PI,
                 t.trk_re.exists(s) ? t.trk_re[s] : 0.0, t.trk_re.exists(s) ? t.trk_im[s] : 0.0,
                 llr_text, sent_bits[0], sent_bits[1], sent_bits[2], model_bits[0], model_bits[1],
                 model_bits[2], trk_bits[0], trk_bits[1], trk_bits[2], llr_bits[0], llr_bits[1],
                 llr_bits[2]);
    end
  endfunction

  // ADC samples around a burst with the burst's own signal and that of every
  // other sent burst apart, and the burst's parameters, for an offline model
  // of sd_chan, sd_tune and sd_mf
  function void dump_scene(tx_burst b, tap_burst t);
    int fd = $fopen($sformatf("dump_adc_%0d.txt", b.carrier), "w");
    longint t_lo = longint'($floor(b.t_first)) - 8192;
    longint t_hi = longint'($ceil(b.t_last)) + 8192;
    tx_burst others[$];
    for (int c = 0; c < 16; c++) begin
      foreach (env.pred.expected[c][i]) begin
        tx_burst o = env.pred.expected[c][i].burst;
        if (o == null || !o.present || o == b) continue;
        if (o.t_last < real'(t_lo) || o.t_first > real'(t_hi)) continue;
        others.push_back(o);
      end
    end
    for (longint tt = t_lo; tt <= t_hi; tt++) begin
      real own_re = 0.0;
      real own_im = 0.0;
      real other_re = 0.0;
      real other_im = 0.0;
      if (tt < env.sig.kept_t0 || tt - env.sig.kept_t0 >= env.sig.kept_i.size()) continue;
      b.add_to(tt, own_re, own_im);
      foreach (others[i]) others[i].add_to(tt, other_re, other_im);
      $fdisplay(fd, "%0d %0d %0d %.4f %.4f %.4f %.4f", tt, env.sig.kept_i[tt-env.sig.kept_t0],
                env.sig.kept_q[tt-env.sig.kept_t0], own_re, own_im, other_re, other_im);
    end
    $fclose(fd);
    fd = $fopen($sformatf("dump_burst_%0d.txt", b.carrier), "w");
    $fdisplay(fd, "t0 %.6f", b.t0);
    $fdisplay(fd, "period %.9f", b.sym_period());
    $fdisplay(fd, "fc_norm %.12f", b.fc_norm);
    $fdisplay(fd, "nco_hz %.3f", b.cfg.nco_hz());
    $fdisplay(fd, "amp %.6f", b.amp);
    $fdisplay(fd, "phase0 %.9f", b.phase0);
    $fdisplay(fd, "f_off %.9f", b.f_off);
    $fdisplay(fd, "walk_rate %.9f", b.walk_rate);
    $fdisplay(fd, "alpha %.3f", b.cfg.alpha());
    $fdisplay(fd, "uw_len %0d", b.uw_len);
    $fdisplay(fd, "nsym %0d", b.nsym);
    $fdisplay(fd, "modulation %0d", b.entry.modulation);
    $fdisplay(fd, "dc %.6f %.6f", env.sig.dc_re, env.sig.dc_im);
    $fdisplay(fd, "noise_sigma %.6f", env.sig.noise_sigma);
    $fdisplay(fd, "s0 %0d", t.s0);
    $fdisplay(fd, "peak %0d %0d", t.peak_sym, t.peak_mid);
    $fdisplay(fd, "est_timing %.6f", t.timing);
    $fdisplay(fd, "est_freq %.8f", t.freq);
    $fdisplay(fd, "est_phase %.8f", t.phase);
    $fdisplay(fd, "est_amp %0d", t.amplitude);
    // Settings of every carrier, from its first sent burst
    for (int c = 0; c < 16; c++) begin
      tx_burst o;
      if (env.pred.expected[c].size() == 0) continue;
      o = env.pred.expected[c][0].burst;
      if (o == null) continue;
      $fdisplay(fd, "carrier %0d period %.4f nco_hz %.1f alpha %.2f amp %.3f", c, o.period,
                o.cfg.nco_hz(), o.cfg.alpha(), o.amp);
    end
    foreach (others[i])
      $fdisplay(fd, "other %0d seq %0d t %.1f %.1f amp %.3f esn0 %.2f", others[i].carrier,
                others[i].seq, others[i].t_first, others[i].t_last, others[i].amp, others[i].esn0_db);
    for (int s = 0; s < b.nsym; s++) $fdisplay(fd, "sym %0d %.6f %.6f", s, b.sym_re[s], b.sym_im[s]);
    $fclose(fd);
  endfunction

  // sd_mf samples around the seam against the model's matched filter on the
  // grid before the correction (true position n - u0 - tau) and after it
  // (n - u0), normalized by sd_est's amplitude and phase estimates
  function void seam_report(tx_burst b, tap_burst t);
    int u0;
    int seam = -1;
    int key = b.carrier * 65536 + t.seq;
    // u0 as sd_est takes it: the on-time symbol nearest the UW start
    u0 = int'($floor((2.0 * (t.peak_sym - b.uw_len + 1) + t.peak_mid) / 2.0 - t.timing + 0.5));
    if (lane_tap::seam_sym.exists(key)) seam = lane_tap::seam_sym[key];
    $display("DIAG   u0 %0d, seam at symbol %0d (payload index %0d), timing %.4f", u0, seam,
             seam - u0, t.timing);
    // Instant that the seam sample matches best
    if (seam >= 0 && lane_tap::mf_re.exists(b.carrier * 131072 + 2 * seam)) begin
      int  k = b.carrier * 131072 + 2 * seam;
      real best = 1.0e9;
      real best_u = 0.0;
      real pos = seam - u0;
      real ph = -TWO_PI * (t.phase + t.freq * pos);
      real zr = (lane_tap::mf_re[k] * $cos(ph) - lane_tap::mf_im[k] * $sin(ph)) / t.amplitude;
      real zi = (lane_tap::mf_re[k] * $sin(ph) + lane_tap::mf_im[k] * $cos(ph)) / t.amplitude;
      for (real u = pos - 1.0; u <= pos + 1.0; u += 0.01) begin
        real mr;
        real mi;
        ideal_demod::kept_at(env.sig, b, u, mr, mi);
        if ((zr - mr) ** 2 + (zi - mi) ** 2 < best) begin
          best = (zr - mr) ** 2 + (zi - mi) ** 2;
          best_u = u;
        end
      end
      $display("DIAG   seam sample fits the model best at %.2f symbols, distance %.3f; corrected instant %.2f, previous strobe %.2f",
               best_u, $sqrt(best), pos, pos - 0.5 - t.timing);
    end
    for (int n = u0 + b.uw_len - 4; n < u0 + b.uw_len + 12; n++) begin
      for (int mid = 0; mid < 2; mid++) begin
        int  k = b.carrier * 131072 + 2 * n + mid;
        real pos = n - u0 + 0.5 * mid;
        real ph;
        real zr;
        real zi;
        real pre_r;
        real pre_i;
        real post_r;
        real post_i;
        if (!lane_tap::mf_re.exists(k)) continue;
        ph = -TWO_PI * (t.phase + t.freq * pos);
        zr = (lane_tap::mf_re[k] * $cos(ph) - lane_tap::mf_im[k] * $sin(ph)) / t.amplitude;
        zi = (lane_tap::mf_re[k] * $sin(ph) + lane_tap::mf_im[k] * $cos(ph)) / t.amplitude;
        ideal_demod::kept_at(env.sig, b, pos - t.timing, pre_r, pre_i);
        ideal_demod::kept_at(env.sig, b, pos, post_r, post_i);
        $display("DIAG   sd_mf %0d%s%s: (%.3f %.3f), model before the seam (%.3f %.3f) distance %.3f, after (%.3f %.3f) distance %.3f",
                 n, mid ? " mid" : " on ", (n == seam && !mid) ? " seam" : "     ", zr, zi, pre_r,
                 pre_i, $sqrt((zr - pre_r) ** 2 + (zi - pre_i) ** 2), post_r, post_i,
                 $sqrt((zr - post_r) ** 2 + (zi - post_i) ** 2));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // SEAM AFTER A LARGE NEGATIVE STEP
  // ---------------------------------------------------------------------------
  // The top_plan_switch case reduced: 8PSK at Es/N0 20 dB, one carrier per
  // lane at 1 Msym/s, cold openings, true starts a fraction of -0.42 symbols
  // off the opening grid so that the timing correction is a negative step of
  // about 0.4 symbols
  task automatic seam();
    plan_bank b = new();
    int list[2] = '{4, 15};
    int bursts = (frames > 0) ? frames : 16;
    foreach (list[i]) begin
      int c = list[i];
      b.cfg[c].enable = 1'b1;
      b.cfg[c].set_period(64.0);
      b.cfg[c].rolloff = 1;
      b.cfg[c].set_nco_hz(0.0);
      for (int j = 0; j < bursts; j++) b.add(mk(c, 60 + j * 650, 246, 2, 0, 10));
    end
    b.build();
    env.sf_len = 65536 * ((60 + bursts * 650) * 64 / 65536 + 2);
    env.bk.esn0_db = 20.0;
    env.bk.gain_step_db = 0.0;
    env.bk.strong_mask = 0;
    env.bk.force_frac = 1'b1;
    env.bk.start_frac = 0.58;
    env.reset(8, 1'b1);
    lane_tap::clear();
    lane_tap::enabled = 1'b1;
    env.sig.keep = 1'b1;
    bank_run(b, 1);
    diagnose_errors();
  endtask

  // Bursts of the last run whose LLR signs differ from the sent bits
  function void diagnose_errors();
    for (int i = epoch_first; i < env.mon.items.size(); i++) begin
      rec_item r = env.mon.items[i];
      exp_record x;
      int errs = 0;
      if (r.status != 0 || !carrier_valid(r.carrier) || r.seq >= env.pred.expected[r.carrier].size())
        continue;
      x = env.pred.expected[r.carrier][r.seq];
      if (x.burst == null || !x.burst.present || r.llr.size() != x.burst.llr_count()) continue;
      foreach (r.llr[j]) if (r.llr[j] == 0 || (r.llr[j] < 0) != x.burst.bits[j]) errs++;
      if (errs > 0) diagnose(r.carrier, r.seq);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // EVERY MODULATION IN BOTH LANES
  // ---------------------------------------------------------------------------
  // Two carriers per lane at 3.2 Msym/s, one with 6-bit and one with 4-bit
  // LLRs, each sending one burst of every modulation in a single superframe
  // of the shortest length. The test is kept short because it is also the
  // top-level test of the whole chip's netlist.
  task automatic gate_mix();
    plan_knobs k = carriers('{2, 5, 10, 13});
    plan_gen g;
    plan_bank b;
    rec_item r[$];
    tx_burst t[$];
    int carried[2][3][2];  // bursts per lane, modulation and LLR6
    string mods[3] = '{"pi/2-BPSK", "QPSK", "8PSK"};
    k.periods = '{20.0};
    k.modulation_turns = 1'b1;
    k.uw_len_code = 2;
    k.len_min = 128;
    k.len_max = 128;
    k.max_bursts = 3;
    k.b2b_percent = 50;
    k.load = 0.9;
    env.sf_len = 16384;
    env.bk.gain_step_db = 0.0;
    env.bk.strong_mask = 0;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    env.reset(8, 1'b1);
    g = new(k, env.sf_len);
    b = g.make(env.uw);
    foreach (k.carriers[i]) b.cfg[k.carriers[i]].llr6 = (i % 2 == 0);
    bank_run(b, (frames > 0) ? frames : 1);
    if (env.mem.outstanding != 0)
      env.error($sformatf("%0d AXI writes outstanding at the end", env.mem.outstanding));
    if (env.top.carrier_active !== '0) env.error("active bits high at the end");

    // Modulations carried per lane
    detected(epoch_first, r, t);
    foreach (r[i]) carried[r[i].carrier/8][t[i].entry.modulation][t[i].cfg.llr6]++;
    for (int lane = 0; lane < 2; lane++) begin
      int width[2];
      width = '{0, 0};
      for (int m = 0; m < 3; m++) begin
        $display("lane %0d, %s: %0d with 4-bit and %0d with 6-bit LLRs", lane, mods[m],
                 carried[lane][m][0], carried[lane][m][1]);
        if (carried[lane][m][0] + carried[lane][m][1] == 0)
          env.error($sformatf("lane %0d carried no %s burst", lane, mods[m]));
        width[0] += carried[lane][m][0];
        width[1] += carried[lane][m][1];
      end
      for (int w = 0; w < 2; w++)
        if (width[w] == 0)
          env.error($sformatf("lane %0d carried no burst with %0d-bit LLRs", lane, w ? 6 : 4));
    end
  endtask

  virtual task automatic run();
    case (name)
      "carrier0": carrier0();
      "opening": opening();
      "gardner_level": gardner_level();
      "trk_phase": trk_phase();
      "seam_8psk": seam();
      "gate_mix": gate_mix();
      "ber_d2": ber_rate(80.0, 262144, 3);
      "ber_d4": ber_rate(320.0, 524288, 5);
      "detect_d4_1": detect_rate(320.0, 3, 0);
      "detect_d4_2": detect_rate(320.0, 3, 1);
      "detect_d4_3": detect_rate(320.0, 3, 2);
      "detect_uw32": detect_short_uw(0);
      "detect_uw48": detect_short_uw(1);
      default: super.run();
    endcase
  endtask
endclass
