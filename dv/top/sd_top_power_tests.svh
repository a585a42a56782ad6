  // ---------------------------------------------------------------------------
  // POWER ON SHORT BURSTS
  // ---------------------------------------------------------------------------
  // Every carrier loaded to 25% with 64-symbol bursts (32-symbol UW) at a
  // random rate from 1.6 to 3.2 Msym/s, all NCOs at 0, apertures 0 to 16.
  // Four plans of two superframes each, every record checked. The mean share
  // of active cycles over carriers and plans is held to the target.
  localparam int POWER_SHORT_PLANS = 4;

  // Share of an isolated burst's active time, in its own symbols, by rate
  typedef struct {
    int  bursts;
    real fill;  // opening to S - A
    real aperture;  // S - A to the UW start on air
    real tail;  // last symbol on air to the fall of the active bit
  } power_split_t;

  // Rise and fall clocks of every active bit while the cycles are counted
  longint power_rises[16][$];
  longint power_falls[16][$];

  task automatic record_active_edges();
    logic [15:0] last = '0;
    while (env.counting) begin
      @(posedge env.top.clk);
      for (int c = 0; c < 16; c++) begin
        if (env.top.carrier_active[c] === 1'b1 && !last[c]) power_rises[c].push_back(env.top.now);
        if (env.top.carrier_active[c] !== 1'b1 && last[c]) power_falls[c].push_back(env.top.now);
        last[c] = env.top.carrier_active[c] === 1'b1;
      end
    end
  endtask

  // A burst whose active bit rises at its own opening and falls before the
  // next opening of its carrier adds its split to the rate's sums
  function void split_bursts(ref power_split_t split[int]);
    for (int c = 0; c < 16; c++) begin
      foreach (env.pred.expected[c][i]) begin
        tx_burst b = env.pred.expected[c][i].burst;
        real next_open = 1.0e30;
        longint rise = -1;
        longint fall = -1;
        int key;
        if (b == null) continue;
        if (i + 1 < env.pred.expected[c].size()) next_open = env.pred.expected[c][i+1].t_open;
        foreach (power_rises[c][j])
        if (fabs(real'(power_rises[c][j]) - b.t_open) <= 2.0) rise = power_rises[c][j];
        foreach (power_falls[c][j])
        if (power_falls[c][j] > rise && real'(power_falls[c][j]) < next_open && fall < 0)
          fall = power_falls[c][j];
        if (rise < 0 || fall < 0) continue;
        key = int'(b.period * 100.0);
        if (!split.exists(key)) split[key] = '{0, 0.0, 0.0, 0.0};
        split[key].bursts++;
        split[key].fill += (b.t_s - b.entry.aperture * b.period - rise) / b.period;
        split[key].aperture += (b.t0 - b.t_s + b.entry.aperture * b.period) / b.period;
        split[key].tail += (fall - b.t0 - b.entry.length * b.period) / b.period;
      end
    end
  endfunction

  task automatic power_short();
    int n_frames = (frames > 0) ? frames : 2;
    real mean = 0.0;
    real worst = 0.0;
    real best = 1.0;
    int shares = 0;
    power_split_t split[int];
    power_split_t all = '{0, 0.0, 0.0, 0.0};
    env.sf_len = 262144;
    env.bk.esn0_db = 20.0;
    env.bk.strong_mask = 0;
    env.sb.strict_bits = 1'b0;
    require('{"detected_aperture_0", "detected_aperture_16", "detected_uw_32"});
    for (int n = 0; n < POWER_SHORT_PLANS; n++) begin
      plan_knobs k = all_carriers();
      plan_bank b = new();
      plan_gen g;
      int first = env.mon.items.size();
      int d;
      int m;
      int x;
      real plan_mean = 0.0;
      k.periods = '{20.0, 22.0, 24.0, 26.0, 28.0, 30.0, 32.0, 34.0, 36.0, 38.0, 40.0};
      k.rolloff = 0;
      k.nco_random = 1'b0;
      g = new(k, env.sf_len);
      g.settings(b);
      foreach (k.carriers[i]) g.loaded(b, k.carriers[i], 64, 64, 0.25, env.uw);
      b.build();
      env.reset(8, 1'b1);
      env.program_common();
      env.start_plan(b, n_frames);
      $display("plan %0d: %0d entries, %0d tickets over %0d superframes of %0d clocks", n,
               b.entries.size(), env.pred.total_expected(), n_frames, env.sf_len);

      // ACTIVE CYCLES
      foreach (env.active_cycles[c]) begin
        env.active_cycles[c] = 0;
        power_rises[c].delete();
        power_falls[c].delete();
      end
      env.wait_time(env.t_sf(0));
      env.counting = 1'b1;
      fork
        record_active_edges();
      join_none
      env.stop_at_frame(n_frames);
      while (env.top.carrier_active !== '0 && env.top.now < env.t_sf(n_frames) + env.sf_len / 4)
        @(posedge env.top.clk);
      env.counting = 1'b0;
      if (env.top.carrier_active !== '0)
        env.error("active bits still high a quarter superframe after the stop");
      env.wait_idle();
      env.sb.final_check(1'b1);
      env.record_counts(first, d, m, x);
      env.check_counters(d, m, x);
      split_bursts(split);

      // REPORT
      foreach (k.carriers[i]) begin
        int  c = k.carriers[i];
        real share = real'(env.active_cycles[c]) / (real'(env.sf_len) * n_frames);
        $display(
            "plan %0d carrier %0d: %.2f Msym/s (d = %0d), %0d bursts of 64 symbols, load %.2f%%, active %0d cycles, %.2f%% of the superframes",
            n, c, b.cfg[c].rs_hz() / 1.0e6, decim_of_period(b.cfg[c].sym_period),
            b.per_carrier[c].size(), 100.0 * load_of(b, c), env.active_cycles[c], 100.0 * share);
        plan_mean += share / k.carriers.size();
        mean += share;
        shares++;
        if (share > worst) worst = share;
        if (share < best) best = share;
      end
      $display("plan %0d: active on %.2f%% of cycles on average over the carriers", n,
               100.0 * plan_mean);
    end
    mean /= shares;

    // SPLIT OF ISOLATED BURSTS
    foreach (split[key]) begin
      power_split_t r = split[key];
      $display(
          "%.2f Msym/s: %0d isolated bursts, fill %.2f, aperture before the UW %.2f, burst 64, tail after the last symbol %.2f, active %.2f symbols",
          6400.0 / key, r.bursts, r.fill / r.bursts, r.aperture / r.bursts, r.tail / r.bursts,
          (r.fill + r.aperture + r.tail) / r.bursts + 64.0);
      all.bursts += r.bursts;
      all.fill += r.fill;
      all.aperture += r.aperture;
      all.tail += r.tail;
    end
    if (all.bursts == 0) env.error("no isolated burst to split");
    else begin
      env.figure("top_power_short_fill_symbols", all.fill / all.bursts, "-");
      env.figure("top_power_short_aperture_symbols", all.aperture / all.bursts, "-");
      env.figure("top_power_short_tail_symbols", all.tail / all.bursts, "-");
    end
    env.figure("top_power_short_active_mean", mean, "<=0.35");
    env.figure("top_power_short_active_max", worst, "-");
    env.figure("top_power_short_active_min", best, "-");
    if (mean > 0.35)
      env.error($sformatf("active bits high on %.1f%% of cycles on average over the carriers",
                          100.0 * mean));
  endtask
