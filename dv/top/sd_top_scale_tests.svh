  // ---------------------------------------------------------------------------
  // FULL SCALE
  // ---------------------------------------------------------------------------
  // The interface gives the 12-bit ADC word but no largest input level, and
  // the channelizer saturates only for channel content above full scale, so
  // we take the ADC's full scale as the top of the range. Bursts sit in slots
  // that never overlap on air, and each slot is scaled so that its noise-free
  // sum peaks at 2047 less FULL_SCALE_MARGIN noise rms per rail, or a gain
  // step below that on every other burst of a carrier.
  localparam real FULL_SCALE_MARGIN = 5.5;  // noise rms per rail kept free below 2047

  plan_entry scale_entries[$];  // every placed entry and its slot
  int scale_slot_of[$];
  real scale_slot_step[$];  // dB below full scale, per slot
  int scale_slots;
  int scale_count[16];  // bursts placed per carrier
  real scale_step_of[int];  // slot step of each burst, key carrier * 65536 + seq
  bit scale_watching;
  int scale_adc_peak;
  real scale_backoff_db;  // +backoff_db, to compare a run below full scale
  // +noise_sigma sets the ADC noise, to compare a lower Es/N0 at full scale

  function real full_scale_peak();
    return real'(ADC_MAX) - FULL_SCALE_MARGIN * env.bk.noise_sigma * SQRT_HALF;
  endfunction

  // One slot from t_from (clocks after the superframe start) on. Returns the
  // clock after the last sample that any of its bursts can put on air.
  function real place_slot(plan_bank b, int group[$], real t_from);
    real t_end = t_from;
    int n = scale_count[group[0]];
    foreach (group[i]) begin
      int c = group[i];
      real p = b.cfg[c].period();
      int code;
      int m;
      int a = (p <= 32.0) ? irange(0, 16) : irange(0, 6);
      int l;
      int s;
      plan_entry e;
      if (group.size() == 1) begin
        m = scale_count[c] % 3;
        code = (scale_count[c] / 2) % 3;
      end else begin
        m = (scale_count[c] + i) % 3;
        code = (scale_count[c] + i + 1) % 3;
      end
      l = uw_length_of(code) + ((p <= 32.0) ? irange(40, 96) : irange(32, 56));
      // The pulse starts 8 symbols before the true start, which is at most
      // A symbols (half a symbol for A = 0) before S
      s = int'($ceil(t_from / p)) + a + PULSE_SPAN + 1;
      if (s < int'($ceil(real'(OPEN_QUIET) / p)) + a + FILL_SYMBOLS + 1)
        s = int'($ceil(real'(OPEN_QUIET) / p)) + a + FILL_SYMBOLS + 1;
      e = mk(c, s, l, m, code + 3 * (scale_count[c] % 2), a);
      b.add(e);
      scale_entries.push_back(e);
      scale_slot_of.push_back(scale_slots);
      if ((s + l + a + PULSE_SPAN + 1) * p > t_end) t_end = (s + l + a + PULSE_SPAN + 1) * p;
      scale_count[c]++;
    end
    scale_slot_step.push_back((n % 2 == 1) ? urange(1.0, 4.0) : 0.0);
    scale_slots++;
    return t_end + 64.0;
  endfunction

  // Slot levels, set before the signal generator draws the first sample of
  // any burst
  function void scale_to_full();
    for (int s = 0; s < scale_slots; s++) begin
      tx_burst list[$];
      real t_lo = 1.0e30;
      real t_hi = -1.0e30;
      real peak = 0.0;
      real gain;
      for (int c = 0; c < 16; c++) begin
        foreach (env.pred.expected[c][i]) begin
          tx_burst t = env.pred.expected[c][i].burst;
          if (t == null || !t.present) continue;
          foreach (scale_entries[j]) begin
            if (scale_entries[j] == t.entry && scale_slot_of[j] == s) begin
              list.push_back(t);
              if (t.t_first < t_lo) t_lo = t.t_first;
              if (t.t_last > t_hi) t_hi = t.t_last;
            end
          end
        end
      end
      if (list.size() == 0) continue;
      for (longint t = longint'($floor(t_lo)); t <= longint'($ceil(t_hi)); t++) begin
        real re = 0.0;
        real im = 0.0;
        foreach (list[i]) list[i].add_to(t, re, im);
        if (fabs(re) > peak) peak = fabs(re);
        if (fabs(im) > peak) peak = fabs(im);
      end
      gain = full_scale_peak() * 10.0 ** (-(scale_slot_step[s] + scale_backoff_db) / 20.0) / peak;
      foreach (list[i]) begin
        list[i].amp *= gain;
        list[i].esn0_db += db(gain * gain);
        scale_step_of[list[i].carrier*65536+list[i].seq] = scale_slot_step[s];
      end
    end
  endfunction

  // Detector metric C at half-symbol position q of a burst's carrier, from
  // the tapped sd_mf items, at full precision or reduced to the detector
  // word by the carrier scale of the detector note (shift, round half up,
  // saturate to 255). Returns -1 where an item was not tapped.
  function real tap_metric(tx_burst b, int q, int shift, bit reduced, ref int clipped);
    int l = b.uw_len;
    int sym = q >>> 1;
    int mid = q & 1;
    real c_sum = 0.0;
    for (int j = 0; j < l / 16; j++) begin
      real sr = 0.0;
      real si = 0.0;
      for (int k = 16 * j; k < 16 * j + 16; k++) begin
        int key = b.carrier * 131072 + 2 * ((sym - l + 1 + k) & 16'hffff) + mid;
        int v = env.uw[b.entry.uw].sym[k];
        real ur = 1.0 - 2.0 * (v & 1);
        real ui = 1.0 - 2.0 * ((v >> 1) & 1);
        real xr;
        real xi;
        if (!lane_tap::mf_re.exists(key)) return -1.0;
        xr = lane_tap::mf_re[key];
        xi = lane_tap::mf_im[key];
        if (reduced) begin
          xr = $floor(xr / (2.0 ** shift) + 0.5);
          xi = $floor(xi / (2.0 ** shift) + 0.5);
          if (fabs(xr) > 255.0 || fabs(xi) > 255.0) clipped++;
          xr = (xr > 255.0) ? 255.0 : (xr < -255.0) ? -255.0 : xr;
          xi = (xi > 255.0) ? 255.0 : (xi < -255.0) ? -255.0 : xi;
        end
        sr += xr * ur + xi * ui;
        si += xi * ur - xr * ui;
      end
      c_sum += sr * sr + si * si;
    end
    return c_sum;
  endfunction

  // Timing vertex of the detector's metrics around the block's peak, at full
  // precision and in the detector word, against the sent start
  function void tap_vertex(tx_burst b);
    tap_burst t;
    int level = 0;
    int shift = 0;
    int q;
    int clipped = 0;
    int unused = 0;
    real v[2];
    if (!lane_tap::has(b.carrier, b.seq)) return;
    t = lane_tap::get(b.carrier, b.seq);
    if (t.s0 < 0 || t.peak_sym < 0) return;
    for (int i = 18; i <= 33; i++) begin
      int key = b.carrier * 131072 + ((2 * t.s0 + i) & 17'h1ffff);
      if (lane_tap::mf_re.exists(key))
        level += int'(fabs(lane_tap::mf_re[key]) + fabs(lane_tap::mf_im[key]));
    end
    for (int m = 0; m < 24; m++) if (level >= (1 << m)) shift = (m > 6) ? m - 6 : 0;
    q = 2 * t.peak_sym + t.peak_mid;
    for (int reduced = 0; reduced < 2; reduced++) begin
      real ce = tap_metric(b, q - 1, shift, reduced, unused);
      real cp = tap_metric(b, q, shift, reduced, clipped);
      real cl = tap_metric(b, q + 1, shift, reduced, unused);
      real d = ce - 2.0 * cp + cl;
      v[reduced] = (ce < 0.0 || cp < 0.0 || cl < 0.0 || d >= 0.0) ? 0.0 : 0.25 * (ce - cl) / d;
    end
    $display("  detector vertex from the tapped sd_mf items: %.4f symbols at full precision, %.4f in the 9-bit word (shift %0d, %0d of %0d UW samples clipped at the peak), timing record %.4f, sent tau %.4f",
             v[0], v[1], shift, clipped, b.uw_len, t.timing, b.tau);
  endfunction

  // Largest ADC sample magnitude per rail while the flag is set
  task automatic watch_adc();
    scale_watching = 1'b1;
    scale_adc_peak = 0;
    fork
      while (scale_watching) begin
        int i_adc;
        int q_adc;
        @(posedge env.top.clk);
        i_adc = int'($signed(env.top.adc_i));
        q_adc = int'($signed(env.top.adc_q));
        if (i_adc < 0) i_adc = -i_adc;
        if (q_adc < 0) q_adc = -q_adc;
        if (i_adc > scale_adc_peak) scale_adc_peak = i_adc;
        if (q_adc > scale_adc_peak) scale_adc_peak = q_adc;
      end
    join_none
  endtask

  task automatic full_scale();
    int single[4] = '{5, 9, 6, 14};
    int trio[2][3] = '{'{1, 2, 3}, '{11, 12, 13}};  // weak carrier in the middle
    int rounds = (frames > 0) ? frames : 6;
    int slow[2] = '{7, 10};  // alone in every other round
    int llr6_mask = 16'h4c2a;  // carriers 1, 3, 5, 10, 11 and 14
    plan_knobs k = carriers('{1, 2, 3, 5, 6, 7, 9, 10, 11, 12, 13, 14});
    plan_gen g;
    plan_bank b = new();
    real t_slot = real'(OPEN_QUIET) + 64.0;
    real f_step;
    real f_ml;
    real phase_centre;
    rec_item r[$];
    tx_burst t[$];
    int at_top[2][3][3];  // lane, kind (modulation, UW, LLR width), value
    int steps = 0;
    real esn0_min = 1.0e9;
    real esn0_max = -1.0e9;
    real snr_min = 1.0e9;
    real snr_max = -1.0e9;
    int amp_max = 0;
    int mf_peak[2];
    int mf_saturated[2];
    string mods[3] = '{"pi/2-BPSK", "QPSK", "8PSK"};

    if (!$value$plusargs("backoff_db=%f", scale_backoff_db)) scale_backoff_db = 0.0;
    if ($value$plusargs("noise_sigma=%f", env.bk.noise_sigma)) env.sig.noise_sigma = env.bk.noise_sigma;

    // SETTINGS
    // Rates by carrier: d = 0, 1 and 4 in lane 0, d = 0 to 3 in lane 1
    k.periods = '{64.0, 20.0, 32.0, 64.0, 64.0, 20.0, 40.0, 320.0, 64.0, 48.0, 160.0, 32.0, 80.0,
                  20.0, 20.0, 64.0};
    k.alternate = 1'b1;
    k.nco_zero_even = 1'b1;
    g = new(k, 131072);
    g.settings(b);
    foreach (k.carriers[i]) b.cfg[k.carriers[i]].llr6 = llr6_mask[k.carriers[i]];

    // SLOTS
    scale_entries.delete();
    scale_slot_of.delete();
    scale_slot_step.delete();
    scale_step_of.delete();
    scale_slots = 0;
    scale_count = '{default: 0};
    for (int round = 0; round < rounds; round++) begin
      foreach (single[i]) begin
        int alone[$];
        alone.push_back(single[i]);
        t_slot = place_slot(b, alone, t_slot);
        if (i == 1) begin
          int group[$];
          for (int j = 0; j < 3; j++) group.push_back(trio[round%2][j]);
          t_slot = place_slot(b, group, t_slot);
        end
      end
      if (round % 2 == 0) begin
        foreach (slow[i]) begin
          int alone[$];
          alone.push_back(slow[i]);
          t_slot = place_slot(b, alone, t_slot);
        end
      end
    end
    b.build();
    env.sf_len = 1024 * int'($ceil((t_slot + 1024.0) / 1024.0));
    if (env.sf_len < 16384) env.sf_len = 16384;
    $display("full scale: %0d slots in %0d clocks, peak %.1f LSB per rail (%.2f dBFS)", scale_slots,
             env.sf_len, full_scale_peak(), 20.0 * $log10(full_scale_peak() / 2048.0));

    // LEVELS
    env.bk.esn0_db = 20.0;
    env.bk.gain_step_db = 0.0;
    env.bk.strong_db = 10.0;
    env.bk.strong_mask = (1 << 1) | (1 << 3) | (1 << 11) | (1 << 13);
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    require('{"detected_mod_0", "detected_mod_1", "detected_mod_2", "detected_llr4",
              "detected_llr6", "detected_uw_32", "detected_uw_48", "detected_uw_64",
              "detected_decim_0", "detected_decim_1", "detected_decim_2", "detected_decim_3",
              "detected_decim_4",
              "detected_beside_strong_neighbour"});
    env.reset(8, 1'b1);
    lane_tap::clear();
    lane_tap::enabled = 1'b1;
    env.sig.keep = 1'b1;
    epoch_first = env.mon.items.size();
    program_lane();
    env.start_plan(b, 1);
    scale_to_full();
    watch_adc();
    $display("plan: %0d entries, %0d tickets expected", b.entries.size(), env.pred.total_expected());
    env.stop_at_frame(1);
    env.wait_idle();
    scale_watching = 1'b0;
    env.sb.final_check(1'b1);
    env.sb.fit_estimates();
    begin
      int d;
      int m;
      int x;
      env.record_counts(epoch_first, d, m, x);
      env.check_counters(d, m, x);
    end

    // BURSTS AT THE TOP
    detected(epoch_first, r, t);
    foreach (r[i]) begin
      int key = r[i].carrier * 65536 + r[i].seq;
      int lane = r[i].carrier / 8;
      real step = scale_step_of.exists(key) ? scale_step_of[key] : -1.0;
      acc_reference(t[i], f_step, f_ml, phase_centre);
      $display(
          "carrier %0d seq %0d: %s, UW %0d, %0d-bit LLRs, %.1f clocks per symbol, %s, Es/N0 sent %.1f dB, record %.1f dB, amplitude %0d, frequency sent %.5f, record %.5f, model's matched filter %.5f",
          r[i].carrier, r[i].seq, mods[t[i].entry.modulation], t[i].uw_len, t[i].cfg.llr6 ? 6 : 4,
          t[i].period, (step == 0.0) ? "at full scale" : $sformatf("%.1f dB below", step),
          t[i].esn0_db, r[i].snr_db, r[i].amplitude, t[i].f_off, r[i].freq, f_ml);
      // A frequency outside the tolerance, against the model's estimates
      // sampled off the true instant
      if (fabs(r[i].freq - t[i].f_off) > env.sb.freq_tol(t[i])) begin
        for (int e = -4; e <= 4; e++) begin
          acc_reference(t[i], f_step, f_ml, phase_centre, 0.025 * e);
          $display("  sampled %.3f symbols off: model's frequency %.5f (16-symbol step %.5f)",
                   0.025 * e, f_ml, f_step);
        end
        tap_vertex(t[i]);
        diagnose(r[i].carrier, r[i].seq);
      end
      if (t[i].esn0_db < esn0_min) esn0_min = t[i].esn0_db;
      if (t[i].esn0_db > esn0_max) esn0_max = t[i].esn0_db;
      if (r[i].snr_db < snr_min) snr_min = r[i].snr_db;
      if (r[i].snr_db > snr_max) snr_max = r[i].snr_db;
      if (r[i].amplitude > amp_max) amp_max = r[i].amplitude;
      if (step != 0.0) continue;
      at_top[lane][0][t[i].entry.modulation]++;
      at_top[lane][1][(t[i].uw_len-32)/16]++;
      at_top[lane][2][t[i].cfg.llr6]++;
    end
    for (int lane = 0; lane < 2; lane++) begin
      for (int v = 0; v < 3; v++) begin
        if (at_top[lane][0][v] == 0)
          env.error($sformatf("lane %0d: no %s burst detected at full scale", lane, mods[v]));
        if (at_top[lane][1][v] == 0)
          env.error($sformatf("lane %0d: no burst with the %0d-symbol UW detected at full scale",
                              lane, 32 + 16 * v));
      end
      for (int w = 0; w < 2; w++)
        if (at_top[lane][2][w] == 0)
          env.error($sformatf("lane %0d: no burst with %0d-bit LLRs detected at full scale", lane,
                              w ? 6 : 4));
    end

    // Gain steps between consecutive bursts of a carrier
    for (int c = 0; c < 16; c++) begin
      for (int i = 1; i < env.pred.expected[c].size(); i++) begin
        int key = c * 65536 + i;
        if (scale_step_of.exists(key) && scale_step_of.exists(key - 1) &&
            fabs(scale_step_of[key] - scale_step_of[key-1]) >= 1.0)
          steps++;
      end
    end
    if (steps == 0) env.error("no gain step between bursts of a carrier");

    // sd_mf items at the top, from the lane tap
    mf_peak = '{0, 0};
    mf_saturated = '{0, 0};
    foreach (lane_tap::mf_re[key]) begin
      int lane = (key / 131072) / 8;
      int vr = int'(fabs(lane_tap::mf_re[key]));
      int vi = int'(fabs(lane_tap::mf_im[key]));
      if (vr > mf_peak[lane]) mf_peak[lane] = vr;
      if (vi > mf_peak[lane]) mf_peak[lane] = vi;
      if (vr >= 32767 || vi >= 32767) mf_saturated[lane]++;
    end

    $display("ADC peak %0d LSB (%.2f dBFS), %0d samples clipped; %0d gain steps of 1 dB or more",
             scale_adc_peak, 20.0 * $log10(real'(scale_adc_peak) / 2048.0), env.sig.clipped, steps);
    $display("Es/N0 sent %.1f to %.1f dB, recorded %.1f to %.1f dB; largest amplitude field %0d",
             esn0_min, esn0_max, snr_min, snr_max, amp_max);
    for (int lane = 0; lane < 2; lane++)
      $display("lane %0d: largest sd_mf item %0d, %0d items at a rail's limit", lane, mf_peak[lane],
               mf_saturated[lane]);
    env.figure("top_full_scale_adc_peak_dbfs", 20.0 * $log10(real'(scale_adc_peak) / 2048.0), "-");
    env.figure("top_full_scale_mf_peak_lane0", mf_peak[0], "-");
    env.figure("top_full_scale_mf_peak_lane1", mf_peak[1], "-");
    if (env.sig.clipped > 0)
      env.error($sformatf("%0d ADC samples clipped, the stimulus left the input range",
                          env.sig.clipped));
    diagnose_errors();
  endtask
