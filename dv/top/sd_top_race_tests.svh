  // ---------------------------------------------------------------------------
  // ACCESSES AIMED AT A CLOCK
  // ---------------------------------------------------------------------------
  // One access with its setup phase in clock setup, started on the falling
  // edge of that clock
  task automatic access_at(longint setup, bit write, int addr, int unsigned data,
                           output int unsigned rdata, output bit slverr, output longint t_done);
    while (env.top.now < setup) @(negedge env.top.clk);
    if (env.top.now != setup)
      env.error($sformatf("access to 0x%04x meant for clock %0d set up in clock %0d", addr, setup,
                          env.top.now));
    env.apb.access(write, addr, data, write ? 4'hf : 4'h0, rdata, slverr, t_done, 1'b0);
  endtask

  task automatic status_read_at(longint setup, bit pending, int bank, string what);
    int unsigned v;
    bit slverr;
    longint t;
    access_at(setup, 1'b0, REG_STATUS, 0, v, slverr, t);
    if (v[2] != pending || v[1] != bank)
      env.error($sformatf(
                "%s: STATUS 0x%0x set up in clock %0d, expected SWITCH_PENDING %0d and BANK %0d",
                what,
                v,
                setup,
                pending,
                bank
                ));
  endtask

  task automatic switched_flag_at(longint setup, bit expected, string what);
    int unsigned v;
    bit slverr;
    longint t;
    access_at(setup, 1'b0, REG_IRQ_STATUS, 0, v, slverr, t);
    if (v[IRQ_PLAN_SWITCHED] != expected)
      env.error($sformatf("%s: IRQ_STATUS.PLAN_SWITCHED %0d set up in clock %0d, expected %0d",
                          what, v[IRQ_PLAN_SWITCHED], setup, expected));
  endtask

  // Superframe starts of a run, and the strobes that announce them in
  // external mode
  longint race_starts[$];
  longint race_strobes[$];

  task automatic drive_race_strobes();
    foreach (race_strobes[i]) begin
      while (env.top.now < race_strobes[i]) @(negedge env.top.clk);
      env.top.sf_strobe = 1'b1;
      @(negedge env.top.clk);
      env.top.sf_strobe = 1'b0;
    end
  endtask

  // RUN set in clock w of the write that returns, superframes of length
  // clocks, internal or external mode
  task automatic race_run(bit external, int length, int frames);
    int unsigned v;
    bit slverr;
    longint t_done;
    race_starts.delete();
    race_strobes.delete();
    env.apb.access(1'b1, REG_CTRL, external ? 32'h3 : 32'h1, 4'hf, v, slverr, t_done);
    if (slverr) env.error("CTRL write refused");
    for (int n = 0; n < frames; n++) begin
      if (external) begin
        race_strobes.push_back(t_done + 1 + 100 + longint'(n) * (length + 1));
        race_starts.push_back(race_strobes[n] + length);
      end else race_starts.push_back(t_done + 1 + longint'(BANK_LEAD) + longint'(n) * length);
    end
    if (external) begin
      fork
        drive_race_strobes();
      join_none
    end
  endtask

  // ---------------------------------------------------------------------------
  // SWITCH REQUESTS AT THE BANK DECISION
  // ---------------------------------------------------------------------------
  int race_bank;  // active bank

  // A request whose access phase is offset clocks from the bank decision of
  // the superframe at start. Two clocks or more ahead it switches there, and
  // later at next_start.
  task automatic request_near_decision(longint start, longint next_start, int offset, string mode);
    longint request = start - longint'(BANK_LEAD) + offset;
    bit early = offset <= -2;
    int unsigned v;
    bit slverr;
    longint t;
    string what = $sformatf("%s, request %0d clocks from the decision of the superframe at %0d",
                            mode, offset, start);
    $display("%s: request in clock %0d, switch expected at %0d", what, request,
             early ? start : next_start);
    access_at(request - 40, 1'b1, REG_IRQ_STATUS, 32'h1 << IRQ_PLAN_SWITCHED, v, slverr, t);
    access_at(request - 1, 1'b1, REG_PLAN_SWITCH, 32'h1, v, slverr, t);
    if (t != request || slverr)
      env.error($sformatf("%s: PLAN_SWITCH done in clock %0d, PSLVERR %0d", what, t, slverr));
    status_read_at(request + 1, 1'b1, race_bank, what);
    status_read_at(start - 1, 1'b1, race_bank, what);
    if (early) begin
      status_read_at(start + 1, 1'b0, race_bank ^ 1, what);
      switched_flag_at(start + 8, 1'b1, what);
    end else begin
      status_read_at(start + 1, 1'b1, race_bank, what);
      switched_flag_at(start + 8, 1'b0, what);
      status_read_at(next_start - 1, 1'b1, race_bank, what);
      status_read_at(next_start + 1, 1'b0, race_bank ^ 1, what);
      switched_flag_at(next_start + 8, 1'b1, what);
    end
    race_bank ^= 1;
    case (offset)
      -3: env.sb.hit("request_3_before_decision");
      -2: env.sb.hit("request_2_before_decision");
      -1: env.sb.hit("request_1_before_decision");
      0: env.sb.hit("request_at_decision");
      default: ;
    endcase
  endtask

  // Requests 3, 2 and 1 clocks ahead of a decision and in its clock, each in a
  // superframe of its own
  task automatic decision_mode(bit external, int length);
    int offsets[4] = '{-3, -2, -1, 0};
    string mode = $sformatf("%s mode, %0d clocks", external ? "external" : "internal", length);
    int unsigned v;
    bit slverr;
    longint t;
    int m = 1;
    env.reset(8, 1'b1);
    race_bank = 0;
    env.apb.wr(external ? REG_SF_DELAY : REG_SF_LEN, length);
    env.apb.wr(REG_CTRL, external ? 32'h2 : 32'h0);
    env.apb.wr(REG_IRQ_ENABLE, 32'h1 << IRQ_PLAN_SWITCHED);
    // Empty segments in both banks, so that carrier 8 gives no plan error
    for (int i = 0; i < 2; i++) begin
      for (int c = 0; c < 16; c++) env.apb.wr(REG_SEGMENT + 4 * c, 0);
      env.apb.wr(REG_PLAN_SWITCH, 32'h1);
      env.clocks(8);
    end
    race_run(external, length, 12);
    foreach (offsets[i]) begin
      while (race_starts[m] - longint'(BANK_LEAD) + offsets[i] - 64 <= env.top.now) m++;
      request_near_decision(race_starts[m], race_starts[m+1], offsets[i], mode);
    end
    env.wait_time(race_strobes.size() > 0 ? race_strobes[$] + 8 : env.top.now);
    env.apb.access(1'b1, REG_CTRL, external ? 32'h2 : 32'h0, 4'hf, v, slverr, t);
    env.clocks(64);
    status_read_at(env.top.now + 1, 1'b0, race_bank, {mode, ", after RUN was cleared"});
    check_reg(REG_CNT_PLAN_ERROR, 0, {mode, ", plan errors"});
  endtask

  task automatic switch_decision();
    require('{"request_3_before_decision", "request_2_before_decision", "request_1_before_decision",
              "request_at_decision"});
    decision_mode(1'b0, 16384);
    decision_mode(1'b0, 20000);
    decision_mode(1'b1, 16384);
    decision_mode(1'b1, 20000);
  endtask

  // ---------------------------------------------------------------------------
  // SHADOW WINDOWS AT THE EDGES OF A PENDING SWITCH
  // ---------------------------------------------------------------------------
  // A plan word, a segment word and a settings word of a disabled carrier,
  // with the value each bank holds
  localparam int WINDOW_WORDS = 3;
  int window_addr[WINDOW_WORDS] = '{REG_PLAN + 8 * 1000, REG_SEGMENT + 4 * 6,
                                    REG_CARRIER_CFG + 32 * 6 + 4};
  int unsigned window_mask[WINDOW_WORDS] = '{32'hffff_ffff, 32'h001f_ffff, 32'hffff_ffff};
  string window_name[WINDOW_WORDS] = '{"plan word", "segment word", "settings word"};
  int unsigned window_word[2][WINDOW_WORDS];

  // A value that neither bank holds
  function int unsigned fresh_word(int k);
    int unsigned v;
    do v = $urandom() & window_mask[k]; while (v == window_word[0][k] || v == window_word[1][k]);
    return v;
  endfunction

  task automatic window_write_at(longint setup, int k, bit refused, string what);
    int unsigned v;
    bit slverr;
    longint t;
    int unsigned data = fresh_word(k);
    access_at(setup, 1'b1, window_addr[k], data, v, slverr, t);
    if (slverr != refused)
      env.error($sformatf("%s: %s write set up in clock %0d %s", what, window_name[k], setup,
                          refused ? "taken" : "refused"));
    if (!refused) window_word[race_bank^1][k] = data;
  endtask

  // A window read; with either set it may return the word of either bank
  task automatic window_read_at(longint setup, int k, int bank, bit either, string what);
    int unsigned v;
    bit slverr;
    longint t;
    access_at(setup, 1'b0, window_addr[k], 0, v, slverr, t);
    if (slverr) env.error($sformatf("%s: PSLVERR on a %s read", what, window_name[k]));
    if (v != window_word[bank][k] && !(either && v == window_word[bank^1][k]))
      env.error($sformatf("%s: %s read set up in clock %0d reads 0x%08x, bank %0d holds 0x%08x%s",
                          what, window_name[k], setup, v, bank, window_word[bank][k],
                          either ? $sformatf(" and bank %0d 0x%08x", bank ^ 1, window_word[bank^1][k]) : ""));
  endtask

  // The three words of the shadow bank against the model
  task automatic shadow_check_at(longint setup, string what);
    longint t = setup;
    for (int k = 0; k < WINDOW_WORDS; k++) begin
      window_read_at(t, k, race_bank ^ 1, 1'b0, what);
      t = env.top.now + 4;
    end
  endtask

  typedef enum int {
    EDGE_REFUSED,  // writes set up at w + 1 of the request and in the clock before the switch
    EDGE_TAKEN,  // write set up in the switch clock
    EDGE_READ_BEFORE,  // read set up five clocks before the switch
    EDGE_READ_LAST,  // read set up in the clock before the switch
    EDGE_READ_SWITCH  // read set up in the switch clock
  } window_edge_e;

  // One request 200 clocks ahead of the decision of the superframe at start,
  // and one window access at an edge of its pending span
  task automatic window_edge(longint start, window_edge_e edge_kind, int k);
    longint request = start - longint'(BANK_LEAD) - 200;
    int unsigned v;
    bit slverr;
    longint t;
    string what = $sformatf("%s at the switch of %0d", edge_kind.name(), start);
    access_at(request - 1, 1'b1, REG_PLAN_SWITCH, 32'h1, v, slverr, t);
    if (t != request) env.error($sformatf("%s: PLAN_SWITCH done in clock %0d", what, t));
    if (edge_kind == EDGE_REFUSED) window_write_at(request + 1, k, 1'b1, what);
    status_read_at(start - 30, 1'b1, race_bank, what);
    case (edge_kind)
      EDGE_REFUSED: window_write_at(start - 1, k, 1'b1, what);
      EDGE_READ_BEFORE: window_read_at(start - 5, k, race_bank ^ 1, 1'b0, what);
      EDGE_READ_LAST: window_read_at(start - 1, k, race_bank ^ 1, 1'b1, what);
      default: ;
    endcase
    race_bank ^= 1;
    case (edge_kind)
      EDGE_TAKEN: window_write_at(start, k, 1'b0, what);
      EDGE_READ_SWITCH: window_read_at(start, k, race_bank ^ 1, 1'b0, what);
      default: ;
    endcase
    status_read_at(start + 24, 1'b0, race_bank, what);
    shadow_check_at(start + 40, what);
    env.sb.hit($sformatf("window_%s_%0d", edge_kind.name(), k));
  endtask

  // RUN cleared with a switch pending, which switches in clock c + 2 of that
  // CTRL write: a window write set up at c + 1 is refused, one at c + 2 taken
  task automatic window_at_stop(int k, bit taken);
    int unsigned v;
    bit slverr;
    longint t;
    longint clear;
    string what = $sformatf("RUN cleared with a switch pending, %s write at c + %0d", window_name[k],
                            taken ? 2 : 1);
    race_run(1'b0, 20000, 2);
    access_at(race_starts[0] + 2000, 1'b1, REG_PLAN_SWITCH, 32'h1, v, slverr, t);
    access_at(t + 100, 1'b1, REG_CTRL, 32'h0, v, slverr, clear);
    if (!taken) begin
      window_write_at(clear + 1, k, 1'b1, what);
      race_bank ^= 1;
    end else begin
      race_bank ^= 1;
      window_write_at(clear + 2, k, 1'b0, what);
    end
    status_read_at(env.top.now + 8, 1'b0, race_bank, what);
    shadow_check_at(env.top.now + 8, what);
    env.sb.hit($sformatf("window_at_stop_%0d_%0d", taken, k));
  endtask

  // Both banks against the model, by switches with RUN clear
  task automatic both_banks_check(string what);
    for (int i = 0; i < 2; i++) begin
      shadow_check_at(env.top.now + 4, what);
      env.apb.wr(REG_PLAN_SWITCH, 32'h1);
      env.clocks(8);
      race_bank ^= 1;
    end
    check_reg_masked(REG_STATUS, race_bank << 1, 32'h6, what);
  endtask

  task automatic switch_window();
    window_edge_e edges[$];
    int words[$];
    string points[$];
    int m = 0;
    int unsigned v;
    bit slverr;
    longint t;
    for (int k = 0; k < WINDOW_WORDS; k++) begin
      edges.push_back(EDGE_REFUSED);
      words.push_back(k);
      edges.push_back(EDGE_TAKEN);
      words.push_back(k);
    end
    edges.push_back(EDGE_READ_BEFORE);
    words.push_back(0);
    edges.push_back(EDGE_READ_LAST);
    words.push_back(0);
    edges.push_back(EDGE_READ_SWITCH);
    words.push_back(0);
    foreach (edges[i]) points.push_back($sformatf("window_%s_%0d", edges[i].name(), words[i]));
    points.push_back("window_at_stop_0_0");
    points.push_back("window_at_stop_1_0");
    points.push_back("window_at_stop_0_2");
    points.push_back("window_at_stop_1_1");
    require(points);

    // Both banks with known words and empty segments, RUN clear
    env.reset(8, 1'b1);
    race_bank = 0;
    env.apb.wr(REG_SF_LEN, 20000);
    for (int bank = 1; bank >= 0; bank--) begin
      for (int c = 0; c < 16; c++) env.apb.wr(REG_SEGMENT + 4 * c, 0);
      for (int k = 0; k < WINDOW_WORDS; k++) begin
        window_word[bank][k] = $urandom() & window_mask[k];
        env.apb.wr(window_addr[k], window_word[bank][k]);
      end
      if (bank == 1) begin
        env.apb.wr(REG_PLAN_SWITCH, 32'h1);
        env.clocks(8);
        race_bank = 1;
      end
    end
    both_banks_check("before RUN");

    // Edges while running, one superframe each
    race_run(1'b0, 20000, edges.size() + 2);
    foreach (edges[i]) begin
      while (race_starts[m] - longint'(BANK_LEAD) - 260 <= env.top.now) m++;
      window_edge(race_starts[m], edges[i], words[i]);
    end
    env.apb.access(1'b1, REG_CTRL, 32'h0, 4'hf, v, slverr, t);
    env.clocks(64);
    both_banks_check("after the edges while running");

    // Edges of a switch made by clearing RUN
    window_at_stop(0, 1'b0);
    window_at_stop(0, 1'b1);
    window_at_stop(2, 1'b0);
    window_at_stop(1, 1'b1);
    both_banks_check("after the switches at RUN clear");
  endtask

  // ---------------------------------------------------------------------------
  // OPENINGS AROUND A RUN CLEAR
  // ---------------------------------------------------------------------------
  // RUN is cleared by a write with its access phase in clock w = t_sf(0) + X.
  // Nine carriers have one entry each, without signal, opening offset clocks
  // from w, at integer symbol periods so that the opening is a whole clock.
  // RUN is in effect up to clock w, so openings up to w must take a ticket
  // and end in a record, and those from w + 1 on must not. Six more carriers
  // hold a burst with signal that is open across the clear and must finish.
  task automatic run_stop_open();
    plan_bank b = new();
    int near[9] = '{1, 2, 3, 4, 5, 6, 7, 9, 10};
    int offsets[9] = '{-40, -9, -2, -1, 0, 1, 2, 9, 40};
    int across[6] = '{0, 11, 12, 13, 14, 15};
    int period[9];
    int x = 40000;
    bit found = 1'b0;
    longint stop;
    longint t_done;
    int unsigned v;
    bit slverr;
    int later_mask = 0;
    env.sf_len = 65536;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    env.reset(8, 1'b1);

    // An instant X whose every offset has a divisor between 21 and 64
    while (!found) begin
      found = 1'b1;
      foreach (offsets[i]) begin
        period[i] = 0;
        for (int p = 21; p <= 64 && period[i] == 0; p++) if ((x + offsets[i]) % p == 0) period[i] = p;
        if (period[i] == 0) found = 1'b0;
      end
      if (!found) x++;
    end
    foreach (near[i]) begin
      int c = near[i];
      int a = irange(0, 16);
      plan_entry e;
      b.cfg[c].enable = 1'b1;
      b.cfg[c].set_period(real'(period[i]));
      b.cfg[c].rolloff = 0;
      b.cfg[c].set_nco_hz(0.0);
      e = mk(c, (x + offsets[i]) / period[i] + a + FILL_SYMBOLS, 96, 1, irange(0, 7), a);
      while (e.length - env.uw[e.uw].length() < PAYLOAD_MIN) e.uw = irange(0, 7);
      e.no_signal = 1'b1;
      b.add(e);
      if (offsets[i] > 0) later_mask |= 1 << c;
      $display("carrier %0d: %0d clocks per symbol, opening %0d clocks from w", c, period[i], offsets[i]);
    end
    foreach (across[i]) begin
      int c = across[i];
      real p = (i % 2 == 0) ? 24.0 : 32.0;
      b.cfg[c].enable = 1'b1;
      b.cfg[c].set_period(p);
      b.cfg[c].rolloff = 0;
      b.cfg[c].set_nco_hz(0.0);
      b.add(mk(c, int'((x - 2000 - 50 * i) / p) + 8 + FILL_SYMBOLS, 400, irange(0, 2), irange(0, 7), 8));
    end
    b.build();
    env.program_common();
    env.start_plan(b, 1);
    stop = env.t_sf(0) + x;
    $display("RUN to be cleared in clock %0d (superframe start plus %0d)", stop, x);

    // No carrier without an opening before the clear may become active
    fork
      begin
        bit seen = 1'b0;
        while (env.top.now < stop + 60000 && !seen) begin
          @(posedge env.top.clk);
          if ((env.top.carrier_active & later_mask) != 0) begin
            env.error($sformatf("carrier active 0x%04x after its only opening came after the RUN clear",
                                env.top.carrier_active & later_mask));
            seen = 1'b1;
          end
        end
      end
    join_none

    // The clear, aimed with the record monitor held off the bus
    env.wait_time(stop - 600);
    quiet_bus();
    access_at(stop - 1, 1'b1, REG_CTRL, 32'h0, v, slverr, t_done);
    if (t_done != stop || slverr)
      env.error($sformatf("RUN clear done in clock %0d, meant for %0d", t_done, stop));
    env.pred.t_stop = t_done + 1;
    for (int c = 0; c < 16; c++) begin
      while (env.pred.expected[c].size() > 0 && env.pred.expected[c][$].t_open > real'(t_done))
        void'(env.pred.expected[c].pop_back());
    end
    env.mon.enabled = 1'b1;
    env.wait_time(stop + 60000);
    finish_run();
    foreach (near[i]) begin
      int got = 0;
      foreach (env.mon.items[j]) if (env.mon.items[j].carrier == near[i]) got++;
      $display("carrier %0d, opening %0d clocks from w: records %0d", near[i], offsets[i], got);
    end
    env.sb.hit("run_cleared_between_openings");
  endtask

  // External mode: superframe 0 announced, and RUN cleared before it starts
  // by a write with a strobe in its clock w, which is still taken and so
  // counted as a plan error, or in clock w + 1, which is ignored
  task automatic strobe_at_stop();
    int unsigned v;
    longint t;
    for (int offset = 0; offset < 2; offset++) begin
      env.reset(8, 1'b1);
      env.apb.wr(REG_SF_DELAY, 20000);
      env.apb.wr(REG_CTRL, 32'h2);
      for (int i = 0; i < 2; i++) begin
        for (int c = 0; c < 16; c++) env.apb.wr(REG_SEGMENT + 4 * c, 0);
        env.apb.wr(REG_PLAN_SWITCH, 32'h1);
        env.clocks(8);
      end
      env.apb.wr(REG_CTRL, 32'h3);
      env.clocks(100);
      strobe_at(env.top.now + 10);
      env.clocks(5000);
      ctrl_with_strobe(32'h2, offset, t);
      env.clocks(30000);
      env.apb.rd(REG_CNT_PLAN_ERROR, v);
      $display("strobe in clock w + %0d of the RUN clear: CNT_PLAN_ERROR %0d", offset, v);
      if (v != 1 - offset)
        env.error($sformatf("strobe in clock w + %0d of the CTRL write that clears RUN: CNT_PLAN_ERROR %0d, expected %0d",
                            offset, v, 1 - offset));
      else env.sb.hit($sformatf("strobe_at_run_clear_w%0d", offset));
    end
  endtask

  // ---------------------------------------------------------------------------
  // UW ENTRIES REWRITTEN UNDER OPEN BURSTS
  // ---------------------------------------------------------------------------
  // A UW entry gets new symbols and a new threshold, with its length kept,
  // while a burst that uses it is open, and is restored a little later.
  // Every burst that uses the entry and is open at any time in between may
  // end detected or missed, with its LLRs and estimates unchecked. Every
  // other burst is checked in full, and every ticket must end in one record
  // in order, with the counters equal to the records.
  task automatic uw_rewrite();
    plan_knobs k = all_carriers();
    plan_gen g;
    plan_bank b;
    longint change_from[$];
    longint change_until[$];
    int change_uw[$];
    int affected = 0;
    int affected_detected = 0;
    int affected_missed = 0;
    int targets = 12;
    k.periods = '{24.0, 32.0, 64.0};
    k.len_min = 96;
    k.len_max = 320;
    k.max_bursts = 6;
    k.b2b_percent = 30;
    k.load = 0.5;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    require('{"uw_rewritten_under_open_burst", "detected_after_uw_restored"});
    env.reset(8, 1'b1);
    g = new(k, env.sf_len);
    b = g.make(env.uw);
    env.program_common();
    env.start_plan(b, 2);

    // Changes aimed at the UW span of chosen bursts, in time order
    for (int n = 0; n < targets; n++) begin
      tx_burst pick = null;
      longint t;
      for (int tries = 0; tries < 200 && pick == null; tries++) begin
        int c = irange(0, 15);
        int i;
        if (env.pred.expected[c].size() == 0) continue;
        i = irange(0, env.pred.expected[c].size() - 1);
        if (env.pred.expected[c][i].burst == null || !env.pred.expected[c][i].burst.present) continue;
        pick = env.pred.expected[c][i].burst;
        t = longint'(pick.t_s + pick.period * irange(-pick.entry.aperture, pick.uw_len + 8));
        if (t < env.t_sf(0) + 2000 || t > env.t_sf(2) - 8000) pick = null;
        foreach (change_from[j]) if (pick != null && t > change_from[j] - 8000 && t < change_until[j] + 8000) pick = null;
      end
      if (pick == null) continue;
      begin
        int at = change_from.size();
        foreach (change_from[j])
        if (change_from[j] > t) begin
          at = j;
          break;
        end
        change_from.insert(at, t);
        change_until.insert(at, t + irange(300, 3000));
        change_uw.insert(at, pick.entry.uw);
      end
    end

    // Bursts of a changed entry open at any time of its change. A burst
    // stays in the chain until its feed need ends and the lane drains.
    for (int c = 0; c < 16; c++) begin
      foreach (env.pred.expected[c][i]) begin
        exp_record r = env.pred.expected[c][i];
        tx_burst x = r.burst;
        if (x == null) continue;
        foreach (change_from[j]) begin
          if (x.entry.uw == change_uw[j] && x.t_open <= real'(change_until[j] + 200) &&
              x.need_end + LANE_DRAIN >= real'(change_from[j]) && r.burst != null) begin
            r.allowed = OK_DETECTED | OK_MISSED;
            r.note = $sformatf("UW %0d rewritten at %0d", change_uw[j], change_from[j]);
            r.burst = null;
            affected++;
          end
        end
      end
    end
    $display("%0d rewrites of UW entries, %0d bursts open during one", change_from.size(), affected);

    foreach (change_from[j]) begin
      int unsigned w[5];
      int u = change_uw[j];
      env.wait_time(change_from[j]);
      for (int i = 0; i < 4; i++) env.apb.wr(REG_UW + 32 * u + 4 * i, $urandom());
      env.uw[u].words(w);
      env.apb.wr(REG_UW + 32 * u + 16, (w[4] & 32'h3) | ($urandom_range(16'hffff, 0) << 16));
      env.sb.hit("uw_rewritten_under_open_burst");
      env.wait_time(change_until[j]);
      for (int i = 0; i < 5; i++) env.apb.wr(REG_UW + 32 * u + 4 * i, w[i]);
    end
    env.stop_at_frame(2);
    finish_run();

    // A burst of a rewritten entry that opened after its restore is detected
    foreach (env.mon.items[i]) begin
      rec_item r = env.mon.items[i];
      exp_record x;
      if (r.seq >= env.pred.expected[r.carrier].size()) continue;
      x = env.pred.expected[r.carrier][r.seq];
      if (x.burst == null && x.note != "") begin
        if (r.status == 0) affected_detected++;
        else affected_missed++;
      end
      if (r.status != 0 || x.burst == null) continue;
      foreach (change_until[j])
      if (x.burst.entry.uw == change_uw[j] && x.t_open > real'(change_until[j]))
        env.sb.hit("detected_after_uw_restored");
    end
    $display("bursts open during a rewrite: %0d detected, %0d missed", affected_detected,
             affected_missed);
  endtask

  // ---------------------------------------------------------------------------
  // LLR RINGS MOVED WHILE BURSTS ARE IN FLIGHT
  // ---------------------------------------------------------------------------
  // While a burst of the carrier is in its payload, carrier 3's LLR_BASE
  // moves, carrier 10's LLR_SIZE doubles and carrier 15's LLR_SIZE is cut to
  // about half its LLR_WR. The specification applies a ring written while
  // the block is not idle to the LLRs of every burst that opens after the
  // write, and lets those of bursts in flight be placed by the old registers,
  // the new ones or a mix of the two, with RING_NEXT and LLR_WR counting them
  // as placed. A burst in flight at a change (opened by 64 clocks after it,
  // with its feed need less than two lane drains before it) is checked for
  // order, identity and outcome only, with its LLR placement, offset and
  // RING_NEXT free and the carrier's next allocation at its RING_NEXT; on the
  // shrunk ring it may also be dropped for LLR space or overflow. Every later
  // burst of the three carriers is checked in full, placement included: its
  // LLR offset follows the previous RING_NEXT (an offset at or beyond
  // LLR_SIZE counting as 0), RING_NEXT and LLR_WR stay below LLR_SIZE, and
  // the carrier's LLR writes since the change end with exactly the beats of
  // the later bursts' allocations in the ring as written (rw_llr_exact),
  // after those of the bursts in flight, which are only counted. The shrunk
  // ring is sized so that each later burst surely fits or never does
  // (ring_fates), and the model expects exactly those that never fit to be
  // dropped for LLR space. No record may be lost, and the block must reach
  // IDLE.
  task automatic llr_ring_move();
    plan_knobs k = all_carriers();
    plan_gen g;
    plan_bank b;
    int moved = 3;
    int grown = 10;
    int shrunk = 15;
    int targets[3] = '{3, 10, 15};
    longint at[3];
    int first_full[3];
    int size[3];
    int unsigned v;
    k.periods = '{24.0, 32.0};
    k.alternate = 1'b1;
    k.rolloff = 0;
    k.len_min = 128;
    k.len_max = 400;
    k.max_bursts = 8;
    k.b2b_percent = 40;
    k.load = 0.6;
    k.llr6_random = 1'b1;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    require('{"llr_base_moved_in_flight", "llr_size_grown_in_flight", "llr_size_shrunk_in_flight"});
    env.reset(8, 1'b1);
    g = new(k, env.sf_len);
    b = g.make(env.uw);
    fork
      ring_watch();
    join_none
    env.program_common();
    env.start_plan(b, 2);

    // Each change falls in the payload of a burst in superframe 1
    foreach (targets[i]) begin
      int c = targets[i];
      at[i] = -1;
      foreach (env.pred.expected[c][j]) begin
        tx_burst x = env.pred.expected[c][j].burst;
        if (at[i] < 0 && x != null && x.present && x.superframe == 1 && x.payload_symbols() >= 64)
          at[i] = longint'(x.t_s + (x.uw_len + 24) * x.period);
      end
      if (at[i] < 0) env.error($sformatf("carrier %0d has no burst in superframe 1 to move its ring under", c));
      first_full[i] = first_after(c, real'(at[i]) + 64.0);
    end

    // Records of bursts in flight at a change
    foreach (targets[i]) begin
      int c = targets[i];
      foreach (env.pred.expected[c][j]) begin
        exp_record r = env.pred.expected[c][j];
        tx_burst x = r.burst;
        if (x == null || at[i] < 0 || j >= first_full[i] || x.need_end + 2.0 * LANE_DRAIN < real'(at[i])) continue;
        if (c == shrunk) r.allowed |= OK_LLR_SPACE | OK_LLR_OVERFLOW;
        r.burst = null;
        r.note = "in flight when the ring changed";
        env.sb.ring_loose_rec[c * 65536 + r.seq] = 1'b1;
        rw_llr_loose[c * 65536 + r.seq] = 1'b1;
        rw_llr_loose_left[c]++;
      end
    end

    fork
      begin
        env.wait_time(at[0]);
        rw_llr_logging[moved] = 1'b1;
        env.apb.wr(REG_LLR + 16 * moved, LLR_BASE_ADDR + moved * LLR_STRIDE + 32'h8_0000);
        env.mon.llr_base[moved] = LLR_BASE_ADDR + moved * LLR_STRIDE + 32'h8_0000;
        size[0] = env.llr_ring_size[moved];
        $display("carrier %0d: LLR_BASE moved at %0d", moved, env.top.now);
        env.sb.hit("llr_base_moved_in_flight");
      end
      begin
        env.wait_time(at[1]);
        rw_llr_logging[grown] = 1'b1;
        env.apb.wr(REG_LLR + 16 * grown + 4, 2 * env.llr_ring_size[grown]);
        env.mon.llr_size[grown] = 2 * env.llr_ring_size[grown];
        env.sb.llr_size[grown] = 2 * env.llr_ring_size[grown];
        size[1] = 2 * env.llr_ring_size[grown];
        $display("carrier %0d: LLR_SIZE doubled at %0d", grown, env.top.now);
        env.sb.hit("llr_size_grown_in_flight");
      end
      begin
        int unsigned wr;
        env.wait_time(at[2]);
        rw_llr_logging[shrunk] = 1'b1;
        cut_llr_running(shrunk, first_full[2], size[2], wr);
        $display("carrier %0d: LLR_SIZE cut to %0d bytes at %0d with LLR_WR %0d", shrunk, size[2], env.top.now, wr);
        if (size[2] < int'(wr)) env.sb.hit("llr_size_shrunk_in_flight");
      end
    join
    env.stop_at_frame(2);
    finish_run();
    foreach (targets[i]) begin
      int loose = 0;
      int full_after = 0;
      int reach = 0;
      foreach (env.mon.items[j]) begin
        rec_item r = env.mon.items[j];
        exp_record x;
        if (r.carrier != targets[i] || r.seq >= env.pred.expected[r.carrier].size()) continue;
        x = env.pred.expected[r.carrier][r.seq];
        if (x.burst == null && x.note != "") loose++;
        else if (r.seq >= first_full[i]) full_after++;
        if (r.llr_offset + r.llr_length > reach) reach = r.llr_offset + r.llr_length;
        if (targets[i] == shrunk && r.seq >= first_full[i])
          $display("  %s, ring of %0d bytes", r.describe(), env.mon.llr_size[shrunk]);
      end
      $display("carrier %0d: %0d records checked for order and outcome only, %0d later ones in full, LLRs reach offset %0d",
               targets[i], loose, full_after, reach);
      if (full_after == 0) env.error($sformatf("carrier %0d: no burst after the change checked in full", targets[i]));
      later_ring_check(targets[i], first_full[i], size[i], -1, $sformatf("carrier %0d", targets[i]));
      rw_llr_exact(targets[i], first_full[i], env.mon.llr_base[targets[i]], size[i], 1'b1,
                   $sformatf("carrier %0d", targets[i]));
    end
    $display("ring watch: %0d records and %0d LLR beats checked for placement, %0d errors", rw_rec_written,
             rw_llr_beats, rw_errors);
  endtask

  task automatic run_race(string test);
    case (test)
      "switch_decision": switch_decision();
      "switch_window": switch_window();
      "run_stop_open": begin
        require('{"run_cleared_between_openings", "strobe_at_run_clear_w0", "strobe_at_run_clear_w1"});
        run_stop_open();
        strobe_at_stop();
      end
      "uw_rewrite": uw_rewrite();
      "llr_ring_move": llr_ring_move();
      default: env.error({"unknown test ", test});
    endcase
  endtask
