  // ---------------------------------------------------------------------------
  // SD_MF ITEM TIMES FROM THE LANE TAP
  // ---------------------------------------------------------------------------
  longint item_time[int];  // key carrier * 65536 + symbol number
  int item_next[16];
  bit item_seen[16];

  // Clock in which each on-time item of sd_mf was seen, numbered from the
  // carrier's first opening
  task automatic watch_items();
    forever begin
      @(posedge env.top.clk);
      if (env.top.rst_n !== 1'b1) begin
        foreach (item_seen[c]) item_seen[c] = 1'b0;
        continue;
      end
      for (int c = 0; c < 16; c++) begin
        if (!item_seen[c]) begin
          if (!lane_tap::has(c, 0) || lane_tap::get(c, 0).s0 < 0) continue;
          item_next[c] = lane_tap::get(c, 0).s0;
          item_seen[c] = 1'b1;
        end
        while (lane_tap::mf_re.exists(c * 131072 + 2 * item_next[c])) begin
          item_time[c*65536+item_next[c]] = env.top.now;
          item_next[c] = (item_next[c] + 1) % 65536;
        end
      end
    end
  endtask

  function automatic int sym_diff(int a, int b);
    int d = (a - b) % 65536;
    if (d < 0) d += 65536;
    return (d >= 32768) ? d - 65536 : d;
  endfunction

  // u0 as sd_est takes it, the on-time symbol nearest the UW start
  function automatic int tap_u0(tap_burst t, int uw_len);
    int u0 = int'($floor((2.0 * (t.peak_sym - uw_len + 1) + t.peak_mid) / 2.0 - t.timing + 0.5));
    return (u0 % 65536 + 65536) % 65536;
  endfunction

  function automatic real catmull_rom(real p0, real p1, real p2, real p3, real mu);
    return p1 + 0.5 * mu * (p2 - p0) + mu * mu * (p0 - 2.5 * p1 + 2.0 * p2 - 0.5 * p3) +
        mu * mu * mu * (1.5 * (p1 - p2) + 0.5 * (p3 - p0));
  endfunction

  // Seam polynomial across a negative step, weights in sixteenths
  function automatic real seam_cubic(real p0, real p1, real p2, real p3, real mu);
    return p0 + mu * ((-25.0 * p0 + 42.0 * p1 - 25.0 * p2 + 8.0 * p3) / 16.0 +
        mu * ((24.0 * p0 - 32.0 * p1 + 11.0 * p2 - 3.0 * p3) / 16.0 +
        mu * (-10.0 * p0 + 11.0 * p1 - p2) / 16.0));
  endfunction

  // ---------------------------------------------------------------------------
  // READOUT AGAINST THE RING CONTENTS
  // ---------------------------------------------------------------------------
  // Every payload symbol that sd_est delivered against the sd_mf items of its
  // carrier: after the burst's seam the on-time sample itself, at the seam
  // the on-time sample or, after a negative step, the seam polynomial through
  // mid(n - 1), mid(n), on(n + 1) and mid(n + 1), otherwise the cubic at the
  // header's timing. Returns the number of interpolated symbols.
  int readout_errors;

  function automatic int check_readout(tap_burst t, tx_burst b, int seam, output int straight);
    int  c = b.carrier;
    int  u0 = tap_u0(t, b.uw_len);
    real tau = t.timing;
    int  interpolated = 0;
    straight = 0;
    for (int i = b.uw_len; i < b.nsym; i++) begin
      int  n = (u0 + i) % 65536;
      int  on_n = c * 131072 + 2 * n;
      int  on_prev = c * 131072 + 2 * ((n + 65535) % 65536);
      int  on_next = c * 131072 + 2 * ((n + 1) % 65536);
      real er;
      real ei;
      string what;
      if (!t.est_re.exists(i)) begin
        env.sb.error($sformatf("carrier %0d seq %0d: payload symbol %0d not delivered by sd_est", c,
                               t.seq, i), "readout");
        return interpolated;
      end
      if (!lane_tap::mf_re.exists(on_n) || !lane_tap::mf_re.exists(on_prev + 1) ||
          !lane_tap::mf_re.exists(on_n + 1) || !lane_tap::mf_re.exists(on_next) ||
          !lane_tap::mf_re.exists(on_prev)) begin
        env.sb.error($sformatf("carrier %0d seq %0d: sd_mf items around symbol %0d not tapped", c,
                               t.seq, n), "readout");
        return interpolated;
      end
      if (seam >= 0 && sym_diff(n, seam) > 0) begin
        er = lane_tap::mf_re[on_n];
        ei = lane_tap::mf_im[on_n];
        what = "straight";
        straight++;
      end else if (seam >= 0 && n == seam) begin
        bit near_on = t.est_re[i] == lane_tap::mf_re[on_n] && t.est_im[i] == lane_tap::mf_im[on_n];
        if (near_on || tau >= 0.0 || !lane_tap::mf_re.exists(on_next + 1)) begin
          er = lane_tap::mf_re[on_n];
          ei = lane_tap::mf_im[on_n];
        end else begin
          er = seam_cubic(lane_tap::mf_re[on_prev+1], lane_tap::mf_re[on_n+1],
                          lane_tap::mf_re[on_next], lane_tap::mf_re[on_next+1], 1.0 + 2.0 * tau);
          ei = seam_cubic(lane_tap::mf_im[on_prev+1], lane_tap::mf_im[on_n+1],
                          lane_tap::mf_im[on_next], lane_tap::mf_im[on_next+1], 1.0 + 2.0 * tau);
        end
        what = "seam";
        straight++;
      end else if (tau >= 0.0) begin
        er = catmull_rom(lane_tap::mf_re[on_prev+1], lane_tap::mf_re[on_n],
                         lane_tap::mf_re[on_n+1], lane_tap::mf_re[on_next], 2.0 * tau);
        ei = catmull_rom(lane_tap::mf_im[on_prev+1], lane_tap::mf_im[on_n],
                         lane_tap::mf_im[on_n+1], lane_tap::mf_im[on_next], 2.0 * tau);
        what = "interpolated";
        interpolated++;
      end else begin
        er = catmull_rom(lane_tap::mf_re[on_prev], lane_tap::mf_re[on_prev+1],
                         lane_tap::mf_re[on_n], lane_tap::mf_re[on_n+1], 1.0 + 2.0 * tau);
        ei = catmull_rom(lane_tap::mf_im[on_prev], lane_tap::mf_im[on_prev+1],
                         lane_tap::mf_im[on_n], lane_tap::mf_im[on_n+1], 1.0 + 2.0 * tau);
        what = "interpolated";
        interpolated++;
      end
      if (fabs(t.est_re[i] - er) > 3.0 || fabs(t.est_im[i] - ei) > 3.0) begin
        readout_errors++;
        env.sb.error($sformatf(
                     "carrier %0d seq %0d: payload symbol %0d (symbol number %0d, seam %0d) is (%.0f %.0f), %s from the ring (%.1f %.1f), timing %.4f",
                     c, t.seq, i, n, seam, t.est_re[i], t.est_im[i], what, er, ei, tau),
                     "readout");
      end
    end
    return interpolated;
  endfunction

  // ---------------------------------------------------------------------------
  // LATE TIMING CORRECTIONS
  // ---------------------------------------------------------------------------
  // Times of each detected burst from the tap: detection, seam and the
  // payload end leaving sd_mf. A burst without a seam had its correction
  // discarded, and its payload must be interpolated throughout.
  function automatic int late_report(int from);
    int late = 0;
    int seams = 0;
    int worst_margin = 1 << 30;
    int det_to_seam_max = 0;
    int det_to_end_min = 1 << 30;
    string worst_at = "";
    for (int i = from; i < env.mon.items.size(); i++) begin
      rec_item r = env.mon.items[i];
      exp_record x;
      tap_burst t;
      int seam = -1;
      int u0;
      int pend;
      int straight = 0;
      int interpolated = 0;
      longint t_end = -1;
      longint t_seam = -1;
      if (!carrier_valid(r.carrier) || r.seq >= env.pred.expected[r.carrier].size()) continue;
      x = env.pred.expected[r.carrier][r.seq];
      if (x.burst == null || !x.burst.present || !(r.status == 0 || (r.status == 2 && r.reason >= 4)))
        continue;
      if (!lane_tap::has(r.carrier, r.seq) || !lane_tap::get(r.carrier, r.seq).have_hdr) begin
        env.sb.error($sformatf("carrier %0d seq %0d: detected, but no header tapped", r.carrier,
                               r.seq), "readout");
        continue;
      end
      t = lane_tap::get(r.carrier, r.seq);
      u0 = tap_u0(t, x.burst.uw_len);
      pend = (u0 + x.burst.nsym - 1) % 65536;
      if (lane_tap::seam_sym.exists(r.carrier * 65536 + r.seq))
        seam = lane_tap::seam_sym[r.carrier*65536+r.seq];
      if (item_time.exists(r.carrier * 65536 + pend)) t_end = item_time[r.carrier*65536+pend];
      if (seam >= 0 && item_time.exists(r.carrier * 65536 + seam))
        t_seam = item_time[r.carrier*65536+seam];
      if (r.status == 0) interpolated = check_readout(t, x.burst, seam, straight);
      if (seam < 0) begin
        late++;
        if (r.status == 0 && straight != 0)
          env.sb.error($sformatf("carrier %0d seq %0d: correction discarded, but %0d symbols straight",
                                 r.carrier, r.seq, straight), "readout");
        if (late <= 20)
          $display("late correction: carrier %0d seq %0d, detection at %0d, payload end (symbol %0d) at %0d, %0d clocks later; %0d payload symbols interpolated",
                   r.carrier, r.seq, t.t_det, pend, t_end, t_end - t.t_det, interpolated);
      end else begin
        int margin = sym_diff(pend, seam);
        seams++;
        if (margin < worst_margin) begin
          worst_margin = margin;
          worst_at = $sformatf(
              "carrier %0d seq %0d: detection at %0d, seam at symbol %0d at %0d, payload end %0d at %0d",
              r.carrier, r.seq, t.t_det, seam, t_seam, pend, t_end);
        end
        if (t_seam >= 0 && t_seam - t.t_det > det_to_seam_max) det_to_seam_max = t_seam - t.t_det;
      end
      if (t_end >= 0 && t_end - t.t_det < det_to_end_min) det_to_end_min = t_end - t.t_det;
    end
    $display("corrections applied %0d, discarded %0d", seams, late);
    $display("detection to seam at most %0d clocks, detection to payload end at least %0d clocks",
             det_to_seam_max, det_to_end_min);
    if (seams > 0)
      $display("closest seam %0d symbols before the payload end (%s)", worst_margin, worst_at);
    return late;
  endfunction

  // Detection to seam per carrier and group, to show the estimator's queue
  function automatic void late_table(int carriers[$], int groups);
    for (int g = 0; g < groups; g++) begin
      string line = $sformatf("group %0d:", g);
      foreach (carriers[k]) begin
        int c = carriers[k];
        tap_burst t;
        string text = " -";
        if (g < env.pred.expected[c].size() && lane_tap::has(c, g)) begin
          t = lane_tap::get(c, g);
          if (t.have_hdr && lane_tap::seam_sym.exists(c * 65536 + g) &&
              item_time.exists(c * 65536 + lane_tap::seam_sym[c*65536+g]))
            text = $sformatf(" %0d", item_time[c*65536+lane_tap::seam_sym[c*65536+g]] - t.t_det);
          else if (t.have_hdr) text = " late";
        end
        line = {line, text};
      end
      $display("%s", line);
    end
  endfunction

  // Every carrier of both lanes at 3.2 Msym/s in groups whose UWs end
  // together, back to back, with 96-symbol bursts and 64-symbol UWs, the
  // shortest payload with the longest UW. The eight detections of lane 0
  // queue at its estimator, and the last correction of each group arrives
  // after its payload has ended. Plusargs set other plans.
  task automatic late_corr();
    plan_bank b = new();
    int list[$] = '{0, 1, 2, 3, 4, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15};
    int len = 96;
    int uw_code = 2;
    int groups = 40;
    int aperture = 0;
    int modulation = 1;
    int gap = 0;
    int mix = 0;
    int uw = -1;
    int late;
    int unsigned n_hw;
    int unsigned v;
    real group_clocks = 0.0;
    real t_first;
    void'($value$plusargs("late_len=%d", len));
    void'($value$plusargs("late_uw=%d", uw_code));
    void'($value$plusargs("late_groups=%d", groups));
    void'($value$plusargs("late_aperture=%d", aperture));
    void'($value$plusargs("late_mod=%d", modulation));
    void'($value$plusargs("late_gap=%d", gap));
    void'($value$plusargs("late_mix=%d", mix));
    for (int u = 0; u < 8; u++) if (env.uw[u].len_code == uw_code && uw < 0) uw = u;

    // RATES
    // Adjacent carriers at 3.2 Msym/s and roll-off 0.2 leave 0.16 MHz
    // between their bands, which the specification allows. With late_mix the
    // odd carriers run at 2.5 Msym/s.
    foreach (list[i]) begin
      int c = list[i];
      b.cfg[c].enable = 1'b1;
      b.cfg[c].set_period((mix != 0 && c % 2 == 1) ? 25.6 : 20.0);
      b.cfg[c].rolloff = 0;
      b.cfg[c].set_nco_hz(0.0);
      if (len * b.cfg[c].period() > group_clocks) group_clocks = len * b.cfg[c].period();
    end
    group_clocks += gap * 20.0;

    // GROUPS OF ALIGNED UW ENDS
    t_first = (FILL_SYMBOLS + aperture + 2) * 25.6 + OPEN_QUIET + uw_length_of(uw_code) * 25.6;
    for (int g = 0; g < groups; g++) begin
      real t_uw_end = t_first + g * group_clocks;
      if (t_uw_end + (len - uw_length_of(uw_code) + 8) * 25.6 > env.sf_len - 2048) break;
      foreach (list[i]) begin
        int  c = list[i];
        real p = b.cfg[c].period();
        b.add(mk(c, int'($floor(t_uw_end / p + 0.5)) - uw_length_of(uw_code), len, modulation, uw,
                 aperture));
      end
    end
    b.build();
    $display("late corrections: %0d carriers, %0d-symbol bursts with %0d-symbol UWs, A %0d, groups every %.0f clocks, odd carriers at %s Msym/s",
             list.size(), len, uw_length_of(uw_code), aperture, group_clocks,
             mix ? "2.5" : "3.2");

    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    env.bk.strong_mask = 0;
    require('{"late_correction"});
    env.reset(8, 1'b1);
    lane_tap::clear();
    lane_tap::enabled = 1'b1;
    item_time.delete();
    fork
      watch_items();
    join_none
    env.program_common();
    env.start_plan(b, 1);
    env.stop_at_frame(1);
    env.wait_idle();

    // COUNTER AND INTERRUPT
    env.apb.rd(REG_CNT_LATE_CORR, n_hw);
    env.apb.rd(REG_IRQ_STATUS, v);
    if (v[7] != (n_hw > 0))
      env.error($sformatf("IRQ_STATUS.LATE_CORRECTION %0d with CNT_LATE_CORR %0d", v[7], n_hw));
    env.apb.wr(REG_IRQ_ENABLE, 32'h80);
    env.clocks(2);
    if (env.top.irq !== v[7]) env.error("o_irq does not follow LATE_CORRECTION alone");
    env.apb.wr(REG_IRQ_STATUS, 32'h80);
    env.apb.rd(REG_IRQ_STATUS, v);
    env.clocks(2);
    if (v[7] || env.top.irq !== 1'b0) env.error("LATE_CORRECTION not cleared by W1C");
    env.apb.wr(REG_IRQ_ENABLE, 32'h3ff);
    finish_run();

    // DISCARDED CORRECTIONS
    late = late_report(0);
    late_table('{0, 1, 2, 3, 4, 5, 6, 7}, 3);
    late_table('{9, 10, 11, 12, 13, 14, 15}, 3);
    $display("CNT_LATE_CORR %0d, bursts without a seam %0d", n_hw, late);
    if (n_hw != late)
      env.error($sformatf("CNT_LATE_CORR %0d, but %0d detected bursts have no seam", n_hw, late));
    env.apb.wr(REG_CNT_LATE_CORR, 0);
    env.apb.rd(REG_CNT_LATE_CORR, v);
    if (v != 0) env.error($sformatf("CNT_LATE_CORR %0d after a clearing write", v));
  endtask

  // ---------------------------------------------------------------------------
  // SAMPLE RING OVERFLOW IN SD_EST
  // ---------------------------------------------------------------------------
  // Within the specification's limits no plan overruns the ring (see the test
  // plan), so this test breaks one rule, the consistency of SYM_INC with
  // SYM_PERIOD, on one carrier. Carrier 3 is planned at 20 clocks per symbol
  // but its SYM_INC is set for ovf_period (30 by default), and its terminal
  // sends at that slower rate. The feed after a detection is sized from
  // SYM_PERIOD, so it ends about a third of a long payload early, and the
  // burst stays in readout until the carrier's next opening feeds it again.
  // Meanwhile the next burst of carrier 3 waits for its handoff, which holds
  // the lane's estimator, and the bursts of carriers 1, 5, 6 and 7 detected
  // behind it are overrun in the ring. Lane 1 runs a drawn plan throughout.
  localparam int OVF_CARRIER = 3;

  task automatic est_overflow();
    plan_knobs k = carriers('{9, 10, 11, 12, 13, 14, 15});
    plan_gen g;
    plan_bank b;
    int lane0[$] = '{1, 5, 6, 7};
    real true_period = 30.0;
    int held_start = 1818;
    int first;
    int overflows = 0;
    int overflows_other = 0;
    int held_total = 0;
    int readout_checked = 0;
    int no_seam = 0;
    int unsigned v;
    longint t_done;
    void'($value$plusargs("ovf_period=%f", true_period));
    void'($value$plusargs("ovf_held=%d", held_start));
    env.sf_len = 65536;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    env.bk.strong_mask = 0;
    env.sb.check_est = 1'b0;
    require('{"status_2_reason_6", "ring_overflow_other_carrier"});
    env.reset(8, 1'b1);

    // LANE 1, DRAWN
    k.periods = '{20.0, 32.0, 64.0};
    k.len_min = 96;
    k.len_max = 400;
    k.max_bursts = 8;
    k.load = 0.5;
    g = new(k, env.sf_len);
    b = g.make(env.uw);

    // LANE 0, BY HAND
    b.cfg[OVF_CARRIER].enable = 1'b1;
    b.cfg[OVF_CARRIER].set_period(20.0);
    b.cfg[OVF_CARRIER].rolloff = 0;
    b.cfg[OVF_CARRIER].set_nco_hz(0.0);
    b.cfg[OVF_CARRIER].sym_inc = int'($floor(16.0 / true_period * 16777216.0 + 0.5));
    b.add(mk(OVF_CARRIER, 100, 1024, 1, 0, 0));
    b.add(mk(OVF_CARRIER, 1700, 512, 1, 0, 0));
    for (int i = 0; i < 6; i++) begin
      plan_entry e = mk(OVF_CARRIER, 2400 + 150 * i, 64, 1, 0, 0);
      e.no_signal = 1'b1;
      b.add(e);
    end
    foreach (lane0[i]) begin
      int c = lane0[i];
      b.cfg[c].enable = 1'b1;
      b.cfg[c].set_period(20.0);
      b.cfg[c].rolloff = 0;
      b.cfg[c].set_nco_hz(0.0);
      b.add(mk(c, 150 + 10 * i, 256, 1, 0, 0));
      b.add(mk(c, held_start + 8 * i, 256, 1, 0, 0));
      b.add(mk(c, 2600 + 10 * i, 256, 1, 0, 0));
    end
    b.build();

    // START, WITH CARRIER 3 SENT AT ITS SYM_INC RATE
    lane_tap::clear();
    lane_tap::enabled = 1'b1;
    first = env.mon.items.size();
    env.program_common();
    env.write_bank(b);
    env.request_switch();
    env.set_run(1'b1, t_done);
    env.t_run = t_done + 1;
    env.t_sf0 = env.t_run + BANK_LEAD;
    env.frames_planned = 1;
    env.pred.add_frame(0, real'(env.t_sf(0)), env.sf_len, b, env.shadow_bank);
    env.shadow_bank ^= 1;
    env.pred.schedule(1'b0);
    foreach (env.pred.expected[OVF_CARRIER][i]) begin
      exp_record x = env.pred.expected[OVF_CARRIER][i];
      tx_burst t = x.burst;
      if (t == null) continue;
      // The detector counts the window in the carrier's own symbols
      t.clock_ppm = (true_period / t.period - 1.0) * 1.0e6;
      t.delta = 0;
      t.tau = 0.0;
      t.t0 = t.t_open + (FILL_SYMBOLS + t.entry.aperture) * t.sym_period();
      t.t_first = t.t0 - PULSE_SPAN * t.sym_period();
      t.t_last = t.t0 + (t.nsym - 1 + PULSE_SPAN) * t.sym_period();
      if (t.present) env.sig.add(t);
      // What this carrier delivers is outside the specification
      t.present = 1'b0;
      x.allowed = OK_DETECTED | OK_MISSED | OK_RING_OVERFLOW;
    end
    for (int c = 0; c < 16; c++) begin
      if (c == OVF_CARRIER) continue;
      foreach (env.pred.expected[c][i]) begin
        exp_record x = env.pred.expected[c][i];
        if (x.burst == null) continue;
        if (x.burst.present) env.sig.add(x.burst);
        if (c < 8 && x.burst.entry.start >= held_start && x.burst.entry.start < held_start + 100) begin
          x.allowed |= OK_RING_OVERFLOW;
          held_total++;
        end
      end
    end
    env.mon.enabled = 1'b1;
    $display("carrier %0d at SYM_PERIOD 20 and SYM_INC for %.1f clocks per symbol; %0d bursts of carriers 1, 5, 6 and 7 detected while its second burst waits",
             OVF_CARRIER, true_period, held_total);
    env.stop_at_frame(1);
    env.wait_idle();

    // RECORDS
    for (int i = first; i < env.mon.items.size(); i++) begin
      rec_item r = env.mon.items[i];
      exp_record x;
      if (!carrier_valid(r.carrier) || r.seq >= env.pred.expected[r.carrier].size()) continue;
      x = env.pred.expected[r.carrier][r.seq];
      if (r.carrier < 8)
        $display("%s%s", r.describe(), (r.carrier == OVF_CARRIER) ? " (SYM_INC inconsistent)" : "");
      if (r.status == 2 && r.reason == 6) begin
        overflows++;
        if (r.carrier != OVF_CARRIER) overflows_other++;
        if (r.w[2] == 0 && r.w[3] == 0)
          env.sb.error($sformatf("%s: no estimates after a detection", r.describe()), "fields");
      end
      // Estimates of bursts delivered, except on the carrier that breaks the rule
      if (r.status == 0 && r.carrier != OVF_CARRIER && x.burst != null && x.burst.present) begin
        int straight;
        int seam = -1;
        env.sb.check_estimates(r, x.burst);
        if (lane_tap::has(r.carrier, r.seq) && lane_tap::get(r.carrier, r.seq).have_hdr) begin
          if (lane_tap::seam_sym.exists(r.carrier * 65536 + r.seq))
            seam = lane_tap::seam_sym[r.carrier*65536+r.seq];
          void'(check_readout(lane_tap::get(r.carrier, r.seq), x.burst, seam, straight));
          readout_checked++;
        end else
          env.sb.error($sformatf("%s: no header tapped", r.describe()), "readout");
      end
    end
    $display("%0d delivered bursts of the other carriers checked against the ring", readout_checked);
    $display("ring overflow drops: %0d, %0d of them on carriers that keep the rules", overflows,
             overflows_other);
    if (overflows_other > 0) env.sb.hit("ring_overflow_other_carrier");

    // Every detection gives one correction, applied with a seam or discarded
    for (int i = first; i < env.mon.items.size(); i++) begin
      rec_item r = env.mon.items[i];
      if (!(r.status == 0 || (r.status == 2 && r.reason >= 4))) continue;
      if (!lane_tap::seam_sym.exists(r.carrier * 65536 + r.seq)) begin
        no_seam++;
        $display("no seam: %s", r.describe());
      end
    end
    env.apb.rd(REG_CNT_LATE_CORR, v);
    $display("CNT_LATE_CORR %0d, detected bursts without a seam %0d", v, no_seam);
    if (v != no_seam)
      env.error($sformatf("CNT_LATE_CORR %0d, but %0d detected bursts have no seam", v, no_seam));
    finish_run();
  endtask
