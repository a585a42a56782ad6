// Unit testbench of the matched filter and timing loop.
module tb;
  import sd_pkg::*;
  import tb_mf_pkg::*;

  localparam int LANE = 1;
  localparam int CENTRE_DELAY = 17;  // loop ordinal k interpolates between inputs k-17 and k-18
  localparam real FRAC_SCALE = 65536.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  tune_item_t item;
  burst_desc_t desc;
  logic [LANE_CHANNELS-1:0] active;
  tcorr_t tcorr;
  mf_item_t out_item;
  logic late_corr;

  sd_mf u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_item     (item),
      .i_desc     (desc),
      .i_active   (active),
      .i_tcorr    (tcorr),
      .o_item     (out_item),
      .o_late_corr(late_corr)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  typedef struct {
    int due;
    int ch;
    int index;
  } corr_job_t;

  carrier_plan plans[LANE_CHANNELS];
  string scenario;
  int phase;
  int cycle;
  int errors;
  int watchdog;
  int fd_in;
  int fd_out;
  int fd_inst;
  int fd_plan;
  bit block_mode;
  int current;
  bit reset_pending;
  int reset_at;

  corr_job_t corr_jobs[$];
  int late_sent[$];  // cycles of corrections that must be discarded

  int loop_count[LANE_CHANNELS];
  int strobe_k[LANE_CHANNELS][$];
  real last_on_inst[LANE_CHANNELS];
  sym_num_t last_on_sym[LANE_CHANNELS];
  sym_num_t strobe_next_sym[LANE_CHANNELS];  // on-time strobes since reset
  bit have_on[LANE_CHANNELS];
  bit out_seen[LANE_CHANNELS];
  bit out_last_mid[LANE_CHANNELS];
  sym_num_t out_last_sym[LANE_CHANNELS];
  int cur_burst[LANE_CHANNELS];
  int on_count[LANE_CHANNELS];
  bit cold_wait[LANE_CHANNELS];
  int open_queue[LANE_CHANNELS][$];

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // SCENARIOS
  // ---------------------------------------------------------------------------
  function automatic carrier_plan single(int ch, real sps, rolloff_t rolloff, real amp, real tau,
                                         int symbols, int corr_at, real corr_error, bit corr_late,
                                         int payload);
    carrier_plan p;
    burst_plan   b;
    p = new(ch, LANE, sps, rolloff, amp);
    p.length = $rtoi(real'(symbols) * p.sps);
    b = p.add_burst(0, 1'b1, tau, seq_t'($urandom));
    b.sym_from = -real'(PRE_SYMBOLS) * p.sps;
    b.sym_to = real'(p.length) + real'(SPAN) * p.sps;
    b.corr_at = corr_at;
    b.corr_error = corr_error;
    b.corr_late = corr_late;
    b.payload_rel = payload;
    return p;
  endfunction

  // Bursts back to back: the next opening lies inside the previous payload
  function automatic carrier_plan chain(int ch, real sps, rolloff_t rolloff, real amp, int count,
                                        int payload, int lead, real tau_seed, int open_shift);
    carrier_plan p;
    real symbol_to;
    int open_at;
    p = new(ch, LANE, sps, rolloff, amp);
    open_at = 0;
    for (int i = 0; i < count; i++) begin
      burst_plan b;
      real tau;
      tau = (i == 0) ? tau_seed : ($urandom_range(0, 800) / 1000.0 - 0.4);
      b = p.add_burst(open_at, i == 0, tau, seq_t'($urandom));
      b.sym_from = (i == 0) ? -real'(PRE_SYMBOLS) * p.sps : symbol_to;
      symbol_to = b.base + (real'(payload) + 0.5) * p.sps;
      b.sym_to = symbol_to;
      b.corr_at = 88 + $urandom_range(0, 8);
      b.corr_error = ($urandom_range(0, 100) / 1000.0 - 0.05);
      b.payload_rel = payload;
      open_at = $rtoi(symbol_to - real'(lead) * p.sps) + open_shift;
    end
    p.bursts[count-1].sym_to = symbol_to + 200.0 * p.sps;
    p.length = $rtoi(symbol_to + 150.0 * p.sps);
    return p;
  endfunction

  function automatic void build_phase();
    rolloff_t roll;
    int roll_arg;
    int kp_arg;
    int ki_arg;
    real resp_sps[8] = '{2.5, 3.1, 3.9, 4.9, 2.77, 3.43, 4.21, 4.63};
    foreach (plans[c]) plans[c] = null;
    if (!$value$plusargs("rolloff=%d", roll_arg)) roll_arg = 2;
    if (!$value$plusargs("kp=%d", kp_arg)) kp_arg = -1;
    if (!$value$plusargs("ki=%d", ki_arg)) ki_arg = -1;
    roll = rolloff_t'(roll_arg);
    block_mode = 1'b0;
    case (scenario)
      "resp": begin
        for (int c = 0; c < LANE_CHANNELS; c++) begin
          plans[c] = single(
              c,
              resp_sps[c],
              roll,
              3000.0 + 800.0 * c,
              $urandom_range(
                  0, 1000
              ) / 1000.0 - 0.5,
              1400,
              -1,
              0.0,
              0,
              0
          );
        end
      end
      "gardner": begin
        plans[0] = single(0, 2.5, ROLLOFF_20, 6000.0, 0.30, 900, 84, 0.06, 0, 700);
        plans[1] = single(1, 3.3, ROLLOFF_25, 6000.0, -0.35, 900, 84, -0.08, 0, 700);
        plans[2] = single(2, 4.1, ROLLOFF_35, 6000.0, 0.45, 900, 84, 0.0, 0, 700);
        plans[3] = single(3, 4.9, ROLLOFF_20, 6000.0, -0.20, 900, 84, 0.06, 0, 700);
        plans[6] = single(6, 2.9, ROLLOFF_35, 6000.0, 0.10, 900, 90, -0.10, 0, 700);
      end
      "late": begin
        plans[0] = chain(0, 3.0, ROLLOFF_25, 6000.0, 2, 300, 24, 0.25, 0);
        plans[0].bursts[0].corr_late = 1'b1;
        plans[4] = single(4, 4.4, ROLLOFF_35, 6000.0, -0.15, 500, 84, 0.05, 0, 350);
        plans[5] = single(5, 2.6, ROLLOFF_20, 6000.0, 0.4, 500, 84, 0.0, 1, 350);
      end
      "level": begin
        // three levels 10 dB apart at two rates, transmit clock 100 ppm off the plan
        real levels[3] = '{200.0 * $sqrt(10.0), 2000.0, 2000.0 * $sqrt(10.0)};
        for (int i = 0; i < 3; i++) begin
          plans[i] = single(i, 2.6, ROLLOFF_20, levels[i], $urandom_range(0, 1000) / 1000.0 - 0.5,
                            4200, 84, 0.12, 0, 4050);
          plans[i].sps_tx = plans[i].sps * 1.0001;
          plans[i].kp = 4;
          plans[i].ki = 13;
          plans[4+i] = single(4 + i, 4.4, ROLLOFF_35, levels[i],
                              $urandom_range(0, 1000) / 1000.0 - 0.5, 4200, 84, -0.12, 0, 4050);
          plans[4+i].sps_tx = plans[4+i].sps * 0.9999;
          plans[4+i].kp = 4;
          plans[4+i].ki = 13;
        end
      end
      "two_rates": begin
        plans[2] = single(2, 2.6, ROLLOFF_25, 6000.0, 0.2, 800, 88, 0.06, 0, 600);
        plans[5] = single(5, 4.7, ROLLOFF_35, 6000.0, -0.4, 800, 88, -0.06, 0, 600);
      end
      "b2b": begin
        plans[3] = chain(3, 3.7, ROLLOFF_35, 6000.0, 4, 340, 24, 0.2, 0);
        plans[6] = chain(6, 2.55, ROLLOFF_20, 6000.0, 3, 360, 30, -0.3, 0);
      end
      "blocks": begin
        block_mode = 1'b1;
        plans[0]   = chain(0, 2.7, ROLLOFF_25, 6000.0, 3, 340, 24, 0.1, 3);
        plans[1]   = chain(1, 4.8, ROLLOFF_35, 6000.0, 3, 340, 24, -0.2, 5);
        plans[2]   = chain(2, 3.5, ROLLOFF_20, 6000.0, 3, 340, 24, 0.35, 1);
        plans[7]   = chain(7, 4.1, ROLLOFF_25, 6000.0, 3, 340, 24, -0.45, 2);
      end
      "warm": begin
        plans[1] = chain(1, 3.2, ROLLOFF_25, 6000.0, 2, 500, 200, 0.3, 0);
        plans[1].bursts[1].corr_at = -1;
        plans[4] = chain(4, 4.3, ROLLOFF_35, 6000.0, 2, 500, 150, -0.25, 0);
        plans[4].bursts[1].corr_at = -1;
      end
      "reset": begin
        if (phase == 0) begin
          plans[0] = single(0, 2.5, ROLLOFF_20, 6000.0, 0.30, 900, 84, 0.15, 0, 700);
          plans[2] = single(2, 4.1, ROLLOFF_35, 6000.0, 0.45, 900, 84, 0.0, 0, 700);
          plans[5] = single(5, 3.3, ROLLOFF_25, 6000.0, -0.35, 900, 84, -0.12, 0, 700);
        end else begin
          plans[0] = single(0, 3.6, ROLLOFF_35, 6000.0, -0.25, 600, 84, 0.06, 0, 450);
          plans[2] = single(2, 2.8, ROLLOFF_25, 6000.0, 0.15, 600, 84, -0.06, 0, 450);
          plans[7] = single(7, 4.5, ROLLOFF_20, 6000.0, 0.4, 600, 84, 0.0, 0, 450);
        end
      end
      default: begin
        fail($sformatf("unknown scenario %s", scenario));
      end
    endcase
    foreach (plans[c]) begin
      if (plans[c] != null) begin
        if (kp_arg >= 0) plans[c].kp = kp_arg;
        if (ki_arg >= 0) plans[c].ki = ki_arg;
        plans[c].build();
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // DRIVER
  // ---------------------------------------------------------------------------
  function automatic bit all_sent();
    foreach (plans[c]) if (plans[c] != null && plans[c].sent < plans[c].length) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int pick_carrier();
    int candidates[$];
    foreach (plans[c])
    if (plans[c] != null && plans[c].sent < plans[c].length) candidates.push_back(c);
    if (candidates.size() == 0) return -1;
    if (block_mode) begin
      // round robin in fixed blocks
      for (int step = 1; step <= LANE_CHANNELS; step++) begin
        int c;
        c = (current + step) % LANE_CHANNELS;
        if (plans[c] != null && plans[c].sent < plans[c].length) return c;
      end
    end
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  task automatic drive_clock(bit force_send);
    tune_item_t next;
    burst_desc_t next_desc;
    tcorr_t next_corr;
    next = '0;
    next_desc = desc;
    next_corr = '0;

    if (force_send || $urandom_range(0, 99) < 88) begin
      if (current < 0 || plans[current] == null || plans[current].block_left == 0
          || plans[current].sent >= plans[current].length) begin
        current = pick_carrier();
        if (current >= 0)
          plans[current].block_left = block_mode ? (8 >> (current % 4)) : $urandom_range(1, 8);
      end
      if (current >= 0) begin
        carrier_plan p;
        int b;
        p = plans[current];
        next.valid = 1'b1;
        next.carrier = p.carrier;
        next.data = p.sample(p.sent);
        b = p.burst_at(p.sent);
        if (b >= 0 && p.bursts[b].open_at == p.sent) begin
          next.open = 1'b1;
          next.cold = p.bursts[b].cold;
          next_desc = p.bursts[b].desc;
          open_queue[current].push_back(b);
          if (p.bursts[b].cold) begin
            active[current] <= 1'b1;
            cold_wait[current] = 1'b1;
          end
        end
        $fdisplay(fd_in, "%0d %0d %0d %0d %0d", phase, current, p.sent, int'(next.data.re),
                  int'(next.data.im));
        p.sent++;
        p.block_left--;
      end
    end

    if (corr_jobs.size() > 0 && corr_jobs[0].due <= cycle) begin
      corr_job_t job;
      job = corr_jobs.pop_front();
      next_corr = make_correction(job.ch, job.index);
    end

    item  <= next;
    desc  <= next_desc;
    tcorr <= next_corr;
  endtask

  // The step an ideal estimator would send, plus the burst's deliberate error
  function automatic tcorr_t make_correction(int ch, int index);
    carrier_plan p;
    burst_plan b;
    tcorr_t t;
    real d;
    real r;
    real step;
    p = plans[ch];
    b = p.bursts[index];
    d = (last_on_inst[ch] - b.base) / p.sps_tx;
    r = d - $floor(d + 0.5);
    step = -r + b.corr_error;
    if (step > 0.5) step = 0.5;
    if (step < -0.5) step = -0.5;
    t = '0;
    t.valid = 1'b1;
    t.carrier = p.carrier;
    t.ticket = b.ticket;
    t.step = 16'($rtoi(step * 32768.0 + (step >= 0.0 ? 0.5 : -0.5)));
    if (b.corr_late) t.payload_end = out_last_sym[ch] - 16'd4;
    else t.payload_end = b.open_sym + sym_num_t'(b.payload_rel);
    if (!b.corr_late && $signed(t.payload_end - last_on_sym[ch]) < 20) begin
      fail($sformatf("carrier %0d burst %0d: payload end too close for a clean test", ch, index));
    end
    b.corr_sent = 1'b1;
    b.corr_cycle = cycle;
    b.step = t.step;
    b.payload_end = t.payload_end;
    if (b.corr_late) late_sent.push_back(cycle);
    return t;
  endfunction

  // ---------------------------------------------------------------------------
  // MONITORS
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // instants reported by the NCO, numbered as the specification numbers
  // symbols (on-time items from 0 after reset, mid items as the on-time item
  // before them)
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (strobe_next_sym[c]) strobe_next_sym[c] = '0;
    end else begin
      if (u_dut.u_loop.o_strobe.valid) begin
        int c;
        int k;
        real inst;
        sym_num_t sym;
        c = int'(u_dut.u_loop.o_strobe.meta.carrier[LANE_CH_W-1:0]);
        sym = u_dut.u_loop.o_strobe.meta.mid ? strobe_next_sym[c] - 1'b1 : strobe_next_sym[c];
        if (u_dut.u_loop.o_strobe.meta.sym_low != sym[sd_mf_pkg::SYM_LOW_W-1:0])
          fail($sformatf("carrier %0d: strobe for symbol %0d carries low bits %0d", c, sym,
                         u_dut.u_loop.o_strobe.meta.sym_low));
        if (strobe_k[c].size() == 0) fail("strobe without a recorded sample");
        else begin
          k = strobe_k[c].pop_front();
          inst = real'(k - CENTRE_DELAY) - real'(u_dut.u_loop.o_strobe.frac) / FRAC_SCALE;
          $fdisplay(fd_inst, "%0d %0d %0d %0d %0d %0d", phase, c, k,
                    int'(u_dut.u_loop.o_strobe.frac), u_dut.u_loop.o_strobe.meta.mid, int'(sym));
          if (!u_dut.u_loop.o_strobe.meta.mid) begin
            last_on_inst[c] = inst;
            last_on_sym[c] = sym;
            have_on[c] = 1'b1;
            strobe_next_sym[c] = sym + 1'b1;
          end
        end
      end
      if (u_dut.u_loop.take) begin
        int c;
        c = int'(u_dut.u_loop.ch);
        if (u_dut.u_loop.fire) strobe_k[c].push_back(loop_count[c]);
        loop_count[c]++;
      end
    end
  end

  // output stream
  always @(posedge clk) begin
    if (rst_n && out_item.valid) begin
      int c;
      carrier_plan p;
      c = int'(out_item.carrier[LANE_CH_W-1:0]);
      p = plans[c];
      $fdisplay(fd_out, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", phase, c, out_item.mid,
                int'(out_item.sym), out_item.open, out_item.cold, out_item.seam,
                int'(out_item.ticket), int'(out_item.data.re), int'(out_item.data.im));
      if (p == null) fail($sformatf("output for idle carrier %0d", c));
      if (out_item.carrier[CARRIER_W-1] != 1'(LANE)) fail("output carrier outside the lane");

      // alternation and numbering
      if (!out_seen[c]) begin
        if (out_item.mid || out_item.sym != '0)
          fail($sformatf("carrier %0d first item mid %0d sym %0d", c, out_item.mid, out_item.sym));
      end else if (out_item.mid == out_last_mid[c]) begin
        fail($sformatf("carrier %0d: two %s items in a row", c, out_item.mid ? "mid" : "on-time"));
      end else if (!out_item.mid && out_item.sym != out_last_sym[c] + 1'b1) begin
        fail($sformatf("carrier %0d: symbol %0d after %0d", c, out_item.sym, out_last_sym[c]));
      end else if (out_item.mid && out_item.sym != out_last_sym[c]) begin
        fail($sformatf("carrier %0d: mid symbol %0d after %0d", c, out_item.sym, out_last_sym[c]));
      end
      out_seen[c] = 1'b1;
      out_last_mid[c] = out_item.mid;
      out_last_sym[c] = out_item.sym;

      // opening marker
      if (cold_wait[c] && !out_item.open)
        fail($sformatf("carrier %0d: output ahead of its cold opening", c));
      if (out_item.open) begin
        if (open_queue[c].size() == 0) fail($sformatf("carrier %0d: unexpected opening flag", c));
        else begin
          int b;
          b = open_queue[c].pop_front();
          if (out_item.cold != p.bursts[b].cold) fail($sformatf("carrier %0d: cold flag wrong", c));
          if (out_item.cold && out_item.mid)
            fail($sformatf("carrier %0d: cold opening on a mid item", c));
          p.bursts[b].opened = 1'b1;
          p.bursts[b].open_sym = out_item.mid ? out_item.sym + 1'b1 : out_item.sym;
          cur_burst[c] = b;
          on_count[c] = out_item.mid ? -1 : 0;
          cold_wait[c] = 1'b0;
        end
      end else if (!out_item.mid) begin
        on_count[c]++;
      end
      if (!out_item.open && out_item.cold) fail("cold without open");

      // correction leaves a while after the symbol it waits for
      if (!out_item.mid && cur_burst[c] >= 0) begin
        burst_plan b;
        b = p.bursts[cur_burst[c]];
        if (b.corr_at >= 0 && on_count[c] == b.corr_at && !b.corr_sent) begin
          corr_job_t job;
          job.due = cycle + $urandom_range(0, 12);
          job.ch = c;
          job.index = cur_burst[c];
          corr_jobs.push_back(job);
        end
      end

      // seam
      if (out_item.seam) begin
        bit found;
        found = 1'b0;
        if (out_item.mid) fail("seam on a mid item");
        foreach (p.bursts[i]) begin
          if (p.bursts[i].corr_sent && p.bursts[i].ticket == out_item.ticket) begin
            found = 1'b1;
            p.bursts[i].seams++;
            p.bursts[i].seam_sym = out_item.sym;
            if (p.bursts[i].corr_late) fail($sformatf("carrier %0d: late correction applied", c));
            if ($signed(out_item.sym - p.bursts[i].payload_end) > 0) begin
              fail($sformatf(
                   "carrier %0d: seam at %0d after payload end %0d",
                   c,
                   out_item.sym,
                   p.bursts[i].payload_end
                   ));
            end
          end
        end
        if (!found)
          fail($sformatf("carrier %0d: seam with unknown ticket %0d", c, out_item.ticket));
      end else if (out_item.ticket != '0) begin
        fail("ticket without seam");
      end
    end
  end

  // discarded corrections
  always @(posedge clk) begin
    if (rst_n && late_corr) begin
      if (late_sent.size() == 0) fail("unexpected late correction pulse");
      else begin
        int sent;
        sent = late_sent.pop_front();
        if (cycle - sent < 2 || cycle - sent > 3)
          fail($sformatf("late pulse %0d cycles after the correction", cycle - sent));
        foreach (plans[c]) begin
          if (plans[c] != null) begin
            foreach (plans[c].bursts[i]) begin
              if (plans[c].bursts[i].corr_late && plans[c].bursts[i].corr_cycle == sent) begin
                plans[c].bursts[i].late_pulses++;
              end
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PHASES
  // ---------------------------------------------------------------------------
  function automatic void clear_tracking();
    corr_jobs.delete();
    late_sent.delete();
    foreach (loop_count[c]) begin
      loop_count[c] = 0;
      strobe_k[c].delete();
      have_on[c]   = 1'b0;
      out_seen[c]  = 1'b0;
      cur_burst[c] = -1;
      on_count[c]  = 0;
      cold_wait[c] = 1'b0;
      open_queue[c].delete();
    end
    current = -1;
  endfunction

  function automatic void final_checks();
    foreach (plans[c]) begin
      if (plans[c] == null) continue;
      $fdisplay(fd_plan, "carrier %0d %0d %0d %0d %0d %.3f %0d %0d %0d %.12f", phase, c,
                int'(plans[c].carrier), plans[c].sym_inc, int'(plans[c].rolloff), plans[c].amp,
                plans[c].kp, plans[c].ki, plans[c].sent, plans[c].sps_tx);
      foreach (plans[c].bursts[i]) begin
        burst_plan b;
        b = plans[c].bursts[i];
        $fdisplay(fd_plan,
                  "burst %0d %0d %0d %0d %0d %.9f %.9f %.9f %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                  phase, c, i, b.open_at, b.cold, b.base, b.sym_from, b.sym_to, int'(b.ticket),
                  b.opened, b.corr_sent, int'(b.step), int'(b.payload_end), b.corr_late, b.seams,
                  int'(b.seam_sym), int'(b.open_sym));
        if (b.open_at < plans[c].sent && !b.opened)
          fail($sformatf("carrier %0d burst %0d never opened", c, i));
        // a correction cut short by the reset may not have reached its strobe
        if (b.corr_sent && !b.corr_late && (b.seams > 1 || (b.seams == 0 && reset_at < 0))) begin
          fail($sformatf("carrier %0d burst %0d: %0d seams", c, i, b.seams));
        end
        if (b.corr_sent && b.corr_late && (b.seams != 0 || b.late_pulses != 1)) begin
          fail($sformatf(
               "carrier %0d burst %0d: late correction, %0d seams, %0d pulses",
               c,
               i,
               b.seams,
               b.late_pulses
               ));
        end
        if (b.corr_at >= 0 && !b.corr_sent && b.opened && reset_at < 0) begin
          fail($sformatf("carrier %0d burst %0d: correction never sent", c, i));
        end
      end
    end
    if (late_sent.size() != 0) fail("late correction without a pulse");
  endfunction

  task automatic run_until_sent(int stop_cycle);
    while (!all_sent() && cycle < stop_cycle) begin
      @(posedge clk);
      drive_clock(1'b0);
    end
  endtask

  task automatic drain();
    @(posedge clk);
    item  <= '0;
    tcorr <= '0;
    repeat (300) begin
      @(posedge clk);
      if (corr_jobs.size() > 0) drive_clock(1'b0);
      else tcorr <= '0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    int total;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "resp";
    errors = 0;
    cycle = 0;
    phase = 0;
    reset_at = -1;
    fd_in = $fopen("inputs.txt", "w");
    fd_out = $fopen("outputs.txt", "w");
    fd_inst = $fopen("instants.txt", "w");
    fd_plan = $fopen("plan.txt", "w");
    $fdisplay(fd_plan, "scenario %s", scenario);
    item   = '0;
    desc   = '0;
    tcorr  = '0;
    active = '0;
    clear_tracking();
    build_phase();
    total = 0;
    foreach (plans[c]) if (plans[c] != null) total += plans[c].length;
    watchdog = 2 * total + 20000;
    if (scenario == "reset") watchdog += 20000;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    if (scenario == "reset") begin
      // reset in mid-traffic, while loops track and corrections are pending
      reset_at = 2600;
      run_until_sent(reset_at);
      rst_n  <= 1'b0;
      item   <= '0;
      tcorr  <= '0;
      active <= '0;
      final_checks();
      repeat (3) @(posedge clk);
      phase = 1;
      $fdisplay(fd_plan, "reset %0d", cycle);
      clear_tracking();
      build_phase();
      reset_at = -1;
      // the first item after reset is a cold opening in the first clock
      rst_n <= 1'b1;
      current = 0;
      plans[0].block_left = 8;
      drive_clock(1'b1);
    end
    run_until_sent(watchdog);
    drain();
    final_checks();

    $fclose(fd_in);
    $fclose(fd_out);
    $fclose(fd_inst);
    $fclose(fd_plan);
    if (errors == 0) $display("TEST PASSED %s (%0d cycles)", scenario, cycle);
    else $display("TEST FAILED %s: %0d errors", scenario, errors);
    $finish;
  end

endmodule
