  // ---------------------------------------------------------------------------
  // CYCLE SLIPS AFTER A SHORT UW
  // ---------------------------------------------------------------------------
  // QPSK bursts of 512 payload symbols after the 32-symbol UW at Es/N0 10 dB,
  // on every carrier at 3.2 Msym/s (even) and 2 Msym/s (odd), NCO 0, random
  // phase, fractional timing and frequency offset within 1% of Rs, at the
  // recommended loop gains. The second half of the superframes runs a bank
  // with the same entries and every carrier's window mode turned over, so
  // each mode carries half of the bursts. The verdict is the scoreboard's
  // slip check. The loop model of the tracker notes runs beside it on the
  // sd_est output of every burst (lane tap), from sd_est's header and from the
  // true phase and frequency, and is only reported.
  localparam int unsigned SLIP_GAINS = 32'h0000_a5d4;  // SD_CFG_GAINS_RECOMMENDED
  localparam int SLIP_LENGTH = 544;
  localparam int SLIP_MIN_BURSTS = 2000;
  localparam int SLIP_RUN = 8;  // payload symbols turned alike for the model's slip

  task automatic slip_qpsk_uw32();
    plan_knobs k = all_carriers();
    plan_gen g;
    plan_bank a;
    plan_bank b = new();
    rec_item r[$];
    tx_burst t[$];
    real constant[16];
    int half = (frames > 1) ? frames / 2 : 2;  // superframes under each bank
    int n_mode[2];
    int slips_mode[2];
    int model_mode[2];  // loop model from the header
    int both_mode[2];  // the model and sd_trk
    int truth_mode[2];  // loop model from the true phase and frequency
    int rate_bursts[2];  // 3.2 and 2 Msym/s
    int missing = 0;
    int slip_at[int];
    real f_sq = 0.0;
    real es = undb(10.0);
    real f_bound = $sqrt(3.0 / (2.0 * PI * PI * 32.0 * (32.0 * 32.0 - 1.0) * es));
    string modes[2] = '{"fixed", "tracking"};
    bit trace = $test$plusargs("trace");  // one HEADER line per burst
    k.periods = '{20.0, 32.0};
    k.alternate = 1'b1;
    k.nco_random = 1'b0;
    k.modulation = 1;
    k.uw_len_code = 0;
    k.len_min = SLIP_LENGTH;
    k.len_max = SLIP_LENGTH;
    k.max_bursts = 64;
    k.b2b_percent = 50;
    k.load = 0.9;
    k.win_track_random = 1'b0;
    env.sf_len = 524288;
    void'($value$plusargs("sf_len=%d", env.sf_len));
    env.bk.esn0_db = 10.0;
    env.bk.gain_step_db = 0.0;
    env.bk.strong_mask = 0;
    env.bk.f_off_max = 0.01;
    env.sb.strict_bits = 1'b0;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    env.reset(8, 1'b1);
    lane_tap::clear();
    lane_tap::enabled = 1'b1;

    // BANKS
    // Bank a: even carriers in fixed mode. Bank b: the same entries, modes
    // turned over.
    g = new(k, env.sf_len);
    a = g.make(env.uw);
    foreach (k.carriers[i]) begin
      int c = k.carriers[i];
      a.cfg[c].tim_kp = SLIP_GAINS[3:0];
      a.cfg[c].tim_ki = SLIP_GAINS[7:4];
      a.cfg[c].car_kp = SLIP_GAINS[11:8];
      a.cfg[c].car_ki = SLIP_GAINS[15:12];
      a.cfg[c].win_track = c % 2;
      b.cfg[c] = a.cfg[c].copy();
      b.cfg[c].win_track = !a.cfg[c].win_track;
      foreach (a.per_carrier[c][j]) begin
        plan_entry e = a.per_carrier[c][j];
        b.add(mk(c, e.start, e.length, e.modulation, e.uw, e.aperture));
      end
    end
    b.build();
    begin
      int unsigned w[6];
      a.cfg[k.carriers[0]].words(w);
      if (w[4] != SLIP_GAINS) env.error($sformatf("GAINS word 0x%08x, expected 0x%08x", w[4], SLIP_GAINS));
    end
    $display("slip plan: %0d entries per bank, superframes of %0d clocks, %0d under each bank, UW 32, %0d symbols, Es/N0 %.1f dB",
             a.entries.size(), env.sf_len, half, SLIP_LENGTH, env.bk.esn0_db);

    // RUN
    // The switch is requested after the bank decision of superframe half - 1,
    // so it takes effect at superframe half.
    epoch_first = env.mon.items.size();
    program_lane();
    env.start_plan(a, half);
    env.wait_time(env.t_sf(0) + 4096);
    env.write_bank(b);
    if (env.top.now > env.t_sf(half) - BANK_LEAD - 1024)
      env.error($sformatf("second bank written at %0d, after the decision of superframe %0d", env.top.now, half));
    if (env.top.now < env.t_sf(half - 1) - BANK_LEAD + 2048)
      env.wait_time(env.t_sf(half - 1) - BANK_LEAD + 2048);
    env.request_switch();
    for (int n = half; n < 2 * half; n++)
      env.pred.add_frame(n, real'(env.t_sf(n)), env.sf_len, b, env.shadow_bank);
    env.frames_planned = 2 * half;
    env.pred.schedule();
    env.shadow_bank ^= 1;
    $display("plan: %0d tickets expected over %0d superframes", env.pred.total_expected(), 2 * half);
    env.stop_at_frame(2 * half);
    begin
      int d;
      int m;
      int x;
      env.wait_idle();
      env.sb.final_check(1'b1);
      env.record_counts(epoch_first, d, m, x);
      env.check_counters(d, m, x);
    end
    detected(epoch_first, r, t);
    foreach (env.sb.slip_key[i]) slip_at[env.sb.slip_key[i]] = 1;

    // CARRIER CONSTANTS
    // NCO 0 keeps one phase constant per carrier, the circular mean of the
    // error at the UW centre
    for (int c = 0; c < 16; c++) begin
      real sc = 0.0;
      real ss = 0.0;
      foreach (r[i]) begin
        real centre = (t[i].uw_len - 1) / 2.0;
        real e = r[i].phase + r[i].freq * centre - t[i].phase_at(centre);
        if (r[i].carrier != c) continue;
        sc += $cos(TWO_PI * e);
        ss += $sin(TWO_PI * e);
      end
      constant[c] = $atan2(ss, sc) / TWO_PI;
    end

    // BURSTS
    foreach (r[i]) begin
      tx_burst bt = t[i];
      int mode = bt.cfg.win_track;
      int l = bt.uw_len;
      bit slipped = slip_at.exists(r[i].carrier * 65536 + r[i].seq);
      real fe = r[i].freq - bt.f_off;
      real truth = constant[r[i].carrier] + bt.phase_at(real'(l));
      real error_deg[];
      int turns[];
      int run_trk;
      int run_hdr;
      int run_true;
      int first_trk;
      int first_hdr;
      int first_true;
      real share;
      tap_burst tb;
      n_mode[mode]++;
      rate_bursts[(bt.period < 25.0) ? 0 : 1]++;
      f_sq += fe * fe;
      if (!lane_tap::has(r[i].carrier, r[i].seq) || !lane_tap::get(r[i].carrier, r[i].seq).have_hdr) begin
        missing++;
        continue;
      end
      tb = lane_tap::get(r[i].carrier, r[i].seq);
      if (!acc_loop(tb, bt, truth, tb.phase_payload, tb.freq, 1'b0, error_deg, turns)) begin
        missing++;
        continue;
      end
      run_hdr = longest_turn(turns, first_hdr, share);
      void'(acc_loop(tb, bt, truth, truth, bt.f_off, 1'b0, error_deg, turns));
      run_true = longest_turn(turns, first_true, share);
      run_trk = turned_run(r[i], bt, first_trk, share);
      if (slipped) slips_mode[mode]++;
      if (run_hdr >= SLIP_RUN) model_mode[mode]++;
      if (run_hdr >= SLIP_RUN && slipped) both_mode[mode]++;
      if (run_true >= SLIP_RUN) truth_mode[mode]++;
      if (trace)
        $display("HEADER carrier %0d seq %0d %0s: %.3f degrees and %.4e cycles/symbol off at the first payload symbol, sd_trk run %0d, loop model run %0d",
                 r[i].carrier, r[i].seq, modes[mode], 360.0 * wrap_half(tb.phase_payload - truth), fe,
                 run_trk, run_hdr);
      if (slipped || run_hdr >= SLIP_RUN || run_true >= SLIP_RUN)
        $display(
            "SLIP carrier %0d seq %0d, %0s mode, %.1f Msym/s, superframe %0d: sd_trk %0s (turned run %0d from payload symbol %0d); header %.2f degrees and %.3e cycles/symbol (%.2f bound deviations) off at the first payload symbol; loop model from the header run %0d from %0d, from the truth run %0d from %0d",
            r[i].carrier, r[i].seq, modes[mode], 64.0 / bt.period, bt.superframe,
            slipped ? "slips" : "does not slip", run_trk, first_trk,
            360.0 * wrap_half(tb.phase_payload - truth), fe, fe / f_bound, run_hdr, first_hdr,
            run_true, first_true);
    end

    // REPORT
    $display("%0d bursts detected (%0d at 3.2 Msym/s, %0d at 2 Msym/s), %0d checked for slips; UW frequency error %.3e cycles/symbol RMS, %.2f bound deviations",
             r.size(), rate_bursts[0], rate_bursts[1], env.sb.slip_checked,
             $sqrt(f_sq / ((r.size() > 0) ? r.size() : 1)),
             $sqrt(f_sq / ((r.size() > 0) ? r.size() : 1)) / f_bound);
    foreach (modes[m])
      $display("%0s mode: %0d bursts, %0d slips; loop model on the same sd_est output %0d from the header (%0d of them with sd_trk), %0d from the true phase and frequency",
               modes[m], n_mode[m], slips_mode[m], model_mode[m], both_mode[m], truth_mode[m]);
    $display("cycle slips: %0d in %0d bursts", env.sb.slip_bursts, r.size());
    env.figure("top_slip_qpsk_uw32_bursts", r.size(), $sformatf(">=%0d", SLIP_MIN_BURSTS));
    env.figure("top_slip_qpsk_uw32_slips", env.sb.slip_bursts, "0");
    env.figure("top_slip_qpsk_uw32_slips_fixed", slips_mode[0], "0");
    env.figure("top_slip_qpsk_uw32_slips_tracking", slips_mode[1], "0");
    env.figure("top_slip_qpsk_uw32_model_slips", model_mode[0] + model_mode[1], "reported");
    env.figure("top_slip_qpsk_uw32_ber", ratio(env.sb.bit_errors, env.sb.bits_total), "reported");
    if (env.sb.slip_bursts > 0)
      env.error($sformatf("%0d cycle slips in %0d bursts at Es/N0 10 dB", env.sb.slip_bursts, r.size()));
    if (r.size() < SLIP_MIN_BURSTS)
      env.error($sformatf("only %0d bursts detected, %0d needed", r.size(), SLIP_MIN_BURSTS));
    if (env.sb.slip_checked != r.size()) env.error("slip check not applied to every burst");
    foreach (modes[m])
      if (n_mode[m] * 100 < 45 * r.size())
        env.error($sformatf("%0s mode carries %0d of %0d bursts", modes[m], n_mode[m], r.size()));
    if (missing > 0) env.error($sformatf("%0d bursts without their sd_est and sd_trk symbols in the tap", missing));
  endtask
