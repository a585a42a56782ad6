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
  // RESERVED UW LENGTH
  // ---------------------------------------------------------------------------
  // Clear RUN after the last opening of superframe n - 1 and ahead of the
  // bank decision of superframe n, so no entry of superframe n is fetched
  task automatic stop_before_decision(int n);
    longint t_clear;
    longint t_done;
    t_clear = env.pred.quiet_instant(real'(env.t_sf(n - 1) + env.sf_len / 2 + 8192), 256.0);
    env.wait_time(t_clear - 4);
    env.set_run(1'b0, t_done);
    if (t_done > env.t_sf(n) - BANK_LEAD - 256)
      env.error($sformatf("RUN cleared at %0d, after the decision of superframe %0d", t_done, n));
  endtask

  // Records of the epoch from item first never name a reserved entry
  function void no_ticket_for(int first, int bank_id, int entries[$]);
    for (int i = first; i < env.mon.items.size(); i++) begin
      rec_item r = env.mon.items[i];
      if (!r.id_valid || r.bank != bank_id) continue;
      foreach (entries[j])
      if (r.entry == entries[j])
        env.error($sformatf("%s for an entry with a reserved UW length", r.describe()));
    end
  endfunction

  task automatic check_plan_errors(int expected, bit irq_expected);
    int unsigned v;
    env.apb.rd(REG_CNT_PLAN_ERROR, v);
    $display("plan errors: %0d counted, %0d expected", v, expected);
    if (v != expected) env.error($sformatf("CNT_PLAN_ERROR %0d, expected %0d", v, expected));
    env.apb.rd(REG_IRQ_STATUS, v);
    if (v[IRQ_PLAN_ERROR] != irq_expected)
      env.error($sformatf("IRQ_STATUS.PLAN_ERROR %0d, expected %0d", v[IRQ_PLAN_ERROR], irq_expected));
  endtask

  // UW entry 7 programmed with LENGTH 3. Its entries are plan errors without
  // a ticket, including one that would break the payload rule, and the valid
  // entries among them open as if they were absent. A second run with the
  // entry rewritten to 48 symbols gives the same entries their tickets.
  task automatic uw_reserved();
    plan_knobs k = new();
    plan_gen g;
    plan_bank b;
    int reserved = 7;
    int hand[2] = '{3, 11};
    real hand_period[2] = '{20.0, 32.0};
    int reserved_entries[$];
    int first;
    int errors_before;
    int bank_id;
    int d;
    int m;
    int x;
    int unsigned w[5];
    k.carriers = '{0, 1, 5, 6, 7, 9, 13, 14, 15};
    k.periods = '{20.0, 32.0, 64.0};
    k.len_min = 96;
    k.len_max = 256;
    k.max_bursts = 5;
    k.b2b_percent = 30;
    k.payload_rule_percent = 10;
    k.conflict_percent = 10;
    env.sf_len = 65536;
    env.mem.aw_stall = 20;
    env.mem.w_stall = 20;
    env.mem.b_stall = 20;
    require('{"status_0_reason_0", "status_2_reason_1", "uw_reserved_plan_error",
              "uw_reserved_rewritten"});
    env.uw[reserved].len_code = 3;
    env.reset(8, 1'b1);

    // Drawn entries open in the first 40,960 clocks, so every opening comes
    // before the bank decision of the next superframe
    g = new(k, 40960);
    b = g.make(env.uw);
    foreach (hand[i]) begin
      carrier_setting s = b.cfg[hand[i]];
      s.enable = 1'b1;
      s.set_period(hand_period[i]);
      s.rolloff = 0;
      s.set_nco_hz(0.0);
    end
    // Spaced so that no carrier has more than three tickets without a
    // record in either run (see top_queue_fate)
    b.add(mk(3, 100, 128, 1, 0, 4));
    b.add(mk(3, 600, 200, 1, reserved, 8));
    b.add(mk(3, 640, 128, 2, 2, 4));  // inside the reserved entry's span
    b.add(mk(3, 1100, 64, 1, reserved, 0));  // too short a payload at 48 or 64 symbols
    b.add(mk(3, 1500, 200, 0, reserved, 16));
    b.add(mk(3, 1520, 96, 1, 3, 2));
    b.add(mk(3, 1900, 100, 1, reserved, 4));  // last of the segment
    b.add(mk(11, 100, 160, 1, reserved, 8));  // first of the segment
    b.add(mk(11, 130, 128, 1, 1, 8));
    b.add(mk(11, 500, 96, 2, 6, 0));
    b.build();
    foreach (b.entries[i]) if (b.entries[i].uw == reserved) reserved_entries.push_back(i);
    $display("plan: %0d entries, %0d of them with UW entry %0d", b.entries.size(),
             reserved_entries.size(), reserved);

    // FIRST RUN, UW ENTRY 7 RESERVED
    env.program_common();
    env.uw[reserved].words(w);
    $display("UW entry %0d word 4: 0x%08x (LENGTH %0d)", reserved, w[4], w[4] & 3);
    env.start_plan(b, 2);
    bank_id = env.shadow_bank ^ 1;
    $display("first run: %0d tickets expected, %0d plan errors", env.pred.total_expected(),
             env.pred.plan_errors);
    if (env.pred.plan_errors != 2 * reserved_entries.size())
      env.error($sformatf("model counts %0d plan errors for %0d reserved entries in two superframes",
                          env.pred.plan_errors, reserved_entries.size()));
    stop_before_decision(2);
    env.wait_idle();
    env.sb.final_check(1'b1);
    no_ticket_for(0, bank_id, reserved_entries);
    check_plan_errors(env.pred.plan_errors, 1'b1);
    if (env.pred.plan_errors > 0) env.sb.hit("uw_reserved_plan_error");
    env.record_counts(0, d, m, x);
    env.check_counters(d, m, x);

    // SECOND RUN, UW ENTRY 7 AT 48 SYMBOLS
    env.uw[reserved].len_code = 1;
    env.uw[reserved].threshold = default_threshold(48);
    env.uw[reserved].words(w);
    env.apb.wr(REG_UW + 32 * reserved + 16, w[4]);
    for (int a = REG_CNT_DETECTED; a <= REG_CNT_BUS_ERROR; a += 4) env.apb.wr(a, 0);
    env.apb.wr(REG_IRQ_STATUS, 32'h3ff);
    first = env.mon.items.size();
    errors_before = env.pred.plan_errors;
    env.start_plan(b, 2);
    bank_id = env.shadow_bank ^ 1;
    $display("second run: %0d tickets expected in all, %0d plan errors", env.pred.total_expected(),
             env.pred.plan_errors - errors_before);
    stop_before_decision(2);
    env.wait_idle();
    env.sb.final_check(1'b1);
    check_plan_errors(env.pred.plan_errors - errors_before, 1'b0);
    for (int i = first; i < env.mon.items.size(); i++) begin
      rec_item r = env.mon.items[i];
      if (r.id_valid && r.bank == bank_id)
        foreach (reserved_entries[j]) if (r.entry == reserved_entries[j]) env.sb.hit("uw_reserved_rewritten");
    end
    env.record_counts(first, d, m, x);
    env.check_counters(d, m, x);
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

  // ---------------------------------------------------------------------------
  // REPEATED SWITCH REQUESTS
  // ---------------------------------------------------------------------------
  localparam int SWITCH_LEAD = 200;  // first request ahead of the bank decision
  localparam int STROBE_SPACING = 20001;  // external mode, one clock past each start
  localparam int EXT_DELAY = 20000;

  typedef enum int {
    OP_REQUEST,
    OP_STATUS,
    OP_FLAG,
    OP_CLEAR,
    OP_START
  } switch_op_e;

  // Expected switches. A request is the access phase of a PLAN_SWITCH write
  // with bit 0 taken.
  longint request_at[$];  // requests that take effect
  longint switch_clock[$];  // the switch each of them makes
  longint flag_cleared[$];  // access phases of the PLAN_SWITCHED clears
  longint frame_start[$];  // superframe starts of the run
  bit run_in_effect;
  int start_bank;
  int ignored_requests;
  int flags_seen;
  int switch_reads;

  // Planned accesses of one sequence, by setup phase
  longint op_setup[$];
  switch_op_e op_kind[$];

  // With RUN set, the first superframe decided two clocks or more after the
  // request
  function longint switch_for(longint request);
    if (!run_in_effect) return request + 3;
    foreach (frame_start[n]) if (request + 2 <= frame_start[n] - BANK_LEAD) return frame_start[n];
    $fatal(1, "no superframe planned for a request in clock %0d", request);
    return -1;
  endfunction

  function bit pending_in(longint t);
    foreach (request_at[i]) if (t > request_at[i] && t < switch_clock[i]) return 1'b1;
    return 1'b0;
  endfunction

  function void take_request(longint request);
    if (pending_in(request)) begin
      ignored_requests++;
      return;
    end
    request_at.push_back(request);
    switch_clock.push_back(switch_for(request));
  endfunction

  // STATUS.BANK and IRQ_STATUS.PLAN_SWITCHED in a read set up in clock t
  function int bank_in(longint t);
    int bank = start_bank;
    foreach (switch_clock[i]) if (switch_clock[i] <= t) bank ^= 1;
    return bank;
  endfunction

  function bit flag_in(longint t);
    longint cleared = -1;
    foreach (flag_cleared[i]) if (flag_cleared[i] < t) cleared = flag_cleared[i];
    foreach (switch_clock[i]) if (switch_clock[i] < t && switch_clock[i] >= cleared) return 1'b1;
    return 1'b0;
  endfunction

  function bit slot_free(longint setup);
    foreach (op_setup[i]) if (op_setup[i] > setup - 2 && op_setup[i] < setup + 2) return 1'b0;
    return 1'b1;
  endfunction

  function bit add_op(longint setup, switch_op_e kind);
    int at = op_setup.size();
    if (!slot_free(setup)) return 1'b0;
    foreach (op_setup[i])
    if (op_setup[i] > setup) begin
      at = i;
      break;
    end
    op_setup.insert(at, setup);
    op_kind.insert(at, kind);
    return 1'b1;
  endfunction

  // First free setup phase at or after clock t
  function longint add_first(longint t, switch_op_e kind);
    while (!add_op(t, kind)) t++;
    return t;
  endfunction

  // One access with its setup phase in clock setup, started on a falling edge
  task automatic access_in(longint setup, switch_op_e kind);
    int unsigned v;
    bit slverr;
    longint t_done;
    bit write = kind == OP_REQUEST || kind == OP_CLEAR;
    int addr = (kind == OP_REQUEST) ? REG_PLAN_SWITCH :
        (kind == OP_STATUS || kind == OP_START) ? REG_STATUS : REG_IRQ_STATUS;
    int unsigned data = (kind == OP_REQUEST) ? 32'h1 : 32'h1 << IRQ_PLAN_SWITCHED;
    int bank;
    bit pending;
    bit flag;
    string history;
    while (env.top.now < setup) @(negedge env.top.clk);
    if (env.top.now != setup)
      env.error($sformatf("access meant for clock %0d set up in clock %0d", setup, env.top.now));
    env.apb.access(write, addr, data, write ? 4'hf : 4'h0, v, slverr, t_done, 1'b0);
    if (slverr) env.error($sformatf("PSLVERR on the access to 0x%03x in clock %0d", addr, setup));
    if (t_done != setup + 1)
      env.error($sformatf("access to 0x%03x set up in %0d done in %0d", addr, setup, t_done));

    bank = bank_in(setup);
    pending = pending_in(setup);
    flag = flag_in(setup);
    history = describe_switches(setup);
    case (kind)
      OP_REQUEST: take_request(t_done);
      OP_CLEAR:   flag_cleared.push_back(t_done);
      // A sequence after a failed one starts from the bank that the block
      // shows, so that each sequence gets a verdict of its own
      OP_START: begin
        if (v[1] != bank || v[2]) begin
          env.error($sformatf(
                    "STATUS 0x%0x in clock %0d ahead of a sequence, expected BANK %0d, none pending",
                    v,
                    setup,
                    bank
                    ));
          if (v[1] != bank) start_bank ^= 1;
        end
      end
      OP_STATUS: begin
        if (v[1] != bank || v[2] != pending)
          env.error($sformatf(
                    "STATUS 0x%0x set up in clock %0d, expected BANK %0d, SWITCH_PENDING %0d (%s)",
                    v,
                    setup,
                    bank,
                    pending,
                    history
                    ));
        foreach (switch_clock[i]) if (switch_clock[i] == setup) switch_reads++;
      end
      default: begin
        if (v[IRQ_PLAN_SWITCHED] != flag)
          env.error($sformatf(
                    "IRQ_STATUS.PLAN_SWITCHED %0d set up in clock %0d, expected %0d (%s)",
                    v[IRQ_PLAN_SWITCHED],
                    setup,
                    flag,
                    history
                    ));
        if (v[IRQ_PLAN_SWITCHED]) flags_seen++;
      end
    endcase
  endtask

  function string describe_switches(longint t);
    string s = "no switch";
    foreach (request_at[i]) begin
      string one = $sformatf("request %0d switch %0d", request_at[i], switch_clock[i]);
      if (switch_clock[i] < t - 100000) continue;
      s = (s == "no switch") ? one : {s, ", ", one};
    end
    return s;
  endfunction

  task automatic run_ops();
    @(negedge env.top.clk);
    foreach (op_setup[i]) access_in(op_setup[i], op_kind[i]);
    op_setup.delete();
    op_kind.delete();
  endtask

  // A first request in clock first and further ones in the clocks of
  // others, with STATUS reads around each switch that the rules give, a
  // PLAN_SWITCHED read and clear after each, and later reads at the clocks of
  // checks
  task automatic switch_sequence(longint first, longint others[$], longint checks[$]);
    longint switches[$];
    longint s;
    bit close;
    int switches_before = switch_clock.size();
    int flags_before = flags_seen;
    int switches_after;
    string list = "";
    void'(add_op(first - 16, OP_START));
    void'(add_op(first - 1, OP_REQUEST));
    foreach (others[i]) begin
      if (!add_op(others[i] - 1, OP_REQUEST)) $fatal(1, "request %0d placed twice", others[i]);
    end

    // Switches that the requests make, first come first
    s = switch_for(first);
    switches.push_back(s);
    foreach (others[i]) begin
      list = {list, $sformatf(" %0d", others[i] - first)};
      if (others[i] >= s) begin
        s = switch_for(others[i]);
        switches.push_back(s);
      end
    end
    $display(
        "sequence at %0d: further requests at%s clocks after the first, switches expected at %0d%s",
        first, list, switches[0], (switches.size() > 1) ? $sformatf(" and %0d", switches[1]) : "");

    // Reads in the switch clocks first, then a clear between the two switches
    foreach (switches[i]) void'(add_op(switches[i], OP_STATUS));
    close = switches.size() > 1 && switches[1] - switches[0] < 64;
    if (close) begin
      for (longint t = switches[0]; t < switches[1] - 1; t++) if (add_op(t, OP_CLEAR)) break;
    end
    foreach (switches[i]) begin
      void'(add_op(switches[i] - 1, OP_STATUS));
      void'(add_op(switches[i] + 1, OP_STATUS));
      void'(add_op(switches[i] + 2, OP_STATUS));
    end
    void'(add_op(first + 1, OP_STATUS));
    if (switches.size() > 1 && !close) begin
      s = add_first(switches[0] + 8, OP_FLAG);
      void'(add_first(s + 2, OP_CLEAR));
    end
    s = add_first(switches[$] + 1, OP_FLAG);
    s = add_first(s + 2, OP_CLEAR);
    s = add_first(s + 2, OP_STATUS);
    void'(add_first(s + 2, OP_FLAG));

    // No further switch
    foreach (checks[i]) begin
      s = add_first(checks[i], OP_STATUS);
      s = add_first(s + 2, OP_FLAG);
      void'(add_first(s + 2, OP_CLEAR));
    end
    run_ops();
    switches_after = switch_clock.size() - switches_before;
    $display(
        "sequence at %0d: switches expected %0d, PLAN_SWITCHED set in %0d reads, bank %0d after it",
        first, switches_after, flags_seen - flags_before, bank_in(env.top.now));
  endtask

  // RUN clear: a switch in clock w + 3 of each request, and a second
  // request with its access phase in every clock from w + 2 to w + 6
  task automatic switch_again_stopped();
    longint w;
    longint others[$];
    longint checks[$];
    for (int gap = 2; gap <= 6; gap++) begin
      w = env.top.now + 32;
      others = '{w + gap};
      checks = '{w + 40, w + 80};
      switch_sequence(w, others, checks);
    end
  endtask

  // RUN set: the first request SWITCH_LEAD clocks ahead of the decision of
  // superframe m, so the switch is at the start s of m, and further requests
  // near it. Each sequence takes four superframes.
  task automatic switch_again_running(int first_frame);
    int offsets[$] = '{-5, -4, -3, -2, -1, 0, 1, 2, 3};
    int m = first_frame;
    longint w;
    longint s;
    longint others[$];
    longint checks[$];

    // One further request after the first, near the switch and early
    for (int i = 0; i < offsets.size() + 3; i++) begin
      s = frame_start[m];
      w = s - BANK_LEAD - SWITCH_LEAD;
      others.delete();
      if (i < offsets.size()) others.push_back(s + offsets[i]);
      else if (i == offsets.size()) others.push_back(w + 2);
      else if (i == offsets.size() + 1) others.push_back(w + 3);
      else others.push_back(w + (s - w) / 2);
      checks = '{frame_start[m+1] + 8, frame_start[m+2] + 8, frame_start[m+3] - 400};
      switch_sequence(w, others, checks);
      m += 4;
    end

    // Further requests back to back over the whole pending span, every
    // second clock, odd and even distances from the first
    for (int parity = 0; parity < 2; parity++) begin
      s = frame_start[m];
      w = s - BANK_LEAD - SWITCH_LEAD;
      others.delete();
      for (longint a = w + 2 + parity; a < s; a += 2) others.push_back(a);
      checks = '{frame_start[m+1] + 8, frame_start[m+2] + 8, frame_start[m+3] - 400};
      switch_sequence(w, others, checks);
      m += 4;
    end
  endtask

  task automatic drive_strobes();
    foreach (frame_start[n]) begin
      longint strobe = frame_start[n] - EXT_DELAY;
      while (env.top.now < strobe) @(negedge env.top.clk);
      env.top.sf_strobe = 1'b1;
      @(negedge env.top.clk);
      env.top.sf_strobe = 1'b0;
    end
  endtask

  // Second PLAN_SWITCH requests with RUN clear and with RUN set, in internal
  // or external superframe mode
  task automatic switch_again(bit external);
    int frames = 4 * 14 + 2;  // fourteen sequences after superframe 0, one to spare
    int bank;
    int unsigned v;
    bit slverr;
    longint t_done;
    env.reset(8, 1'b1);
    run_in_effect = 1'b0;
    start_bank = 0;
    env.apb.wr(REG_SF_LEN, 16384);
    env.apb.wr(REG_SF_DELAY, EXT_DELAY);
    env.apb.wr(REG_CTRL, external ? 32'h2 : 32'h0);
    env.apb.wr(REG_IRQ_ENABLE, 32'h1 << IRQ_PLAN_SWITCHED);
    env.apb.rd(REG_STATUS, v);
    if (v != 32'h1) env.error($sformatf("STATUS 0x%0x after reset", v));

    switch_again_stopped();

    // RUN and the superframe starts
    env.clocks(64);
    env.apb.access(1'b1, REG_CTRL, external ? 32'h3 : 32'h1, 4'hf, v, slverr, t_done);
    if (slverr) env.error("CTRL write refused");
    run_in_effect = 1'b1;
    for (int n = 0; n < frames; n++) begin
      longint t_run = t_done + 1;
      if (external) frame_start.push_back(t_run + 100 + EXT_DELAY + longint'(n) * STROBE_SPACING);
      else frame_start.push_back(t_run + BANK_LEAD + longint'(n) * 16384);
    end
    if (external) begin
      fork
        drive_strobes();
      join_none
    end
    switch_again_running(1);

    // RUN cleared with nothing pending, then the bank holds
    env.wait_time(frame_start[frames-1] + 64);
    env.apb.access(1'b1, REG_CTRL, external ? 32'h2 : 32'h0, 4'hf, v, slverr, t_done);
    run_in_effect = 1'b0;
    env.clocks(64);
    env.apb.rd(REG_STATUS, v);
    bank = bank_in(env.top.now);
    if (v[2:1] != 2'(bank))
      env.error($sformatf("STATUS 0x%0x after RUN was cleared, expected BANK %0d", v, bank));
    $display(
        "%0d switches expected, %0d requests ignored while pending, %0d STATUS reads in a switch clock",
        switch_clock.size(), ignored_requests, switch_reads);
  endtask
