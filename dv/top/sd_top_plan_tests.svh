  // ---------------------------------------------------------------------------
  // FULL PLAN BANKS
  // ---------------------------------------------------------------------------
  // Shortest legal bursts (64 symbols, 32-symbol UW) on one carrier, spread
  // over the superframe with random gaps and about half of them back to back.
  // The last one ends two symbols before the superframe does.
  function void short_bursts(plan_bank b, int c, int count);
    real p = b.cfg[c].period();
    int sf_sym = int'($floor(real'(env.sf_len) / p));
    int first = FILL_SYMBOLS + 16 + int'($ceil(real'(OPEN_QUIET) / p)) + 1;
    int idle = sf_sym - 2 - first - count * 64;
    int uw32[$];
    real weight[$];
    real weight_sum = 0.0;
    int cursor = first;
    foreach (env.uw[u]) if (env.uw[u].len_code == 0) uw32.push_back(u);
    if (idle < 0) $fatal(1, "carrier %0d cannot hold %0d bursts of 64 symbols", c, count);
    for (int i = 0; i < count; i++) begin
      weight.push_back((i > 0 && $urandom_range(1, 0)) ? 0.0 : urand());
      weight_sum += weight[i];
    end
    for (int i = 0; i < count; i++) begin
      plan_entry e = mk(c, 0, 64, irange(0, 2), uw32[irange(0, uw32.size() - 1)], irange(0, 16));
      e.start = cursor + int'($floor(idle * weight[i] / weight_sum));
      e.no_signal = irange(0, 99) < 5;
      cursor = e.start + e.length;
      b.add(e);
    end
  endfunction

  // Bursts a carrier can hold in one superframe at 64 symbols each
  function int short_capacity(plan_bank b, int c);
    real p = b.cfg[c].period();
    int sf_sym = int'($floor(real'(env.sf_len) / p));
    int first = FILL_SYMBOLS + 16 + int'($ceil(real'(OPEN_QUIET) / p)) + 1;
    return (sf_sym - 2 - first) / 64;
  endfunction

  // Exactly PLAN_DEPTH entries over the enabled carriers, each carrier's
  // share following its capacity with a random spread
  function void fill_bank(plan_bank b, int carriers[$]);
    real weight[16];
    real weight_sum = 0.0;
    int count[16];
    int total = 0;
    foreach (carriers[i]) begin
      int c = carriers[i];
      weight[c] = short_capacity(b, c) * urange(0.9, 1.0);
      weight_sum += weight[c];
    end
    foreach (carriers[i]) begin
      int c = carriers[i];
      count[c] = int'($floor(PLAN_DEPTH * weight[c] / weight_sum));
      total += count[c];
    end
    while (total < PLAN_DEPTH) begin
      int c = carriers[irange(0, carriers.size() - 1)];
      if (count[c] < short_capacity(b, c)) begin
        count[c]++;
        total++;
      end
    end
    foreach (carriers[i]) short_bursts(b, carriers[i], count[carriers[i]]);
    b.build();
  endfunction

  // Every plan word and segment word of the shadow bank against the bank
  task automatic read_back_bank(plan_bank b, string what);
    int unsigned v;
    int words = 0;
    int wrong = 0;
    foreach (b.entries[i]) begin
      bit [63:0] e = b.entries[i].word();
      for (int half = 0; half < 2; half++) begin
        env.apb.rd(REG_PLAN + 8 * i + 4 * half, v);
        words++;
        if (v != (half ? e[63:32] : e[31:0])) begin
          wrong++;
          if (wrong <= 8)
            env.error($sformatf(
                      "%s: plan word %0d of entry %0d reads 0x%08x, written 0x%08x",
                      what,
                      half,
                      i,
                      v,
                      half ? e[63:32] : e[31:0]
                      ));
        end
      end
    end
    for (int c = 0; c < 16; c++) begin
      env.apb.rd(REG_SEGMENT + 4 * c, v);
      words++;
      if (v != b.segment_word(c)) begin
        wrong++;
        env.error($sformatf(
                  "%s: segment word of carrier %0d reads 0x%08x, written 0x%08x",
                  what,
                  c,
                  v,
                  b.segment_word(c)
                  ));
      end
    end
    $display("%s: %0d entries programmed, %0d plan and segment words read back, %0d wrong", what,
             b.entries.size(), words, wrong);
  endtask

  // Tickets of one superframe, from the records: each entry of its bank
  // exactly once
  function void count_tickets(int n, int bank_entries);
    int seen[int];
    int bank_id = env.pred.frames[n].bank_id;
    int tickets = 0;
    int repeated = 0;
    int foreign = 0;
    foreach (env.mon.items[i]) begin
      rec_item r = env.mon.items[i];
      if (!r.id_valid || r.superframe != n) continue;
      tickets++;
      if (r.bank != bank_id) foreign++;
      if (seen.exists(r.entry)) repeated++;
      else seen[r.entry] = 1;
    end
    $display("superframe %0d (bank %0d): %0d tickets seen, %0d entries of %0d, %0d repeated, %0d of another bank",
             n, bank_id, tickets, seen.num(), bank_entries, repeated, foreign);
    if (tickets != bank_entries || seen.num() != bank_entries || repeated != 0 || foreign != 0)
      env.error($sformatf(
                "superframe %0d: %0d tickets over %0d distinct entries, %0d entries planned",
                n,
                tickets,
                seen.num(),
                bank_entries
                ));
  endfunction

  // Both banks filled to PLAN_DEPTH entries. The first runs superframe 0, the
  // second is written and read back while it runs and takes over at
  // superframe 1.
  task automatic full_bank();
    plan_knobs k = all_carriers();
    plan_gen g;
    plan_bank bank[2];
    int unsigned v;
    int old_bank;
    k.periods = '{20.0, 32.0};
    k.alternate = 1'b1;
    k.rolloff = 0;
    env.sf_len = 131072;
    env.bk.esn0_db = 24.0;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    require('{"detected_back_to_back", "detected_uw_32", "detected_after_plan_switch",
              "detected_aperture_0", "detected_aperture_16", "status_1_reason_0"});
    env.reset(8, 1'b1);
    g = new(k, env.sf_len);
    foreach (bank[i]) bank[i] = new();
    g.settings(bank[0]);
    foreach (k.carriers[i]) bank[1].cfg[k.carriers[i]] = bank[0].cfg[k.carriers[i]].copy();
    foreach (bank[i]) begin
      fill_bank(bank[i], k.carriers);
      if (bank[i].entries.size() != PLAN_DEPTH)
        env.error($sformatf("bank %0d of the plan holds %0d entries", i, bank[i].entries.size()));
    end

    // FIRST BANK, WRITTEN AND READ BACK BEFORE RUN
    env.program_common();
    env.write_bank(bank[0]);
    read_back_bank(bank[0], "first bank");
    run_written_plan(bank[0], 1);
    old_bank = env.shadow_bank ^ 1;
    $display("superframe 0: %0d tickets expected", env.pred.total_expected());

    // SECOND BANK, WRITTEN DURING SUPERFRAME 0
    env.wait_time(env.t_sf(0) + 2048);
    env.write_bank(bank[1]);
    read_back_bank(bank[1], "second bank");
    $display("second bank written and read back at %0d, %0d clocks before the decision of superframe 1",
             env.top.now, env.t_sf(1) - BANK_LEAD - env.top.now);
    if (env.top.now > env.t_sf(1) - BANK_LEAD - 1024)
      env.error($sformatf("second bank written only at %0d, after the decision of superframe 1",
                          env.top.now));
    env.request_switch();
    env.apb.rd(REG_STATUS, v);
    if (!v[2] || v[1] != old_bank)
      env.error($sformatf("STATUS 0x%0x after the request, expected SWITCH_PENDING and bank %0d", v,
                          old_bank));
    env.pred.add_frame(1, real'(env.t_sf(1)), env.sf_len, bank[1], env.shadow_bank);
    env.frames_planned = 2;
    env.pred.schedule();
    env.shadow_bank ^= 1;
    $display("superframes 0 and 1: %0d tickets expected", env.pred.total_expected());
    env.wait_time(env.t_sf(1) + 64);
    env.apb.rd(REG_STATUS, v);
    if (v[2] || v[1] != (old_bank ^ 1))
      env.error($sformatf("STATUS 0x%0x in superframe 1, expected bank %0d", v, old_bank ^ 1));
    env.apb.rd(REG_SF_COUNT, v);
    if (v != 1) env.error($sformatf("SF_COUNT %0d in superframe 1", v));
    env.stop_at_frame(2);
    finish_run();

    // TICKETS PER SUPERFRAME
    count_tickets(0, bank[0].entries.size());
    count_tickets(1, bank[1].entries.size());
    env.apb.rd(REG_CNT_PLAN_ERROR, v);
    if (v != 0) env.error($sformatf("CNT_PLAN_ERROR %0d with every entry valid", v));
  endtask

  // ---------------------------------------------------------------------------
  // FATES AT A FULL TICKET QUEUE
  // ---------------------------------------------------------------------------
  // A 1,000-symbol burst holds its carrier's queue while three entries that
  // overlap it are dropped for a plan conflict behind it, so the queue of
  // four is full. The next ticket meets the full queue and starts a drop
  // run: an entry that would open (carrier 3), one that breaks the payload
  // rule (carrier 12) and one with a plan conflict (carrier 6), whose next
  // entry joins the run. An entry long after the long burst's end is
  // detected again.
  task automatic queue_fate();
    plan_bank b = new();
    int carriers[3] = '{3, 12, 6};
    int offset[3] = '{0, 0, 700};  // symbols
    plan_entry in_run[$];
    int first;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    require('{"status_2_reason_1", "status_2_reason_3", "drop_run_record"});
    env.reset(8, 1'b1);
    foreach (carriers[i]) begin
      int c = carriers[i];
      int o = offset[i];
      plan_entry e;
      b.cfg[c].enable = 1'b1;
      b.cfg[c].set_period(20.0);
      b.cfg[c].rolloff = 0;
      b.cfg[c].set_nco_hz(0.0);
      b.add(mk(c, o + 100, 1000, 1, 0, 0));
      for (int k = 1; k <= 3; k++) b.add(mk(c, o + 100 + 100 * k, 128, 1, 0, 0));
      case (c)
        3: e = mk(c, 1100, 128, 1, 0, 16);  // opens 36 symbols before the long burst ends
        12: e = mk(c, 1100, 64, 1, 2, 0);  // no payload behind a 64-symbol UW
        default: e = mk(c, o + 500, 128, 1, 0, 0);
      endcase
      e.no_signal = 1'b1;
      b.add(e);
      in_run.push_back(e);
      if (c == 6) begin
        e = mk(c, o + 600, 128, 1, 0, 0);
        e.no_signal = 1'b1;
        b.add(e);
        in_run.push_back(e);
      end
      b.add(mk(c, o + 2200, 128, 1, 0, 4));
    end
    b.build();
    first = env.mon.items.size();
    env.program_common();
    env.start_plan(b, 1);

    // The queue is surely full, because the long burst is still on air
    for (int c = 0; c < 16; c++) begin
      foreach (env.pred.expected[c][i]) begin
        exp_record r = env.pred.expected[c][i];
        foreach (in_run[j])
        if (in_run[j].carrier == c && r.entry == in_run[j].index) begin
          r.allowed = OK_QUEUE_FULL;
          r.note = "drop run";
        end
        $display("  %s", r.describe());
      end
    end
    env.stop_at_frame(1);
    finish_run();
    for (int i = first; i < env.mon.items.size(); i++) begin
      rec_item r = env.mon.items[i];
      if (r.status == 2 && r.reason == 3 && r.id_valid)
        env.error($sformatf("%s: drop-run record with ID_VALID set", r.describe()));
    end
  endtask
