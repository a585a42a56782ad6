// Stimulus, driver and scoreboard of the detector testbench.
class det_env;
  localparam int RUN = 0;
  localparam int WAIT = 1;
  localparam int GAP = 2;
  localparam int OPEN = 3;  // active, tuner opening not yet given
  localparam int RESET_CLOCKS = 4;
  localparam int LATENCY_LIMIT = 16;
  localparam int TIE_UW = 7;  // zero threshold in the edges scenario

  virtual det_if vif;
  det_model model;
  string mode;
  int lane;
  real load;
  bit lockstep;
  longint cycle;
  longint max_cycles;
  longint reset_at;
  int reset_count;
  bit reset_done;

  uw_entry_t uw_table[UW_ENTRIES];

  // generator
  int base_sym[LANE_CHANNELS];
  int next_seq[LANE_CHANNELS];
  step_t script[LANE_CHANNELS][$];
  truth_t truth[int];
  bit used[LANE_CHANNELS];

  // driver
  int state[LANE_CHANNELS];
  int gap[LANE_CHANNELS];
  int outstanding[LANE_CHANNELS];
  logic [LANE_CHANNELS-1:0] active;
  int last_pick;
  int round_robin;
  burst_desc_t open_desc[LANE_CHANNELS];  // descriptor of the latest tuner opening

  // scoreboard and figures
  int errors;
  int detections;
  int misses;
  int max_latency;
  int warm_in_window;
  int event_run;
  int max_event_run;
  longint last_event_cycle;
  int pd_total;
  int pd_hits;
  int pd_exact;
  int bin_exact[CURVE_BINS];
  det_event_t strong_ref[int];  // full-precision detections of the strong run
  real vertex_square[CURVE_BINS];  // parabola vertex against full precision
  real ratio_square[CURVE_BINS];  // C/P against full precision, in dB
  int vertex_count[CURVE_BINS];
  int fa_total;
  int fa_count;
  int stats_length;  // UW length of the pd and fa runs
  int stats_uw;

  // Reference correlators for the word-length figures: full precision, other
  // word lengths, and full precision with the threshold 0.1 dB either side.
  det_model compare[$];
  string compare_name[$];
  int compare_pd[$];
  int compare_fa[$];
  int bin_total[CURVE_BINS];
  int bin_dut[CURVE_BINS];
  int bin_compare[$][CURVE_BINS];
  int intent_checked;
  int latest_open[LANE_CHANNELS];  // symbol of the carrier's last opening
  int earlier_open;  // detections of a burst whose opening was not the latest
  bit verbose;

  function new(virtual det_if vif);
    int seed = 1;
    this.vif = vif;
    model = new();
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("lane=%d", lane)) lane = 0;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("uw=%d", stats_length)) stats_length = 64;
    if (stats_length != 32 && stats_length != 48 && stats_length != 64)
      $fatal(1, "+uw=%0d is no UW length", stats_length);
    stats_uw = (stats_length == 32) ? 4 : (stats_length == 48) ? 2 : 0;
    void'($value$plusargs("seed=%d", seed));
    verbose = $test$plusargs("verbose");
    model.verbose = verbose;
    void'($urandom(seed));
    load = 0.8;
    lockstep = 0;
    last_event_cycle = -10;
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      base_sym[c] = urange(0, 65535);
      used[c] = !(lane == 1 && c == 0);  // carrier 8 sits at Nyquist
    end
    setup_table();
    if (mode == "pd" || mode == "fa" || mode == "curve") setup_compare();
    if (mode == "strong") add_compare("full precision", 0, 0.0);
  endfunction

  function void add_compare(string name, int bits, real threshold_db);
    det_model m = new(bits);
    m.uw_table = uw_table;
    for (int u = 0; u < UW_ENTRIES; u++) begin
      m.uw_table[u].threshold = 16'(int'(real'(uw_table[u].threshold) * $pow(10.0, threshold_db / 10.0)));
    end
    compare.push_back(m);
    compare_name.push_back(name);
    compare_pd.push_back(0);
    compare_fa.push_back(0);
    bin_compare.push_back('{default: 0});
  endfunction

  function void setup_compare();
    add_compare("full precision", 0, 0.0);
    for (int b = 4; b <= 8; b++) add_compare($sformatf("%0d bits", b), b, 0.0);
    add_compare("full precision, T +0.1 dB", 0, 0.1);
    add_compare("full precision, T -0.1 dB", 0, -0.1);
  endfunction

  // ---------------------------------------------------------------------------
  // UW TABLE
  // ---------------------------------------------------------------------------
  // Thresholds give about one false pass in 2000 apertures for each segment
  // count: 4.75, 5.63 and 7.27 times the noise mean 2P.
  function void setup_table();
    for (int u = 0; u < UW_ENTRIES; u++) begin
      for (int w = 0; w < 4; w++) uw_table[u].symbols[32*w+:32] = $urandom;
      case (u)
        0, 1, 6: begin
          uw_table[u].length = UW_LEN_64;
          uw_table[u].threshold = 16'd608;
        end
        2, 3: begin
          uw_table[u].length = UW_LEN_48;
          uw_table[u].threshold = 16'd960;
        end
        default: begin
          uw_table[u].length = UW_LEN_32;
          uw_table[u].threshold = 16'd1861;
        end
      endcase
      if (mode == "edges" && u == TIE_UW) uw_table[u].threshold = '0;
      if (mode == "curve" && u == CURVE_LOW_UW) uw_table[u].threshold = 16'(CURVE_LOW_THRESHOLD);
      // The rate runs of a shorter UW take the model's threshold, which the
      // top-level plans program, instead of the lower one above.
      if ((mode == "pd" || mode == "fa") && stats_length != 64 && u == stats_uw)
        uw_table[u].threshold = 16'(sd_model_pkg::default_threshold(stats_length));
      model.uw_table[u] = uw_table[u];
      vif.uw_table[u]   = uw_table[u];
    end
  endfunction

  function int uw_of_length(int length);
    case (length)
      32: return (urange(0, 2) == 0 && mode != "edges") ? 7 : urange(4, 5);
      48: return urange(2, 3);
      default: return (urange(0, 2) == 0) ? 6 : urange(0, 1);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // GENERATOR
  // ---------------------------------------------------------------------------
  function burst_spec_t spec();
    burst_spec_t b;
    b.uw_index = urange(0, (mode == "edges") ? TIE_UW - 1 : UW_ENTRIES - 1);
    b.aperture = urange(0, 16);
    b.guard = 0;
    b.payload = urange(32, 64);
    b.open_mid = 0;
    b.present = 1;
    b.offset = urange(-b.aperture, b.aperture);
    b.phase = urange(0, 1);
    b.esn0_db = 12.0;
    b.bin = -1;
    b.amp = 0.0;
    b.freq = (2.0 * uniform() - 1.0) * 0.01;
    b.theta = 2.0 * PI * uniform();
    b.outcome = EXPECT_ANY;
    b.stats = STATS_NONE;
    b.tag = "";
    b.echo_shift = 0;
    b.echo_gain = 0.0;
    b.constant = 0;
    b.open_at = -1;
    return b;
  endfunction

  function burst_desc_t make_desc(int c, int uw_index, int aperture, int length);
    burst_desc_t d;
    logic [127:0] bits;
    for (int w = 0; w < 4; w++) bits[32*w+:32] = $urandom;
    d = burst_desc_t'(bits[$bits(burst_desc_t)-1:0]);
    d.seq = seq_t'(next_seq[c]);
    d.carrier = carrier_t'(8 * lane + c);
    d.modulation = mod_t'(urange(0, 2));
    d.length_m1 = LEN_M1_W'(length - 1);
    d.uw_index = UW_IDX_W'(uw_index);
    d.uw_length = uw_table[uw_index].length;
    d.aperture = APERTURE_W'(aperture);
    next_seq[c] = (next_seq[c] + 1) % 65536;
    return d;
  endfunction

  static function int clip(real v);
    int x = int'(v);
    if (x > 32767) return 32767;
    if (x < -32768) return -32768;
    return x;
  endfunction

  // One cold opening followed by warm ones, as back-to-back plan entries.
  function void build_run(int c, burst_spec_t b[$], real sigma);
    int s0[$];
    int start[$];
    int length[$];
    burst_desc_t descs[$];
    int n_end = 0;
    real buf_re[];
    real buf_im[];
    real n0 = 2.0 * sigma * sigma;

    for (int k = 0; k < b.size(); k++) begin
      int uw_length = uw_len(uw_table[b[k].uw_index].length);
      int last = det_model::window_last(uw_length, b[k].aperture);
      length.push_back(uw_length + b[k].payload);
      if (k == 0) s0.push_back(0);
      else if (b[k].open_at >= 0) s0.push_back(b[k].open_at / 2);
      else s0.push_back(start[k-1] + length[k-1] + b[k].guard - b[k].aperture - F_SYM);
      start.push_back(s0[k] + F_SYM + b[k].aperture);
      descs.push_back(make_desc(c, b[k].uw_index, b[k].aperture, length[k]));
      // warm openings keep the chain settings, as sd_btp enforces
      if (k > 0) begin
        descs[k].cfg.nco_freq = descs[0].cfg.nco_freq;
        descs[k].cfg.sym_period = descs[0].cfg.sym_period;
        descs[k].cfg.sym_inc = descs[0].cfg.sym_inc;
        descs[k].cfg.rolloff = descs[0].cfg.rolloff;
        descs[k].cfg.tim_kp_shift = descs[0].cfg.tim_kp_shift;
        descs[k].cfg.tim_ki_shift = descs[0].cfg.tim_ki_shift;
      end
      if (2 * s0[k] + last + SEARCH_SAMPLES + 8 > n_end)
        n_end = 2 * s0[k] + last + SEARCH_SAMPLES + 8;
    end

    buf_re = new[n_end + 1];
    buf_im = new[n_end + 1];
    for (int n = 0; n <= n_end; n++) begin
      buf_re[n] = sigma * gauss();
      buf_im[n] = sigma * gauss();
    end

    for (int k = 0; k < b.size(); k++) begin
      int uw_length = uw_len(uw_table[b[k].uw_index].length);
      logic [2*UW_MAX_LEN-1:0] symbols = uw_table[b[k].uw_index].symbols;
      int n_uw = 2 * (start[k] + b[k].offset) + b[k].phase;
      real amp = b[k].amp > 0.0 ? b[k].amp : $sqrt(n0 * $pow(10.0, b[k].esn0_db / 10.0) / 2.0);
      real point_re[$];
      real point_im[$];
      truth_t t;
      for (int i = 0; i < length[k]; i++) begin
        logic [1:0] v = (i < uw_length) ? symbols[2*i+:2] : 2'($urandom);
        point_re.push_back(v[0] ? -1.0 : 1.0);
        point_im.push_back(v[1] ? -1.0 : 1.0);
      end
      point_re.push_back(0.0);
      point_im.push_back(0.0);
      if (b[k].constant) begin
        for (int n = 0; n <= n_end; n++) begin
          buf_re[n] = 1000.0;
          buf_im[n] = -500.0;
        end
      end
      for (int copy = 0; copy < 2 && b[k].present; copy++) begin
        real gain = (copy == 0) ? 1.0 : b[k].echo_gain;
        int  shift = (copy == 0) ? 0 : b[k].echo_shift;
        for (int i = 0; i < length[k]; i++) begin
          for (int h = 0; h < 2; h++) begin
            int  n = n_uw - shift + 2 * i + h;
            real sr = h ? 0.5 * (point_re[i] + point_re[i+1]) : point_re[i];
            real si = h ? 0.5 * (point_im[i] + point_im[i+1]) : point_im[i];
            real angle = b[k].theta + 2.0 * PI * b[k].freq * (real'(n - n_uw) / 2.0);
            if (n < 0 || n > n_end) continue;
            buf_re[n] += gain * amp * (sr * $cos(angle) - si * $sin(angle));
            buf_im[n] += gain * amp * (sr * $sin(angle) + si * $cos(angle));
          end
        end
      end
      t.pos_true = (2 * (base_sym[c] + start[k] + b[k].offset + uw_length - 1) + b[k].phase) % POS_MOD;
      if (b[k].constant) begin
        // every position ties, so the first armed one wins
        t.pos_true = (2 * (base_sym[c] + s0[k]) + det_model::window_first(uw_length)) % POS_MOD;
      end
      t.open_sym = (base_sym[c] + s0[k]) % 65536;
      t.bin = b[k].bin;
      t.present = b[k].present;
      t.outcome = b[k].outcome;
      t.stats = b[k].stats;
      t.outcomes = 0;
      t.tag = $sformatf(
          "%s uw %0d A %0d offset %0d phase %0d Es/N0 %.1f dB",
          b[k].tag,
          uw_length,
          b[k].aperture,
          b[k].offset,
          b[k].phase,
          b[k].esn0_db
      );
      truth[key(descs[k].carrier, descs[k].seq)] = t;
    end

    for (int n = 0; n <= n_end; n++) begin
      step_t st;
      for (int w = 0; w < 4; w++) st.desc[32*w+:32] = $urandom;
      st.wait_outcome = 0;
      st.item = '0;
      st.item.valid = 1'b1;
      st.item.carrier = carrier_t'(8 * lane + c);
      st.item.mid = n[0];
      st.item.sym = sym_num_t'(base_sym[c] + n / 2);
      st.item.ticket = seq_t'($urandom);
      st.item.data.re = sample_t'(clip(buf_re[n]));
      st.item.data.im = sample_t'(clip(buf_im[n]));
      for (int k = 0; k < b.size(); k++) begin
        int n_open = (b[k].open_at >= 0) ? b[k].open_at : 2 * s0[k] + (k > 0 ? int'(b[k].open_mid) : 0);
        if (n == n_open) begin
          st.item.open = 1'b1;
          st.item.cold = (k == 0);
          st.desc = descs[k];
        end
      end
      script[c].push_back(st);
    end
    begin
      step_t st;
      st.wait_outcome = 1;
      script[c].push_back(st);
    end
    base_sym[c] = (base_sym[c] + n_end / 2 + 1 + urange(1, 60)) % 65536;
  endfunction

  static function int key(carrier_t carrier, seq_t seq);
    return int'(carrier) * 65536 + int'(seq);
  endfunction

  // ---------------------------------------------------------------------------
  // SCENARIOS
  // ---------------------------------------------------------------------------
  function void build_edges(int c);
    int order[$];
    for (int r = 0; r < 17; r++) order.push_back(r);
    order.shuffle();
    foreach (order[i]) begin
      burst_spec_t b = spec();
      burst_spec_t run[$];
      int r = order[i];
      int pick = (r + c) % 4;
      b.aperture = (pick == 0) ? 0 : (pick == 1) ? 16 : urange(1, 15);
      b.offset = urange(-b.aperture, b.aperture);
      b.outcome = EXPECT_DETECT;
      b.tag = $sformatf("edges case %0d", r);
      if (r < 9) begin
        b.uw_index = uw_of_length(32 + 16 * (r % 3));
        b.offset = (r / 3 == 0) ? -b.aperture : (r / 3 == 1) ? 0 : b.aperture;
        b.phase = (r + c) % 2;
      end else if (r == 9) begin
        b.offset  = -b.aperture - 4;
        b.outcome = EXPECT_MISS;
      end else if (r == 10) begin
        b.offset  = b.aperture + 4;
        b.outcome = EXPECT_MISS;
      end else if (r == 11) begin
        b.present = 0;
        b.outcome = EXPECT_MISS;
      end else if (r == 12) begin
        b.amp = 23000.0;  // full scale
      end else if (r == 13) begin
        b.amp = 40.0;  // small samples
        b.esn0_db = 20.0;
      end else if (r < 16) begin
        // a leading echo starts the search before the peak
        b.uw_index = uw_of_length(64);
        b.aperture = 16;
        b.offset = urange(-10, 10);
        b.echo_shift = (r == 14) ? 4 : 3;
        b.echo_gain = 0.62;
      end else begin
        b.uw_index = TIE_UW;
        b.present  = 0;
        b.constant = 1;
      end
      run.push_back(b);
      build_run(c, run, (r == 12) ? 60.0 : (r == 13) ? 4.0 : (r == 16) ? 0.0 : 400.0);
    end
  endfunction

  function void build_warm(int c);
    for (int r = 0; r < 4; r++) begin
      burst_spec_t run[$];
      int count = urange(3, 4);
      for (int k = 0; k < count; k++) begin
        burst_spec_t b = spec();
        b.outcome = EXPECT_DETECT;
        b.open_mid = (k > 0) && (r % 2 == 1);
        b.guard = (r == 3) ? urange(0, 8) : 0;
        if (r == 0) begin
          // next opening inside this window, detection after it
          b.uw_index = uw_of_length(32);
          b.payload  = 32;
          b.aperture = 16;
          b.offset   = 16;
        end
        if (r == 2 && k == 1) begin
          b.present = 0;
          b.outcome = EXPECT_MISS;
        end
        run.push_back(b);
      end
      build_run(c, run, 400.0);
    end
  endfunction

  function void build_aligned();
    burst_spec_t runs[5][$];
    int common = urange(0, 65535);
    for (int r = 0; r < 4; r++) begin
      burst_spec_t b = spec();
      b.uw_index = 0;
      b.aperture = 8;
      b.offset = (r == 3) ? -8 : 0;
      b.phase = (r == 3) ? 1 : 0;
      b.payload = 40;
      b.present = (r != 1);
      b.outcome = (r == 1) ? EXPECT_MISS : EXPECT_DETECT;
      runs[r].push_back(b);
      if (r == 2) runs[r].push_back(b);
    end
    // A third tuner opening lands in the clock where the first burst's miss
    // leaves its queue: each carrier gets every eighth clock, the miss leaves
    // 8 clocks after its last armed position, and the tuner opening comes
    // with the item before the flagged one.
    begin
      burst_spec_t b = spec();
      int first = det_model::window_first(32);
      int last = det_model::window_last(32, 0);
      b.uw_index = 4;
      b.aperture = 0;
      b.offset   = 0;
      b.payload  = 32;
      b.present  = 0;
      b.outcome  = EXPECT_MISS;
      runs[4].push_back(b);
      b.present = 1;
      b.outcome = EXPECT_DETECT;
      b.open_at = first + 2;
      runs[4].push_back(b);
      b.uw_index = 0;
      b.aperture = 16;
      b.offset   = urange(-16, 16);
      b.open_at  = last + 2;
      runs[4].push_back(b);
    end
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      base_sym[c] = common;
      next_seq[c] = 0;
    end
    for (int r = 0; r < 5; r++) begin
      for (int c = 0; c < LANE_CHANNELS; c++) begin
        burst_spec_t run[$] = runs[r];
        foreach (run[k]) begin
          run[k].freq  = (2.0 * uniform() - 1.0) * 0.01;
          run[k].theta = 2.0 * PI * uniform();
        end
        base_sym[c] = common;
        build_run(c, run, 400.0);
      end
      common = base_sym[0];
    end
  endfunction

  function void build_random(int c, int runs);
    for (int r = 0; r < runs; r++) begin
      burst_spec_t run[$];
      int count = urange(1, 3);
      real sigma = 100.0 + 1900.0 * uniform();
      for (int k = 0; k < count; k++) begin
        burst_spec_t b = spec();
        b.offset = urange(-b.aperture - 2, b.aperture + 2);
        b.present = (urange(0, 99) < 85);
        b.esn0_db = 15.0 * uniform();
        b.open_mid = urange(0, 1);
        b.guard = urange(0, 4);
        if (b.present && b.esn0_db >= 10.0 && b.offset >= -b.aperture && b.offset <= b.aperture) begin
          b.outcome = EXPECT_DETECT;
        end
        run.push_back(b);
      end
      build_run(c, run, sigma);
    end
  endfunction

  function void build_statistics(int c, int runs, stats_t stats, int bin = -1);
    for (int r = 0; r < runs; r++) begin
      burst_spec_t run[$];
      burst_spec_t b = spec();
      b.uw_index = (bin < 0 && stats == STATS_FA && mode == "curve") ? CURVE_LOW_UW : stats_uw;
      b.aperture = 16;
      b.offset = urange(-16, 16);
      b.esn0_db = (bin < 0) ? 2.0 : real'(CURVE_FIRST_DB + bin);
      b.bin = bin;
      b.present = (stats == STATS_PD);
      b.stats = stats;
      run.push_back(b);
      build_run(c, run, 400.0);
    end
  endfunction

  // Single bursts on cold openings far above the noise that sets the scale.
  // The noise stays small enough that no burst clips at 16 bits.
  function void build_strong(int c, int runs);
    for (int bin = 0; bin < STRONG_BINS; bin++) begin
      for (int r = 0; r < runs; r++) begin
        burst_spec_t run[$];
        burst_spec_t b = spec();
        real sigma = 20.0 * $pow(10.0, uniform() * $log10(6.0));
        b.esn0_db = real'(STRONG_FIRST_DB + STRONG_STEP_DB * bin);
        b.bin = bin;
        b.stats = STATS_PD;
        b.tag = "strong";
        run.push_back(b);
        build_run(c, run, sigma);
      end
    end
  endfunction

  function void build();
    case (mode)
      "edges": for (int c = 0; c < LANE_CHANNELS; c++) if (used[c]) build_edges(c);
      "warm": for (int c = 0; c < LANE_CHANNELS; c++) if (used[c]) build_warm(c);
      "aligned": begin
        lockstep = 1;
        load = 1.0;
        build_aligned();
      end
      "pd": for (int c = 0; c < LANE_CHANNELS; c++) build_statistics(c, 125, STATS_PD);
      "fa": for (int c = 0; c < LANE_CHANNELS; c++) build_statistics(c, 250, STATS_FA);
      "curve": begin
        for (int c = 0; c < LANE_CHANNELS; c++) begin
          for (int bin = 0; bin < CURVE_BINS; bin++) build_statistics(c, 100, STATS_PD, bin);
          build_statistics(c, 250, STATS_FA);
        end
      end
      "strong": for (int c = 0; c < LANE_CHANNELS; c++) if (used[c]) build_strong(c, 40);
      "reset": for (int c = 0; c < LANE_CHANNELS; c++) build_random(c, 6);
      default: for (int c = 0; c < LANE_CHANNELS; c++) if (used[c]) build_random(c, 12);
    endcase
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      state[c] = GAP;
      gap[c]   = lockstep ? 4 : urange(1, 8);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // MONITOR AND SCOREBOARD
  // ---------------------------------------------------------------------------
  function void error(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Position error of an outcome against its burst, in half symbols
  function int distance_of(det_event_t ev, int k);
    int peak = (2 * int'(ev.det.peak_sym) + int'(ev.det.peak_mid)) % POS_MOD;
    return (peak - truth[k].pos_true + POS_MOD + POS_MOD / 2) % POS_MOD - POS_MOD / 2;
  endfunction

  function void score_compare(int i, det_event_t ev);
    int k = key(ev.carrier, ev.seq);
    int distance;
    if (!truth.exists(k)) return;
    distance = distance_of(ev, k);
    if (truth[k].stats == STATS_PD && ev.detected && distance >= -1 && distance <= 1) begin
      compare_pd[i]++;
      if (truth[k].bin >= 0) bin_compare[i][truth[k].bin]++;
    end
    if (truth[k].stats == STATS_FA && ev.detected) compare_fa[i]++;
    if (mode == "strong" && i == 0 && ev.detected) strong_ref[k] = ev;
  endfunction

  // Vertex of the parabola through the metrics around the peak, in symbols,
  // as the estimator takes its fractional timing
  static function real vertex_of(real early, real peak, real late);
    real curve = early - 2.0 * peak + late;
    if (curve >= 0.0) return 0.0;
    return 0.25 * (early - late) / curve;
  endfunction

  // Effect of the detector word on the values that sd_est reads, per step
  function void score_strong(int k, detection_t d);
    det_event_t f;
    real vertex;
    real ratio;
    if (!strong_ref.exists(k) || truth[k].bin < 0) return;
    f = strong_ref[k];
    if (f.det.peak_sym != d.peak_sym || f.det.peak_mid != d.peak_mid) return;
    vertex = vertex_of(real'(d.metric_early), real'(d.metric_peak), real'(d.metric_late)) -
        vertex_of(f.metric_early, f.metric_peak, f.metric_late);
    ratio = 10.0 * $log10((real'(d.metric_peak) / real'(d.power)) / (f.metric_peak / f.power));
    vertex_square[truth[k].bin] += vertex ** 2;
    ratio_square[truth[k].bin] += ratio ** 2;
    vertex_count[truth[k].bin]++;
  endfunction

  function void check_event(det_event_t dut);
    det_event_t exp;
    int k;
    if (verbose) begin
      int kk = key(dut.carrier, dut.seq);
      $display(
          "cycle %0d: %s carrier %0d seq %0d peak %0d.%0d truth %0d C %0d P %0d early %0d late %0d",
          cycle, dut.detected ? "det" : "miss", dut.carrier, dut.seq, dut.det.peak_sym,
          dut.det.peak_mid, truth.exists(kk) ? truth[kk].pos_true : -1, dut.det.metric_peak,
          dut.det.power, dut.det.metric_early, dut.det.metric_late);
    end
    if (model.expected.size() == 0) begin
      error($sformatf(
            "unexpected %s carrier %0d seq %0d",
            dut.detected ? "detection" : "miss",
            dut.carrier,
            dut.seq
            ));
      return;
    end
    exp = model.expected.pop_front();
    if (dut.detected != exp.detected || dut.carrier != exp.carrier || dut.seq != exp.seq) begin
      error($sformatf(
            "outcome %s carrier %0d seq %0d, expected %s carrier %0d seq %0d",
            dut.detected ? "detection" : "miss",
            dut.carrier,
            dut.seq,
            exp.detected ? "detection" : "miss",
            exp.carrier,
            exp.seq
            ));
      return;
    end
    if (dut.detected && dut.det != exp.det) begin
      error($sformatf(
            "detection carrier %0d seq %0d differs: peak %0d.%0d/%0d.%0d C %0d/%0d P %0d/%0d early %0d/%0d late %0d/%0d seg0 %0d/%0d desc %0d",
            dut.carrier,
            dut.seq,
            dut.det.peak_sym,
            dut.det.peak_mid,
            exp.det.peak_sym,
            exp.det.peak_mid,
            dut.det.metric_peak,
            exp.det.metric_peak,
            dut.det.power,
            exp.det.power,
            dut.det.metric_early,
            exp.det.metric_early,
            dut.det.metric_late,
            exp.det.metric_late,
            dut.det.seg_re[0],
            exp.det.seg_re[0],
            dut.det.desc == exp.det.desc
            ));
    end
    if (cycle - exp.cycle > max_latency) max_latency = int'(cycle - exp.cycle);
    if (cycle - exp.cycle > LATENCY_LIMIT) error($sformatf("event latency %0d", cycle - exp.cycle));

    k = key(dut.carrier, dut.seq);
    if (!truth.exists(k)) begin
      error($sformatf("no burst carrier %0d seq %0d", dut.carrier, dut.seq));
      return;
    end
    truth[k].outcomes++;
    if (dut.detected && int'(dut.det.open_sym) != truth[k].open_sym)
      error($sformatf(
            "carrier %0d seq %0d: opening symbol %0d, burst opened at %0d",
            dut.carrier,
            dut.seq,
            dut.det.open_sym,
            truth[k].open_sym
            ));
    if (dut.detected && int'(dut.det.open_sym) != latest_open[int'(dut.carrier[LANE_CH_W-1:0])])
      earlier_open++;
    begin
      int peak = (2 * int'(dut.det.peak_sym) + int'(dut.det.peak_mid)) % POS_MOD;
      int distance = (peak - truth[k].pos_true + POS_MOD + POS_MOD / 2) % POS_MOD - POS_MOD / 2;
      bit on_peak = dut.detected && distance == 0;
      if (truth[k].outcome == EXPECT_DETECT) begin
        intent_checked++;
        if (!on_peak)
          error($sformatf(
                "carrier %0d seq %0d (%s): detection at the UW expected, got %s at %0d",
                dut.carrier,
                dut.seq,
                truth[k].tag,
                dut.detected ? "detection" : "miss",
                distance
                ));
      end
      if (truth[k].outcome == EXPECT_MISS) begin
        intent_checked++;
        if (dut.detected)
          error($sformatf(
                "carrier %0d seq %0d (%s): miss expected", dut.carrier, dut.seq, truth[k].tag));
      end
      if (truth[k].stats == STATS_PD) begin
        pd_total++;
        if (truth[k].bin >= 0) bin_total[truth[k].bin]++;
        if (dut.detected && distance >= -1 && distance <= 1) begin
          pd_hits++;
          if (truth[k].bin >= 0) bin_dut[truth[k].bin]++;
        end
        if (on_peak) pd_exact++;
        if (on_peak && truth[k].bin >= 0) bin_exact[truth[k].bin]++;
        if (mode == "strong" && dut.detected) score_strong(k, dut.det);
      end
      if (truth[k].stats == STATS_FA) begin
        fa_total++;
        if (dut.detected) fa_count++;
      end
    end
  endfunction

  // Called at the falling edge: inputs were taken at the last rising edge and
  // outputs are stable.
  function void monitor();
    det_event_t dut;
    int c;
    if (vif.rst_n !== 1'b1) begin
      if (vif.det.valid || vif.miss.valid || vif.note.valid) error("event during reset");
      return;
    end

    if (vif.open && vif.active[vif.desc.carrier[LANE_CH_W-1:0]])
      open_desc[int'(vif.desc.carrier[LANE_CH_W-1:0])] = vif.desc;

    if (vif.item.valid && vif.active[vif.item.carrier[LANE_CH_W-1:0]]) begin
      c = int'(vif.item.carrier[LANE_CH_W-1:0]);
      if (vif.item.open) begin
        latest_open[c] = int'(vif.item.sym);
        if (outstanding[c] > 0) warm_in_window++;
        outstanding[c]++;
      end
      model.push(vif.item, open_desc[c], cycle);
      foreach (compare[i]) begin
        compare[i].push(vif.item, open_desc[c], cycle);
        while (compare[i].expected.size() > 0) score_compare(i, compare[i].expected.pop_front());
      end
    end

    if (vif.det.valid && vif.miss.valid) error("detection and miss in one clock");
    if (vif.note.valid != (vif.det.valid || vif.miss.valid)) error("note without event");
    if (vif.det.valid || vif.miss.valid) begin
      dut.detected = vif.det.valid;
      dut.det = vif.det;
      dut.carrier = vif.det.valid ? vif.det.desc.carrier : vif.miss.carrier;
      dut.seq = vif.det.valid ? vif.det.desc.seq : vif.miss.seq;
      if (vif.miss.valid && (vif.miss.status != STATUS_MISSED || vif.miss.reason != REASON_NONE))
        error("miss status or reason");
      if (vif.note.carrier != dut.carrier || vif.note.seq != dut.seq || vif.note.detected != dut.detected)
        error("note differs from its event");
      if (dut.detected) detections++;
      else misses++;
      c = int'(dut.carrier[LANE_CH_W-1:0]);
      if (outstanding[c] == 0) error("outcome without an open burst");
      else outstanding[c]--;
      event_run = (cycle == last_event_cycle + 1) ? event_run + 1 : 1;
      if (event_run > max_event_run) max_event_run = event_run;
      last_event_cycle = cycle;
      check_event(dut);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // DRIVER
  // ---------------------------------------------------------------------------
  // The tuner's opening of a burst comes before its flagged item: a warm one
  // with the carrier's previous item, a cold one in the carrier's first turn
  // after it becomes active.
  function void drive();
    int candidates[$];
    int opening[$];
    int pick = -1;
    int turn = round_robin;
    bit start_gap = !lockstep || all_idle();
    bit announce = 0;

    for (int c = 0; c < LANE_CHANNELS; c++) begin
      if (state[c] == RUN && script[c].size() > 0 && script[c][0].wait_outcome) begin
        void'(script[c].pop_front());
        state[c] = WAIT;
      end
      if (state[c] == WAIT && outstanding[c] == 0) begin
        active[c] = 1'b0;
        state[c] = GAP;
        gap[c] = lockstep ? 4 : urange(2, 12);
      end else if (state[c] == GAP && script[c].size() > 0 && start_gap) begin
        if (--gap[c] <= 0) begin
          active[c] = 1'b1;
          state[c]  = OPEN;
        end
      end else if (state[c] == OPEN && (!lockstep || c == turn)) begin
        opening.push_back(c);
      end else if (state[c] == RUN && script[c].size() > 0 && active[c]) begin
        candidates.push_back(c);
      end
    end

    if (lockstep) begin
      foreach (candidates[i]) if (candidates[i] == round_robin) pick = round_robin;
      round_robin = (round_robin + 1) % LANE_CHANNELS;
    end else if (candidates.size() > 0 && uniform() < load) begin
      pick = candidates[urange(0, candidates.size()-1)];
      foreach (candidates[i]) if (candidates[i] == last_pick && uniform() < 0.5) pick = last_pick;
    end

    vif.active = active;
    if (pick >= 0) begin
      step_t st = script[pick].pop_front();
      vif.item  = st.item;
      last_pick = pick;
      if (script[pick].size() > 0 && !script[pick][0].wait_outcome && script[pick][0].item.open) begin
        vif.desc = script[pick][0].desc;
        announce = 1;
      end
    end else begin
      // idle, or an item of an inactive carrier that must be ignored
      mf_item_t junk;
      int c = urange(0, LANE_CHANNELS - 1);
      for (int w = 0; w < 3; w++) junk[32*w+:32] = $urandom;
      junk.valid = !active[c] && urange(0, 3) == 0;
      junk.carrier = carrier_t'(8 * lane + c);
      vif.item = junk;
    end
    if (!announce && opening.size() > 0) begin
      int c = opening[0];
      if (!script[c][0].item.open) error("run does not begin with an opening");
      vif.desc = script[c][0].desc;
      state[c] = RUN;
      announce = 1;
    end
    vif.open = announce;
    if (!announce) for (int w = 0; w < 4; w++) vif.desc[32*w+:32] = $urandom;
  endfunction

  // Lockstep runs start together, so every carrier sees the same symbol in
  // the same round of eight clocks.
  function bit all_idle();
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      if (state[c] != GAP) return 0;
    end
    return 1;
  endfunction

  function bit finished();
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      if (script[c].size() > 0 || outstanding[c] > 0) return 0;
    end
    return model.expected.size() == 0;
  endfunction

  // Reset in mid-traffic: bursts in flight are lost with the reset, and new
  // traffic starts in the first clock after it.
  function void reset_step();
    if (reset_count > 0) begin
      reset_count--;
      vif.rst_n = (reset_count == 0);
      if (reset_count == 0) begin
        for (int c = 0; c < LANE_CHANNELS; c++) build_random(c, 3);
        active = '0;
        active[1] = 1'b1;
        for (int c = 0; c < LANE_CHANNELS; c++) begin
          state[c] = (c == 1) ? RUN : GAP;
          gap[c]   = urange(1, 8);
        end
        last_pick = 1;
        vif.active = active;
        vif.item = '0;
        vif.open = 1'b1;
        vif.desc = script[1][0].desc;
      end
      return;
    end
    vif.rst_n   = 1'b0;
    reset_count = RESET_CLOCKS;
    reset_done  = 1;
    model.reset();
    foreach (truth[k]) if (truth[k].outcomes == 0) truth.delete(k);
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      script[c].delete();
      outstanding[c] = 0;
      state[c] = GAP;
    end
    active = '0;
    vif.active = active;
    vif.item = '0;
    vif.open = 1'b0;
    $display("reset at cycle %0d", cycle);
  endfunction

  task run();
    vif.rst_n = 1'b0;
    vif.item = '0;
    vif.open = 1'b0;
    vif.desc = '0;
    vif.active = '0;
    active = '0;
    repeat (5) @(negedge vif.clk);
    vif.rst_n = 1'b1;
    forever begin
      @(negedge vif.clk);
      cycle++;
      monitor();
      if (cycle >= max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
      if ((reset_at >= 0 && cycle == reset_at) || reset_count > 0) begin
        reset_step();
        continue;
      end
      if (finished()) break;
      drive();
    end
    vif.item = '0;
    repeat (30)
      @(negedge vif.clk) begin
        cycle++;
        monitor();
      end
  endtask

  // ---------------------------------------------------------------------------
  // REPORT
  // ---------------------------------------------------------------------------
  // Es/N0 at which a detection curve first reaches the given rate
  function real crossing(int hits[CURVE_BINS], real rate);
    for (int b = 1; b < CURVE_BINS; b++) begin
      real low = real'(hits[b-1]) / real'(bin_total[b-1]);
      real high = real'(hits[b]) / real'(bin_total[b]);
      if (low < rate && high >= rate)
        return real'(CURVE_FIRST_DB + b - 1) + (rate - low) / (high - low);
    end
    return 1000.0;
  endfunction

  function void report_compare();
    foreach (compare[i]) begin
      if (mode == "pd")
        $display("RESULT detection at Es/N0 2 dB, %s: %0d of %0d", compare_name[i], compare_pd[i],
                 pd_total);
      if (mode == "fa" || mode == "curve")
        $display("RESULT false detections in %0d noise-only apertures, %s: %0d", fa_total,
                 compare_name[i], compare_fa[i]);
    end
    if (mode == "curve") begin
      int full_curve[CURVE_BINS] = bin_compare[0];
      $display("RESULT detection rate against Es/N0 (UW 64, A 16), %0d-bit design and references:",
               DET_SAMPLE_W);
      for (int b = 0; b < CURVE_BINS; b++) begin
        string line = $sformatf("RESULT   %3d dB  %4d bursts  design %4d", CURVE_FIRST_DB + b,
                                bin_total[b], bin_dut[b]);
        for (int i = 0; i < 6; i++) line = {line, $sformatf("  %s %4d", compare_name[i], bin_compare[i][b])};
        $display("%s", line);
      end
      foreach (compare[i]) begin
        if (i >= 6) continue;
        $display("RESULT loss against full precision, %s: %.3f dB at 50%%, %.3f dB at 90%%",
                 compare_name[i], crossing(bin_compare[i], 0.5) - crossing(full_curve, 0.5),
                 crossing(bin_compare[i], 0.9) - crossing(full_curve, 0.9));
      end
      begin
        real loss50 = crossing(bin_dut, 0.5) - crossing(full_curve, 0.5);
        real loss90 = crossing(bin_dut, 0.9) - crossing(full_curve, 0.9);
        $display("RESULT loss against full precision, design: %.3f dB at 50%%, %.3f dB at 90%%",
                 loss50, loss90);
        if (loss50 > 0.1 || loss90 > 0.1) error("detection loss above 0.1 dB");
        if (bin_dut[CURVE_BINS-1] < full_curve[CURVE_BINS-1])
          error("fewer detections than full precision at the last step");
      end
      // Index 6 and 7 are full precision with the threshold 0.1 dB higher and lower.
      if (fa_count < compare_fa[6] || fa_count > compare_fa[7])
        error($sformatf("false detections %0d outside the full-precision range %0d to %0d", fa_count,
                        compare_fa[6], compare_fa[7]));
    end
  endfunction

  function void report();
    foreach (truth[k]) begin
      if (truth[k].outcomes != 1)
        error($sformatf("carrier %0d seq %0d: %0d outcomes", k / 65536, k % 65536, truth[k].outcomes
              ));
    end
    $display("mode %s lane %0d: %0d cycles, %0d detections, %0d misses, %0d intent checks", mode,
             lane, cycle, detections, misses, intent_checked);
    $display("worst event latency %0d clocks, longest run of events in consecutive clocks %0d",
             max_latency, max_event_run);
    $display("warm openings while the previous burst was open: %0d", warm_in_window);
    $display("detections of a burst whose opening was not the carrier's latest: %0d", earlier_open);
    if (mode == "warm" && warm_in_window == 0) error("no warm opening inside a window");
    if (mode == "warm" && earlier_open == 0) error("no detection behind a later opening");
    if (mode == "aligned" && max_event_run < LANE_CHANNELS) error("eight outcomes did not meet");
    if (mode == "reset" && !reset_done) error("reset not reached");
    if (mode == "pd") begin
      real rate = real'(pd_hits) / real'(pd_total);
      $display(
          "RESULT detection at Es/N0 2 dB, UW %0d, T = %0d, A 16: %0d of %0d within one half symbol (%.2f%%), %0d on the peak",
          stats_length, uw_table[stats_uw].threshold, pd_hits, pd_total, 100.0 * rate, pd_exact);
      if (pd_total < 500) error("fewer than 500 bursts");
      if (stats_length == 64 && rate < 0.99) error("detection rate below 99%");

      // Only the 64-symbol UW has a detection target. Shorter UWs are held to
      // full precision on the same bursts, less three binomial standard
      // deviations of its count. The rate is taken as (count + 1) / (N + 2),
      // so the margin stays above zero when full precision detects every burst.
      if (stats_length != 64) begin
        real full = real'(compare_pd[0] + 1) / real'(pd_total + 2);
        int margin = int'($ceil(3.0 * $sqrt(real'(pd_total) * full * (1.0 - full))));
        $display("RESULT   full precision %0d, lowest count allowed %0d", compare_pd[0],
                 compare_pd[0] - margin);
        if (pd_hits < compare_pd[0] - margin)
          error($sformatf("%0d detections, full precision %0d less %0d", pd_hits, compare_pd[0],
                          margin));
      end
    end
    if (mode == "fa") begin
      $display("RESULT false detections in %0d noise-only apertures (UW %0d, T = %0d, A 16): %0d",
               fa_total, stats_length, uw_table[stats_uw].threshold, fa_count);
      if (fa_total < 2000) error("fewer than 2000 apertures");
      if (fa_count > 2) error("more than 2 false detections");
    end
    if (mode == "strong") begin
      for (int b = 0; b < STRONG_BINS; b++) begin
        $display(
            "RESULT strong bursts at Es/N0 %0d dB: %0d bursts, detected %0d (%0d on the peak), full precision %0d",
            STRONG_FIRST_DB + STRONG_STEP_DB * b, bin_total[b], bin_dut[b], bin_exact[b],
            bin_compare[0][b]);
        if (vertex_count[b] > 0)
          $display(
              "RESULT   against full precision at the same peak (%0d bursts): timing vertex %.4f symbols RMS, C/P %.3f dB RMS",
              vertex_count[b], $sqrt(vertex_square[b] / vertex_count[b]),
              $sqrt(ratio_square[b] / vertex_count[b]));
        if (bin_total[b] < 200) error("fewer than 200 bursts at one step");
      end
    end
    if (mode == "curve") begin
      $display("RESULT false detections in %0d noise-only apertures at T = %0d, design: %0d", fa_total,
               CURVE_LOW_THRESHOLD, fa_count);
      if (fa_total < 2000) error("fewer than 2000 apertures");
    end
    report_compare();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
  endfunction
endclass
