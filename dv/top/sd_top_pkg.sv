package sd_top_pkg;
  import sd_pkg::*;
  import sd_model_pkg::*;
  import sd_tb_math_pkg::uniform;
  import sd_tb_env_pkg::*;

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  localparam int unsigned FE_CTRL_RESET = 32'h0000_0c15;
  localparam int IRQ_POWER_READY = 6;
  localparam int REG_FE_DC = 'h02C;

  // ADC samples of a test that drives its own pattern instead of the signal
  // generator
  virtual class adc_source;
    virtual function void sample(longint t, output int i_adc, output int q_adc);
      i_adc = 0;
      q_adc = 0;
    endfunction
  endclass

  // Alternating samples around a DC offset, with the amplitude held for 16
  // samples, so every aligned DC block of 256 samples sums to 256 times the
  // offset and the power of each window follows from the amplitudes alone
  class fe_pattern extends adc_source;
    int offset_before[2];
    int offset_after[2];
    longint t_change = 64'h7fff_ffff_ffff_ffff;  // first sample with offset_after

    static function int amplitude(int rail, longint t);
      longint group = t >>> 4;
      return (rail == 0) ? int'(40 + (group * 37) % 101) : int'(30 + (group * 53) % 89);
    endfunction

    function int value(int rail, longint t);
      int offset = (t < t_change) ? offset_before[rail] : offset_after[rail];
      return offset + (t[0] ? -amplitude(rail, t) : amplitude(rail, t));
    endfunction

    virtual function void sample(longint t, output int i_adc, output int q_adc);
      i_adc = value(0, t);
      q_adc = value(1, t);
    endfunction
  endclass

  class top_env;
    virtual sd_tb_top_if top;
    virtual sd_tb_axi_if axi;
    apb_driver apb;
    axi_slave mem;
    scoreboard sb;
    rec_monitor mon;
    predictor pred;
    signal_gen sig;
    adc_source adc;  // replaces sig where set
    burst_knobs bk;
    uw_entry uw[8];
    int sf_len = 65536;
    int shadow_bank;  // bank that the next switch makes active
    int llr_ring_size[16];
    int rec_ring_size = 64;
    int errors;
    longint t_run;
    longint t_sf0;
    int frames_planned;
    // Active-bit counting
    bit counting;
    longint active_cycles[16];
    longint window_cycles;

    function new(virtual sd_tb_top_if top, virtual sd_tb_apb_if apb_vif, virtual sd_tb_axi_if axi);
      this.top = top;
      this.axi = axi;
      bk = new();
      sig = new(bk.noise_sigma);
      pred = new(bk, sig);
      apb = new(apb_vif, top);
      mem = new(axi, top);
      sb = new(pred);
      mon = new(apb, mem, sb, top);
      for (int u = 0; u < 8; u++) uw[u] = new(u % 3);
      pred.uw_table = uw;
      for (int c = 0; c < 16; c++) llr_ring_size[c] = 32768;
      shadow_bank = 1;
    endfunction

    function void error(string msg);
      errors++;
      $display("ERROR: %s", msg);
    endfunction

    task automatic start();
      apb.idle();
      fork
        mem.run();
        mon.run();
      join_none
    endtask

    task automatic clocks(int n);
      repeat (n) @(posedge top.clk);
    endtask

    task automatic wait_time(longint t);
      while (top.now < t) @(posedge top.clk);
    endtask

    // Block reset, with the memory behind the AXI port or without it
    task automatic reset(int cycles, bit with_memory, bit access_after = 1'b0);
      int unsigned id;
      bit slverr;
      longint t;
      mon.enabled = 1'b0;
      @(negedge top.clk);
      top.rst_n = 1'b0;
      if (with_memory) axi.rst_n = 1'b0;
      sig.clear();
      repeat (cycles) @(negedge top.clk);
      pred.reset_epoch();
      sb.new_epoch();
      shadow_bank = 1;
      mon.rd_index = 0;
      top.rst_n = 1'b1;
      axi.rst_n = 1'b1;
      // Setup phase in the first clock after reset
      if (access_after) begin
        apb.access(1'b0, REG_ID, 0, 4'h0, id, slverr, t, 1'b0);
        if (id != ID_VALUE || slverr || t != 1)
          error($sformatf(
                "APB read in the first clock after reset: ID 0x%08x, PSLVERR %0d, done at %0d",
                id,
                slverr,
                t
                ));
      end
    endtask

    // Rings, UW table, front end and interrupts
    task automatic program_common();
      int unsigned w[5];
      apb.wr(REG_CTRL, 0);
      apb.wr(REG_SF_LEN, sf_len);
      for (int u = 0; u < 8; u++) begin
        uw[u].words(w);
        for (int i = 0; i < 5; i++) apb.wr(REG_UW + 32 * u + 4 * i, w[i]);
      end
      apb.wr(REG_REC_BASE, REC_BASE_ADDR);
      apb.wr(REG_REC_SIZE, rec_ring_size);
      apb.wr(REG_REC_RD, 0);
      mon.rec_base = REC_BASE_ADDR;
      mon.rec_size = rec_ring_size;
      mon.rd_index = 0;
      for (int c = 0; c < 16; c++) begin
        apb.wr(REG_LLR + 16 * c, LLR_BASE_ADDR + c * LLR_STRIDE);
        apb.wr(REG_LLR + 16 * c + 4, llr_ring_size[c]);
        apb.wr(REG_LLR + 16 * c + 8, 0);
        mon.llr_base[c] = LLR_BASE_ADDR + c * LLR_STRIDE;
        mon.llr_size[c] = llr_ring_size[c];
        sb.llr_size[c]  = llr_ring_size[c];
      end
      apb.wr(REG_IRQ_ENABLE, 32'h3ff);
      // Counters start from zero
      for (int a = REG_CNT_DETECTED; a <= REG_CNT_BUS_ERROR; a += 4) apb.wr(a, 0);
      apb.wr(REG_IRQ_STATUS, 32'h3ff);
    endtask

    // Carrier settings, segment table and entries of the shadow bank
    task automatic write_bank(plan_bank b);
      int unsigned w[6];
      bit [63:0] e;
      for (int c = 0; c < 16; c++) begin
        b.cfg[c].words(w);
        for (int i = 0; i < 6; i++) apb.wr(REG_CARRIER_CFG + 32 * c + 4 * i, w[i]);
        apb.wr(REG_SEGMENT + 4 * c, b.segment_word(c));
      end
      foreach (b.entries[i]) begin
        e = b.entries[i].word();
        apb.wr(REG_PLAN + 8 * i, e[31:0]);
        apb.wr(REG_PLAN + 8 * i + 4, e[63:32]);
      end
    endtask

    task automatic request_switch();
      apb.wr(REG_PLAN_SWITCH, 1);
    endtask

    task automatic set_run(bit run, output longint t_done);
      int unsigned rdata;
      bit slverr;
      apb.access(1'b1, REG_CTRL, run, 4'hf, rdata, slverr, t_done);
      if (slverr) error("CTRL write refused");
    endtask

    // Superframes 0 .. frames-1 under one bank, RUN set now. The switch is
    // requested before the decision for superframe 0, so it applies there.
    task automatic start_plan(plan_bank b, int frames);
      longint t_done;
      int unsigned v;
      write_bank(b);
      request_switch();
      set_run(1'b1, t_done);
      t_run = t_done + 1;
      t_sf0 = t_run + BANK_LEAD;
      frames_planned = frames;
      for (int n = 0; n < frames; n++) begin
        real t_start = real'(t_sf(n));
        pred.add_frame(n, t_start, sf_len, b, shadow_bank);
      end
      shadow_bank ^= 1;
      pred.schedule();
      mon.enabled = 1'b1;
      apb.rd(REG_SF_COUNT, v);
      if (v != 32'h00ff_ffff) error($sformatf("SF_COUNT 0x%0x before the first superframe", v));
      apb.rd(REG_STATUS, v);
      if (v[3]) error("STATUS.RUNNING set before the first superframe");
    endtask

    function longint t_sf(int n);
      return t_sf0 + longint'(n) * sf_len;
    endfunction

    // Clear RUN in the quiet start of superframe n, so its entries never open
    task automatic stop_at_frame(int n);
      longint t_done;
      wait_time(t_sf(n) + 16);
      set_run(1'b0, t_done);
      if (t_done >= t_sf(n) + OPEN_QUIET - 64) error($sformatf("RUN cleared late, at %0d", t_done));
    endtask

    task automatic wait_idle(longint limit = 2000000);
      int unsigned status;
      int unsigned wr;
      longint t0 = top.now;
      forever begin
        clocks(512);
        apb.rd(REG_STATUS, status);
        apb.rd(REG_REC_WR, wr);
        if (status[0] && wr == mon.rd_index) begin
          // Let the monitor take the last records
          clocks(2 * mon.poll_interval);
          apb.rd(REG_REC_WR, wr);
          if (wr == mon.rd_index) break;
        end
        if (top.now - t0 > limit) begin
          error($sformatf(
                "block not idle after %0d clocks (STATUS 0x%0x, REC_WR %0d, read %0d)",
                limit,
                status,
                wr,
                mon.rd_index
                ));
          break;
        end
      end
    endtask

    // Counters and interrupt bits against the records seen in this epoch
    task automatic check_counters(int detected, int missed, int dropped, int bus_errors = -1);
      int unsigned v;
      apb.rd(REG_CNT_DETECTED, v);
      if (v != detected) error($sformatf("CNT_DETECTED %0d, records %0d", v, detected));
      apb.rd(REG_CNT_MISSED, v);
      if (v != missed) error($sformatf("CNT_MISSED %0d, records %0d", v, missed));
      apb.rd(REG_CNT_DROPPED, v);
      if (v != dropped) error($sformatf("CNT_DROPPED %0d, records %0d", v, dropped));
      if (bus_errors >= 0) begin
        apb.rd(REG_CNT_BUS_ERROR, v);
        if (v != bus_errors) error($sformatf("CNT_BUS_ERROR %0d, expected %0d", v, bus_errors));
      end
      apb.rd(REG_IRQ_STATUS, v);
      if (detected > 0 && !v[IRQ_DETECTED]) error("IRQ_STATUS.DETECTED not set");
      if (missed > 0 && !v[IRQ_MISSED]) error("IRQ_STATUS.MISSED not set");
      if (dropped > 0 && !v[IRQ_DROPPED]) error("IRQ_STATUS.DROPPED not set");
      if (!v[IRQ_REC_WRITTEN]) error("IRQ_STATUS.REC_WRITTEN not set");
      if (bus_errors > 0 && !v[IRQ_BUS_ERROR]) error("IRQ_STATUS.BUS_ERROR not set");
      if (top.irq !== 1'b1) error("o_irq low with enabled status bits set");
      apb.wr(REG_IRQ_STATUS, v);
      apb.rd(REG_IRQ_STATUS, v);
      if (v[IRQ_DETECTED] || v[IRQ_REC_WRITTEN]) error("IRQ_STATUS bits not cleared by W1C");
    endtask

    // Counts of the epoch, taken from the monitor's records
    function void record_counts(int from, output int detected, output int missed,
                                output int dropped);
      detected = 0;
      missed   = 0;
      dropped  = 0;
      for (int i = from; i < mon.items.size(); i++) begin
        if (mon.items[i].status == 0) detected++;
        if (mon.items[i].status == 1) missed++;
        if (mon.items[i].status == 2) dropped++;
      end
    endfunction

    function void figure(string name, real value, string target);
      $display("FIGURE %s %.4g %s", name, value, target);
    endfunction

    function bit passed();
      return errors == 0 && apb.errors == 0 && mem.errors == 0 && sb.errors == 0;
    endfunction

    function void summary(string name);
      if (pred.ambiguous > 0)
        error($sformatf("%0d openings whose outcome the model cannot decide", pred.ambiguous));
      if (pred.collisions > 0)
        error($sformatf("%0d sent bursts overlap their predecessor on air", pred.collisions));
      sb.report();
      $display(
          "AXI: %0d bursts, %0d beats, at most %0d outstanding, %0d errors injected; APB at most %0d wait states",
          mem.bursts, mem.beats, mem.max_outstanding, mem.injected, apb.max_wait);
      $display("errors: env %0d, APB %0d, AXI %0d, scoreboard %0d; ADC clipped %0d samples",
               errors, apb.errors, mem.errors, sb.errors, sig.clipped);
      $display("SUMMARY top_%s %s: %0d records (%0d detected, %0d missed, %0d dropped), %0d errors",
               name, passed() ? "passed" : "failed", sb.n_records, sb.n_status[0], sb.n_status[1],
               sb.n_status[2], errors + apb.errors + mem.errors + sb.errors);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  class top_tests;
    top_env env;
    string name;
    int frames;

    function new(top_env env, string name);
      this.env  = env;
      this.name = name;
      if (!$value$plusargs("frames=%d", frames)) frames = 0;
    endfunction

    static function plan_entry mk(int c, int start, int length, int modulation, int uw,
                                  int aperture);
      plan_entry e = new(c, start, length, modulation, uw, aperture);
      return e;
    endfunction

    function plan_knobs all_carriers();
      plan_knobs k = new();
      for (int c = 0; c < 16; c++) if (c != 8) k.carriers.push_back(c);
      return k;
    endfunction

    // One plan over a number of superframes, fully checked
    task automatic plain_run(plan_knobs k, int n_frames, bit final_complete = 1'b1);
      plan_gen g = new(k, env.sf_len);
      plan_bank b = g.make(env.uw);
      int first = env.mon.items.size();
      int d;
      int m;
      int x;
      env.program_common();
      env.start_plan(b, n_frames);
      $display("plan: %0d entries, %0d tickets expected over %0d superframes", b.entries.size(),
               env.pred.total_expected(), n_frames);
      env.stop_at_frame(n_frames);
      env.wait_idle();
      env.sb.final_check(final_complete);
      env.record_counts(first, d, m, x);
      env.check_counters(d, m, x);
    endtask

    task automatic smoke();
      plan_knobs k = all_carriers();
      int unsigned v;
      bit slverr;
      k.periods = '{64.0};
      k.rolloff = 1;
      k.modulation = 1;
      k.len_min = 96;
      k.len_max = 320;
      k.max_bursts = 5;
      k.b2b_percent = 50;
      k.load = 0.5;
      k.nco_zero_even = 1'b1;
      env.bk.strong_mask = 16'haaaa;
      env.mem.aw_stall = 30;
      env.mem.w_stall = 30;
      env.mem.b_stall = 30;
      env.reset(8, 1'b1);
      env.apb.rd(REG_ID, v);
      if (v != ID_VALUE) env.error($sformatf("ID 0x%08x", v));
      env.apb.rd(REG_STATUS, v);
      if (v != 1) env.error($sformatf("STATUS 0x%0x after reset", v));
      env.apb.write(REG_UNMAPPED, 32'h1234, slverr);
      if (!slverr) env.error("write outside the map without PSLVERR");
      plain_run(k, (frames > 0) ? frames : 2);
    endtask

    task automatic misses();
      plan_knobs k = all_carriers();
      k.periods = '{32.0, 64.0, 128.0};
      k.len_min = 64;
      k.len_max = 200;
      k.max_bursts = 6;
      k.no_signal_percent = 35;
      k.payload_rule_percent = 15;
      k.conflict_percent = 15;
      k.b2b_percent = 30;
      env.bk.strong_mask = 16'h5555;
      env.mem.aw_stall = 10;
      env.mem.w_stall = 10;
      env.mem.b_stall = 10;
      env.reset(8, 1'b1);
      plain_run(k, (frames > 0) ? frames : 2);
    endtask

    // Corner cases on their own plans
    task automatic corner(string which);
      plan_knobs k = all_carriers();
      k.len_min = 96;
      k.len_max = 160;
      k.max_bursts = 6;
      env.mem.aw_stall = 20;
      env.mem.w_stall = 20;
      env.mem.b_stall = 20;
      case (which)
        "b2b": begin
          k.periods = '{20.0, 32.0};
          k.alternate = 1'b1;
          k.rolloff = 0;
          k.b2b_percent = 100;
          k.ap_min = 16;
          k.ap_max = 16;
          k.len_min = 96;
          k.len_max = 96;
          k.max_bursts = 12;
          k.load = 0.9;
        end
        "edge": begin
          k.periods = '{32.0, 64.0, 128.0, 320.0};
          k.ap_min = 1;
          k.b2b_percent = 0;
          env.bk.edge_aperture = 1'b1;
        end
        "walk": begin
          k.periods = '{32.0, 64.0};
          k.modulation = 1;
          k.len_min = 576;
          k.len_max = 576;
          k.max_bursts = 2;
          k.walk_percent = 100;
          env.bk.esn0_db = 16.0;
          env.bk.strong_mask = 0;
        end
        default: ;
      endcase
      env.reset(8, 1'b1);
      plain_run(k, (frames > 0) ? frames : 2);
    endtask

    // Mid-traffic reset with the memory reset too, then a clean run
    task automatic reset_test();
      plan_knobs k = all_carriers();
      plan_gen g;
      plan_bank b;
      int waited = 0;
      k.periods = '{20.0, 32.0, 64.0};
      k.len_min = 256;
      k.len_max = 1024;
      k.max_bursts = 4;
      env.mem.aw_stall = 40;
      env.mem.w_stall = 40;
      env.mem.b_stall = 40;
      env.reset(8, 1'b1);
      g = new(k, env.sf_len);
      b = g.make(env.uw);
      env.program_common();
      env.start_plan(b, 2);
      // Wait for a write burst in flight
      env.wait_time(env.t_sf(0) + env.sf_len / 2);
      while (!(env.mem.outstanding > 0 && env.axi.wvalid === 1'b1 && env.axi.wlast !== 1'b1) && waited < 200000) begin
        @(posedge env.top.clk);
        waited++;
      end
      if (waited >= 200000) env.error("no write burst in flight to reset into");
      $display("reset at time %0d with %0d writes outstanding, %0d records seen", env.top.now,
               env.mem.outstanding, env.mon.seen);
      env.reset(4, 1'b1, 1'b1);
      plain_run(k, (frames > 0) ? frames : 1);
    endtask

    // Quiesce, reset the block alone, restart
    task automatic quiesce();
      plan_knobs k = all_carriers();
      plan_gen g;
      plan_bank b;
      int d;
      int m;
      int x;
      int unsigned v;
      longint t_clear;
      longint t_done;
      k.periods = '{32.0, 64.0};
      k.len_min = 128;
      k.len_max = 512;
      k.max_bursts = 4;
      env.mem.aw_stall = 30;
      env.mem.w_stall = 30;
      env.mem.b_stall = 30;
      env.reset(8, 1'b1);
      g = new(k, env.sf_len);
      b = g.make(env.uw);
      env.program_common();
      env.start_plan(b, 2);
      // Clear RUN in mid-plan, at an instant with no opening within 256 clocks,
      // so the set of issued tickets does not depend on the exact clock
      t_clear = env.pred.quiet_instant(real'(env.t_sf(1) + env.sf_len / 2), 256.0);
      env.wait_time(t_clear - 4);
      env.set_run(1'b0, t_done);
      if (t_done < t_clear - 200 || t_done > t_clear + 200)
        env.error($sformatf("RUN cleared at %0d, planned at %0d", t_done, t_clear));
      env.pred.t_stop = t_done + 1;
      for (int c = 0; c < 16; c++) begin
        while (env.pred.expected[c].size() > 0 && env.pred.expected[c][$].t_open > real'(t_done))
        void'(env.pred.expected[c].pop_back());
      end
      env.wait_idle();
      env.apb.rd(REG_STATUS, v);
      if (!v[0]) env.error("STATUS.IDLE low after the quiesce");
      if (env.mem.outstanding != 0) env.error("AXI writes outstanding at IDLE");
      env.sb.final_check(1'b1);
      env.record_counts(0, d, m, x);
      env.check_counters(d, m, x);
      $display("RUN cleared at %0d, quiesced at %0d after %0d records; block reset alone", t_done,
               env.top.now, env.mon.seen);
      env.reset(4, 1'b0, 1'b1);
      plain_run(k, (frames > 0) ? frames : 1);
    endtask

    // An AXI hold forces an LLR-space drop on a fast carrier with a small ring
    // while the other carriers continue. The hold keeps the record of burst 1
    // from being written, so software cannot free its space, and the header of
    // burst 2 arrives while burst 1 still holds more than the ring can spare.
    task automatic axi_drop();
      plan_knobs ks = new();
      plan_gen gs;
      plan_bank b;
      int fast = 2;
      int errored = 5;
      int no_ring = 12;
      int fast_start[4] = '{300, 3600, 4300, 5400};
      int fast_len[4] = '{700, 700, 700, 600};
      int d;
      int m;
      int x;
      int space_drops = 0;
      int overflow_fast = 0;
      int slow_drops = 0;
      int bus_drops = 0;
      int no_ring_drops = 0;
      real t_hold_from;
      real t_hold_until;
      env.sf_len = 131072;
      env.llr_ring_size[fast] = 2048;
      env.llr_ring_size[no_ring] = 0;
      env.mem.aw_stall = 10;
      env.mem.w_stall = 10;
      env.mem.b_stall = 10;
      env.reset(8, 1'b1);

      // SLOW CARRIERS
      ks.carriers = '{0, 5, 6, 9, 12, 14};
      ks.periods = '{160.0, 320.0};
      ks.len_min = 64;
      ks.len_max = 160;
      ks.max_bursts = 4;
      ks.load = 0.2;
      gs = new(ks, env.sf_len);
      b = gs.make(env.uw);

      // FAST CARRIER, 3.2 MSYM/S 8PSK, 64-SYMBOL UW
      b.cfg[fast].enable = 1'b1;
      b.cfg[fast].set_period(20.0);
      b.cfg[fast].rolloff = 0;
      b.cfg[fast].set_nco_hz(0.0);
      b.cfg[fast].llr6 = 1'b1;
      foreach (fast_start[i]) b.add(mk(fast, fast_start[i], fast_len[i], 2, 2, 4));
      b.build();
      env.program_common();
      env.start_plan(b, 1);

      // The hold runs from inside burst 1 until well after burst 2's header
      t_hold_from = env.t_sf(0) + (fast_start[1] + 200) * 20.0;
      t_hold_until = env.t_sf(0) + (fast_start[2] + 64 + 8 + 4) * 20.0 + 6000.0;
      env.mem.hold_from = longint'(t_hold_from);
      env.mem.hold_until = longint'(t_hold_until);

      // Outcomes that the hold, the missing ring and the injected errors allow
      env.pred.expected[fast][1].allowed = OK_DETECTED | OK_LLR_OVERFLOW;
      env.pred.expected[fast][2].allowed = OK_LLR_SPACE;
      for (int c = 0; c < 16; c++) begin
        foreach (env.pred.expected[c][i]) begin
          exp_record r = env.pred.expected[c][i];
          if (c == fast || r.allowed != OK_DETECTED) continue;
          if (c == no_ring) r.allowed = OK_LLR_SPACE;
          else if (c == errored) r.allowed = OK_DETECTED | OK_BUS_ERROR;
          // Staging is not specified, so a burst whose LLRs meet the hold may overflow it
          if (c != no_ring && r.burst.t_s < t_hold_until && r.burst.t_end + 4096.0 > t_hold_from)
            r.allowed |= OK_LLR_OVERFLOW;
        end
      end
      env.mem.err_addr.push_back(LLR_BASE_ADDR + errored * LLR_STRIDE + 8);
      env.mem.err_resp.push_back(2'b10);
      env.mem.err_addr.push_back(REC_BASE_ADDR + 32 * 3 + 8);
      env.mem.err_resp.push_back(2'b11);
      env.stop_at_frame(1);
      env.wait_idle();
      env.sb.final_check(1'b1);
      foreach (env.mon.items[i]) begin
        rec_item r = env.mon.items[i];
        if (r.status != 2) continue;
        if (r.carrier == fast && r.reason == 4) space_drops++;
        if (r.carrier == fast && r.reason == 5) overflow_fast++;
        if (r.carrier == errored && r.reason == 7) bus_drops++;
        if (r.carrier == no_ring && r.reason == 4) no_ring_drops++;
        if (r.carrier != fast && r.reason == 5) slow_drops++;
      end
      $display(
          "AXI hold %0d clocks: carrier %0d dropped %0d for LLR space and %0d for LLR overflow; other carriers %0d for LLR overflow",
          longint'(t_hold_until - t_hold_from), fast, space_drops, overflow_fast, slow_drops);
      $display(
          "carrier %0d: %0d dropped for bus error; carrier %0d without a ring: %0d for LLR space",
          errored, bus_drops, no_ring, no_ring_drops);
      if (space_drops != 1) env.error("the AXI hold did not force exactly one LLR-space drop");
      if (bus_drops != 1)
        env.error($sformatf("%0d bursts dropped for bus error, expected 1", bus_drops));
      if (env.mem.injected != 2)
        env.error($sformatf("%0d of 2 error responses given", env.mem.injected));
      env.record_counts(0, d, m, x);
      env.check_counters(d, m, x, 2);
    endtask

    // Plan switch with a burst straddling it, rate changes and plan errors
    task automatic plan_switch();
      plan_knobs k = all_carriers();
      plan_gen g;
      plan_bank a;
      plan_bank b;
      int straddle = 3;
      int rate_gap = 10;
      int rate_conflict = 5;
      int hand[3] = '{3, 10, 5};
      int unsigned v;
      bit slverr;
      int d;
      int m;
      int x;
      k.carriers = '{0, 1, 7, 9, 12, 14, 15};
      k.periods = '{32.0, 64.0};
      k.len_min = 96;
      k.len_max = 256;
      k.max_bursts = 4;
      env.mem.aw_stall = 20;
      env.mem.w_stall = 20;
      env.mem.b_stall = 20;
      env.reset(8, 1'b1);
      g = new(k, env.sf_len);
      a = g.make(env.uw);
      // Same settings for the generated carriers, new entries
      b = new();
      foreach (k.carriers[i]) begin
        b.cfg[k.carriers[i]] = a.cfg[k.carriers[i]].copy();
        g.entries(b, k.carriers[i], env.uw);
      end
      // Hand-placed carriers at 1 Msym/s, 1024 symbols per superframe
      foreach (hand[i]) begin
        int c = hand[i];
        a.cfg[c].enable = 1'b1;
        a.cfg[c].set_period(64.0);
        a.cfg[c].rolloff = 1;
        a.cfg[c].set_nco_hz(0.0);
        b.cfg[c] = a.cfg[c].copy();
      end
      b.cfg[rate_gap].set_period(32.0);
      b.cfg[rate_conflict].set_period(32.0);
      a.add(mk(straddle, 400, 128, 1, 2, 8));
      a.add(mk(straddle, 924, 400, 1, 2, 8));  // ends 300 symbols into the next superframe
      b.add(mk(straddle, 420, 200, 1, 2, 8));
      a.add(mk(rate_gap, 100, 200, 1, 1, 4));
      b.add(mk(rate_gap, 300, 300, 2, 1, 4));
      a.add(mk(rate_conflict, 200, 128, 1, 2, 4));
      a.add(mk(rate_conflict, 900, 200, 1, 2, 4));  // ends 76 symbols into the next superframe
      b.add(mk(rate_conflict, 160, 128, 1, 2, 8));  // opens while the old burst runs
      b.add(mk(rate_conflict, 900, 256, 0, 2, 8));
      // Plan errors, each after an entry that opens, so a superframe after
      // the stop reaches none of them
      b.add(mk(rate_gap, 900, 64, 1, 1, 17));  // aperture above 16
      b.add(mk(rate_gap, 2100, 64, 1, 1, 0));  // starts after the superframe end
      b.per_carrier[rate_conflict].push_back(mk(6, 1500, 128, 1, 2, 4));  // foreign carrier
      a.build();
      b.build();
      env.program_common();
      env.start_plan(a, 2);

      // Second plan written during superframe 0, switch requested after the
      // bank of superframe 1 was decided, so it takes effect at superframe 2
      env.wait_time(env.t_sf(0) + 64);
      env.apb.rd(REG_SF_COUNT, v);
      if (v != 0) env.error($sformatf("SF_COUNT %0d in superframe 0", v));
      env.apb.rd(REG_STATUS, v);
      if (!v[3] || v[2] || v[1] == env.shadow_bank)
        env.error(
            $sformatf(
            "STATUS 0x%0x in superframe 0, expected RUNNING and bank %0d", v, env.shadow_bank ^ 1));
      env.wait_time(env.t_sf(0) + 4096);
      env.write_bank(b);
      env.wait_time(env.t_sf(1) - BANK_LEAD + 2048);
      env.request_switch();
      env.apb.rd(REG_STATUS, v);
      if (!v[2]) env.error("STATUS.SWITCH_PENDING not set after the request");
      env.apb.write(REG_SEGMENT + 4 * straddle, 0, slverr);
      if (!slverr) env.error("shadow write while a switch is pending without PSLVERR");
      // A second request while one is pending has no effect
      env.request_switch();
      for (int n = 2; n < 4; n++) begin
        real t_start = real'(env.t_sf(n));
        env.pred.add_frame(n, t_start, env.sf_len, b, env.shadow_bank);
      end
      env.frames_planned = 4;
      env.pred.schedule();
      env.wait_time(env.t_sf(1) + 64);
      env.apb.rd(REG_STATUS, v);
      if (!v[2] || v[1] == env.shadow_bank)
        env.error($sformatf("STATUS 0x%0x in superframe 1, switch pending for superframe 2", v));
      env.wait_time(env.t_sf(2) + 64);
      env.apb.rd(REG_STATUS, v);
      if (v[2] || v[1] != env.shadow_bank) env.error($sformatf("STATUS 0x%0x after the switch", v));
      env.apb.rd(REG_SF_COUNT, v);
      if (v != 2) env.error($sformatf("SF_COUNT %0d in superframe 2", v));
      env.apb.rd(REG_IRQ_STATUS, v);
      if (!v[IRQ_PLAN_SWITCHED]) env.error("IRQ_STATUS.PLAN_SWITCHED not set");
      env.wait_time(env.t_sf(3) + 64);
      env.apb.rd(REG_STATUS, v);
      if (v[2] || v[1] != env.shadow_bank)
        env.error($sformatf("STATUS 0x%0x in superframe 3 after a repeated request", v));
      env.shadow_bank ^= 1;
      env.stop_at_frame(4);
      env.wait_idle();
      env.sb.final_check(1'b1);
      env.apb.rd(REG_IRQ_STATUS, v);
      if (!v[IRQ_PLAN_ERROR]) env.error("IRQ_STATUS.PLAN_ERROR not set");
      env.apb.rd(REG_CNT_PLAN_ERROR, v);
      $display("plan errors: %0d counted, %0d expected", v, env.pred.plan_errors);
      if (v != env.pred.plan_errors)
        env.error($sformatf("CNT_PLAN_ERROR %0d, expected %0d", v, env.pred.plan_errors));
      env.record_counts(0, d, m, x);
      env.check_counters(d, m, x);
    endtask

    // TARGETS
    task automatic ber();
      plan_knobs k = all_carriers();
      real measured;
      real bound = qpsk_ber(6.5);
      k.periods = '{32.0};
      k.modulation = 1;
      k.uw_len_code = 2;
      k.len_min = 576;
      k.len_max = 576;
      k.max_bursts = 8;
      k.b2b_percent = 60;
      k.load = 0.85;
      env.sf_len = 131072;
      env.bk.esn0_db = 7.0 + db(2.0);
      env.bk.gain_step_db = 0.0;
      env.bk.strong_mask = 16'h5555;  // even carriers 10 dB up, odd ones measured
      env.sb.measure_mask = 16'haaaa;
      env.sb.strict_bits = 1'b0;
      env.mem.aw_stall = 10;
      env.mem.w_stall = 10;
      env.mem.b_stall = 10;
      env.reset(8, 1'b1);
      plain_run(k, (frames > 0) ? frames : 2);
      measured = (env.sb.bits_measured > 0) ? real'(env.sb.errors_measured) / env.sb.bits_measured : 1.0;
      $display("BER at Eb/N0 7 dB: %0d errors in %0d bits, theory at 7 dB %.3e",
               env.sb.errors_measured, env.sb.bits_measured, qpsk_ber(7.0));
      env.figure("top_ber_qpsk_ebn0_7db", measured, $sformatf("%.3e", bound));
      if (env.sb.bits_measured < 50000) env.error("fewer than 50,000 bits measured");
      if (measured > bound) env.error($sformatf("BER %.3e above %.3e", measured, bound));
    endtask

    task automatic detect();
      plan_knobs k = all_carriers();
      real pd;
      k.periods = '{20.0, 32.0};
      k.alternate = 1'b1;
      k.rolloff = 0;
      k.uw_len_code = 2;
      k.len_min = 96;
      k.len_max = 96;
      k.max_bursts = 40;
      k.b2b_percent = 100;
      k.load = 0.95;
      k.ap_min = 16;
      k.ap_max = 16;
      k.no_signal_percent = 60;
      env.sf_len = 65536;
      env.bk.esn0_db = 2.0;
      env.bk.gain_step_db = 0.0;
      env.bk.strong_mask = 0;
      env.sb.strict_bits = 1'b0;
      env.sb.check_est = 1'b0;
      env.reset(8, 1'b1);
      begin
        plan_gen g = new(k, env.sf_len);
        plan_bank b = g.make(env.uw);
        int n_frames = (frames > 0) ? frames : 9;
        env.program_common();
        env.start_plan(b, n_frames);
        // Signal or noise decides the outcome statistically here
        for (int c = 0; c < 16; c++) begin
          foreach (env.pred.expected[c][i]) begin
            if (env.pred.expected[c][i].allowed == OK_DETECTED || env.pred.expected[c][i].allowed == OK_MISSED)
              env.pred.expected[c][i].allowed = OK_DETECTED | OK_MISSED;
          end
        end
        $display("plan: %0d entries, %0d tickets over %0d superframes", b.entries.size(),
                 env.pred.total_expected(), n_frames);
        env.stop_at_frame(n_frames);
        env.wait_idle();
        env.sb.final_check(1'b1);
      end
      pd = (env.sb.n_present > 0) ? real'(env.sb.n_detected_present) / env.sb.n_present : 0.0;
      $display("detected %0d of %0d bursts; %0d false detections in %0d noise-only apertures",
               env.sb.n_detected_present, env.sb.n_present, env.sb.n_false, env.sb.n_noise);
      env.figure("top_detect_pd_esn0_2db", pd, ">=0.99");
      env.figure("top_detect_false",
                 env.sb.n_false * 2000.0 / ((env.sb.n_noise > 0) ? env.sb.n_noise : 1),
                 "<=2_per_2000");
      if (pd < 0.99) env.error($sformatf("detection probability %.4f", pd));
      if (env.sb.n_false * 2000.0 > 2.0 * env.sb.n_noise)
        env.error($sformatf("%0d false detections in %0d apertures", env.sb.n_false, env.sb.n_noise
                  ));
      if (env.sb.n_noise < 2000)
        env.error($sformatf("only %0d noise-only apertures, 2,000 needed", env.sb.n_noise));
    endtask

    task automatic phase();
      plan_knobs k = all_carriers();
      real rms;
      k.periods = '{32.0, 64.0};
      k.modulation = 1;
      k.uw_len_code = 2;
      k.len_min = 576;
      k.len_max = 576;
      k.max_bursts = 3;
      k.nco_random = 1'b0;
      env.bk.esn0_db = 10.0;
      env.bk.gain_step_db = 0.0;
      env.bk.strong_mask = 0;
      env.sb.strict_bits = 1'b0;
      env.reset(8, 1'b1);
      plain_run(k, (frames > 0) ? frames : 2);
      env.sb.fit_estimates();
      // Phase of the UW estimate at the UW centre, after each carrier's constant
      begin
        real sum = 0.0;
        int  n = 0;
        for (int c = 0; c < 16; c++) begin
          real sc = 0.0;
          real ss = 0.0;
          real constant;
          foreach (env.mon.items[i]) begin
            rec_item   r = env.mon.items[i];
            exp_record x;
            if (r.carrier != c || r.status != 0) continue;
            x = env.pred.expected[c][r.seq];
            sc += $cos(TWO_PI * (r.phase - x.burst.phase0));
            ss += $sin(TWO_PI * (r.phase - x.burst.phase0));
          end
          constant = $atan2(ss, sc) / TWO_PI;
          foreach (env.mon.items[i]) begin
            rec_item r = env.mon.items[i];
            exp_record x;
            real centre;
            real err;
            if (r.carrier != c || r.status != 0) continue;
            x = env.pred.expected[c][r.seq];
            centre = (x.burst.uw_len - 1) / 2.0;
            err = wrap_half(r.phase + r.freq * centre - constant - x.burst.phase_at(centre));
            sum += (err * 360.0) ** 2;
            n++;
          end
        end
        rms = (n > 0) ? $sqrt(sum / n) : 999.0;
        env.figure("top_phase_uw_rms_deg_esn0_10db", rms, "<=3");
        if (rms > 3.0) env.error($sformatf("phase error %.2f degrees RMS", rms));
        if (env.sb.slip_bursts != 0) env.error("cycle slips");
        $display("BER at Es/N0 10 dB: %0d errors in %0d bits", env.sb.bit_errors,
                 env.sb.bits_total);
      end
    endtask

    // Loaded plans: full-range carriers and 64-symbol carriers side by side
    task automatic power();
      plan_knobs k = new();
      plan_bank b = new();
      plan_gen g;
      int full[$] = '{0, 2, 4, 6, 10, 12, 14};
      int short_only[$] = '{1, 3, 5, 7, 9, 11, 13, 15};
      real worst_full = 0.0;
      real worst_short = 0.0;
      real mean_full = 0.0;
      real mean_short = 0.0;
      env.sf_len = (frames > 0) ? frames * 65536 : 524288;
      env.sb.strict_bits = 1'b0;
      env.bk.esn0_db = 14.0;
      env.bk.strong_mask = 0;
      k.carriers = '{0, 1, 2, 3, 4, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15};
      k.periods = '{20.0, 32.0};
      k.alternate = 1'b1;
      k.rolloff = 0;
      g = new(k, env.sf_len);
      g.settings(b);
      // Both ends of the length and aperture ranges appear
      foreach (full[i])
        g.loaded(b, full[i], 64, 4096, 0.25, env.uw, (i == 0) ? 4096 : (i == 1) ? 64 : 0);
      b.per_carrier[full[0]][0].aperture = 16;
      b.per_carrier[full[1]][0].aperture = 0;
      foreach (short_only[i]) g.loaded(b, short_only[i], 64, 64, 0.25, env.uw);
      b.build();
      env.reset(8, 1'b1);
      env.program_common();
      env.start_plan(b, 1);
      $display("plan: %0d entries, %0d tickets over one superframe of %0d clocks",
               b.entries.size(), env.pred.total_expected(), env.sf_len);
      // Active cycles of the superframe's bursts, up to the last fall of an
      // active bit after the stop, against the superframe's length
      env.wait_time(env.t_sf(0));
      env.counting = 1'b1;
      env.stop_at_frame(1);
      while (env.top.carrier_active !== '0 && env.top.now < env.t_sf(
          1
      ) + env.sf_len / 4)
        @(posedge env.top.clk);
      env.counting = 1'b0;
      if (env.top.carrier_active !== '0)
        env.error("active bits still high a quarter superframe after the stop");
      env.wait_idle();
      env.sb.final_check(1'b1);
      for (int c = 0; c < 16; c++) begin
        real f = real'(env.active_cycles[c]) / env.sf_len;
        bit  is_full = 1'b0;
        int  shortest = 4096;
        int  longest = 0;
        foreach (full[i]) if (full[i] == c) is_full = 1'b1;
        if (c == 8) continue;
        foreach (b.per_carrier[c][i]) begin
          if (b.per_carrier[c][i].length < shortest) shortest = b.per_carrier[c][i].length;
          if (b.per_carrier[c][i].length > longest) longest = b.per_carrier[c][i].length;
        end
        $display(
            "carrier %0d: %.2f Msym/s, %0d bursts of %0d to %0d symbols, load %.2f%%, active %0d cycles, %.2f%% of the superframe",
            c, b.cfg[c].rs_hz() / 1.0e6, b.per_carrier[c].size(), shortest, longest,
            100.0 * load_of(b, c), env.active_cycles[c], 100.0 * f);
        if (is_full) begin
          if (f > worst_full) worst_full = f;
          mean_full += f / full.size();
        end else begin
          if (f > worst_short) worst_short = f;
          mean_short += f / short_only.size();
        end
      end
      env.figure("top_power_active_max", worst_full, "<=0.35");
      env.figure("top_power_active_mean", mean_full, "-");
      env.figure("top_power_active_64sym_max", worst_short, "-");
      env.figure("top_power_active_64sym_mean", mean_short, "-");
      if (worst_full > 0.35)
        env.error($sformatf("active bit high on %.1f%% of cycles", 100.0 * worst_full));
    endtask

    function real load_of(plan_bank b, int c);
      real sum = 0.0;
      foreach (b.per_carrier[c][i]) sum += b.per_carrier[c][i].length * b.cfg[c].period();
      return sum / env.sf_len;
    endfunction

    virtual task automatic run();
      case (name)
        "smoke": smoke();
        "reset": reset_test();
        "quiesce": quiesce();
        "miss": misses();
        "axi_drop": axi_drop();
        "plan_switch": plan_switch();
        "ber": ber();
        "detect": detect();
        "phase": phase();
        "power": power();
        "b2b": corner("b2b");
        "edge": corner("edge");
        "walk": corner("walk");
        default: env.error({"unknown test ", name});
      endcase
    endtask
  endclass

  `include "sd_top_lane_tests.svh"
  `include "sd_top_feature_tests.svh"
endpackage
