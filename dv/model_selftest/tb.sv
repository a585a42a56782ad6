`timescale 1ns / 1ps

module tb;
  import sd_pkg::*;
  import sd_model_pkg::*;
  import sd_tb_env_pkg::*;

  int errors = 0;
  string test_name;

  task automatic fail(string msg);
    errors++;
    $display("ERROR: %s", msg);
  endtask

  // CONSTELLATIONS
  task automatic check_constellations();
    real re;
    real im;
    int d0;
    int d1;
    int d2;
    int k_of[8];
    int expected_k[8] = '{0, 1, 3, 2, 7, 6, 4, 5};
    // QPSK Gray points
    for (int b = 0; b < 4; b++) begin
      map_symbol(1, b >> 1, b & 1, 0, 0, re, im);
      if (fabs(
              re - (1 - 2 * (b >> 1)) * SQRT_HALF
          ) > 1e-12 || fabs(
              im - (1 - 2 * (b & 1)) * SQRT_HALF
          ) > 1e-12)
        fail($sformatf("QPSK bits %0d map to %f %f", b, re, im));
    end
    // 8PSK labels and the Gray property between neighbours
    for (int label = 0; label < 8; label++) begin
      real angle;
      map_symbol(2, (label >> 2) & 1, (label >> 1) & 1, label & 1, 0, re, im);
      angle = $atan2(im, re) / (PI / 4.0);
      k_of[label] = int'($floor(angle + 0.5 + 8.0)) % 8;
      if (k_of[label] != expected_k[label])
        fail($sformatf(
             "8PSK label %0d at k %0d, expected %0d", label, k_of[label], expected_k[label]));
      if (fabs(re * re + im * im - 1.0) > 1e-12) fail("8PSK point off the unit circle");
    end
    for (int a = 0; a < 8; a++) begin
      for (int b = 0; b < 8; b++) begin
        if ((k_of[a] - k_of[b] + 8) % 8 == 1 && $countones(a ^ b) != 1)
          fail($sformatf(
               "8PSK labels %0d and %0d are neighbours but differ in %0d bits",
               a,
               b,
               $countones(
                   a ^ b
               )
               ));
      end
    end
    // pi/2-BPSK rotates by a quarter turn per symbol
    for (int n = 0; n < 8; n++) begin
      map_symbol(0, 0, 0, 0, n, re, im);
      if (fabs(
              re - $cos(PI / 4.0 + n * PI / 2.0)
          ) > 1e-12 || fabs(
              im - $sin(PI / 4.0 + n * PI / 2.0)
          ) > 1e-12)
        fail($sformatf("pi/2-BPSK symbol %0d at %f %f", n, re, im));
    end
    // UW points
    for (int v = 0; v < 4; v++) begin
      uw_point(v, re, im);
      if (fabs(
              re - (1 - 2 * (v & 1)) * SQRT_HALF
          ) > 1e-12 || fabs(
              im - (1 - 2 * (v >> 1)) * SQRT_HALF
          ) > 1e-12)
        fail($sformatf("UW value %0d maps to %f %f", v, re, im));
    end
    // Decisions invert the maps
    for (int m = 0; m < 3; m++) begin
      int nb = bits_per_symbol(m);
      for (int n = 0; n < 4; n++) begin
        for (int label = 0; label < (1 << nb); label++) begin
          int b0 = (label >> (nb - 1)) & 1;
          int b1 = (nb > 1) ? (label >> (nb - 2)) & 1 : 0;
          int b2 = (nb > 2) ? label & 1 : 0;
          map_symbol(m, b0, b1, b2, n, re, im);
          decide(m, n, re * 0.9, im * 0.9, d0, d1, d2);
          if (d0 != b0 || d1 != b1 || d2 != b2)
            fail($sformatf(
                 "decision of modulation %0d label %0d gives %0d%0d%0d", m, label, d0, d1, d2));
        end
      end
    end
    $display("constellations checked");
  endtask

  // PULSE
  task automatic check_pulses();
    for (int r = 0; r < 3; r++) begin
      rrc_pulse p = pulse_bank::get(r);
      real energy = 0.0;
      real worst = 0.0;
      for (int i = -PULSE_SPAN * 64; i <= PULSE_SPAN * 64; i++) energy += p.at(i / 64.0) ** 2;
      energy /= 64.0;
      if (fabs(energy - 1.0) > 1e-3) fail($sformatf("roll-off %0d pulse energy %f", r, energy));
      // Nyquist: the pulse convolved with itself vanishes at other symbol instants
      for (int k = 1; k <= 4; k++) begin
        real acc = 0.0;
        for (int i = -PULSE_SPAN * 64; i <= PULSE_SPAN * 64; i++)
        acc += p.at(i / 64.0) * p.at(i / 64.0 - k);
        acc /= 64.0;
        if (fabs(acc) > worst) worst = fabs(acc);
      end
      if (worst > 3e-3) fail($sformatf("roll-off %0d pulse ISI %g", r, worst));
      $display("roll-off %0d: energy %.5f, largest ISI %.2e", r, energy, worst);
    end
  endtask

  // Composite of a burst list into arrays
  task automatic capture(signal_gen sig, longint t_base, int n, ref real re[], ref real im[]);
    int qi;
    int qq;
    re = new[n];
    im = new[n];
    for (int t = 0; t < n; t++) begin
      sig.sample(t_base + t, qi, qq);
      re[t] = qi;
      im[t] = qq;
    end
  endtask

  // NOISELESS COMPOSITE
  task automatic check_noiseless();
    plan_knobs k = new();
    plan_bank bank;
    burst_knobs bk = new();
    signal_gen sig = new(0.0);
    predictor pred = new(bk, sig);
    plan_gen gen;
    tx_burst b[$];
    uw_entry uw[8];
    real re[];
    real im[];
    longint t_end = 0;
    int total_bits = 0;
    int total_errors = 0;
    for (int u = 0; u < 8; u++) uw[u] = new(u % 3);
    for (int c = 0; c < 16; c++) if (c != 8) k.carriers.push_back(c);
    gen  = new(k, 65536);
    bank = new();
    gen.settings(bank);
    bk.strong_mask = 16'haaaa;
    bk.esn0_db = 20.0;
    foreach (k.carriers[i]) begin
      int c = k.carriers[i];
      tx_burst x = new();
      plan_entry e = new(c, 0, 160, i % 3, i % 8, 8);
      x.carrier = c;
      x.entry = e;
      x.cfg = bank.cfg[c];
      x.period = bank.cfg[c].period();
      x.uw_len = uw[e.uw].length();
      x.t_s = 2000.0 + 13.0 * i + PULSE_SPAN * x.period;
      pred.uw_table = uw;
      pred.draw(x);
      if (i == 3) x.walk_rate = 0.2 / x.payload_symbols();
      sig.add(x);
      b.push_back(x);
      if (longint'(x.t_last) + 2 > t_end) t_end = longint'(x.t_last) + 2;
    end
    capture(sig, 0, int'(t_end), re, im);
    foreach (b[i]) begin
      int nbits;
      int e = ideal_demod::bit_errors(re, im, 0, b[i], nbits);
      total_bits += nbits;
      total_errors += e;
      if (e != 0)
        fail($sformatf(
             "noiseless carrier %0d (period %.2f, modulation %0d): %0d bit errors",
             b[i].carrier,
             b[i].period,
             b[i].entry.modulation,
             e
             ));
    end
    if (sig.clipped != 0) fail($sformatf("%0d samples clipped", sig.clipped));
    $display("noiseless composite: 15 carriers, %0d bits, %0d errors, %0d samples", total_bits,
             total_errors, t_end);
  endtask

  // AWGN
  task automatic check_awgn();
    burst_knobs bk = new();
    signal_gen sig = new(24.0);
    predictor pred = new(bk, sig);
    carrier_setting s = new();
    uw_entry uw[8];
    tx_burst b[$];
    real re[];
    real im[];
    real ebn0 = 4.0;
    real theory = qpsk_ber(ebn0);
    real measured;
    real noise = 0.0;
    int nbits_all = 0;
    int errors_all = 0;
    longint t_end;
    for (int u = 0; u < 8; u++) uw[u] = new(2);
    pred.uw_table = uw;
    s.enable = 1'b1;
    s.set_period(20.0);
    s.set_nco_hz(350.0e3);
    s.rolloff = 0;
    bk.esn0_db = ebn0 + db(2.0);
    bk.gain_step_db = 0.0;
    for (int i = 0; i < 20; i++) begin
      tx_burst x = new();
      x.carrier = 3;
      x.entry = new(3, 0, 1024, 1, 0, 16);
      x.cfg = s;
      x.period = 20.0;
      x.uw_len = 64;
      x.t_s = 400.0 + i * 1100.0 * 20.0;
      pred.draw(x);
      sig.add(x);
      b.push_back(x);
      t_end = longint'(x.t_last) + 2;
    end
    // Noise power alone, before the first burst
    for (int t = 0; t < 200; t++) begin
      real r;
      real q;
      sig.sample_real(-100000 + t, r, q);
    end
    capture(sig, 0, int'(t_end), re, im);
    for (int t = 0; t < 200; t++) noise += re[t] ** 2 + im[t] ** 2;
    foreach (b[i]) begin
      int nbits;
      errors_all += ideal_demod::bit_errors(re, im, 0, b[i], nbits);
      nbits_all += nbits;
    end
    measured = real'(errors_all) / nbits_all;
    $display("AWGN QPSK at Eb/N0 %.1f dB: %0d errors in %0d bits, BER %.3e, theory %.3e", ebn0,
             errors_all, nbits_all, measured, theory);
    if (fabs(measured / theory - 1.0) > 0.15) fail("QPSK BER does not match theory");
    // Noise power over a long stretch without bursts
    noise = 0.0;
    for (int t = 0; t < 100000; t++) begin
      int qi;
      int qq;
      sig.sample(t_end + 1000 + t, qi, qq);
      noise += qi * qi + qq * qq;
    end
    noise /= 100000.0;
    $display("noise power %.2f LSB^2, set %.2f", noise, 24.0 * 24.0 + 1.0 / 6.0);
    if (fabs(noise / (24.0 * 24.0 + 1.0 / 6.0) - 1.0) > 0.02) fail("noise power off");
  endtask

  // PLAN GENERATOR
  // Rate draws always find legal NCO offsets, and loaded plans hit their load
  task automatic check_plans();
    uw_entry uw[8];
    int drawn = 0;
    for (int u = 0; u < 8; u++) uw[u] = new(u % 3);
    for (int trial = 0; trial < 300; trial++) begin
      plan_knobs k = new();
      plan_bank bank = new();
      plan_gen gen;
      bit used[16];
      for (int c = 0; c < 16; c++) if (c != 8) k.carriers.push_back(c);
      case (trial % 4)
        0: begin
          k.periods   = '{20.0, 32.0};
          k.alternate = 1'b1;
          k.rolloff   = 0;
        end
        1: k.nco_zero_even = 1'b1;
        2: k.periods = '{32.0, 64.0, 128.0, 320.0};
        default: ;
      endcase
      gen = new(k, 65536);
      gen.settings(bank);
      foreach (k.carriers[i]) used[k.carriers[i]] = 1'b1;
      if (!plan_gen::spectrally_clean(bank, used)) fail($sformatf("plan %0d not clean", trial));
      for (int c = 0; c < 16; c++) begin
        int unsigned w[6];
        if (!used[c]) continue;
        if (k.nco_zero_even && c % 2 == 0 && bank.cfg[c].nco_freq != 0)
          fail($sformatf("plan %0d: carrier %0d NCO not zero", trial, c));
        bank.cfg[c].words(w);
        if (w[2] < (20 << 16) || w[2] > (320 << 16))
          fail($sformatf("plan %0d: carrier %0d period %0d", trial, c, w[2]));
      end
      drawn++;
    end
    // 25% loaded carriers over the full length range and at 64 symbols
    for (int trial = 0; trial < 20; trial++) begin
      plan_knobs k = new();
      plan_bank  bank = new();
      plan_gen   gen;
      k.carriers = '{0, 1, 2, 3, 4, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15};
      k.periods = '{20.0, 32.0};
      k.alternate = 1'b1;
      k.rolloff = 0;
      gen = new(k, 524288);
      gen.settings(bank);
      foreach (k.carriers[i]) begin
        int  c = k.carriers[i];
        real sum = 0.0;
        int  end_prev = 0;
        if (c % 2 == 0) gen.loaded(bank, c, 64, 4096, 0.25, uw, (i == 0) ? 4096 : 0);
        else gen.loaded(bank, c, 64, 64, 0.25, uw);
        foreach (bank.per_carrier[c][j]) begin
          plan_entry e = bank.per_carrier[c][j];
          real p = bank.cfg[c].period();
          sum += e.length * p;
          if (e.length < 64 || e.length > 4096 || (c % 2 == 1 && e.length != 64))
            fail($sformatf("carrier %0d length %0d", c, e.length));
          if (e.length - uw[e.uw].length() < PAYLOAD_MIN) fail("payload rule broken");
          if (e.start < end_prev) fail($sformatf("carrier %0d entries overlap", c));
          if ((e.start - e.aperture - FILL_SYMBOLS) * p < OPEN_QUIET)
            fail($sformatf("carrier %0d opens in the quiet start", c));
          if ((e.start + e.length) * p > 524288.0) fail("burst past the superframe end");
          end_prev = e.start + e.length;
        end
        if (fabs(sum / 524288.0 - 0.25) > 0.0002)
          fail($sformatf("carrier %0d load %.5f", c, sum / 524288.0));
      end
      bank.build();
    end
    $display("plan generator: %0d rate and offset draws clean, loaded plans at 25%%", drawn);
  endtask

  // RECORD PREDICTION
  task automatic check_prediction();
    burst_knobs bk = new();
    signal_gen sig = new(24.0);
    predictor pred = new(bk, sig);
    plan_bank bank = new();
    uw_entry uw[8];
    int exp_c[$];
    int exp_seq[$];
    int exp_sf[$];
    int exp_entry[$];
    int exp_ok[$];
    for (int u = 0; u < 8; u++) uw[u] = new(2);
    uw[1] = new(0);
    pred.uw_table = uw;
    bank.cfg[2].enable = 1'b1;
    bank.cfg[2].set_period(64.0);
    bank.cfg[5].enable = 1'b0;
    bank.cfg[9].enable = 1'b1;
    bank.cfg[9].set_period(20.0);
    begin
      plan_entry e;
      e = new(2, 100, 128, 1, 0, 4);
      bank.add(e);
      e = new(2, 228, 96, 1, 1, 16);  // back to back
      bank.add(e);
      e = new(2, 300, 128, 1, 0, 0);  // starts before 324
      bank.add(e);
      e = new(2, 500, 80, 1, 0, 2);  // 16 payload symbols
      bank.add(e);
      e = new(2, 700, 64, 1, 1, 2);
      e.no_signal = 1'b1;
      bank.add(e);
      e = new(5, 100, 128, 1, 0, 4);  // disabled carrier
      bank.add(e);
      e = new(9, 3270, 200, 2, 0, 16);  // runs into the next superframe
      bank.add(e);
      e = new(9, 3280, 64, 2, 0, 0);  // starts after the superframe end
      bank.add(e);
      e = new(2, 900, 128, 1, 0, 17);  // aperture above 16
      bank.add(e);
      e = new(2, 950, 128, 3, 0, 2);  // reserved modulation
      bank.add(e);
      e = new(6, 980, 128, 1, 0, 2);  // carrier differs from its segment's
      bank.per_carrier[2].push_back(e);
    end
    bank.build();
    // Frames added one at a time continue the carriers' histories
    pred.add_frame(0, 17384.0, 65536, bank, 1);
    pred.schedule(1'b0);
    pred.add_frame(1, 17384.0 + 65536.0, 65536, bank, 1);
    pred.schedule(1'b0);
    // carrier, seq, superframe, entry, outcome
    exp_c = '{2, 2, 2, 2, 2, 9, 2, 2, 2, 2, 2, 9};
    exp_seq = '{0, 1, 2, 3, 4, 0, 5, 6, 7, 8, 9, 1};
    exp_sf = '{0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1};
    exp_entry = '{0, 1, 2, 3, 4, 9, 0, 1, 2, 3, 4, 9};
    exp_ok = '{
        OK_DETECTED,
        OK_DETECTED,
        OK_PLAN_CONFLICT,
        OK_PAYLOAD_RULE,
        OK_MISSED,
        OK_DETECTED,
        OK_DETECTED,
        OK_DETECTED,
        OK_PLAN_CONFLICT,
        OK_PAYLOAD_RULE,
        OK_MISSED,
        OK_DETECTED
    };
    foreach (exp_c[i]) begin
      int c = exp_c[i];
      int pos = -1;
      foreach (pred.expected[c][j]) if (pred.expected[c][j].seq == exp_seq[i]) pos = j;
      if (pos < 0) fail($sformatf("no prediction for carrier %0d seq %0d", c, exp_seq[i]));
      else begin
        exp_record r = pred.expected[c][pos];
        if (r.superframe != exp_sf[i] || r.entry != exp_entry[i] || r.allowed != exp_ok[i] || r.bank != 1)
          fail($sformatf(
               "predicted %s, expected sf %0d entry %0d %s",
               r.describe(),
               exp_sf[i],
               exp_entry[i],
               outcome_names(
                   exp_ok[i]
               )
               ));
      end
    end
    if (pred.expected[2].size() != 10 || pred.expected[9].size() != 2 || pred.expected[5].size() != 0)
      fail($sformatf(
           "ticket counts %0d %0d %0d",
           pred.expected[2].size(),
           pred.expected[9].size(),
           pred.expected[5].size()
           ));
    if (pred.plan_errors != 8) fail($sformatf("%0d plan errors, expected 8", pred.plan_errors));
    if (!pred.bursts[2][0].cold || pred.bursts[2][1].cold || !pred.bursts[9][0].cold)
      fail("cold openings");
    if (pred.ambiguous != 0) fail("ambiguous openings in a plan without setting changes");
    if (pred.bursts[2][0].t_open != 17384.0 + 76.0 * 64.0) fail("opening time of the first burst");
    if (pred.quiet_stop(0.0) != longint'(17384 + 76 * 64)) fail("quiet_stop");
    $display("record prediction checked: %0d tickets", pred.total_expected());
  endtask

  // SCOREBOARD AND RECORD DECODING
  // Ideal records and LLRs, encoded per the interface, pass; corrupted ones fail
  function automatic bit [63:0] field(int value, int width, int lsb);
    bit [63:0] mask = (64'd1 << width) - 1;
    return (64'(value) & mask) << lsb;
  endfunction

  task automatic write_ideal(axi_slave mem, rec_monitor mon, exp_record x, int slot,
                             ref int alloc[16], input int flip_bits, input int seq_offset,
                             input int next_offset, input int start_shift = 0);
    bit [63:0] w[4];
    int status;
    int reason = 0;
    int c = x.carrier;
    int bytes = 0;
    int size = mon.llr_size[c];
    tx_burst b = x.burst;
    int ofs = alloc[c];
    int next = alloc[c];
    if (x.allowed & OK_DETECTED) status = 0;
    else if (x.allowed & OK_MISSED) status = 1;
    else begin
      status = 2;
      for (int i = 2; i < 9; i++) if (x.allowed[i]) reason = i - 1;
    end
    if (status == 0) begin
      bytes = b.llr_bytes();
      next  = (ofs + ((bytes + 7) / 8) * 8) % size;
      for (int i = 0; i < b.llr_count(); i++) begin
        int bit_value = b.bits[i] ^ (i < flip_bits);
        int v = b.cfg.llr6 ? (bit_value ? -20 : 20) : (bit_value ? -5 : 5);
        int byte_ofs = b.cfg.llr6 ? i : i / 2;
        bit [31:0] addr = mon.llr_base[c] + (ofs + byte_ofs) % size;
        bit [63:0] word = mem.read_word(addr);
        if (b.cfg.llr6) word[8*addr[2:0]+:8] = 8'(v);
        else if (i % 2 == 0) word[8*addr[2:0]+:4] = 4'(v);
        else word[8*addr[2:0]+4+:4] = 4'(v);
        mem.mem[addr[31:3]] = word;
      end
    end
    w[0] = field(x.seq + seq_offset, 16, 0) | field(c, 4, 16) | field(status, 2, 20) |
        field(reason, 3, 22) | field(1, 1, 25) | field(x.superframe, 24, 40) |
        field(x.entry, 10, 30) | field(x.bank, 1, 29);
    if (status == 0) w[0] |= field(b.entry.modulation, 2, 26) | field(b.cfg.llr6, 1, 28);
    w[1] = field(status == 0 ? ofs : 0, 24, 0) | field(next + next_offset, 24, 24) |
        field(bytes, 16, 48);
    w[2] = 0;
    w[3] = 0;
    if (status == 0) begin
      real constant = 0.1 * c;
      w[2] = field(int'($floor(b.f_off * 65536.0 + 0.5)), 16, 0) |
          field(int'($floor(wrap_half(b.phase0 + constant) * 65536.0 + 0.5)), 16, 16) |
          field(int'($floor(b.tau * 32768.0 + 0.5)), 16, 32) |
          field(int'($floor(b.amp * 3.7 + 0.5)), 16, 48);
      w[3] = field(int'($floor(b.esn0_db * 256.0 + 0.5)), 16, 0) | field(16'hff00, 16, 16) |
          field(int'($floor(2.0 * (b.delta + b.tau) + 0.5)) + start_shift, 16, 32);
    end
    for (int i = 0; i < 4; i++) mem.mem[(mon.rec_base+32*slot+8*i)>>3] = w[i];
    alloc[c] = next;
  endtask

  task automatic check_scoreboard();
    burst_knobs bk = new();
    signal_gen sig = new(24.0);
    predictor pred = new(bk, sig);
    plan_knobs k = new();
    plan_gen g;
    plan_bank bank;
    uw_entry uw[8];
    axi_slave mem = new(null, null);
    scoreboard sb = new(pred);
    rec_monitor mon = new(null, mem, sb, null);
    int alloc[16];
    int slot = 0;
    int left;
    int pos[16];
    int errors_before;
    for (int u = 0; u < 8; u++) uw[u] = new(u % 3);
    pred.uw_table = uw;
    k.carriers = '{1, 4, 9, 13};
    k.periods = '{32.0, 64.0};
    k.len_min = 96;
    k.len_max = 600;
    k.max_bursts = 6;
    k.no_signal_percent = 20;
    k.payload_rule_percent = 20;
    k.conflict_percent = 20;
    k.llr6_random = 1'b1;
    g = new(k, 65536);
    bank = g.make(uw);
    bank.cfg[4].llr6 = 1'b0;
    pred.add_frame(0, 20000.0, 65536, bank, 1);
    pred.add_frame(1, 20000.0 + 65536.0, 65536, bank, 1);
    pred.schedule(1'b0);
    mon.rec_base = 32'h1000_0000;
    mon.rec_size = 16;
    for (int c = 0; c < 16; c++) begin
      mon.llr_base[c] = 32'h2000_0000 + c * 32'h10_0000;
      mon.llr_size[c] = (c == 9) ? 1024 : 32768;
      sb.llr_size[c]  = mon.llr_size[c];
    end
    sb.new_epoch();
    // Carriers in turn, records of each in order
    left = pred.total_expected();
    while (left > 0) begin
      for (int c = 0; c < 16; c++) begin
        rec_item r;
        if (pos[c] >= pred.expected[c].size()) continue;
        write_ideal(mem, mon, pred.expected[c][pos[c]], slot, alloc, 0, 0, 0);
        r = mon.fetch(slot);
        sb.check(r);
        slot = (slot + 1) % mon.rec_size;
        pos[c]++;
        left--;
      end
    end
    sb.final_check(1'b1);
    sb.fit_estimates();
    if (sb.errors != 0)
      fail($sformatf("scoreboard reports %0d errors on ideal records", sb.errors));
    $display("ideal records: %0d checked, %0d bits, %0d LLR ring wraps", sb.n_records,
             sb.bits_total, sb.cover_hits.exists("llr_ring_wrap"
             ) ? sb.cover_hits["llr_ring_wrap"] : 0);
    if (sb.bits_total == 0 || !sb.cover_hits.exists("llr_ring_wrap"))
      fail("ideal records cover too little");
    // Corruptions that must be caught
    sb.max_report = 1000;
    foreach (pred.expected[1][i]) begin
      exp_record x = pred.expected[1][i];
      if (x.allowed != OK_DETECTED) continue;
      // Flipped bits, wrong sequence, wrong RING_NEXT, UW start two symbols late
      for (int kind = 0; kind < 4; kind++) begin
        rec_item r;
        sb.pos[1] = i;
        alloc[1] = sb.alloc[1];
        errors_before = sb.errors;
        write_ideal(mem, mon, x, 0, alloc, (kind == 0) ? 40 : 0, (kind == 1) ? 1 : 0,
                    (kind == 2) ? 8 : 0, (kind == 3) ? 4 : 0);
        r = mon.fetch(0);
        sb.check(r);
        if (sb.errors == errors_before)
          fail($sformatf("corruption %0d of a record not caught", kind));
      end
      break;
    end
    errors_before = sb.errors;
    sb.pos[13] = 0;
    sb.final_check(1'b1);
    if (sb.errors == errors_before) fail("missing records not caught");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (test_name == "all" || test_name == "scoreboard") check_scoreboard();
    if (test_name == "all" || test_name == "map") check_constellations();
    if (test_name == "all" || test_name == "pulse") check_pulses();
    if (test_name == "all" || test_name == "noiseless") check_noiseless();
    if (test_name == "all" || test_name == "awgn") check_awgn();
    if (test_name == "all" || test_name == "predict") check_prediction();
    if (test_name == "all" || test_name == "plan") check_plans();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
