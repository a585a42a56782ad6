  // ---------------------------------------------------------------------------
  // TRACKER WINDOW AT THE PORTS
  // ---------------------------------------------------------------------------
  // QPSK bursts at Es/N0 28 dB with a payload phase walk of 0.08 cycles (29
  // degrees), even carriers with a window of 0 and odd ones with 30 degrees.
  // A window of 0 accepts only errors of exactly 0, which move nothing, so
  // the even carriers must not follow the walk and the odd ones must. Every
  // payload symbol leaving sd_trk (lane tap) is taken against the model's
  // matched filter output from the same ADC samples, which has the walk
  // removed, and the phase of their products over the last 64 payload
  // symbols is the part of the walk that the tracker did not follow. On the
  // even carriers it also holds the drift from the error of the UW frequency
  // estimate, which has no fixed sign, so only the mean share over the bursts
  // is checked there.
  task automatic window_test();
    localparam int WIN_NARROW = 0;
    localparam int WIN_WIDE = 9459;  // tan(30 degrees)
    localparam int TAIL = 64;  // payload symbols at the end
    plan_knobs k = all_carriers();
    rec_item r[$];
    tx_burst t[$];
    int bursts[2];
    int missing = 0;
    real ratio_sum = 0.0;
    real wide_worst = 0.0;
    k.periods = '{32.0, 64.0};
    k.modulation = 1;
    k.uw_len_code = 2;
    k.len_min = 576;
    k.len_max = 576;
    k.max_bursts = 2;
    k.walk_percent = 100;
    k.nco_random = 1'b0;
    env.bk.esn0_db = 28.0;
    env.bk.gain_step_db = 0.0;
    env.bk.strong_mask = 0;
    env.bk.walk_cycles = 0.08;
    env.sb.strict_bits = 1'b0;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    env.reset(8, 1'b1);
    lane_tap::clear();
    lane_tap::enabled = 1'b1;
    env.sig.keep = 1'b1;
    begin
      plan_gen g = new(k, env.sf_len);
      plan_bank b = g.make(env.uw);
      for (int c = 0; c < 16; c++) b.cfg[c].win_tan = (c % 2 == 0) ? WIN_NARROW : WIN_WIDE;
      bank_run(b, (frames > 0) ? frames : 2);
    end
    detected(epoch_first, r, t);
    foreach (r[i]) begin
      tap_burst tb;
      int narrow = (r[i].carrier % 2 == 0);
      real sum_re = 0.0;
      real sum_im = 0.0;
      real left;
      real walk_end = t[i].walk_rate * (t[i].nsym - t[i].uw_len - TAIL / 2 - 0.5) * 360.0;
      if (!lane_tap::has(r[i].carrier, r[i].seq)) begin
        missing++;
        continue;
      end
      tb = lane_tap::get(r[i].carrier, r[i].seq);
      for (int s = t[i].nsym - TAIL; s < t[i].nsym; s++) begin
        real yr;
        real yi;
        if (!tb.trk_re.exists(s)) begin
          missing++;
          break;
        end
        ideal_demod::kept_symbol(env.sig, t[i], s, yr, yi);
        sum_re += tb.trk_re[s] * yr + tb.trk_im[s] * yi;
        sum_im += tb.trk_im[s] * yr - tb.trk_re[s] * yi;
      end
      left = $atan2(sum_im, sum_re) * 180.0 / PI;
      bursts[narrow ? 0 : 1]++;
      $display("carrier %0d seq %0d, window %0d degrees: walk %.1f degrees at the end, %.1f left",
               r[i].carrier, r[i].seq, narrow ? 0 : 30, walk_end, left);
      if (narrow) ratio_sum += left / walk_end;
      else begin
        if (fabs(left) > wide_worst) wide_worst = fabs(left);
        if (fabs(left) > 8.0)
          env.error($sformatf("carrier %0d seq %0d: %.1f degrees left of a walk of %.1f with a window of 30 degrees",
                              r[i].carrier, r[i].seq, left, walk_end));
      end
    end
    if (missing > 0) env.error($sformatf("%0d bursts or symbols missing from the lane tap", missing));
    if (bursts[0] < 8 || bursts[1] < 8) env.error("too few walking bursts detected to judge the window");
    else begin
      real ratio = ratio_sum / bursts[0];
      $display("window 0: %0d bursts, mean share of the walk left %.3f; window 30 degrees: %0d bursts, at most %.1f degrees left",
               bursts[0], ratio, bursts[1], wide_worst);
      env.figure("top_window_narrow_walk_left", ratio, "0.6 to 1.4");
      env.figure("top_window_wide_left_deg", wide_worst, "at most 8");
      if (ratio < 0.6 || ratio > 1.4)
        env.error($sformatf("window 0: %.3f of the walk left on average", ratio));
    end
  endtask

  // ---------------------------------------------------------------------------
  // CARRIER_ACTIVE AGAINST THE PORT
  // ---------------------------------------------------------------------------
  bit active_poll;
  logic [15:0] port_history[longint];  // o_carrier_active by clock
  int active_reads;
  int active_reads_busy;

  // The register must show the port's bits of the clock of its access phase
  // or of the clock before it, when the read data is taken
  task automatic poll_carrier_active();
    fork
      while (active_poll) begin
        @(posedge env.top.clk);
        port_history[env.top.now] = env.top.carrier_active;
      end
    join_none
    while (active_poll) begin
      int unsigned v;
      bit slverr;
      longint t;
      env.clocks($urandom_range(700, 100));
      if (!active_poll) break;
      env.apb.access(1'b0, REG_CARRIER_ACTIVE, 0, 4'h0, v, slverr, t);
      active_reads++;
      if (v[15:0] != 0) active_reads_busy++;
      if (v[31:16] != 0 || !(port_history.exists(t) && v[15:0] == port_history[t]) &&
          !(port_history.exists(t - 1) && v[15:0] == port_history[t-1]))
        env.error($sformatf("CARRIER_ACTIVE 0x%04x read in clock %0d, o_carrier_active 0x%04x then, 0x%04x before",
                            v, t, port_history.exists(t) ? port_history[t] : 16'hxxxx,
                            port_history.exists(t - 1) ? port_history[t-1] : 16'hxxxx));
      port_history.delete();
    end
  endtask

  // ---------------------------------------------------------------------------
  // DETECTOR ARMED ONLY IN THE APERTURE
  // ---------------------------------------------------------------------------
  // A share of the bursts is sent with its UW starting 4 symbols before S - A
  // or after S + A, beyond the window's margin of 1 symbol, at Es/N0 20 dB and
  // more. Each of them must end as missed, and the bursts in their apertures
  // as detected.
  task automatic aperture_out_test();
    plan_knobs k = all_carriers();
    int outside_missed = 0;
    int outside_early = 0;
    int outside_late = 0;
    int inside_detected = 0;
    k.periods = '{20.0, 32.0, 64.0, 128.0};
    k.len_min = 96;
    k.len_max = 240;
    k.max_bursts = 5;
    k.b2b_percent = 0;
    k.load = 0.2;
    env.bk.outside_percent = 40;
    env.bk.outside_symbols = 4.0;
    env.bk.strong_mask = 16'h5555;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    env.reset(8, 1'b1);
    active_poll = 1'b1;
    fork
      poll_carrier_active();
    join_none
    knob_run(k, (frames > 0) ? frames : 2);
    active_poll = 1'b0;
    $display("CARRIER_ACTIVE: %0d reads against o_carrier_active, %0d with a carrier active",
             active_reads, active_reads_busy);
    if (active_reads_busy < 20) env.error("too few CARRIER_ACTIVE reads with a carrier active");
    for (int i = epoch_first; i < env.mon.items.size(); i++) begin
      rec_item item = env.mon.items[i];
      exp_record x;
      if (!carrier_valid(item.carrier) || item.seq >= env.pred.expected[item.carrier].size()) continue;
      x = env.pred.expected[item.carrier][item.seq];
      if (x.burst == null || !x.burst.present) continue;
      if (x.burst.outside) begin
        if (item.status == 1) outside_missed++;
        if (x.burst.delta + x.burst.tau < 0.0) outside_early++;
        else outside_late++;
      end else if (item.status == 0) inside_detected++;
    end
    $display("outside the window: %0d bursts (%0d early, %0d late), %0d missed; %0d detected inside",
             outside_early + outside_late, outside_early, outside_late, outside_missed,
             inside_detected);
    if (outside_early < 10 || outside_late < 10 || inside_detected < 20)
      env.error("too few bursts on either side of the window");

    // At idle LLR_WR is the ring offset after the carrier's last allocation
    for (int c = 0; c < 16; c++) begin
      int unsigned v;
      if (!carrier_valid(c) || !env.sb.alloc_known[c]) continue;
      env.apb.rd(REG_LLR + 16 * c + 12, v);
      if (v != env.sb.alloc[c])
        env.error($sformatf("carrier %0d: LLR_WR %0d at idle, expected %0d", c, v, env.sb.alloc[c]));
    end
  endtask
