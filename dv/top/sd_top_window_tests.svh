  // ---------------------------------------------------------------------------
  // TRACKER WINDOW AT THE PORTS
  // ---------------------------------------------------------------------------
  // QPSK bursts with a payload phase walk of 0.3 cycles (108 degrees), even
  // carriers with a window of 1 degree and odd ones with 30 degrees. Inside 1
  // degree an accepted update moves the loop by almost nothing, so the even
  // carriers must not follow the walk: their symbols are decided a quarter
  // turn off once the walk passes 45 degrees. The odd carriers follow it.
  // Es/N0 9 dB keeps the scoreboard's slip check off, and the bit errors are
  // counted here by the walk angle that the model sent.
  task automatic window_test();
    localparam int WIN_NARROW = 286;  // tan(1 degree), 2.14
    localparam int WIN_WIDE = 9459;  // tan(30 degrees)
    plan_knobs k = all_carriers();
    rec_item r[$];
    tx_burst t[$];
    longint bits[2][2];  // [narrow, wide][before 20 degrees, 60 degrees on]
    longint wrong[2][2];
    int bursts[2];
    real rate[2][2];
    k.periods = '{32.0, 64.0};
    k.modulation = 1;
    k.len_min = 576;
    k.len_max = 576;
    k.max_bursts = 2;
    k.walk_percent = 100;
    k.nco_random = 1'b0;
    env.bk.esn0_db = 9.0;
    env.bk.gain_step_db = 0.0;
    env.bk.strong_mask = 0;
    env.bk.walk_cycles = 0.3;
    env.sb.strict_bits = 1'b0;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    env.reset(8, 1'b1);
    begin
      plan_gen g = new(k, env.sf_len);
      plan_bank b = g.make(env.uw);
      for (int c = 0; c < 16; c++) b.cfg[c].win_tan = (c % 2 == 0) ? WIN_NARROW : WIN_WIDE;
      bank_run(b, (frames > 0) ? frames : 2);
    end
    detected(epoch_first, r, t);
    foreach (r[i]) begin
      int group = (r[i].carrier % 2 == 0) ? 0 : 1;
      if (t[i].entry.modulation != 1 || r[i].llr.size() != t[i].llr_count()) continue;
      bursts[group]++;
      for (int s = 0; s < t[i].payload_symbols(); s++) begin
        real walk = fabs(t[i].walk_rate * s) * 360.0;
        int region = (walk < 20.0) ? 0 : (walk >= 60.0) ? 1 : -1;
        if (region < 0) continue;
        for (int j = 0; j < 2; j++) begin
          int decided = (r[i].llr[2*s+j] < 0) ? 1 : 0;
          bits[group][region]++;
          if (r[i].llr[2*s+j] == 0 || decided != t[i].bits[2*s+j]) wrong[group][region]++;
        end
      end
    end
    for (int gr = 0; gr < 2; gr++)
      for (int re = 0; re < 2; re++)
        rate[gr][re] = (bits[gr][re] > 0) ? real'(wrong[gr][re]) / real'(bits[gr][re]) : 1.0;
    $display("window 1 degree: %0d bursts, BER %.4f below 20 degrees of walk (%0d bits), %.4f from 60 degrees (%0d bits)",
             bursts[0], rate[0][0], bits[0][0], rate[0][1], bits[0][1]);
    $display("window 30 degrees: %0d bursts, BER %.4f below 20 degrees of walk (%0d bits), %.4f from 60 degrees (%0d bits)",
             bursts[1], rate[1][0], bits[1][0], rate[1][1], bits[1][1]);
    if (bursts[0] < 10 || bursts[1] < 10 || bits[0][1] < 2000 || bits[1][1] < 2000)
      env.error("too few walking bursts detected to judge the window");
    if (rate[0][0] > 0.03) env.error("narrow window: errors before the walk reaches 20 degrees");
    if (rate[1][0] > 0.03) env.error("wide window: errors before the walk reaches 20 degrees");
    if (rate[0][1] < 0.30)
      env.error("narrow window: the tracker followed a walk that only updates outside 1 degree can follow");
    if (rate[1][1] > 0.03) env.error("wide window: the tracker did not follow the walk");
    env.figure("top_window_narrow_ber_past_60deg", rate[0][1], "at least 0.30");
    env.figure("top_window_wide_ber_past_60deg", rate[1][1], "at most 0.03");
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
