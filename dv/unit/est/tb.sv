// Unit testbench of sd_est: synthetic lane streams, detections and a scoreboard.
module tb;
  import sd_pkg::*;
  import est_tb_pkg::*;
  import sd_tb_math_pkg::uniform;

  localparam int LANE = LANE_CHANNELS;
  localparam int READOUT_LATENCY = 10;  // ring request to o_sym
  localparam int MIN_SPACING = TRK_LOOP_LATENCY;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;
  mf_item_t item;
  detection_t det;
  uw_entry_t [UW_ENTRIES-1:0] uw_table;
  logic [LANE-1:0] active;
  tcorr_t tcorr;
  sym_item_t sym;
  burst_hdr_t hdr;

  always #5 clk = ~clk;

  sd_est dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_item    (item),
      .i_det     (det),
      .i_uw_table(uw_table),
      .i_active  (active),
      .o_tcorr   (tcorr),
      .o_sym     (sym),
      .o_hdr     (hdr)
  );

  // ---------------------------------------------------------------------------
  // TEST SETTINGS
  // ---------------------------------------------------------------------------
  string test_name;
  int bursts_per_carrier;
  int carriers_used;
  real esn0_db;
  int period[LANE];  // clocks per symbol
  int payload_min;
  int payload_max;
  int guard_min;
  int first_sym;
  int lane_base;  // first carrier of the lane
  int guard_max;
  bit aligned;
  bit discard_all;
  int late_symbols[LANE];  // detection delay of every burst of a carrier
  int uw_late_burst;  // burst index on carrier 0 detected after its UW was overwritten
  longint watchdog_cycles;
  longint reset_at;
  bit vertex_ties;  // detection metrics moved onto a rounding tie of the vertex divider
  bit late_edge;  // 32-symbol UW at A = 16 on the late edge of its window
  bit short_uw;  // 32-symbol UWs only
  real freq_min;  // smallest frequency offset magnitude, cycles per symbol
  real esn0_max;  // Es/N0 drawn per burst from esn0_db to esn0_max
  bit clamp_seam;  // seam item after a negative step clamped as by sd_mf, steps near -0.5
  bit bound_cells;  // UW length and Es/N0 of each burst from its ticket, six cells
  bit seam_reset;  // reset after the first seams, first bursts after it with later payloads
  real tau_min;  // smallest fractional timing magnitude, symbols
  bit full_scale;  // UW samples clipped at full scale

  // ---------------------------------------------------------------------------
  // MODEL STATE
  // ---------------------------------------------------------------------------
  longint cycle;
  int errors;
  carrier_c cars[LANE];
  longint next_due[LANE];
  int seq_next[LANE];
  burst_c plan[LANE][$];
  burst_c det_queue[$];
  longint det_ready[$];
  longint write_cycle[LANE][int];
  longint last_out_cycle[LANE];
  bit in_reset;
  int finished_bursts;
  int dropped_bursts;
  int dropped_at_first;
  int dropped_in_payload;
  int planned_bursts;
  int seam_bursts;
  int seam_gap_count;
  int seam_checked;
  real seam_error_sum;
  real seam_error_worst;
  longint group_first_det[int];
  longint group_last_first[int];
  int behind_later_open;  // detections sent after a later opening of their carrier
  bit restarted;  // traffic started again after a reset
  longint last_seam_cycle;
  bit stale_seam[LANE];  // even ticket with a seam sent before the reset
  int stale_ticket[LANE];
  int stale_sym[LANE];
  int stale_reads[LANE];  // interpolated symbols at or after that seam, same ticket, after the reset

  stat_c st_timing, st_freq, st_phase, st_phase_pl, st_amp, st_snr, st_metric, st_llr;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  function automatic int uw_len_of(int index);
    case (index % 3)
      0: return 32;
      1: return 48;
      default: return 64;
    endcase
  endfunction

  function automatic uw_len_t uw_code_of(int index);
    case (index % 3)
      0: return UW_LEN_32;
      1: return UW_LEN_48;
      default: return UW_LEN_64;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // PLAN
  // ---------------------------------------------------------------------------
  function automatic burst_c make_burst(int c, int index, ref int u0_min);
    burst_c b;
    int offset, nominal;
    b = new();
    b.carrier = c;
    b.seq = seq_next[c];
    seq_next[c]++;
    if (aligned) begin
      b.uw_index = 0;
      b.aperture = 0;
      offset = 0;
      b.tau = uniform_in(-0.4, 0.4);
    end else if (late_edge) begin
      b.uw_index = 3 * int'($urandom % 3);
      b.aperture = 16;
      offset = 16;
      b.tau = uniform_in(-0.4, 0.4);
    end else if (short_uw) begin
      b.uw_index = 3 * int'($urandom % 3);
      b.aperture = $urandom % 17;
      offset = int'($urandom % (2 * b.aperture + 1)) - b.aperture;
      b.tau = uniform_in(-0.4, 0.4);
    end else begin
      b.uw_index = $urandom % UW_ENTRIES;
      b.aperture = $urandom % 17;
      offset = int'($urandom % (2 * b.aperture + 1)) - b.aperture;
      b.tau = uniform_in(-0.4, 0.4);
    end
    // group = ticket mod 6: UW 32, 48, 64 at Es/N0 10 dB, then the same at 18 dB
    if (bound_cells) begin
      int group;
      group = b.seq % BOUND_CELLS;
      b.uw_index = group % 3 + 3 * int'($urandom % (group % 3 == 2 ? 2 : 3));
    end
    // timing within one input sample above -0.5, where the seam item can be clamped
    if (clamp_seam) b.tau = uniform_in(-0.47, -0.5 + 0.9 * input_spacing_of(c));
    // First burst of a carrier: before the reset a 32-symbol UW at the nominal
    // start with A = 0, after it a 64-symbol UW at the late edge of A = 16, so
    // the payload read before the new seam lies past the seam sent before the reset.
    if (seam_reset && index == 0) begin
      b.uw_index = restarted ? 2 : 0;
      b.aperture = restarted ? 16 : 0;
      offset = b.aperture;
    end
    if (tau_min > 0.0) begin
      b.tau = uniform_in(tau_min, 0.4);
      if ($urandom & 1) b.tau = -b.tau;
    end
    b.uw_len = uw_len_of(b.uw_index);
    b.length = b.uw_len + payload_min + int'($urandom % (payload_max - payload_min + 1));
    nominal = u0_min + b.aperture;
    b.u0 = nominal + offset;
    b.open_sym = nominal - int'(FILL_SYMBOLS) - b.aperture;
    if (freq_min > 0.0) begin
      b.freq = uniform_in(freq_min, 0.01);
      if ($urandom & 1) b.freq = -b.freq;
    end else begin
      b.freq = uniform_in(-0.01, 0.01);
    end
    b.phase = uniform();
    // twice full scale on each rail, so nearly every sample clips
    b.amp = full_scale ? uniform_in(90000.0, 100000.0) : uniform_in(1500.0, 6000.0);
    b.esn0_db = esn0_max > esn0_db ? uniform_in(esn0_db, esn0_max) : esn0_db;
    if (bound_cells) b.esn0_db = bound_esn0[(b.seq%BOUND_CELLS)/3];
    b.n0 = b.amp * b.amp / $pow(10.0, b.esn0_db / 10.0);
    b.rolloff = cars[c].alpha > 0.3 ? ROLLOFF_35 : (cars[c].alpha > 0.22 ? ROLLOFF_25 : ROLLOFF_20);
    b.alpha = cars[c].alpha;
    b.llr6 = $urandom & 1;
    b.make_points(uw_table[b.uw_index]);
    b.detect_at = b.u0 + b.uw_len + 2 + late_symbols[c];
    b.late_detection = late_symbols[c] > 0;
    if (c == 0 && index == uw_late_burst) begin
      b.detect_at = b.u0 + b.uw_len + 2 + 300;
      b.late_detection = 1'b1;
    end
    b.desc = '0;
    b.desc.seq = seq_t'(b.seq);
    b.desc.carrier = carrier_t'(lane_base + c);
    b.desc.superframe = SF_W'($urandom);
    b.desc.entry = ENTRY_W'($urandom);
    b.desc.bank = 1'($urandom);
    b.desc.modulation = MOD_QPSK;
    b.desc.length_m1 = LEN_M1_W'(b.length - 1);
    b.desc.uw_index = UW_IDX_W'(b.uw_index);
    b.desc.uw_length = uw_code_of(b.uw_index);
    b.desc.aperture = APERTURE_W'(b.aperture);
    b.desc.cfg.enable = 1'b1;
    b.desc.cfg.rolloff = b.rolloff;
    b.desc.cfg.llr6 = b.llr6;
    // half symbols per sd_mf input sample, 8 Msps channel samples decimated by 2^d
    begin
      int d;
      d = int'(decim_of(PERIOD_W'(period[c] << 16)));
      b.desc.cfg.sym_inc = SYM_INC_W'($rtoi(2.0 * 8.0 * real'(1 << d) / real'(period[c]) * 16777216.0));
    end
    b.desc.cfg.sym_period = PERIOD_W'(period[c] << 16);
    b.desc.cfg.nco_freq = NCO_W'($urandom);
    b.desc.cfg.win_tan = WIN_TAN_W'($urandom);
    // sd_trk settings follow the ticket, so the estimator stimulus keeps its draws
    b.desc.cfg.car_kp_shift = 4'(b.seq);
    b.desc.cfg.car_ki_shift = 4'(b.seq >> 2);
    b.desc.cfg.win_track = 1'(b.seq >> 1);
    u0_min = b.u0 + b.length + (aligned ? 0 : guard_min + int'($urandom % (guard_max - guard_min + 1)));
    return b;
  endfunction

  // sd_mf input sample spacing in symbols, 8 Msps channel samples decimated by 2^d
  function automatic real input_spacing_of(int c);
    int d;
    d = int'(decim_of(PERIOD_W'(period[c] << 16)));
    return 8.0 * real'(1 << d) / real'(period[c]);
  endfunction

  function automatic void place(burst_c b);
    b.start_time = real'(b.u0) + b.tau + cars[b.carrier].grid;
    b.placed = 1'b1;
  endfunction

  task automatic start_traffic();
    real alphas[3] = '{0.2, 0.25, 0.35};
    for (int c = 0; c < LANE; c++) begin
      int u0_min;
      plan[c].delete();
      write_cycle[c].delete();
      cars[c] = null;
      if (c >= carriers_used || (lane_base + c) == int'(UNUSED_CARRIER)) continue;
      cars[c] = new(c, alphas[aligned?0 : c%3]);
      // after the reset odd carriers lose every correction, so no new seam comes
      cars[c].discard_all = discard_all || (seam_reset && restarted && c % 2 == 1);
      if (clamp_seam) begin
        cars[c].clamp_seam = 1'b1;
        cars[c].input_spacing = input_spacing_of(c);
        cars[c].input_phase = uniform_in(0.0, cars[c].input_spacing);
      end
      // symbol numbers wrap at 2^16 during the test
      cars[c].next_sym = first_sym;
      u0_min = first_sym + int'(FILL_SYMBOLS) + 40 + (aligned ? 0 : int'($urandom % 30));
      for (int k = 0; k < bursts_per_carrier; k++) begin
        burst_c b;
        b = make_burst(c, k, u0_min);
        plan[c].push_back(b);
        cars[c].bursts.push_back(b);
        planned_bursts++;
      end
      cars[c].noise_n0 = plan[c][0].n0;
      place(plan[c][0]);
      next_due[c] = cycle + (aligned ? 0 : int'($urandom % period[c]));
      last_out_cycle[c] = -1000;
    end
    det_queue.delete();
    det_ready.delete();
  endtask

  // ---------------------------------------------------------------------------
  // DRIVER
  // ---------------------------------------------------------------------------
  function automatic void emit_hooks(int c, int n);
    // next burst placed once the previous payload has ended
    for (int k = 1; k < plan[c].size(); k++) begin
      burst_c prev, b;
      prev = plan[c][k-1];
      b = plan[c][k];
      if (!b.placed && n >= prev.u0 + prev.length) begin
        place(b);
        cars[c].noise_n0 = b.n0;
      end
    end
    foreach (plan[c][k]) begin
      burst_c b;
      b = plan[c][k];
      if (b.placed && !b.detected && n == b.detect_at) begin
        detect(cars[c], b);
        if (vertex_ties) make_tie(b);
        det_queue.push_back(b);
        det_ready.push_back(cycle + 2 + ($urandom % 4));
      end
    end
  endfunction

  task automatic drive();
    int pick;
    item <= '0;
    det  <= '0;
    if (in_reset) return;

    // lane item
    pick = -1;
    for (int c = 0; c < LANE; c++) begin
      if (cars[c] != null && next_due[c] <= cycle && (pick < 0 || next_due[c] < next_due[pick]))
        pick = c;
    end
    if (pick >= 0) begin
      mf_item_t it;
      int n;
      if (!cars[pick].next_mid) emit_hooks(pick, cars[pick].next_sym);
      cars[pick].next_item(it, n);
      if (it.seam) begin
        last_seam_cycle = cycle;
        foreach (plan[pick][k]) begin
          if (plan[pick][k].seq == int'(it.ticket) && plan[pick][k].tcorr_seen) begin
            plan[pick][k].seam_seen = 1'b1;
            plan[pick][k].seam_sym  = n;
            plan[pick][k].seam_cycle = cycle;
          end
        end
      end
      if (it.mid) write_cycle[pick][n] = cycle + 1;
      item <= it;
      next_due[pick] += longint'(period[pick]) / 2;
      if (it.mid) next_due[pick] += longint'(period[pick] % 2);
    end

    // detection, one per clock in arrival order
    if (det_queue.size() > 0 && det_ready[0] <= cycle) begin
      burst_c b;
      detection_t d;
      b = det_queue.pop_front();
      void'(det_ready.pop_front());
      foreach (plan[b.carrier][k]) begin
        if (plan[b.carrier][k].open_sym > b.open_sym &&
            plan[b.carrier][k].open_sym < cars[b.carrier].next_sym) begin
          behind_later_open++;
          break;
        end
      end
      d = '0;
      d.valid = 1'b1;
      d.open_sym = sym_num_t'(b.open_sym);
      d.peak_sym = sym_num_t'(b.peak_sym);
      d.peak_mid = b.peak_mid;
      for (int j = 0; j < MAX_SEGS; j++) begin
        d.seg_re[j] = SEG_W'(b.seg_re[j]);
        d.seg_im[j] = SEG_W'(b.seg_im[j]);
      end
      d.metric_early = METRIC_W'(b.metric_early);
      d.metric_peak = METRIC_W'(b.metric_peak);
      d.metric_late = METRIC_W'(b.metric_late);
      d.power = POWER_W'(b.power);
      // sd_det sends the fields that no later unit reads as zero
      d.desc = b.desc;
      d.desc.superframe = '0;
      d.desc.entry = '0;
      d.desc.bank = 1'b0;
      d.desc.cfg.enable = 1'b0;
      d.desc.cfg.nco_freq = '0;
      d.desc.cfg.sym_period = '0;
      d.desc.cfg.rolloff = ROLLOFF_20;
      d.desc.cfg.tim_kp_shift = '0;
      d.desc.cfg.tim_ki_shift = '0;
      det <= d;
      b.det_cycle = cycle;
      if (aligned) begin
        int group;
        group = b.seq;
        if (!group_first_det.exists(group) || group_first_det[group] > cycle)
          group_first_det[group] = cycle;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // TIMING MODEL
  // ---------------------------------------------------------------------------
  int vertex_offset[129];  // 1.15 symbols for a vertex of index/256 half symbols
  int vertex_checked;

  // expected metric of a random UW at roll-off 0.25, segments of 16
  function automatic real uw_metric(real x);
    real total, g;
    g = raised_cosine(x, 0.25);
    total = g * g;
    for (int d = -12; d <= 12; d++) begin
      if (d == 0) continue;
      g = raised_cosine(real'(d) + x, 0.25);
      total += g * g / 16.0;
    end
    return total;
  endfunction

  // inverse of the parabola's offset, sampled at 4001 true offsets up to a quarter symbol
  function automatic void make_vertex_table();
    real truth[4001], para[4001];
    for (int i = 0; i <= 4000; i++) begin
      real ce, cp, cl;
      truth[i] = 0.25 * real'(i) / 4000.0;
      ce = uw_metric(truth[i] + 0.5);
      cp = uw_metric(truth[i]);
      cl = uw_metric(truth[i] - 0.5);
      para[i] = (cl - ce) / (2.0 * (2.0 * cp - ce - cl)) / 2.0;
    end
    for (int k = 0; k <= 128; k++) begin
      real want, value;
      want  = real'(k) / 512.0;
      value = truth[4000];
      for (int i = 0; i < 4000; i++) begin
        if (want >= para[i] && want <= para[i+1]) begin
          value = truth[i] + (truth[i+1] - truth[i]) * (want - para[i]) / (para[i+1] - para[i]);
          break;
        end
      end
      vertex_offset[k] = int'($floor(value * 32768.0 + 0.5));
    end
  endfunction

  // Moves the late (or early) metric and the peak so that |Cl - Ce| / (2 Cp - Ce - Cl) is
  // exactly q/256 with q odd, which is the rounding tie between two table entries.
  function automatic void make_tie(burst_c b);
    longint ce, cp, cl, r, d, q, r_tie;
    ce = b.metric_early;
    cp = b.metric_peak;
    cl = b.metric_late;
    r = cl >= ce ? cl - ce : ce - cl;
    d = 2 * cp - ce - cl;
    if (d <= 0) return;
    q = (256 * r) / d;
    if (q % 2 == 0) q++;
    if (q > 255) q = 255;
    r_tie = ((r + q) / (2 * q)) * 2 * q;
    if (r_tie == 0) r_tie = 2 * q;
    if (cl >= ce) cl = ce + r_tie;
    else ce = cl + r_tie;
    cp = (256 * r_tie / q + ce + cl) / 2;
    b.metric_early = ce;
    b.metric_peak  = cp;
    b.metric_late  = cl;
  endfunction

  // step of the correction from the detection metrics, vertex rounded to the nearest table entry
  function automatic int expected_step(burst_c b);
    longint ce, cp, cl, r, d;
    int index, position;
    ce = b.metric_early;
    cp = b.metric_peak;
    cl = b.metric_late;
    r = cl > ce ? cl - ce : ce - cl;
    d = 2 * cp - ce - cl;
    if (2 * cp <= ce + cl || r >= d) index = 128;
    else index = int'((256 * r + d) / (2 * d));
    position = (b.peak_mid ? 16384 : 0) + (cl > ce ? vertex_offset[index] : -vertex_offset[index]);
    if (position > 16384) position -= 32768;
    return position;
  endfunction

  // ---------------------------------------------------------------------------
  // SCOREBOARD
  // ---------------------------------------------------------------------------
  function automatic burst_c find_burst(int c, int seq);
    foreach (plan[c][k]) if (plan[c][k].seq == seq) return plan[c][k];
    return null;
  endfunction

  function automatic void check_tcorr();
    burst_c b;
    int c, last_sent;
    real step;
    c = int'(tcorr.carrier) - lane_base;
    if (c < 0 || c >= LANE || cars[c] == null) begin
      fail($sformatf("correction for unused carrier %0d", c));
      return;
    end
    b = find_burst(c, int'(tcorr.ticket));
    if (b == null || !b.detected || b.det_cycle == 0) begin
      fail($sformatf("correction for carrier %0d ticket %0d without a detection", c, tcorr.ticket));
      return;
    end
    if (b.tcorr_seen) fail($sformatf("second correction for carrier %0d ticket %0d", c, b.seq));
    b.tcorr_seen = 1'b1;
    if (tcorr.payload_end != sym_num_t'(b.u0 + b.length - 1)) begin
      fail($sformatf(
           "payload end %0d, expected %0d", tcorr.payload_end, sym_num_t'(b.u0 + b.length - 1)));
    end
    step = real'(tcorr.step) / 32768.0;
    if (step - b.tau > 0.1 || step - b.tau < -0.1) begin
      fail($sformatf("carrier %0d ticket %0d step %.4f, timing %.4f", c, b.seq, step, b.tau));
    end
    if (vertex_ties) begin
      int want;
      want = expected_step(b);
      vertex_checked++;
      // one LSB for the rounding of the table
      if (int'(tcorr.step) - want > 1 || int'(tcorr.step) - want < -1) begin
        fail($sformatf(
             "carrier %0d ticket %0d step %0d, expected %0d from metrics %0d %0d %0d",
             c,
             b.seq,
             tcorr.step,
             want,
             b.metric_early,
             b.metric_peak,
             b.metric_late
             ));
      end
    end

    // timing-loop stand-in
    last_sent = cars[c].next_mid ? cars[c].next_sym : cars[c].next_sym - 1;
    // applied at the next on-time item, so only if that symbol lies in the payload
    if (cars[c].discard_all || last_sent + 1 > b.u0 + b.length - 1) begin
      b.discarded = 1'b1;
    end else begin
      cars[c].correction_pending = 1'b1;
      cars[c].pending_step = int'(tcorr.step);
      cars[c].pending_ticket = b.seq;
    end
  endfunction

  // The readout's four cubic taps around symbol m at timing tau, and mu
  function automatic void cubic_taps(carrier_c car, int m, real tau, output real x_re[4],
                                     output real x_im[4], output real mu);
    if (tau < 0) begin
      mu = 1.0 + 2.0 * tau;
      x_re = '{car.on_re[m-1], car.mid_re[m-1], car.on_re[m], car.mid_re[m]};
      x_im = '{car.on_im[m-1], car.mid_im[m-1], car.on_im[m], car.mid_im[m]};
    end else begin
      mu = 2.0 * tau;
      x_re = '{car.mid_re[m-1], car.on_re[m], car.mid_re[m], car.on_re[m+1]};
      x_im = '{car.mid_im[m-1], car.on_im[m], car.mid_im[m], car.on_im[m+1]};
    end
  endfunction

  // Es/N0 of the ideal data-aided estimator on the UW, interpolated by the
  // readout's cubic at the given timing and derotated with the true frequency and phase
  function automatic real reference_snr(burst_c b, real tau);
    real sr, si, pz, zr, zi, rot, cr, ci, mu, coherent, x_re[4], x_im[4];
    carrier_c car;
    car = cars[b.carrier];
    sr = 0;
    si = 0;
    pz = 0;
    for (int k = 0; k < b.uw_len; k++) begin
      cubic_taps(car, b.u0 + k, tau, x_re, x_im, mu);
      zr = cubic(x_re[0], x_re[1], x_re[2], x_re[3], mu);
      zi = cubic(x_im[0], x_im[1], x_im[2], x_im[3], mu);
      pz += zr * zr + zi * zi;
      rot = -2.0 * PI * (b.freq * k + b.phase);
      // z conj(u) exp(-j rot)
      cr  = zr * b.re[k] + zi * b.im[k];
      ci  = zi * b.re[k] - zr * b.im[k];
      sr += cr * $cos(rot) - ci * $sin(rot);
      si += cr * $sin(rot) + ci * $cos(rot);
    end
    // the UW points have abs(u)^2 = 2
    coherent = (sr * sr + si * si) / (2.0 * b.uw_len);
    return 10.0 * $log10(coherent / b.uw_len / ((pz - coherent) / (b.uw_len - 1)));
  endfunction

  // Es/N0 against the specification's floor and the reference estimate
  int high_snr_checked;
  real high_snr_excess;  // sum of reported less reference, dB
  real high_snr_lowest;
  function automatic void check_high_snr(burst_c b);
    real reported, reference, floor;
    reported = real'(hdr.snr_db) / 256.0;
    reference = reference_snr(b, b.tau);
    floor = 25.0 - (1.5 + 5.0 * 4.343 / $sqrt(real'(b.uw_len)));
    if (high_snr_checked == 0 || reported < high_snr_lowest) high_snr_lowest = reported;
    high_snr_checked++;
    high_snr_excess += reported - reference;
    $display("HIGH_SNR carrier %0d ticket %0d sent %.2f reference %.2f reported %.2f (at the estimated timing %.2f) frequency %.5f timing %.4f/%.4f",
             b.carrier, b.seq, b.esn0_db, reference, reported,
             reference_snr(b, real'(hdr.timing) / 32768.0), b.freq, real'(hdr.timing) / 32768.0, b.tau);
    if (reported - reference > 3.0 || reported - reference < -3.0)
      fail($sformatf("carrier %0d ticket %0d Es/N0 %.2f dB, reference estimate %.2f dB", b.carrier,
                     b.seq, reported, reference));
    if (b.esn0_db > 25.0 && reported < floor)
      fail($sformatf("carrier %0d ticket %0d Es/N0 %.2f dB, sent %.2f dB, floor %.2f dB", b.carrier,
                     b.seq, reported, b.esn0_db, floor));
  endfunction

  // ---------------------------------------------------------------------------
  // FREQUENCY AND PHASE AGAINST THE BOUND
  // ---------------------------------------------------------------------------
  localparam int BOUND_CELLS = 6;
  real bound_esn0[2] = '{10.0, 18.0};
  // per group: sums of squared errors of sd_est, of the ML estimator and of the
  // block estimator in real arithmetic on the same samples, and of the bounds
  int bound_count[BOUND_CELLS];
  real bound_sq[BOUND_CELLS][7];  // f sd_est, ML, blocks, centre sd_est, ML, blocks, f segments
  real bound_crb[BOUND_CELLS][2];  // frequency, centre phase
  real bound_diff_sq[BOUND_CELLS];  // sd_est less the block estimator, frequency

  // UW products z conj(u) on the readout's cubic at timing tau
  function automatic void uw_products(burst_c b, real tau, ref real xr[], ref real xi[]);
    carrier_c car;
    car = cars[b.carrier];
    xr = new[b.uw_len];
    xi = new[b.uw_len];
    for (int k = 0; k < b.uw_len; k++) begin
      real zr, zi, mu, x_re[4], x_im[4];
      cubic_taps(car, b.u0 + k, tau, x_re, x_im, mu);
      zr = cubic(x_re[0], x_re[1], x_re[2], x_re[3], mu);
      zi = cubic(x_im[0], x_im[1], x_im[2], x_im[3], mu);
      xr[k] = zr * b.re[k] + zi * b.im[k];
      xi[k] = zi * b.re[k] - zr * b.im[k];
    end
  endfunction

  // sum x_k exp(-j 2 pi f (k - c))
  function automatic void turned_sum(real xr[], real xi[], real f, real c, output real ar,
                                     output real ai);
    ar = 0.0;
    ai = 0.0;
    for (int k = 0; k < xr.size(); k++) begin
      real w;
      w = -2.0 * PI * f * (real'(k) - c);
      ar += xr[k] * $cos(w) - xi[k] * $sin(w);
      ai += xr[k] * $sin(w) + xi[k] * $cos(w);
    end
  endfunction

  // Maximum of abs(sum x_k exp(-j 2 pi f k)) by a grid of 1/(8L) and Newton
  // steps on the periodogram, and the phase of the sum at the UW centre
  function automatic void ml_estimate(real xr[], real xi[], output real f, output real centre);
    int n;
    real best, c;
    n = xr.size();
    c = real'(n - 1) / 2.0;
    best = -1.0;
    f = 0.0;
    for (int g = -int'(0.03 * 8 * n); g <= int'(0.03 * 8 * n); g++) begin
      real fg, ar, ai;
      fg = real'(g) / real'(8 * n);
      turned_sum(xr, xi, fg, c, ar, ai);
      if (ar * ar + ai * ai > best) begin
        best = ar * ar + ai * ai;
        f = fg;
      end
    end
    for (int iter = 0; iter < 8; iter++) begin
      real ar, ai, br, bi, dr, di, grad, curv;
      ar = 0.0;
      ai = 0.0;
      br = 0.0;
      bi = 0.0;
      dr = 0.0;
      di = 0.0;
      for (int k = 0; k < n; k++) begin
        real w, t, er, ei;
        t = real'(k) - c;
        w = -2.0 * PI * f * t;
        er = xr[k] * $cos(w) - xi[k] * $sin(w);
        ei = xr[k] * $sin(w) + xi[k] * $cos(w);
        ar += er;
        ai += ei;
        // first and second derivatives in f: factors -j 2 pi t and -(2 pi t)^2
        br += 2.0 * PI * t * ei;
        bi -= 2.0 * PI * t * er;
        dr -= (2.0 * PI * t) ** 2 * er;
        di -= (2.0 * PI * t) ** 2 * ei;
      end
      grad = 2.0 * (br * ar + bi * ai);
      curv = 2.0 * (dr * ar + di * ai) + 2.0 * (br * br + bi * bi);
      if (curv < 0.0) f -= grad / curv;
    end
    begin
      real ar, ai;
      turned_sum(xr, xi, f, c, ar, ai);
      centre = $atan2(ai, ar) / (2.0 * PI);
    end
  endfunction

  // sd_est's own estimator in real arithmetic: weighted cross products of the
  // 8-symbol blocks, or with segments set, cross products of 16-symbol sums,
  // and the blocks turned to the UW centre
  function automatic void block_estimate(real xr[], real xi[], bit segments, output real f,
                                         output real centre);
    int n, nsub;
    real dr[], di[], pr, p_im, omega, tr, ti;
    n = xr.size();
    nsub = n / 8;
    dr = new[nsub];
    di = new[nsub];
    for (int j = 0; j < nsub; j++) begin
      dr[j] = 0.0;
      di[j] = 0.0;
      for (int k = 8 * j; k < 8 * j + 8; k++) begin
        dr[j] += xr[k];
        di[j] += xi[k];
      end
    end
    if (segments) begin
      pr = 0.0;
      p_im = 0.0;
      for (int j = 0; j + 1 < nsub / 2; j++) begin
        real ar, ai, br, bi;
        ar = dr[2*j+2] + dr[2*j+3];
        ai = di[2*j+2] + di[2*j+3];
        br = dr[2*j] + dr[2*j+1];
        bi = di[2*j] + di[2*j+1];
        pr += ar * br + ai * bi;
        p_im += ai * br - ar * bi;
      end
      omega = $atan2(p_im, pr);
    end else begin
      omega = block_omega(dr, di);
    end
    f = omega / (2.0 * PI * 16.0);
    turn_to_centre(dr, di, omega, tr, ti);
    centre = $atan2(ti, tr) / (2.0 * PI);
  endfunction

  // Angle of the weighted cross products of adjacent 8-symbol blocks, times two
  function automatic real block_omega(real dr[], real di[]);
    int nsub;
    real pr, p_im;
    nsub = dr.size();
    pr = 0.0;
    p_im = 0.0;
    for (int j = 0; j + 1 < nsub; j++) begin
      real w;
      w = real'((j + 1) * (nsub - 1 - j));
      pr += w * (dr[j+1] * dr[j] + di[j+1] * di[j]);
      p_im += w * (di[j+1] * dr[j] - dr[j+1] * di[j]);
    end
    return 2.0 * $atan2(p_im, pr);
  endfunction

  // Sum of the blocks, each turned to the UW centre at omega per 16 symbols
  function automatic void turn_to_centre(real dr[], real di[], real omega, output real tr,
                                         output real ti);
    int nsub;
    nsub = dr.size();
    tr = 0.0;
    ti = 0.0;
    for (int j = 0; j < nsub; j++) begin
      real w;
      w = omega * real'(nsub - 1 - 2 * j) / 4.0;
      tr += dr[j] * $cos(w) - di[j] * $sin(w);
      ti += dr[j] * $sin(w) + di[j] * $cos(w);
    end
  endfunction

  function automatic void check_bound(burst_c b);
    real xr[], xi[], snr, n, f_ml, c_ml, f_blk, c_blk, f_seg, c_seg, f_rtl, c_rtl, c_true;
    int group;
    group = b.seq % BOUND_CELLS;
    snr = $pow(10.0, b.esn0_db / 10.0);
    n = real'(b.uw_len);
    uw_products(b, real'(hdr.timing) / 32768.0, xr, xi);
    ml_estimate(xr, xi, f_ml, c_ml);
    block_estimate(xr, xi, 1'b0, f_blk, c_blk);
    block_estimate(xr, xi, 1'b1, f_seg, c_seg);
    f_rtl = real'(hdr.freq) / 65536.0;
    c_rtl = real'(hdr.phase) / 65536.0 + f_rtl * (n - 1.0) / 2.0;
    c_true = b.phase + b.freq * (n - 1.0) / 2.0;
    bound_count[group]++;
    bound_sq[group][0] += (f_rtl - b.freq) ** 2;
    bound_sq[group][1] += (f_ml - b.freq) ** 2;
    bound_sq[group][2] += (f_blk - b.freq) ** 2;
    bound_sq[group][3] += wrap_cycles(c_rtl - c_true) ** 2;
    bound_sq[group][4] += wrap_cycles(c_ml - c_true) ** 2;
    bound_sq[group][5] += wrap_cycles(c_blk - c_true) ** 2;
    bound_sq[group][6] += (f_seg - b.freq) ** 2;
    bound_diff_sq[group] += (f_rtl - f_blk) ** 2;
    bound_crb[group][0] += 3.0 / (2.0 * PI * PI * n * (n * n - 1.0) * snr);
    bound_crb[group][1] += 1.0 / (2.0 * n * snr) / (4.0 * PI * PI);
    if (trace)
      $display("TRACE bound c=%0d ticket=%0d L=%0d %.1f dB f err sd_est %.6f ML %.6f blocks %.6f centre err %.5f %.5f %.5f",
               b.carrier, b.seq, b.uw_len, b.esn0_db, f_rtl - b.freq, f_ml - b.freq, f_blk - b.freq,
               wrap_cycles(c_rtl - c_true), wrap_cycles(c_ml - c_true), wrap_cycles(c_blk - c_true));
  endfunction

  // Limits set from the estimator's own loss against the bound (1.08 to 1.17
  // times in RMS for 16-symbol cross products, NumPy Monte Carlo), before the
  // design was measured: RMS frequency and centre phase errors at most 1.3
  // times the bound, and sd_est within 0.1 of the bound of its own algorithm in
  // real arithmetic on the same samples.
  function automatic void report_bound();
    for (int group = 0; group < BOUND_CELLS; group++) begin
      real cnt, crb_f, crb_c, rms[7], diff;
      cnt = real'(bound_count[group] > 0 ? bound_count[group] : 1);
      crb_f = $sqrt(bound_crb[group][0] / cnt);
      crb_c = $sqrt(bound_crb[group][1] / cnt);
      for (int i = 0; i < 7; i++) rms[i] = $sqrt(bound_sq[group][i] / cnt);
      diff = $sqrt(bound_diff_sq[group] / cnt);
      $display("BOUND UW %0d Es/N0 %.0f dB, %0d bursts: frequency RMS sd_est %.3e, ML %.3e, blocks %.3e, 16-symbol segments %.3e, bound %.3e (sd_est %.2f times, ML %.2f, blocks %.2f, segments %.2f); sd_est less blocks %.3e",
               uw_len_of(group % 3), bound_esn0[group/3], bound_count[group], rms[0], rms[1], rms[2], rms[6],
               crb_f, rms[0] / crb_f, rms[1] / crb_f, rms[2] / crb_f, rms[6] / crb_f, diff);
      $display("BOUND UW %0d Es/N0 %.0f dB: centre phase RMS sd_est %.2e, ML %.2e, blocks %.2e, bound %.2e cycles (sd_est %.2f times, ML %.2f, blocks %.2f)",
               uw_len_of(group % 3), bound_esn0[group/3], rms[3], rms[4], rms[5], crb_c, rms[3] / crb_c,
               rms[4] / crb_c, rms[5] / crb_c);
      if (bound_count[group] < 40) fail($sformatf("group %0d has %0d bursts", group, bound_count[group]));
      if (rms[0] > 1.3 * crb_f) fail($sformatf("frequency RMS %.2f times the bound", rms[0] / crb_f));
      if (rms[3] > 1.3 * crb_c) fail($sformatf("centre phase RMS %.2f times the bound", rms[3] / crb_c));
      if (diff > 0.1 * crb_f) fail($sformatf("frequency %.2f of the bound off the real-valued estimator", diff / crb_f));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // ESTIMATOR IN REAL ARITHMETIC
  // ---------------------------------------------------------------------------
  // sd_est's estimator on the UW at timing tau, from the interpolator's
  // saturated z and s to Es/N0. peak returns the largest magnitudes of the
  // block words on the way, per rail where the design keeps rails apart.
  localparam int PEAK_BLOCK = 0;  // D_j, E_j
  localparam int PEAK_MOMENT = 1;  // M_j, ME_j
  localparam int PEAK_PAIR = 2;  // D'_j + E'_j
  localparam int PEAK_SQUARE = 3;  // abs(D'_j + E'_j)^2
  localparam int PEAK_FIT_NUM = 4;  // b1
  localparam int PEAKS = 5;

  function automatic void estimator_model(burst_c b, real tau, output real f, output real phase,
                                          output real amplitude, output real snr_db,
                                          output real peak[PEAKS]);
    carrier_c car;
    int n, nsub;
    real pz, zs, ss, omega, half, tr, ti, centre, gain, inv_g2;
    real coherent, dot, slope_energy, b1, b2, noise;
    real dr[], di[], mr[], mi[], er[], ei[], nr[], ni[];
    car = cars[b.carrier];
    n = b.uw_len;
    nsub = n / 8;
    dr = new[nsub];
    di = new[nsub];
    mr = new[nsub];
    mi = new[nsub];
    er = new[nsub];
    ei = new[nsub];
    nr = new[nsub];
    ni = new[nsub];
    for (int j = 0; j < nsub; j++) begin
      dr[j] = 0.0;
      di[j] = 0.0;
      mr[j] = 0.0;
      mi[j] = 0.0;
      er[j] = 0.0;
      ei[j] = 0.0;
      nr[j] = 0.0;
      ni[j] = 0.0;
    end
    foreach (peak[i]) peak[i] = 0.0;

    // UW sums
    pz = 0.0;
    zs = 0.0;
    ss = 0.0;
    for (int k = 0; k < n; k++) begin
      int j;
      real x_re[4], x_im[4], mu, zr, zi, sr, si, weight;
      cubic_taps(car, b.u0 + k, tau, x_re, x_im, mu);
      zr = saturate(cubic(x_re[0], x_re[1], x_re[2], x_re[3], mu));
      zi = saturate(cubic(x_im[0], x_im[1], x_im[2], x_im[3], mu));
      sr = saturate(cubic_slope(x_re[0], x_re[1], x_re[2], x_re[3], mu));
      si = saturate(cubic_slope(x_im[0], x_im[1], x_im[2], x_im[3], mu));
      pz += zr * zr + zi * zi;
      zs += zr * sr + zi * si;
      ss += sr * sr + si * si;
      j = k / 8;
      weight = real'(2 * (k % 8) - 7);
      // z conj(u) and s conj(u)
      dr[j] += zr * b.re[k] + zi * b.im[k];
      di[j] += zi * b.re[k] - zr * b.im[k];
      mr[j] += weight * (zr * b.re[k] + zi * b.im[k]);
      mi[j] += weight * (zi * b.re[k] - zr * b.im[k]);
      er[j] += sr * b.re[k] + si * b.im[k];
      ei[j] += si * b.re[k] - sr * b.im[k];
      nr[j] += weight * (sr * b.re[k] + si * b.im[k]);
      ni[j] += weight * (si * b.re[k] - sr * b.im[k]);
    end

    // frequency from the weighted block cross products
    omega = block_omega(dr, di);
    f = omega / (2.0 * PI * 16.0);

    // blocks turned to the UW centre
    turn_to_centre(dr, di, omega, tr, ti);
    centre = $atan2(ti, tr) / (2.0 * PI);
    phase = centre - f * real'(n - 1) / 2.0;
    gain = 1.0 + (8.0 * PI * f) ** 2 * (1.0 - 1.0 / 64.0) / 6.0;
    amplitude = $sqrt(tr * tr + ti * ti) / ($sqrt(2.0) * real'(n)) * gain;
    inv_g2 = 1.0 - 2.0 * (gain - 1.0) + 4.75 * (gain - 1.0) ** 2;

    // derotated blocks, D'_j = D_j - j (w/2) M_j with w = omega / 16 rad per symbol
    half = omega / 32.0;
    coherent = 0.0;
    dot = 0.0;
    slope_energy = 0.0;
    for (int j = 0; j < nsub; j++) begin
      real d_re, d_im, e_re, e_im;
      d_re = dr[j] + half * mi[j];
      d_im = di[j] - half * mr[j];
      e_re = er[j] + half * ni[j];
      e_im = ei[j] - half * nr[j];
      coherent += d_re * d_re + d_im * d_im;
      dot += d_re * e_re + d_im * e_im;
      slope_energy += e_re * e_re + e_im * e_im;
      peak[PEAK_BLOCK] = max_abs(peak[PEAK_BLOCK], '{dr[j], di[j], er[j], ei[j]});
      peak[PEAK_MOMENT] = max_abs(peak[PEAK_MOMENT], '{mr[j], mi[j], nr[j], ni[j]});
      peak[PEAK_PAIR] = max_abs(peak[PEAK_PAIR], '{d_re + e_re, d_im + e_im, 0.0, 0.0});
      peak[PEAK_SQUARE] = max_abs(peak[PEAK_SQUARE], '{(d_re + e_re) ** 2 + (d_im + e_im) ** 2, 0.0, 0.0, 0.0});
    end

    // noise energy less the slope fit
    b1 = zs - dot / 16.0;
    b2 = ss - slope_energy / 16.0;
    peak[PEAK_FIT_NUM] = b1 < 0.0 ? -b1 : b1;
    noise = pz - coherent * inv_g2 / 16.0;
    if (b1 != 0.0 && b2 > 0.0) noise -= b1 * b1 / b2;
    snr_db = 10.0 * $log10(amplitude * amplitude * (real'(n) - real'(n) / 8.0 - 0.5) / noise);
  endfunction

  function automatic real max_abs(real start, real values[4]);
    real result;
    result = start;
    foreach (values[i]) begin
      if (values[i] > result) result = values[i];
      if (-values[i] > result) result = -values[i];
    end
    return result;
  endfunction

  // Header against the estimator in real arithmetic. The limits follow from the
  // fixed-point steps: 16 fraction bits of the header's frequency and phase,
  // the block-loss term and 1/g^2 truncated to 16 fraction bits, which leaves
  // the noise energy uncertain by up to 5e-5 of the UW energy, and log2 tables
  // accurate to 0.012. Above 30 dB that uncertainty passes 0.3 dB, so there the
  // header must only report at least 27 dB.
  localparam real FULL_SCALE_FREQ_LIMIT = 2e-5;  // cycles per symbol
  localparam real FULL_SCALE_PHASE_LIMIT = 2e-4;  // cycles
  localparam real FULL_SCALE_AMP_LIMIT = 0.005;  // relative
  localparam real FULL_SCALE_SNR_LIMIT = 0.3;  // dB
  localparam real FULL_SCALE_SNR_TOP = 30.0;  // dB, highest Es/N0 compared
  int full_scale_checked;
  int full_scale_above;  // model above FULL_SCALE_SNR_TOP
  real full_scale_worst[4];  // frequency, phase, amplitude, Es/N0
  real full_scale_peak[PEAKS];

  // The model reads the UW at its own timing from the detection metrics, so no
  // expected value is taken from the header.
  function automatic void check_full_scale(burst_c b);
    real f, phase, amplitude, snr_db, peak[PEAKS], error[4];
    int step;
    step = expected_step(b);
    if (int'(hdr.timing) - step > 1 || int'(hdr.timing) - step < -1)
      fail($sformatf("carrier %0d ticket %0d timing %0d, expected %0d from the metrics", b.carrier,
                     b.seq, hdr.timing, step));
    estimator_model(b, real'(step) / 32768.0, f, phase, amplitude, snr_db, peak);
    error[0] = real'(hdr.freq) / 65536.0 - f;
    error[1] = wrap_cycles(real'(hdr.phase) / 65536.0 - phase);
    error[2] = real'(hdr.amplitude) / amplitude - 1.0;
    error[3] = real'(hdr.snr_db) / 256.0 - snr_db;
    full_scale_checked++;
    if (snr_db > FULL_SCALE_SNR_TOP) begin
      full_scale_above++;
      error[3] = real'(hdr.snr_db) / 256.0 >= FULL_SCALE_SNR_TOP - 3.0 ? 0.0 : error[3];
    end
    foreach (error[i]) begin
      real magnitude;
      magnitude = error[i] < 0.0 ? -error[i] : error[i];
      if (magnitude > full_scale_worst[i]) full_scale_worst[i] = magnitude;
    end
    foreach (peak[i]) if (peak[i] > full_scale_peak[i]) full_scale_peak[i] = peak[i];
    if (trace)
      $display("TRACE full scale c=%0d ticket=%0d L=%0d f %.6f/%.6f phase %.5f/%.5f amp %0d/%.1f snr %.2f/%.2f block %.0f",
               b.carrier, b.seq, b.uw_len, real'(hdr.freq) / 65536.0, f, real'(hdr.phase) / 65536.0,
               phase, hdr.amplitude, amplitude, real'(hdr.snr_db) / 256.0, snr_db, peak[PEAK_BLOCK]);
    if (error[0] > FULL_SCALE_FREQ_LIMIT || error[0] < -FULL_SCALE_FREQ_LIMIT ||
        error[1] > FULL_SCALE_PHASE_LIMIT || error[1] < -FULL_SCALE_PHASE_LIMIT ||
        error[2] > FULL_SCALE_AMP_LIMIT || error[2] < -FULL_SCALE_AMP_LIMIT ||
        error[3] > FULL_SCALE_SNR_LIMIT || error[3] < -FULL_SCALE_SNR_LIMIT)
      fail($sformatf("carrier %0d ticket %0d off the estimator in real arithmetic: frequency %.2e, phase %.2e, amplitude %.4f, Es/N0 %.3f dB",
                     b.carrier, b.seq, error[0], error[1], error[2], error[3]));
  endfunction

  function automatic void check_header(burst_c b);
    real value, metric_truth, llr_truth, llr_value, snr, n, var_omega, var_center;
    int start_expected;
    b.hdr = hdr;
    b.header_seen = 1'b1;
    if (hdr.carrier != b.desc.carrier || hdr.desc.seq != b.desc.seq
        || hdr.desc.modulation != b.desc.modulation || hdr.desc.length_m1 != b.desc.length_m1
        || hdr.desc.uw_length != b.desc.uw_length || hdr.desc.llr6 != b.desc.cfg.llr6
        || hdr.trk.car_kp_shift != b.desc.cfg.car_kp_shift
        || hdr.trk.car_ki_shift != b.desc.cfg.car_ki_shift || hdr.trk.win_tan != b.desc.cfg.win_tan
        || hdr.trk.win_track != b.desc.cfg.win_track)
      fail($sformatf("carrier %0d ticket %0d descriptor differs", b.carrier, b.seq));
    start_expected = 2 * (b.peak_sym - b.uw_len + 1 - b.open_sym - int'(FILL_SYMBOLS) - b.aperture) +
        int'(b.peak_mid);
    if (int'(hdr.start_offset) != start_expected) begin
      fail($sformatf(
           "carrier %0d ticket %0d start offset %0d, expected %0d",
           b.carrier,
           b.seq,
           hdr.start_offset,
           start_expected
           ));
    end
    if (sym.dropped) return;

    // Cramer-Rao bounds of a tone in complex noise, N = L symbols
    snr = $pow(10.0, b.esn0_db / 10.0);
    n = real'(b.uw_len);
    var_omega = 6.0 / (snr * n * (n * n - 1.0));  // (rad/symbol)^2
    var_center = 1.0 / (2.0 * n * snr);  // rad^2
    value = real'(hdr.timing) / 32768.0;
    st_timing.add(value - b.tau);
    value = real'(hdr.freq) / 65536.0;
    st_freq.add_theory(value - b.freq, var_omega / (4.0 * PI * PI));
    value = real'(hdr.phase) / 65536.0;
    st_phase.add_theory(wrap_cycles(value - b.phase),
                        (var_center + (n - 1.0) * (n - 1.0) / 4.0 * var_omega) / (4.0 * PI * PI));
    value = real'(hdr.phase_payload) / 65536.0;
    st_phase_pl.add_theory(
        wrap_cycles(value - b.phase - b.freq * b.uw_len),
        (var_center + (n + 1.0) * (n + 1.0) / 4.0 * var_omega) / (4.0 * PI * PI));
    st_amp.add_theory(real'(hdr.amplitude) / b.amp - 1.0, var_center);
    st_snr.add_theory(real'(hdr.snr_db) / 256.0 - b.esn0_db, ideal_rms(b.uw_len, 1'b0) ** 2);
    if (test_name == "high_snr") check_high_snr(b);
    if (full_scale) check_full_scale(b);
    if (bound_cells) check_bound(b);
    if (trace)
      $display("TRACE ref snr %.2f at the estimated timing %.2f", reference_snr(b, b.tau),
               reference_snr(b, real'(hdr.timing) / 32768.0));
    if (trace)
      $display(
          "TRACE @%0d hdr c=%0d ticket=%0d L=%0d tau %.3f/%.3f f %.5f/%.5f ph %.4f/%.4f amp %0d/%.0f snr %.2f/%.2f llr %0d*2^-%0d/%.5f",
          cycle,
          b.carrier,
          b.seq,
          b.uw_len,
          real'(hdr.timing) / 32768.0,
          b.tau,
          real'(hdr.freq) / 65536.0,
          b.freq,
          real'(hdr.phase) / 65536.0,
          b.phase,
          hdr.amplitude,
          b.amp,
          real'(hdr.snr_db) / 256.0,
          b.esn0_db,
          hdr.llr_mant,
          hdr.llr_exp,
          2.0 * b.amp / b.n0 / (b.llr6 ? 0.25 : 1.0)
      );
    metric_truth = real'(b.metric_peak) / (2.0 * real'(b.power));
    if (metric_truth < 255.0) st_metric.add(real'(hdr.metric) / 256.0 / metric_truth - 1.0);
    llr_truth = 2.0 * b.amp / b.n0 / (b.llr6 ? 0.25 : 1.0);
    llr_value = real'(hdr.llr_mant) * $pow(2.0, -real'(hdr.llr_exp));
    st_llr.add_theory(llr_value / llr_truth - 1.0, ideal_rms(b.uw_len, 1'b1) ** 2);

    if (real'(hdr.timing) / 32768.0 - b.tau > 0.1 || real'(hdr.timing) / 32768.0 - b.tau < -0.1)
      fail($sformatf(
           "carrier %0d ticket %0d timing %.4f, true %.4f",
           b.carrier,
           b.seq,
           real'(hdr.timing) / 32768.0,
           b.tau
           ));
    // Clipping at twice full scale moves the UW samples to the corners of the
    // 16-bit range and loses most of the rotation, so est_full_scale checks the
    // frequency against the estimator on the same samples instead.
    if (!full_scale &&
        (real'(hdr.freq) / 65536.0 - b.freq > 0.003 || real'(hdr.freq) / 65536.0 - b.freq < -0.003))
      fail($sformatf(
           "carrier %0d ticket %0d frequency %.5f, true %.5f",
           b.carrier,
           b.seq,
           real'(hdr.freq) / 65536.0,
           b.freq
           ));
  endfunction

  // RMS errors of the ideal data-aided SNR estimator (known timing and frequency) at
  // Es/N0 10 dB, from a NumPy Monte Carlo of 20,000 UWs per length
  function automatic real ideal_rms(int uw_len, bit llr);
    case (uw_len)
      32: return llr ? 0.215 : 0.89;
      48: return llr ? 0.164 : 0.71;
      default: return llr ? 0.140 : 0.61;
    endcase
  endfunction

  function automatic real expected_value(burst_c b, int n, bit imag, output bit straight);
    carrier_c car;
    real mu, tau_h, x_re[4], x_im[4];
    car = cars[b.carrier];
    straight = b.seam_seen && n >= b.seam_sym;
    tau_h = real'(b.hdr.timing) / 32768.0;
    // at the seam symbol after a negative step that leaves the mid sample
    // before it within one input sample of the corrected instant, the seam
    // polynomial across the step
    if (straight && n == b.seam_sym && tau_h < 0
        && 0.5 + tau_h < real'(b.desc.cfg.sym_inc) / 33554432.0) begin
      straight = 1'b0;
      mu = 1.0 + 2.0 * tau_h;
      if (!imag) seam_gap_count++;
      if (imag)
        return saturate(seam_cubic(car.mid_im[n-1], car.mid_im[n], car.on_im[n+1], car.mid_im[n+1], mu));
      return saturate(seam_cubic(car.mid_re[n-1], car.mid_re[n], car.on_re[n+1], car.mid_re[n+1], mu));
    end
    if (straight) return imag ? real'(car.on_im[n]) : real'(car.on_re[n]);
    cubic_taps(car, n, tau_h, x_re, x_im, mu);
    if (imag) return saturate(cubic(x_im[0], x_im[1], x_im[2], x_im[3], mu));
    return saturate(cubic(x_re[0], x_re[1], x_re[2], x_re[3], mu));
  endfunction

  function automatic void check_symbol();
    burst_c b;
    int c, n;
    c = int'(sym.carrier) - lane_base;
    if (c < 0 || c >= LANE || cars[c] == null) begin
      fail($sformatf("symbol of unused carrier %0d", c));
      return;
    end
    if (cycle - last_out_cycle[c] < MIN_SPACING) begin
      fail($sformatf("carrier %0d symbols %0d clocks apart", c, cycle - last_out_cycle[c]));
    end
    last_out_cycle[c] = cycle;

    b = null;
    foreach (plan[c][k]) begin
      if (b == null && plan[c][k].detected && !plan[c][k].finished) b = plan[c][k];
    end
    if (b == null) begin
      fail($sformatf("symbol of carrier %0d without an open burst", c));
      return;
    end
    if (sym.first != !b.header_seen) begin
      fail($sformatf("carrier %0d ticket %0d first flag %0d", c, b.seq, sym.first));
    end
    if (sym.first) begin
      b.first_cycle = cycle;
      b.next_index  = b.uw_len;
      check_header(b);
      if (aligned) begin
        if (!group_last_first.exists(b.seq) || group_last_first[b.seq] < cycle)
          group_last_first[b.seq] = cycle;
      end
    end
    n = b.u0 + int'(sym.index);

    if (sym.dropped) begin
      longint issue;
      issue = cycle - READOUT_LATENCY;
      if (!sym.last) fail("dropped item without last");
      // a burst dropped on its first item may have lost its UW instead
      if (sym.first) n = b.u0 - 1;
      if (!(write_cycle[c].exists(n + 256) && write_cycle[c][n+256] <= issue + 1)) begin
        fail($sformatf(
             "carrier %0d ticket %0d dropped at index %0d before symbol %0d was overwritten",
             c,
             b.seq,
             sym.index,
             n
             ));
      end
      if (!b.late_detection && c != 0) fail($sformatf("carrier %0d ticket %0d dropped", c, b.seq));
      b.finished = 1'b1;
      b.dropped  = 1'b1;
      dropped_bursts++;
      if (sym.first) dropped_at_first++;
      else dropped_in_payload++;
      return;
    end

    if (int'(sym.index) != b.next_index) begin
      fail($sformatf(
           "carrier %0d ticket %0d index %0d, expected %0d", c, b.seq, sym.index, b.next_index));
    end
    b.next_index = int'(sym.index) + 1;
    begin
      bit straight;
      real want_re, want_im;
      want_re = expected_value(b, n, 1'b0, straight);
      want_im = expected_value(b, n, 1'b1, straight);
      if (straight) b.straight_count++;
      else b.interp_count++;
      // read before the burst's own seam reached sd_est
      if (restarted && !straight && stale_seam[c] && b.seq == stale_ticket[c] &&
          $signed(SYM_W'(n - stale_sym[c])) >= 0 &&
          (!b.seam_seen || cycle - READOUT_LATENCY <= b.seam_cycle))
        stale_reads[c]++;
      // seam symbol against the sample at its corrected instant
      if (cars[c].clamp_seam && b.seam_seen && n == b.seam_sym && cars[c].ideal_re.exists(n)) begin
        real error;
        error = $sqrt((real'(sym.data.re) - real'(cars[c].ideal_re[n])) ** 2 +
                      (real'(sym.data.im) - real'(cars[c].ideal_im[n])) ** 2) / b.amp;
        seam_checked++;
        seam_error_sum += error ** 2;
        if (error > seam_error_worst) seam_error_worst = error;
        if (trace)
          $display("TRACE seam c=%0d ticket=%0d tau=%.4f error %.4f", c, b.seq,
                   real'(b.hdr.timing) / 32768.0, error);
      end
      if (real'(sym.data.re) - want_re > 2.5 || real'(sym.data.re) - want_re < -2.5 ||
          real'(sym.data.im) - want_im > 2.5 || real'(sym.data.im) - want_im < -2.5) begin
        fail($sformatf(
             "carrier %0d ticket %0d index %0d (%s) got (%0d, %0d) expected (%.1f, %.1f)",
             c,
             b.seq,
             sym.index,
             straight ? "straight" : "interpolated",
             int'(sym.data.re),
             int'(sym.data.im),
             want_re,
             want_im
             ));
      end
    end
    if (sym.last != (int'(sym.index) == b.length - 1)) begin
      fail($sformatf("carrier %0d ticket %0d last flag at index %0d", c, b.seq, sym.index));
    end
    if (sym.last) begin
      b.finished = 1'b1;
      finished_bursts++;
      if (b.straight_count > 0 && b.interp_count > 0) seam_bursts++;
    end
  endfunction

  bit trace;
  int reset_edges;

  task automatic monitor();
    if (trace && sym.valid && sym.first)
      $display(
          "TRACE @%0d sym c=%0d first=%0d last=%0d drop=%0d index=%0d data=(%0d,%0d)",
          cycle,
          sym.carrier,
          sym.first,
          sym.last,
          sym.dropped,
          sym.index,
          int'(sym.data.re),
          int'(sym.data.im)
      );
    if (trace && tcorr.valid)
      $display(
          "TRACE @%0d tcorr c=%0d ticket=%0d step=%0d end=%0d",
          cycle,
          tcorr.carrier,
          tcorr.ticket,
          tcorr.step,
          tcorr.payload_end
      );
    if (trace && det.valid)
      $display(
          "TRACE @%0d det c=%0d ticket=%0d peak=%0d mid=%0d",
          cycle,
          det.desc.carrier,
          det.desc.seq,
          det.peak_sym,
          det.peak_mid
      );
    if (in_reset) begin
      if (reset_edges > 0 && (sym.valid || tcorr.valid)) fail("output during reset");
      reset_edges++;
      return;
    end
    if (tcorr.valid) check_tcorr();
    if (sym.valid) check_symbol();
  endtask

  function automatic bit all_done();
    for (int c = 0; c < LANE; c++) begin
      foreach (plan[c][k]) if (!plan[c][k].finished) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // CLOCKING
  // ---------------------------------------------------------------------------
  bit running;

  always @(posedge clk) cycle <= cycle + 1;

  // estimate ready while the readout still serves the carrier's previous burst
  int handoff_waits;
  always @(posedge clk) begin
    if (rst_n && dut.u_calc.u_post.pr_valid_r && !dut.res_ready &&
        dut.u_readout.busy_r[dut.res.hdr.desc.carrier[2:0]] && !$past(
            dut.u_calc.u_post.pr_valid_r
        ))
      handoff_waits++;
  end

  // overwritten carrier waiting while the read port goes to a handoff or a UW read
  int drop_collisions;
  always @(posedge clk) begin
    if (rst_n && dut.u_readout.cand_drop != '0 && (dut.u_readout.handoff || dut.u_readout.o_uw_grant))
      drop_collisions++;
  end

  always @(posedge clk) begin
    if (trace && dut.u_calc.u_post.p_state_r == dut.u_calc.u_post.P_DONE && !dut.u_calc.u_post.pr_valid_r)
      $display(
          "TRACE @%0d post c=%0d pow=%0d amp_c=%0d noise=%0d segs=%0d,%0d %0d,%0d %0d,%0d %0d,%0d omega=%0d mag=%0d shifts=%0d,%0d",
          cycle,
          dut.u_calc.u_post.p_entry.desc.carrier,
          dut.u_calc.u_post.p_pow_r,
          dut.u_calc.u_post.u_amplitude.amp_c_r,
          dut.u_calc.u_post.u_amplitude.noise_r,
          dut.u_calc.u_post.block_seg_re[0],
          dut.u_calc.u_post.block_seg_im[0],
          dut.u_calc.u_post.block_seg_re[1],
          dut.u_calc.u_post.block_seg_im[1],
          dut.u_calc.u_post.block_seg_re[2],
          dut.u_calc.u_post.block_seg_im[2],
          dut.u_calc.u_post.block_seg_re[3],
          dut.u_calc.u_post.block_seg_im[3],
          dut.u_calc.u_post.u_frequency.omega_r,
          dut.u_calc.u_post.u_rotation.mag_r,
          dut.u_calc.u_post.u_frequency.seg_shift_r,
          dut.u_calc.u_post.u_rotation.t_shift_r
      );
  end

  always @(negedge clk) begin
    if (running) begin
      monitor();
      drive();
    end
  end

  // ---------------------------------------------------------------------------
  // RESET IN MID-TRAFFIC
  // ---------------------------------------------------------------------------
  task automatic reset_and_restart();
    in_reset = 1'b1;
    reset_edges = 0;
    rst_n = 1'b0;
    repeat (20) @(negedge clk);
    // the lane restarts its symbol numbers and tickets with the reset
    planned_bursts  = 0;
    finished_bursts = 0;
    restarted = 1'b1;
    for (int c = 0; c < LANE; c++) seq_next[c] = 0;
    start_traffic();
    rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  function automatic bit first_seams_in();
    bit reading;
    reading = 1'b0;
    if (cycle < last_seam_cycle + 4) return 1'b0;
    for (int c = 0; c < LANE; c++) begin
      if (cars[c] == null) continue;
      if (!plan[c][0].seam_seen) return 1'b0;
      if (plan[c][0].header_seen && !plan[c][0].finished) reading = 1'b1;
    end
    return reading;
  endfunction

  // latest seam of an even ticket per carrier, which the reset must forget
  function automatic void note_stale_seams();
    string line;
    line = "";
    for (int c = 0; c < LANE; c++) begin
      stale_seam[c] = 1'b0;
      stale_reads[c] = 0;
      if (cars[c] == null) continue;
      foreach (plan[c][k]) begin
        if (plan[c][k].seam_seen && plan[c][k].seq % 2 == 0 &&
            (!stale_seam[c] || plan[c][k].seq > stale_ticket[c])) begin
          stale_seam[c] = 1'b1;
          stale_ticket[c] = plan[c][k].seq;
          stale_sym[c] = plan[c][k].seam_sym;
        end
      end
      line = {line, $sformatf(" c%0d ticket %0d seam %0d", c, stale_ticket[c], stale_sym[c])};
      if (plan[c][0].header_seen && !plan[c][0].finished) line = {line, " (in readout)"};
    end
    $display("RESET @%0d after the seams of%s", cycle, line);
  endfunction

  // ---------------------------------------------------------------------------
  // TEST FLOW
  // ---------------------------------------------------------------------------
  initial begin
    bit ok;
    cycle = 0;
    errors = 0;
    running = 1'b0;
    in_reset = 1'b1;
    rst_n = 1'b0;
    item = '0;
    det = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "accuracy";
    trace = $test$plusargs("trace");

    // defaults
    bursts_per_carrier = 30;
    carriers_used = LANE;
    esn0_db = 10.0;
    payload_min = 32;
    payload_max = 160;
    guard_min = 0;
    first_sym = 65536 - 1500;
    lane_base = 0;
    guard_max = 40;
    aligned = 1'b0;
    discard_all = 1'b0;
    uw_late_burst = -1;
    vertex_ties = 1'b0;
    late_edge = 1'b0;
    short_uw = 1'b0;
    freq_min = 0.0;
    esn0_max = 0.0;
    clamp_seam = 1'b0;
    bound_cells = 1'b0;
    seam_reset = 1'b0;
    tau_min = 0.0;
    full_scale = 1'b0;
    restarted = 1'b0;
    last_seam_cycle = 0;
    watchdog_cycles = 3_000_000;
    reset_at = -1;
    for (int c = 0; c < LANE; c++) begin
      period[c] = 20;
      late_symbols[c] = 0;
    end

    case (test_name)
      // pulse tails of a stronger burst just before the UW would count as noise
      "accuracy": guard_min = 8;
      "seam": begin
        lane_base = 8;
        esn0_db = 30.0;
        bursts_per_carrier = 8;
      end
      // seam items clamped after negative steps, four rates
      "seam_step": begin
        clamp_seam = 1'b1;
        esn0_db = 40.0;
        bursts_per_carrier = 8;
        for (int c = 0; c < LANE; c++) period[c] = c < 2 ? 20 : c < 4 ? 25 : c < 6 ? 32 : 40;
      end
      "discard": begin
        discard_all = 1'b1;
        bursts_per_carrier = 8;
        esn0_db = 20.0;
      end
      "catchup": begin
        aligned = 1'b1;
        payload_min = 32;
        payload_max = 32;
        bursts_per_carrier = 6;
        esn0_db = 20.0;
      end
      "overflow": begin
        carriers_used = 2;
        period[0] = 4;
        late_symbols[0] = 150;
        payload_min = 1200;
        payload_max = 1400;
        bursts_per_carrier = 3;
        uw_late_burst = 1;
        esn0_db = 20.0;
      end
      // a second burst of a carrier is estimated while its first is still read out
      "backlog": begin
        carriers_used = 2;
        period[0] = 6;
        guard_max = 0;
        payload_min = 32;
        payload_max = 48;
        bursts_per_carrier = 6;
        esn0_db = 20.0;
      end
      // every vertex exactly halfway between two table entries
      "vertex": begin
        vertex_ties = 1'b1;
        bursts_per_carrier = 4;
        esn0_db = 20.0;
      end
      // payload overruns on four carriers while the other four keep the estimator busy
      "overrun_mix": begin
        for (int c = 0; c < 4; c++) begin
          period[c] = 8;
          late_symbols[c] = 180;
        end
        for (int c = 4; c < LANE; c++) period[c] = 40;
        // the timing-loop stand-in drops every correction, so a grid step never lands
        // between the placement of a burst and its UW
        discard_all = 1'b1;
        payload_min = 120;
        payload_max = 200;
        guard_min = 8;
        guard_max = 16;
        bursts_per_carrier = 8;
        esn0_db = 20.0;
      end
      // 64-symbol bursts back to back, detected after the openings of later bursts
      "opening": begin
        late_edge = 1'b1;
        carriers_used = 4;
        payload_min = 32;
        payload_max = 32;
        guard_min = 0;
        guard_max = 0;
        bursts_per_carrier = 8;
        for (int c = 0; c < LANE; c++) late_symbols[c] = 40 + 30 * c;
        esn0_db = 20.0;
      end
      // one carrier at high Es/N0 with offsets near 1% of the symbol rate
      "high_snr": begin
        carriers_used = 1;
        short_uw = 1'b1;
        freq_min = 0.009;
        esn0_db = 25.0;
        esn0_max = 28.0;
        bursts_per_carrier = 64;
        payload_min = 32;
        payload_max = 64;
        guard_min = 8;
      end
      // frequency and phase against the bound, UW 32, 48 and 64 at 10 and 18 dB
      "freq_bound": begin
        bound_cells = 1'b1;
        guard_min = 8;
        bursts_per_carrier = 150;
        payload_min = 32;
        payload_max = 64;
        watchdog_cycles = 6_000_000;
      end
      // UW samples at twice full scale, so the block sums reach their largest values
      "full_scale": begin
        full_scale = 1'b1;
        esn0_db = 30.0;
        bursts_per_carrier = 8;
      end
      "reset": begin
        bursts_per_carrier = 6;
        reset_at = 9000;
        esn0_db = 20.0;
      end
      // Reset while first bursts are read out after their seams, tickets reused
      // after it. At 200 ksym/s the seam follows the correction by up to one
      // symbol, so the first payload symbols of carriers 0 and 2 are read before it.
      "reset_seam": begin
        seam_reset = 1'b1;
        carriers_used = 4;
        bursts_per_carrier = 2;
        tau_min = 0.15;
        esn0_db = 20.0;
        period[0] = 320;
        period[2] = 320;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if ($value$plusargs("esn0=%f", esn0_db)) $display("Es/N0 set to %.1f dB", esn0_db);
    st_timing = new("timing", "symbols", 0.01, 0.03);
    st_freq = new("frequency", "cycles/symbol", 0.0002, 0.0006);
    st_phase = new("phase", "cycles", 0.004, 0.02);
    st_phase_pl = new("phase_payload", "cycles", 0.004, 0.02);
    // the cubic interpolator loses up to 3 % of the amplitude near tau = +-0.25
    st_amp = new("amplitude", "relative", 0.03, 0.05);
    st_snr = new("snr", "dB", 0.5, 1.0);
    st_metric = new("metric", "relative", 0.01, 0.015);
    st_llr = new("llr_scale", "relative", 0.12, 0.3);
    st_freq.rms_factor = 1.3;
    st_phase.rms_factor = 1.3;
    st_phase_pl.rms_factor = 1.3;
    st_amp.rms_factor = 1.3;
    st_snr.rms_factor = 1.3;
    st_llr.rms_factor = 1.3;

    // UW table
    for (int u = 0; u < UW_ENTRIES; u++) begin
      uw_table[u].symbols = {$urandom, $urandom, $urandom, $urandom};
      uw_table[u].length = uw_code_of(u);
      uw_table[u].threshold = 16'h2000;
    end
    active = '0;

    if (vertex_ties || full_scale) make_vertex_table();
    repeat (5) @(posedge clk);
    start_traffic();
    for (int c = 0; c < LANE; c++) active[c] = cars[c] != null;
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    running = 1'b1;

    while (!all_done()) begin
      @(posedge clk);
      if (cycle > watchdog_cycles) begin
        $display("ERROR watchdog: %0d cycles, %0d of %0d bursts finished", cycle, finished_bursts,
                 planned_bursts);
        $fatal(1, "TEST FAILED (watchdog)");
      end
      // reset once the estimator and the readout both hold work
      if (reset_at >= 0 && cycle >= reset_at && dut.u_calc.o_queued != 0 &&
          dut.u_readout.busy_r != '0) begin
        @(negedge clk);
        $display(
            "RESET @%0d with %0d detections queued, readout contexts busy %b, %0d bursts finished",
            cycle, dut.u_calc.o_queued, dut.u_readout.busy_r, finished_bursts);
        if (dut.u_calc.o_queued == 0 || dut.u_readout.busy_r == '0)
          fail("reset did not hit the estimator and the readout in mid-traffic");
        reset_and_restart();
        reset_at = -1;
      end
      // reset once every first burst has its seam and one of them is still read out
      if (seam_reset && !restarted && first_seams_in()) begin
        @(negedge clk);
        note_stale_seams();
        reset_and_restart();
      end
    end
    repeat (400) @(posedge clk);
    running = 1'b0;

    // REPORT
    $display(
        "bursts planned %0d, finished %0d, dropped %0d, with both interpolated and straight symbols %0d",
        planned_bursts, finished_bursts, dropped_bursts, seam_bursts);
    $display("seam symbols interpolated across the step %0d", seam_gap_count);
    ok = 1'b1;
    case (test_name)
      "accuracy": begin
        ok &= st_timing.report();
        ok &= st_freq.report();
        ok &= st_phase.report();
        ok &= st_phase_pl.report();
        ok &= st_amp.report();
        ok &= st_snr.report();
        ok &= st_metric.report();
        ok &= st_llr.report();
      end
      "seam": begin
        if (seam_bursts == 0) fail("no burst had symbols on both sides of its seam");
        for (int c = 0; c < LANE; c++)
        foreach (plan[c][k])
        if (!plan[c][k].seam_seen)
          fail($sformatf("carrier %0d ticket %0d saw no seam", c, plan[c][k].seq));
      end
      "seam_step": begin
        real seam_rms;
        int clamped;
        clamped = 0;
        for (int c = 0; c < LANE; c++) if (cars[c] != null) clamped += cars[c].clamped_seams;
        seam_rms = $sqrt(seam_error_sum / real'(seam_checked > 0 ? seam_checked : 1));
        $display("SEAM_STEP %0d seam symbols checked, %0d seam items clamped, error %.4f RMS, worst %.4f of the amplitude (limits 0.05, 0.2)",
                 seam_checked, clamped, seam_rms, seam_error_worst);
        if (seam_checked < 40 || clamped < 20) fail("too few seams after a negative step");
        if (seam_rms > 0.05 || seam_error_worst > 0.2) fail("seam symbol off its corrected instant");
      end
      "discard": begin
        for (int c = 0; c < LANE; c++)
        foreach (plan[c][k])
        if (plan[c][k].straight_count != 0) fail("straight symbol after a discarded correction");
      end
      "catchup": begin
        real worst, total;
        int groups;
        worst  = 0.0;
        total  = 0.0;
        groups = 0;
        foreach (group_first_det[g]) begin
          real average;
          average = real'(group_last_first[g] - group_first_det[g]) / real'(LANE);
          $display(
              "CATCHUP group %0d: first detection @%0d, last first symbol @%0d, %.1f clocks per detection",
              g, group_first_det[g], group_last_first[g], average);
          if (average > worst) worst = average;
          total += average;
          groups++;
        end
        $display("CATCHUP average %.1f clocks per detection, worst group %.1f (limit 160)",
                 total / groups, worst);
        if (worst > 160.0) fail("estimator slower than 160 clocks per detection");
        for (int c = 0; c < LANE; c++)
        foreach (plan[c][k]) if (plan[c][k].dropped) fail("burst dropped in catch-up");
      end
      "backlog": begin
        $display("BACKLOG handoffs that waited for the previous burst of their carrier: %0d",
                 handoff_waits);
        if (handoff_waits == 0) fail("no estimate waited for the readout of its carrier");
        if (dropped_bursts != 0) fail("burst dropped in the backlog test");
      end
      "vertex": begin
        $display("VERTEX %0d corrections checked against the timing model", vertex_checked);
        if (vertex_checked != planned_bursts) fail("not every burst gave a checked correction");
      end
      "overrun_mix": begin
        $display("OVERRUN_MIX dropped inside the payload %0d, drops waiting behind a handoff or UW read %0d",
                 dropped_in_payload, drop_collisions);
        if (drop_collisions == 0) fail("no overwritten carrier waited behind a handoff or a UW read");
        for (int c = 4; c < LANE; c++)
        foreach (plan[c][k]) if (plan[c][k].dropped) fail($sformatf("carrier %0d dropped", c));
      end
      "overflow": begin
        $display("OVERFLOW dropped at the first item %0d, inside the payload %0d",
                 dropped_at_first, dropped_in_payload);
        if (dropped_at_first == 0 || dropped_in_payload == 0)
          fail("expected both a lost UW and a payload overrun");
        foreach (plan[1][k]) if (plan[1][k].dropped) fail("carrier 1 dropped");
      end
      "high_snr": begin
        real bias;
        bias = high_snr_excess / real'(high_snr_checked > 0 ? high_snr_checked : 1);
        $display("HIGH_SNR %0d bursts, reported less reference %.2f dB on average, lowest reported %.2f dB",
                 high_snr_checked, bias, high_snr_lowest);
        if (high_snr_checked != planned_bursts) fail("not every burst gave a checked header");
        if (bias > 0.5 || bias < -0.5) fail("Es/N0 biased against the reference estimate");
      end
      "freq_bound": report_bound();
      "full_scale": begin
        string names[PEAKS] = '{"block sum", "moment", "D'_j + E'_j", "its square", "b1"};
        real bounds[PEAKS];
        bounds = '{real'(sd_est_post_pkg::BLOCK_MAX), real'(sd_est_post_pkg::MOMENT_MAX),
                   real'(sd_est_post_pkg::PAIR_MAX), real'(sd_est_post_pkg::SQUARE_MAX),
                   real'(sd_est_post_pkg::FIT_NUM_MAX)};
        $display("FULL_SCALE %0d headers against the estimator in real arithmetic, worst frequency %.2e (limit %.0e), phase %.2e (limit %.0e), amplitude %.4f (limit %.3f), Es/N0 %.3f dB (limit %.1f, %0d bursts above %.0f dB)",
                 full_scale_checked, full_scale_worst[0], FULL_SCALE_FREQ_LIMIT, full_scale_worst[1],
                 FULL_SCALE_PHASE_LIMIT, full_scale_worst[2], FULL_SCALE_AMP_LIMIT, full_scale_worst[3],
                 FULL_SCALE_SNR_LIMIT, full_scale_above, FULL_SCALE_SNR_TOP);
        foreach (names[i])
          $display("FULL_SCALE largest %s %.4g, bound %.4g (%.3f)", names[i], full_scale_peak[i], bounds[i],
                   full_scale_peak[i] / bounds[i]);
        if (full_scale_checked != planned_bursts) fail("not every burst gave a checked header");
        if (full_scale_peak[PEAK_BLOCK] < 0.9 * bounds[PEAK_BLOCK])
          fail("block sums below 90 % of their bound");
      end
      "reset_seam": begin
        if (!restarted) fail("no reset after the first seams");
        for (int c = 0; c < LANE; c++) begin
          if (cars[c] == null) continue;
          $display("RESET_SEAM carrier %0d: ticket %0d seam %0d before the reset, %0d symbols at or after it interpolated in the ticket's next burst before its own seam",
                   c, stale_ticket[c], stale_sym[c], stale_reads[c]);
          if (!stale_seam[c] || stale_reads[c] == 0)
            fail($sformatf("carrier %0d read no symbol past a seam from before the reset", c));
        end
      end
      "opening": begin
        $display("OPENING detections sent after a later opening of their carrier: %0d",
                 behind_later_open);
        if (behind_later_open == 0) fail("no detection behind a later opening");
      end
      default: ;
    endcase
    if (!ok) fail("estimate statistics outside their limits");
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
