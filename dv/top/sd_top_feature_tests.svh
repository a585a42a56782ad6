// Top-level tests of plan, superframe, record and register features.
class feature_tests extends lane_tests;
  int seed;
  // Same-clock meetings of pointer writes and hardware writes
  int rec_rd_races;
  int llr_rd_races;

  function new(top_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function void require(string names[$]);
    foreach (names[i]) env.sb.require_cover(names[i]);
  endfunction

  task automatic counter_cover(int addr, string name);
    int unsigned v;
    env.apb.rd(addr, v);
    $display("%s %0d", name, v);
    if (v > 0) env.sb.hit(name);
  endtask

  // A second bank with the same carrier settings and newly drawn entries
  function plan_bank same_settings(plan_gen g, plan_bank a, plan_knobs k);
    plan_bank b = new();
    foreach (k.carriers[i]) begin
      b.cfg[k.carriers[i]] = a.cfg[k.carriers[i]].copy();
      g.entries(b, k.carriers[i], env.uw);
    end
    b.build();
    return b;
  endfunction

  // Plan switch requested after the decision of superframe 1, so it takes
  // effect at superframe 2. Superframes up to last run under the new bank.
  task automatic switch_at_two(plan_bank b, int last, longint write_at = -1);
    env.wait_time((write_at >= 0) ? write_at : env.t_sf(0) + 4096);
    env.write_bank(b);
    env.wait_time(env.t_sf(1) - BANK_LEAD + 2048);
    env.request_switch();
    for (int n = 2; n <= last; n++) env.pred.add_frame(n, real'(env.t_sf(n)), env.sf_len, b, env.shadow_bank);
    env.frames_planned = last + 1;
    env.pred.schedule();
    env.shadow_bank ^= 1;
  endtask

  task automatic finish_run();
    int d;
    int m;
    int x;
    env.wait_idle();
    env.sb.final_check(1'b1);
    env.record_counts(0, d, m, x);
    env.check_counters(d, m, x);
    counter_cover(REG_CNT_LATE_CORR, "late_correction");
  endtask

  // Same-clock meetings of REC_RD and LLR_RD writes with record responses and
  // LLR beats, counted at the ports
  task automatic watch_races();
    virtual sd_tb_apb_if apb = env.apb.vif;
    bit rec_burst[$];
    bit w_first = 1'b1;
    bit w_record = 1'b0;
    bit b_record[$];
    forever begin
      @(posedge env.top.clk);
      if (env.top.rst_n !== 1'b1) begin
        rec_burst.delete();
        b_record.delete();
        w_first = 1'b1;
        continue;
      end
      begin
        bit apb_write = apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1 &&
            apb.pwrite === 1'b1;
        bit b_rec = 1'b0;
        bit w_llr = 1'b0;
        if (env.axi.awvalid === 1'b1 && env.axi.awready === 1'b1) begin
          bit is_rec = env.axi.awaddr >= REC_BASE_ADDR && env.axi.awaddr < REC_BASE_ADDR + 32 * env.rec_ring_size;
          rec_burst.push_back(is_rec);
          b_record.push_back(is_rec);
        end
        if (env.axi.wvalid === 1'b1 && env.axi.wready === 1'b1) begin
          if (w_first && rec_burst.size() > 0) w_record = rec_burst.pop_front();
          w_llr   = !w_record;
          w_first = env.axi.wlast;
        end
        if (env.axi.bvalid === 1'b1 && env.axi.bready === 1'b1 && b_record.size() > 0)
          b_rec = b_record.pop_front();
        if (apb_write && apb.paddr == REG_REC_RD && b_rec) rec_rd_races++;
        if (apb_write && apb.paddr >= REG_LLR && apb.paddr < REG_LLR + 256 && apb.paddr[3:0] == 4'h8 && w_llr)
          llr_rd_races++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // RATES
  // ---------------------------------------------------------------------------
  // Carrier c takes rate c mod 8, so lane 0 has all eight and lane 1 seven
  task automatic rates();
    plan_knobs k = all_carriers();
    k.periods = '{20.0, 25.6, 40.0, 64.0, 80.0, 128.0, 213.3333, 320.0};
    k.alternate = 1'b1;
    k.len_min = 96;
    k.len_max = 224;
    k.max_bursts = 4;
    k.b2b_percent = 30;
    k.llr6_random = 1'b1;
    env.sf_len = 131072;
    env.bk.strong_mask = 16'haaaa;
    env.mem.aw_stall = 20;
    env.mem.w_stall = 20;
    env.mem.b_stall = 20;
    require('{"detected_rate_3200ksym", "detected_rate_2500ksym", "detected_rate_1600ksym",
              "detected_rate_1000ksym", "detected_rate_800ksym", "detected_rate_500ksym",
              "detected_rate_300ksym", "detected_rate_200ksym", "detected_decim_0",
              "detected_decim_1", "detected_decim_2", "detected_decim_3", "detected_decim_4",
              "detected_mod_0", "detected_mod_1", "detected_mod_2", "detected_rolloff_0",
              "detected_rolloff_1", "detected_rolloff_2", "detected_uw_32", "detected_uw_48",
              "detected_uw_64", "detected_llr4", "detected_llr6",
              "detected_beside_strong_neighbour"});
    env.reset(8, 1'b1);
    plain_run(k, (frames > 0) ? frames : 2);
  endtask

  // ---------------------------------------------------------------------------
  // OPENINGS IN THE PREVIOUS SUPERFRAME
  // ---------------------------------------------------------------------------
  // An entry at S = 0 with A = 16 on every carrier, ahead of the drawn ones,
  // and the drawn ones cut so that they end before the next superframe
  function void add_early(plan_bank b, plan_knobs k, int modulation);
    foreach (k.carriers[i]) begin
      int c = k.carriers[i];
      real p = b.cfg[c].period();
      int sf_sym = int'($floor(env.sf_len / p));
      int len = irange(64, 96);
      plan_entry e = mk(c, 0, len, modulation, irange(0, 7), 16);
      while (len - env.uw[e.uw].length() < PAYLOAD_MIN) e.uw = irange(0, 7);
      while (b.per_carrier[c].size() > 0 && b.per_carrier[c][0].start < len + 4)
        void'(b.per_carrier[c].pop_front());
      while (b.per_carrier[c].size() > 0 && b.per_carrier[c][$].start + b.per_carrier[c][$].length > sf_sym - 2)
        void'(b.per_carrier[c].pop_back());
      b.per_carrier[c].push_front(e);
    end
    b.build();
  endfunction

  task automatic early_open();
    plan_knobs k = all_carriers();
    plan_gen g;
    plan_bank a;
    plan_bank b;
    k.periods = '{20.0, 320.0, 64.0, 160.0};
    k.alternate = 1'b1;
    k.len_min = 64;
    k.len_max = 160;
    k.max_bursts = 4;
    env.mem.aw_stall = 20;
    env.mem.w_stall = 20;
    env.mem.b_stall = 20;
    require('{"detected_opening_prev_superframe", "detected_opening_across_plan_switch",
              "detected_s0_a16", "detected_rate_200ksym", "detected_after_plan_switch"});
    env.reset(8, 1'b1);
    g = new(k, env.sf_len);
    a = g.make(env.uw);
    b = same_settings(g, a, k);
    add_early(a, k, 1);
    add_early(b, k, 2);
    env.program_common();
    env.start_plan(a, 2);
    switch_at_two(b, 3);
    // The entries at S = 0 of superframe 4 open before the stop
    env.pred.t_stop = env.t_sf(4) + 512;
    env.pred.add_frame(4, real'(env.t_sf(4)), env.sf_len, b, env.shadow_bank ^ 1);
    env.pred.schedule();
    env.stop_at_frame(4);
    finish_run();
  endtask

  // ---------------------------------------------------------------------------
  // RECORD RING FULL, DROP RUNS
  // ---------------------------------------------------------------------------
  // Software stops reading records across a plan switch, the 8-record ring
  // fills, every carrier's queue fills and later tickets join drop runs
  task automatic drop_run();
    plan_knobs k = all_carriers();
    plan_gen g;
    plan_bank a;
    plan_bank b;
    longint t_stall;
    longint t_resume;
    longint t_last_record;
    int runs_at_once = 0;
    k.periods = '{20.0, 32.0};
    k.alternate = 1'b1;
    k.rolloff = 0;
    k.len_min = 64;
    k.len_max = 128;
    k.max_bursts = 14;
    k.b2b_percent = 50;
    k.load = 0.6;
    env.rec_ring_size = 8;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    require('{"drop_run_record", "status_2_reason_3", "drop_run_across_plan_switch",
              "drop_runs_on_several_carriers"});
    env.reset(8, 1'b1);
    g = new(k, env.sf_len);
    a = g.make(env.uw);
    b = same_settings(g, a, k);
    env.program_common();
    env.start_plan(a, 2);
    t_stall  = env.t_sf(1) + env.sf_len / 2;
    t_resume = env.t_sf(2) + env.sf_len / 2;
    fork
      switch_at_two(b, 2);
    join_none
    env.wait_time(t_stall);
    env.mon.enabled = 1'b0;
    // The last record write before the resume
    t_last_record = t_stall;
    while (env.top.now < t_resume) begin
      @(posedge env.top.clk);
      if (env.axi.awvalid === 1'b1 && env.axi.awready === 1'b1 && env.axi.awaddr >= REC_BASE_ADDR &&
          env.axi.awaddr < REC_BASE_ADDR + 32 * env.rec_ring_size)
        t_last_record = env.top.now;
    end
    $display("records stopped at %0d, last record write at %0d, reading resumes at %0d", t_stall,
             t_last_record, t_resume);
    // A ticket may join a run from the stall until its run has drained
    for (int c = 0; c < 16; c++) begin
      foreach (env.pred.expected[c][i]) begin
        exp_record r = env.pred.expected[c][i];
        if (r.t_open >= t_stall && r.t_open < t_resume + 30000) r.allowed |= OK_QUEUE_FULL;
      end
    end
    env.mon.enabled = 1'b1;
    env.stop_at_frame(3);
    finish_run();

    // Runs pending at once, and the sticky rule while no record could leave:
    // once a ticket of a carrier joins a run, every later ticket does
    for (int c = 0; c < 16; c++) begin
      int pos = 0;
      bit joined = 1'b0;
      bit had_run = 1'b0;
      foreach (env.mon.items[i]) begin
        rec_item r = env.mon.items[i];
        exp_record x;
        bit run_record;
        if (r.carrier != c || r.seq >= env.pred.expected[c].size()) continue;
        x = env.pred.expected[c][r.seq];
        run_record = r.status == 2 && r.reason == 3;
        if (run_record) had_run = 1'b1;
        if (x.t_open > t_last_record + 64 && x.t_open < t_resume) begin
          if (joined && !run_record)
            env.error($sformatf(
                      "carrier %0d seq %0d left the drop run while no record could be written",
                      c,
                      r.seq
                      ));
          if (run_record) joined = 1'b1;
        end
      end
      if (had_run) runs_at_once++;
    end
    $display("carriers with drop runs: %0d", runs_at_once);
    if (runs_at_once >= 3) env.sb.hit("drop_runs_on_several_carriers");
  endtask

  // ---------------------------------------------------------------------------
  // EXTERNAL SUPERFRAME STROBE
  // ---------------------------------------------------------------------------
  task automatic strobe_at(longint t);
    env.wait_time(t);
    @(negedge env.top.clk);
    env.top.sf_strobe = 1'b1;
    @(negedge env.top.clk);
    env.top.sf_strobe = 1'b0;
  endtask

  // Superframes of 65,536, 40,000 (next strobe early), 95,536 (next strobe
  // late) and 20,000 clocks (strobe in the start clock), an ignored strobe,
  // and a plan switch requested between a strobe and its bank decision
  task automatic ext_strobe();
    plan_knobs k = all_carriers();
    plan_gen g;
    plan_bank a;
    plan_bank b;
    int delay = 20000;
    int len[4] = '{65536, 40000, 95536, 20000};
    longint t_start[5];
    longint t_done;
    int unsigned v;
    bit slverr;
    int d;
    int m;
    int x;
    k.periods = '{20.0, 32.0, 64.0, 128.0};
    k.len_min = 64;
    k.len_max = 256;
    k.max_bursts = 6;
    env.mem.aw_stall = 20;
    env.mem.w_stall = 20;
    env.mem.b_stall = 20;
    require('{"detected_after_plan_switch", "ext_plan_errors", "ext_strobe_ignored"});
    env.reset(8, 1'b1);
    g = new(k, 65536);
    a = g.make(env.uw);
    b = same_settings(g, a, k);
    env.program_common();
    env.apb.wr(REG_SF_DELAY, delay);
    env.write_bank(a);
    env.request_switch();
    env.apb.access(1'b1, REG_CTRL, 32'h3, 4'hf, v, slverr, t_done);
    if (slverr) env.error("CTRL write refused");
    env.t_run = t_done + 1;
    env.shadow_bank ^= 1;
    env.mon.enabled = 1'b1;
    env.clocks(2000);
    env.apb.rd(REG_SF_COUNT, v);
    if (v != 32'h00ff_ffff) env.error($sformatf("SF_COUNT 0x%0x before the first strobe", v));
    env.apb.rd(REG_STATUS, v);
    if (v[3]) env.error("STATUS.RUNNING set before the first superframe");
    t_start[0] = env.top.now + 1000 + delay;
    for (int n = 1; n < 5; n++) t_start[n] = t_start[n-1] + len[n-1];
    env.t_sf0 = t_start[0];
    for (int n = 0; n < 4; n++)
      env.pred.add_frame(n, real'(t_start[n]), len[n], (n < 2) ? a : b,
                         (n < 2) ? env.shadow_bank ^ 1 : env.shadow_bank);
    env.pred.t_stop = t_start[4] + 512;
    env.pred.schedule();
    strobe_at(t_start[0] - delay);
    env.wait_time(t_start[0] + 64);
    env.apb.rd(REG_SF_COUNT, v);
    if (v != 0) env.error($sformatf("SF_COUNT %0d in superframe 0", v));
    env.apb.rd(REG_STATUS, v);
    if (!v[3]) env.error("STATUS.RUNNING clear in superframe 0");
    env.write_bank(b);
    strobe_at(t_start[1] - delay);
    // Ignored: superframe 1 has not started yet
    strobe_at(t_start[1] - 3000);
    env.sb.hit("ext_strobe_ignored");
    strobe_at(t_start[2] - delay);
    env.wait_time(t_start[2] - delay + 1000);
    env.request_switch();
    env.apb.rd(REG_STATUS, v);
    if (!v[2]) env.error("STATUS.SWITCH_PENDING not set after the request");
    env.wait_time(t_start[2] + 64);
    env.apb.rd(REG_STATUS, v);
    if (v[2] || v[1] != env.shadow_bank)
      env.error($sformatf("STATUS 0x%0x in superframe 2, the switch should have happened", v));
    env.apb.rd(REG_SF_COUNT, v);
    if (v != 2) env.error($sformatf("SF_COUNT %0d in superframe 2", v));
    env.shadow_bank ^= 1;
    strobe_at(t_start[3] - delay);
    strobe_at(t_start[3]);  // accepted in the start clock itself
    env.wait_time(t_start[3] + 64);
    env.apb.rd(REG_SF_COUNT, v);
    if (v != 3) env.error($sformatf("SF_COUNT %0d in superframe 3", v));
    env.wait_time(t_start[4] + 16);
    env.set_run(1'b0, t_done);
    if (t_done > t_start[4] + 200) env.error($sformatf("RUN cleared late, at %0d", t_done));
    env.wait_idle();
    env.sb.final_check(1'b1);
    env.apb.rd(REG_CNT_PLAN_ERROR, v);
    $display("plan errors: %0d counted, %0d expected (%0d entries past a superframe end and one ignored strobe)",
             v, env.pred.plan_errors + 1, env.pred.plan_errors);
    if (v != env.pred.plan_errors + 1)
      env.error($sformatf("CNT_PLAN_ERROR %0d, expected %0d", v, env.pred.plan_errors + 1));
    if (env.pred.plan_errors > 0) env.sb.hit("ext_plan_errors");
    env.apb.rd(REG_IRQ_STATUS, v);
    if (!v[IRQ_PLAN_ERROR] || !v[IRQ_PLAN_SWITCHED])
      env.error($sformatf("IRQ_STATUS 0x%0x without PLAN_ERROR and PLAN_SWITCHED", v));
    env.record_counts(0, d, m, x);
    env.check_counters(d, m, x);
  endtask

  // ---------------------------------------------------------------------------
  // APB BYTE STROBES, POINTER RACES, ACCESS AFTER RESET
  // ---------------------------------------------------------------------------
  function int unsigned merge(int unsigned old, int unsigned data, bit [3:0] strb);
    int unsigned r = old;
    for (int i = 0; i < 4; i++) if (strb[i]) r[8*i+:8] = data[8*i+:8];
    return r;
  endfunction

  task automatic check_reg(int addr, int unsigned expected, string what);
    int unsigned v;
    env.apb.rd(addr, v);
    if (v != expected)
      env.error($sformatf("%s: 0x%04x reads 0x%08x, expected 0x%08x", what, addr, v, expected));
  endtask

  task automatic strobe_write(int addr, int unsigned data, bit [3:0] strb, output bit slverr);
    int unsigned rdata;
    longint t;
    env.apb.access(1'b1, addr, data, strb, rdata, slverr, t);
  endtask

  // Registers with their writable fields, every strobe pattern once
  task automatic strobe_registers();
    int addr[$] = '{REG_SF_LEN, REG_SF_DELAY, REG_FE_CTRL, REG_IRQ_ENABLE, REG_REC_BASE,
                    REG_REC_SIZE, REG_LLR + 16 * 3, REG_LLR + 16 * 3 + 4, REG_LLR + 16 * 3 + 8,
                    REG_UW + 32 * 5, REG_UW + 32 * 5 + 16};
    // Bits written (alignment bits and bits above an unspecified width stay
    // 0) and fields kept
    int unsigned data_mask[$] = '{32'h00ff_ffff, 32'h00ff_ffff, 32'hffff_ffff, 32'hffff_ffff,
                                  32'hffff_ffe0, 32'hffff_ffff, 32'hffff_fff8, 32'hffff_fff8,
                                  32'hffff_fff8, 32'hffff_ffff, 32'hffff_ffff};
    int unsigned mask[$] = '{32'hffff_ffff, 32'hffff_ffff, 32'h0000_1f3f, 32'h0000_03ff,
                             32'hffff_ffff, 32'h0000_ffff, 32'hffff_ffff, 32'h00ff_ffff,
                             32'h00ff_ffff, 32'hffff_ffff, 32'hffff_0003};
    bit slverr;
    foreach (addr[i]) begin
      int unsigned value = 32'h0;
      env.apb.wr(addr[i], 0);
      for (int s = 1; s < 16; s++) begin
        int unsigned data = $urandom() & data_mask[i];
        strobe_write(addr[i], data, 4'(s), slverr);
        if (slverr) env.error($sformatf("PSLVERR on a strobed write to 0x%04x", addr[i]));
        value = merge(value, data, 4'(s)) & mask[i];
        check_reg(addr[i], value, $sformatf("strobes %04b", s));
      end
    end
    // PLAN_SWITCH needs the strobe of byte 0
    strobe_write(REG_PLAN_SWITCH, 1, 4'b1110, slverr);
    begin
      int unsigned v;
      env.apb.rd(REG_STATUS, v);
      if (v[2]) env.error("PLAN_SWITCH without the strobe of byte 0 requested a switch");
    end
    env.sb.hit("apb_register_strobes");
  endtask

  // Plan bank words honour strobes, settings and segment windows ignore
  // partial writes
  task automatic strobe_windows();
    bit slverr;
    int unsigned value_lo = 32'h1234_5670;
    int unsigned value_hi = 32'h0000_1a2b;
    int e = 700;
    env.apb.wr(REG_PLAN + 8 * e, value_lo);
    env.apb.wr(REG_PLAN + 8 * e + 4, value_hi);
    for (int s = 1; s < 16; s++) begin
      int unsigned data = $urandom();
      strobe_write(REG_PLAN + 8 * e, data, 4'(s), slverr);
      if (slverr) env.error("PSLVERR on a strobed plan write");
      value_lo = merge(value_lo, data, 4'(s));
      check_reg(REG_PLAN + 8 * e, value_lo, $sformatf("plan word, strobes %04b", s));
      data = $urandom();
      strobe_write(REG_PLAN + 8 * e + 4, data, 4'(s), slverr);
      value_hi = merge(value_hi, data, 4'(s)) & 32'h0000_3fff;
      check_reg(REG_PLAN + 8 * e + 4, value_hi, $sformatf("plan high word, strobes %04b", s));
    end
    env.apb.wr(REG_SEGMENT + 4 * 6, 32'h0000_5003);
    env.apb.wr(REG_CARRIER_CFG + 32 * 6 + 4, 32'h0102_0304);
    for (int s = 1; s < 15; s++) begin
      strobe_write(REG_SEGMENT + 4 * 6, 32'h001f_ffff, 4'(s), slverr);
      if (slverr) env.error("PSLVERR on a partial segment write");
      strobe_write(REG_CARRIER_CFG + 32 * 6 + 4, 32'hffff_ffff, 4'(s), slverr);
      if (slverr) env.error("PSLVERR on a partial settings write");
    end
    check_reg(REG_SEGMENT + 4 * 6, 32'h0000_5003, "segment after partial writes");
    check_reg(REG_CARRIER_CFG + 32 * 6 + 4, 32'h0102_0304, "settings after partial writes");
    env.sb.hit("apb_window_strobes");
  endtask

  // Plan entries written one byte at a time
  task automatic write_bank_bytes(plan_bank b);
    int unsigned w[6];
    bit [63:0] e;
    bit slverr;
    for (int c = 0; c < 16; c++) begin
      b.cfg[c].words(w);
      for (int i = 0; i < 6; i++) env.apb.wr(REG_CARRIER_CFG + 32 * c + 4 * i, w[i]);
      env.apb.wr(REG_SEGMENT + 4 * c, b.segment_word(c));
    end
    foreach (b.entries[i]) begin
      e = b.entries[i].word();
      for (int by = 0; by < 8; by++) begin
        strobe_write(REG_PLAN + 8 * i + 4 * (by / 4), (by < 4) ? e[31:0] : e[63:32],
                     4'(1 << (by % 4)), slverr);
        if (slverr) env.error("PSLVERR on a byte write of the plan");
      end
    end
  endtask

  task automatic first_clock_write(int addr, int unsigned data);
    int unsigned rdata;
    bit slverr;
    longint t;
    env.apb.access(1'b1, addr, data, 4'hf, rdata, slverr, t, 1'b0);
    if (slverr || t != 1)
      env.error($sformatf("APB write in the first clock after reset: PSLVERR %0d, done at %0d",
                          slverr, t));
    check_reg(addr, data, "write in the first clock after reset");
  endtask

  task automatic apb_test();
    plan_knobs k = all_carriers();
    plan_gen g;
    plan_bank b;
    int d;
    int m;
    int x;
    int unsigned v;
    bit slverr;
    k.periods = '{20.0, 32.0, 64.0};
    k.len_min = 96;
    k.len_max = 256;
    k.max_bursts = 8;
    k.b2b_percent = 50;
    k.load = 0.5;
    k.llr6_random = 1'b1;
    env.mem.aw_stall = 30;
    env.mem.w_stall = 30;
    env.mem.b_stall = 30;
    env.rec_ring_size = 16;
    require('{"apb_register_strobes", "apb_window_strobes", "apb_first_clock_after_reset",
              "rec_rd_write_at_record_response", "llr_rd_write_at_llr_beat",
              "apb_first_clock_after_block_reset"});

    // Reset with the memory, a write in the first clock after it
    env.reset(8, 1'b1);
    first_clock_write(REG_SF_DELAY, 32'h0001_2345);
    env.sb.hit("apb_first_clock_after_reset");
    strobe_registers();
    strobe_windows();

    // A plan written byte by byte, pointers rewritten while records and LLRs flow
    g = new(k, env.sf_len);
    b = g.make(env.uw);
    env.program_common();
    write_bank_bytes(b);
    env.request_switch();
    begin
      longint t_done;
      env.set_run(1'b1, t_done);
      env.t_run = t_done + 1;
      env.t_sf0 = env.t_run + BANK_LEAD;
      for (int n = 0; n < 2; n++) env.pred.add_frame(n, real'(env.t_sf(n)), env.sf_len, b, env.shadow_bank);
      env.shadow_bank ^= 1;
      env.pred.schedule();
    end
    for (int c = 0; c < 16; c++) env.mon.last_next[c] = 0;
    env.mon.poll_interval = 64;
    env.mon.hammer = 1'b1;
    env.mon.enabled = 1'b1;
    fork
      watch_races();
    join_none
    env.stop_at_frame(2);
    env.wait_idle();
    env.mon.hammer = 1'b0;
    env.sb.final_check(1'b1);
    env.record_counts(0, d, m, x);
    check_reg(REG_CNT_DETECTED, d, "CNT_DETECTED against the records");
    check_reg(REG_CNT_MISSED, m, "CNT_MISSED against the records");
    check_reg(REG_CNT_DROPPED, x, "CNT_DROPPED against the records");
    $display("pointer rewrites %0d; REC_RD writes in a record response clock %0d, LLR_RD writes in an LLR beat clock %0d",
             env.mon.hammer_writes, rec_rd_races, llr_rd_races);
    if (rec_rd_races > 0) env.sb.hit("rec_rd_write_at_record_response");
    if (llr_rd_races > 0) env.sb.hit("llr_rd_write_at_llr_beat");

    // IRQ_STATUS clears only the bytes that are strobed
    env.apb.rd(REG_IRQ_STATUS, v);
    if (!v[IRQ_DETECTED] || !v[IRQ_REC_WRITTEN]) env.error($sformatf("IRQ_STATUS 0x%0x after a run", v));
    if (env.top.irq !== 1'b1) env.error("o_irq low with enabled status bits set");
    strobe_write(REG_IRQ_STATUS, 32'h3ff, 4'b0010, slverr);
    env.apb.rd(REG_IRQ_STATUS, v);
    if (v[IRQ_DETECTED] || !v[IRQ_REC_WRITTEN])
      env.error($sformatf("IRQ_STATUS 0x%0x after a W1C write with the strobe of byte 1 only", v));
    env.apb.wr(REG_IRQ_STATUS, 32'h3ff);
    env.apb.rd(REG_IRQ_STATUS, v);
    if (v != 0) env.error($sformatf("IRQ_STATUS 0x%0x after a full W1C write", v));
    // Counters clear with a partial write too
    strobe_write(REG_CNT_DETECTED, 0, 4'b0001, slverr);
    check_reg(REG_CNT_DETECTED, 0, "CNT_DETECTED after a strobed write");

    // Block reset alone after the quiesce, a write in its first clock
    env.reset(4, 1'b0);
    first_clock_write(REG_REC_SIZE, 32'h0000_0010);
    env.sb.hit("apb_first_clock_after_block_reset");
    env.rec_ring_size = 64;
    plain_run(k, 1);
  endtask

  // ---------------------------------------------------------------------------
  // CORNER CASES WITH EVERY CARRIER RUNNING
  // ---------------------------------------------------------------------------
  // A hold on the AXI port during long 8PSK bursts at 3.2 Msym/s overflows
  // their staging, while the slow carriers lose nothing
  task automatic axi_stall_all();
    plan_knobs k = all_carriers();
    plan_gen g;
    plan_bank b;
    longint hold_from;
    longint hold_until;
    int fast_drops = 0;
    int slow_detected = 0;
    k.periods = '{20.0, 128.0};
    k.alternate = 1'b1;
    k.rolloff = 0;
    k.len_min = 400;
    k.len_max = 900;
    k.max_bursts = 3;
    k.b2b_percent = 50;
    k.load = 0.7;
    k.modulation = 2;
    env.sf_len = 131072;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    require('{"axi_stall_drop_while_others_detect"});
    env.reset(8, 1'b1);
    g = new(k, env.sf_len);
    b = g.make(env.uw);
    env.program_common();
    env.start_plan(b, 1);
    hold_from  = env.t_sf(0) + 20000;
    hold_until = hold_from + 12000;
    env.mem.hold_from = hold_from;
    env.mem.hold_until = hold_until;
    for (int c = 0; c < 16; c++) begin
      foreach (env.pred.expected[c][i]) begin
        exp_record r = env.pred.expected[c][i];
        if (r.burst != null && r.burst.t_s < hold_until && r.burst.t_end + 4096.0 > hold_from && r.allowed == OK_DETECTED)
          r.allowed |= OK_LLR_OVERFLOW;
      end
    end
    env.stop_at_frame(1);
    finish_run();
    foreach (env.mon.items[i]) begin
      rec_item r = env.mon.items[i];
      exp_record x;
      if (r.seq >= env.pred.expected[r.carrier].size()) continue;
      x = env.pred.expected[r.carrier][r.seq];
      if (x.burst == null || !(x.burst.t_s < hold_until && x.burst.t_end > hold_from)) continue;
      if (r.status == 2 && (r.reason == 4 || r.reason == 5)) fast_drops++;
      if (r.status == 0 && x.burst.period > 100.0) slow_detected++;
    end
    $display("AXI hold of %0d clocks: %0d bursts dropped, %0d slow bursts across it detected",
             hold_until - hold_from, fast_drops, slow_detected);
    if (fast_drops > 0 && slow_detected > 0) env.sb.hit("axi_stall_drop_while_others_detect");
  endtask

  // The last entry of every carrier ends STRADDLE_DEPTH symbols into the next
  // superframe, well before the first entry that the generator may place there
  localparam int STRADDLE_DEPTH = 24;
  localparam int STRADDLE_LENGTH = 200;

  function void add_straddles(plan_bank b, plan_knobs k);
    foreach (k.carriers[i]) begin
      int c = k.carriers[i];
      int start = int'($ceil(env.sf_len / b.cfg[c].period())) + STRADDLE_DEPTH - STRADDLE_LENGTH;
      plan_entry e = mk(c, start, STRADDLE_LENGTH, 1, irange(0, 7), irange(0, 16));
      while (b.per_carrier[c].size() > 0 &&
             b.per_carrier[c][$].start + b.per_carrier[c][$].length > start - 4)
        void'(b.per_carrier[c].pop_back());
      b.per_carrier[c].push_back(e);
    end
    b.build();
  endfunction

  // A plan switch while every carrier has a burst running across the boundary
  task automatic switch_mid();
    plan_knobs k = all_carriers();
    plan_gen g;
    plan_bank a;
    plan_bank b;
    k.periods = '{20.0, 32.0, 64.0};
    k.len_min = 200;
    k.len_max = 500;
    k.max_bursts = 6;
    k.b2b_percent = 40;
    k.load = 0.6;
    env.mem.aw_stall = 20;
    env.mem.w_stall = 20;
    env.mem.b_stall = 20;
    require('{"detected_across_plan_switch", "detected_after_plan_switch"});
    env.reset(8, 1'b1);
    g = new(k, env.sf_len);
    a = g.make(env.uw);
    b = same_settings(g, a, k);
    add_straddles(a, k);
    env.program_common();
    env.start_plan(a, 2);
    switch_at_two(b, 2);
    env.stop_at_frame(3);
    finish_run();
  endtask

  // The walk is kept to QPSK and pi/2-BPSK payloads of 400 symbols or more,
  // as in top_walk. The specification sets no walk rate that the tracker must
  // follow, and 61 degrees over a short 8PSK payload is far beyond its loop.
  function void trackable_walks(plan_bank b);
    foreach (b.entries[i]) begin
      plan_entry e = b.entries[i];
      if (e.modulation > 1 || e.length - env.uw[e.uw].length() < 400) e.walk = 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // RANDOM REGRESSION
  // ---------------------------------------------------------------------------
  // Everything drawn from +seed: rates, modulations, lengths, apertures, back
  // to back, missing bursts, strong neighbours, stalls, a hold and a switch
  task automatic random_plan();
    plan_knobs k = all_carriers();
    plan_gen g;
    plan_bank a;
    plan_bank b;
    int n_frames;
    bit with_switch;
    bit with_hold;
    process::self().srandom(seed);
    k.periods = '{20.0, 320.0};
    repeat (6) k.periods.push_back(urange(20.0, 320.0));
    k.len_min = 64;
    k.len_max = irange(96, 700);
    k.short_len_max = 128;
    k.max_bursts = irange(3, 8);
    k.ap_min = 0;
    k.ap_max = 16;
    k.b2b_percent = irange(0, 60);
    k.no_signal_percent = irange(0, 25);
    k.payload_rule_percent = irange(0, 10);
    k.conflict_percent = irange(0, 10);
    k.walk_percent = irange(0, 30);
    k.llr6_random = 1'b1;
    k.load = urange(0.2, 0.6);
    env.bk.strong_mask = $urandom() & 16'hfeff;
    env.bk.edge_aperture = ($urandom_range(3, 0) == 0);
    env.mem.aw_stall = irange(0, 40);
    env.mem.w_stall = irange(0, 40);
    env.mem.b_stall = irange(0, 40);
    with_switch = $urandom_range(2, 0) != 0;
    with_hold = $urandom_range(1, 0);
    n_frames = with_switch ? 3 : 2;
    $display("random plan, seed %0d: %0s rates, lengths 64 to %0d, %0d%% back to back, %0d%% without signal, strong 0x%04x, stalls %0d/%0d/%0d, switch %0d, hold %0d",
             seed, "drawn", k.len_max, k.b2b_percent,
             k.no_signal_percent, env.bk.strong_mask, env.mem.aw_stall, env.mem.w_stall,
             env.mem.b_stall, with_switch, with_hold);
    env.reset(8, 1'b1);
    g = new(k, env.sf_len);
    a = g.make(env.uw);
    b = same_settings(g, a, k);
    trackable_walks(a);
    trackable_walks(b);
    env.program_common();
    env.start_plan(a, with_switch ? 2 : n_frames);
    if (with_switch) switch_at_two(b, n_frames - 1);
    if (with_hold) begin
      longint hold_from = env.t_sf(0) + irange(2000, env.sf_len);
      longint hold_until = hold_from + irange(1000, 8000);
      env.mem.hold_from  = hold_from;
      env.mem.hold_until = hold_until;
      for (int c = 0; c < 16; c++) begin
        foreach (env.pred.expected[c][i]) begin
          exp_record r = env.pred.expected[c][i];
          if (r.burst != null && r.burst.t_s < hold_until && r.burst.t_end + 4096.0 > hold_from &&
              r.allowed == OK_DETECTED)
            r.allowed |= OK_LLR_OVERFLOW;
        end
      end
    end
    env.stop_at_frame(n_frames);
    finish_run();
  endtask

  // ---------------------------------------------------------------------------
  // CORNER CASES OF THE EXISTING TESTS, WITH THEIR COVER POINTS
  // ---------------------------------------------------------------------------
  task automatic axi_drop_cover();
    axi_drop();
    foreach (env.mon.items[i]) begin
      rec_item r = env.mon.items[i];
      exp_record x;
      if (r.status != 0 || r.carrier == 2 || r.seq >= env.pred.expected[r.carrier].size()) continue;
      x = env.pred.expected[r.carrier][r.seq];
      if (x.burst != null && x.burst.t_s < env.mem.hold_until && x.burst.t_end > env.mem.hold_from)
        env.sb.hit("axi_stall_drop_while_others_detect");
    end
  endtask

  `include "sd_top_port_tests.svh"
  `include "sd_top_late_tests.svh"
  `include "sd_top_loop_tests.svh"
  `include "sd_top_fe_tests.svh"
  `include "sd_top_window_tests.svh"
  `include "sd_top_llr_tests.svh"
  `include "sd_top_accuracy_tests.svh"
  `include "sd_top_plan_tests.svh"
  `include "sd_top_scale_tests.svh"
  `include "sd_top_slip_tests.svh"
  `include "sd_top_power_tests.svh"
  `include "sd_top_ring_tests.svh"
  `include "sd_top_race_tests.svh"

  virtual task automatic run();
    require_plan_covers(name);
    case (name)
      "apb_access": apb_access();
      "ring_race": ring_race();
      "reset_access": reset_access();
      "reg_rules": reg_rules();
      "loop_trk": loop_trk();
      "loop_gardner": loop_gardner();
      "loop_ber": loop_ber();
      "rates": rates();
      "early_open": early_open();
      "drop_run": drop_run();
      "ext_strobe": ext_strobe();
      "late_corr": late_corr();
      "est_overflow": est_overflow();
      "apb": apb_test();
      "axi_stall_all": axi_stall_all();
      "switch_mid": switch_mid();
      "random": random_plan();
      "fe": fe_test();
      "window": window_test();
      "aperture_out": aperture_out_test();
      "llr_scale": llr_scale_test();
      "est_acc": est_accuracy();
      "ber_8psk": ber_8psk();
      "plan_full": full_bank();
      "uw_reserved": uw_reserved();
      "queue_fate": queue_fate();
      "full_scale": full_scale();
      "slip_qpsk_uw32": slip_qpsk_uw32();
      "power_short": power_short();
      "switch_again_int": switch_again(1'b0);
      "switch_again_ext": switch_again(1'b1);
      "switch_decision", "switch_window", "run_stop_open", "uw_rewrite", "llr_ring_move": run_race(name);
      "llr_ring_cut_idle", "rec_ring_cut_idle", "rec_ring_cut_idle_rd_kept", "ring_cut_running",
          "llr_base_page_sweep": run_ring(name);
      "b2b": begin
        require('{"detected_back_to_back"});
        super.run();
      end
      "edge": begin
        require('{"detected_aperture_edge"});
        super.run();
      end
      "walk": begin
        require('{"detected_walk_past_pi_over_m", "detected_window_fixed"});
        super.run();
      end
      "axi_drop": begin
        require('{"axi_stall_drop_while_others_detect"});
        axi_drop_cover();
      end
      "plan_switch": begin
        require('{"detected_across_plan_switch", "detected_after_plan_switch"});
        super.run();
      end
      default: super.run();
    endcase
  endtask
endclass
