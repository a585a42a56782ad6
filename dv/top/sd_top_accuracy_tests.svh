  // ---------------------------------------------------------------------------
  // ESTIMATOR ACCURACY AT THE PORTS
  // ---------------------------------------------------------------------------
  // Six burst kinds (UW of 32, 48 and 64 symbols, QPSK and 8PSK payloads)
  // taken in turn by the entries of every carrier, all at the Es/N0 of
  // +esn0_db. The frequency and phase of each record are compared with the
  // burst that the model sent. The phase is taken after one constant per
  // carrier, as the specification fixes no phase reference for the chain
  // (NCO 0 on every carrier, so that constant does not change at openings).
  // The bounds are the Cramer-Rao bounds of a data-aided estimate from L known
  // symbols at the burst's Es/N0:
  //   var(f) = 3 / (2 pi^2 L (L^2 - 1) Es/N0) cycles^2 per symbol^2,
  //   var(phase at symbol n) = 1 / (2 L Es/N0) + (2 pi (n - (L - 1) / 2))^2 var(f) rad^2.
  // The record's phase is at the first UW symbol (n = 0), where the limit is
  // checked. The UW centre and the first payload symbol (n = L, from the
  // record's phase and frequency) are reported beside it.
  localparam int ACC_KINDS = 6;
  localparam int ACC_MIN_BURSTS = 200;
  localparam real ACC_LIMIT = 2.0;  // RMS error over the bound's deviation
  localparam int ACC_TURN_RUN = 8;  // payload symbols turned alike for a slip

  // Slip trace of +tap, per burst kind
  typedef struct {
    int  traced;
    int  model;  // loop model from the header
    int  both;  // the model and sd_trk
    int  ml;  // loop model from the maximum-likelihood estimate
    int  truth;  // loop model from the true phase and frequency
    real apart;  // degrees between the model and sd_trk before a crossing
    real follow[2];  // the same with sd_trk's decisions, fixed and tracking mode
  } acc_tally_t;

  static function int acc_kind(int uw_len, int modulation);
    return ((modulation == 2) ? 3 : 0) + ((uw_len == 32) ? 0 : (uw_len == 48) ? 1 : 2);
  endfunction

  static function string acc_kind_name(int kind);
    return $sformatf("uw%0d_%s", uw_length_of(kind % 3), (kind < 3) ? "qpsk" : "8psk");
  endfunction

  // Longest run of payload symbols that the LLR signs decide turned by one
  // nonzero multiple of the constellation's symmetry angle, as the
  // scoreboard's slip check finds it but at every Es/N0, with the run's
  // first symbol and the share of symbols from there to the payload end that
  // are turned by the same multiple
  function int turned_run(rec_item r, tx_burst b, output int first, output real share);
    int nb = bits_per_symbol(b.entry.modulation);
    int steps = (b.entry.modulation == 0) ? 2 : (b.entry.modulation == 1) ? 4 : 8;
    int ns = b.payload_symbols();
    int turns[];
    first = 0;
    share = 0.0;
    if (r.llr.size() != b.llr_count()) return 0;
    turns = new[ns];
    for (int s = 0; s < ns; s++) begin
      int  d[3] = '{0, 0, 0};
      bit  erased = 1'b0;
      int  n = b.uw_len + s;
      real dr;
      real di;
      for (int j = 0; j < nb; j++) begin
        if (r.llr[s*nb+j] == 0) erased = 1'b1;
        d[j] = (r.llr[s*nb+j] < 0) ? 1 : 0;
      end
      map_symbol(b.entry.modulation, d[0], d[1], d[2], n, dr, di);
      turns[s] = erased ? -1 : (int'($floor($atan2(di * b.sym_re[n] - dr * b.sym_im[n],
                                                   dr * b.sym_re[n] + di * b.sym_im[n]) /
                                            TWO_PI * steps + 0.5)) + steps) % steps;
    end
    return longest_turn(turns, first, share);
  endfunction

  // Longest run of equal nonzero turns (-1 for an erased decision)
  static function int longest_turn(int turns[], output int first, output real share);
    int run = 0;
    int best = 0;
    int alike = 0;
    first = 0;
    share = 0.0;
    foreach (turns[s]) begin
      if (turns[s] <= 0) run = 0;
      else if (s > 0 && turns[s] == turns[s-1]) run++;
      else run = 1;
      if (run > best) begin
        best  = run;
        first = s - run + 1;
      end
    end
    if (best == 0) return 0;
    for (int s = first; s < turns.size(); s++) alike += (turns[s] == turns[first]);
    share = real'(alike) / (turns.size() - first);
    return best;
  endfunction

  // Matched filter output of a burst at symbol k of its UW from the ADC
  // samples that the signal generator kept, mixed down by the carrier's
  // frequency only, so the frequency offset passes the filter as in the chain.
  // A sampling offset in symbols moves the instant off the true one.
  function void acc_mf_symbol(tx_burst b, int k, output real zr, output real zi,
                              input real offset = 0.0);
    real tp = b.sym_period();
    real tk = b.t0 + (k + offset) * tp;
    longint t_lo = longint'($ceil(tk - PULSE_SPAN * tp));
    longint t_hi = longint'($floor(tk + PULSE_SPAN * tp));
    zr = 0.0;
    zi = 0.0;
    for (longint t = t_lo; t <= t_hi; t++) begin
      real xr;
      real xi;
      real ph;
      real h;
      if (t < env.sig.kept_t0 || t - env.sig.kept_t0 >= env.sig.kept_i.size()) continue;
      xr = real'(env.sig.kept_i[t-env.sig.kept_t0]) - env.sig.dc_re;
      xi = real'(env.sig.kept_q[t-env.sig.kept_t0]) - env.sig.dc_im;
      ph = -TWO_PI * frac(b.fc_norm * real'(t));
      h = b.pulse.at((real'(t) - tk) / tp);
      zr += (xr * $cos(ph) - xi * $sin(ph)) * h;
      zi += (xr * $sin(ph) + xi * $cos(ph)) * h;
    end
  endfunction

  // Reference estimates from the model's matched filter at the true timing,
  // or a sampling offset from it: the sd_est rule (phase step between
  // 16-symbol sums of z conj(u)) and the
  // maximum-likelihood frequency (peak of the UW periodogram, refined on
  // three grids) with its phase at the UW centre
  function void acc_reference(tx_burst b, output real f_step, output real f_ml,
                              output real phase_centre, input real offset = 0.0);
    int  l = b.uw_len;
    real centre = (l - 1) / 2.0;
    real dr[];
    real di[];
    real xr = 0.0;
    real xi = 0.0;
    real sr[4] = '{0.0, 0.0, 0.0, 0.0};
    real si[4] = '{0.0, 0.0, 0.0, 0.0};
    real h = 4.0e-4;
    real ar;
    real ai;
    dr = new[l];
    di = new[l];
    for (int k = 0; k < l; k++) begin
      real zr;
      real zi;
      acc_mf_symbol(b, k, zr, zi, offset);
      dr[k] = zr * b.sym_re[k] + zi * b.sym_im[k];
      di[k] = zi * b.sym_re[k] - zr * b.sym_im[k];
      sr[k/16] += dr[k];
      si[k/16] += di[k];
    end
    for (int j = 0; j + 1 < l / 16; j++) begin
      xr += sr[j+1] * sr[j] + si[j+1] * si[j];
      xi += si[j+1] * sr[j] - sr[j+1] * si[j];
    end
    f_step = $atan2(xi, xr) / (TWO_PI * 16.0);
    f_ml = f_step;
    repeat (3) begin
      real best = -1.0;
      real power[3];
      real f_best = f_ml;
      for (int g = -10; g <= 10; g++) begin
        real f = f_ml + g * h;
        real p = acc_periodogram(dr, di, f, centre, ar, ai);
        if (p > best) begin
          best   = p;
          f_best = f;
        end
      end
      for (int g = -1; g <= 1; g++) power[g+1] = acc_periodogram(dr, di, f_best + g * h, centre, ar, ai);
      if (power[0] + power[2] - 2.0 * power[1] < 0.0)
        f_best += h * (power[0] - power[2]) / (2.0 * (power[0] + power[2] - 2.0 * power[1]));
      f_ml = f_best;
      h = h / 10.0;
    end
    void'(acc_periodogram(dr, di, f_ml, centre, ar, ai));
    phase_centre = $atan2(ai, ar) / TWO_PI;
  endfunction

  static function real acc_periodogram(real dr[], real di[], real f, real centre, output real ar,
                                       output real ai);
    ar = 0.0;
    ai = 0.0;
    foreach (dr[k]) begin
      real ph = -TWO_PI * f * (k - centre);
      ar += dr[k] * $cos(ph) - di[k] * $sin(ph);
      ai += dr[k] * $sin(ph) + di[k] * $cos(ph);
    end
    return ar * ar + ai * ai;
  endfunction

  // Carrier loop of the tracker notes in real arithmetic on the payload that
  // sd_est handed to sd_trk, started from a phase (cycles at the first payload
  // symbol) and frequency of choice. It gives the loop's phase error against
  // the sent carrier (truth, cycles at the first payload symbol, in sd_est's
  // output frame) and the decisions turned against the sent symbols. With
  // follow set it takes sd_trk's decisions instead of its own. A QPSK symbol
  // whose index from the UW start is below 64 takes the gear's gains
  // 2^-(kp - 1) and 2^-(ki - 2), each limited to 2^p for the amplitude
  // a = m 2^p (1 <= m < 2).
  function bit acc_loop(tap_burst t, tx_burst b, real truth, real theta0, real nu0, bit follow,
                        output real error_deg[], output int turns[]);
    int  l = b.uw_len;
    int  ns = b.payload_symbols();
    int  steps = (b.entry.modulation == 1) ? 4 : 8;
    real base = (b.entry.modulation == 1) ? 0.125 : 0.0;
    real tan_m = real'(b.cfg.win_tan);
    real gain_p = 2.0 ** (-b.cfg.car_kp);
    real gain_i = 2.0 ** (-b.cfg.car_ki);
    real amp = (t.amplitude > 0) ? real'(t.amplitude) : 1.0;
    int  amp_exp = 0;
    real gear_p;
    real gear_i;
    real theta = theta0;
    real nu = nu0;
    real offset = 0.0;
    error_deg = new[ns];
    turns = new[ns];
    while (2.0 ** (amp_exp + 1) <= amp) amp_exp++;
    gear_p = 2.0 ** (-((b.cfg.car_kp - 1 > -amp_exp) ? b.cfg.car_kp - 1 : -amp_exp));
    gear_i = 2.0 ** (-((b.cfg.car_ki - 2 > -amp_exp) ? b.cfg.car_ki - 2 : -amp_exp));
    if (b.entry.modulation == 2 && tan_m > 6786.0) tan_m = 6786.0;
    if (b.entry.modulation == 1 && tan_m > 16383.0) tan_m = 16383.0;
    tan_m = tan_m / 16384.0;
    for (int s = 0; s < ns; s++) begin
      int  n = l + s;
      real zr;
      real zi;
      real a;
      real dr;
      real di;
      real vr;
      real vi;
      real wr;
      real wi;
      real e;
      bit  gear = b.entry.modulation == 1 && n < 64;
      if (!t.est_re.exists(n) || !t.trk_re.exists(n)) return 1'b0;
      error_deg[s] = 360.0 * wrap_half(theta - truth - b.phase_at(real'(n)) + b.phase_at(real'(l)));
      zr = t.est_re[n] * $cos(TWO_PI * theta) + t.est_im[n] * $sin(TWO_PI * theta);
      zi = t.est_im[n] * $cos(TWO_PI * theta) - t.est_re[n] * $sin(TWO_PI * theta);
      if (follow) a = $atan2(t.trk_im[n], t.trk_re[n]) / TWO_PI;
      else a = $atan2(zi, zr) / TWO_PI;
      a = base + $floor((a - base) * steps + 0.5) / steps;
      dr = $cos(TWO_PI * a);
      di = $sin(TWO_PI * a);
      turns[s] = (int'($floor($atan2(di * b.sym_re[n] - dr * b.sym_im[n],
                                     dr * b.sym_re[n] + di * b.sym_im[n]) / TWO_PI * steps + 0.5)) +
                  steps) % steps;
      vr = zr * dr + zi * di;
      vi = zi * dr - zr * di;
      e = vi / (TWO_PI * amp);
      wr = vr * $cos(TWO_PI * offset) - vi * $sin(TWO_PI * offset);
      wi = vr * $sin(TWO_PI * offset) + vi * $cos(TWO_PI * offset);
      if (fabs(wi) <= tan_m * wr) begin
        nu += (gear ? gear_i : gain_i) * e;
        theta += nu + (gear ? gear_p : gain_p) * e;
        offset = b.cfg.win_track ? 0.0 : offset + (gear ? gear_p : gain_p) * e;
      end else theta += nu;
    end
    return 1'b1;
  endfunction

  // First payload symbol at which a phase error passes half the symmetry
  // angle, -1 if none does
  static function int acc_crossing(real error_deg[], real half_deg);
    foreach (error_deg[s]) if (fabs(error_deg[s]) > half_deg) return s;
    return -1;
  endfunction

  // Degrees from a symbol to the nearest QPSK or 8PSK decision boundary
  static function real acc_boundary_margin(int modulation, real re, real im);
    real step = (modulation == 1) ? 90.0 : 45.0;
    real angle = $atan2(im, re) * 180.0 / PI - ((modulation == 1) ? 45.0 : 0.0);
    return step / 2.0 - fabs(angle - step * $floor(angle / step + 0.5));
  endfunction

  // Slip trace of one burst: sd_est's header, the maximum-likelihood estimate
  // and the truth at the first payload symbol, sd_trk's phase error (its
  // derotation, from sd_est's output and its own), and the loop model run on
  // the same sd_est output from the header, from the maximum-likelihood
  // estimate and from the truth
  function void acc_trace(rec_item r, tx_burst b, int kind, real constant, int turned,
                          int turn_first, real f_ml, real ml_centre, inout acc_tally_t tally);
    int  l = b.uw_len;
    int  ns = b.payload_symbols();
    real half = (b.entry.modulation == 1) ? 45.0 : 22.5;
    real truth = constant + b.phase_at(real'(l));
    real theta_ml = constant + ml_centre + f_ml * (l - (l - 1) / 2.0);
    real tracked[];
    real loop_hdr[];
    real loop_ml[];
    real loop_true[];
    real loop_follow[];
    int  turns_hdr[];
    int  turns_follow[];
    int  turns_ml[];
    int  turns_true[];
    int  run_hdr;
    int  run_ml;
    int  run_true;
    int  first_hdr;
    int  first_ml;
    int  first_true;
    int  cross_tracked;
    int  cross_hdr;
    int  upto;
    real share;
    real apart = 0.0;
    real follow_apart = 0.0;
    int  gap = -1;  // first symbol with the model 0.5 degrees from sd_trk
    int  closest = -1;  // sd_trk's output nearest a decision boundary before the gap
    real margin = 0.0;
    string mode = "fixed";
    tap_burst t;
    if (!lane_tap::has(r.carrier, r.seq)) return;
    t = lane_tap::get(r.carrier, r.seq);
    if (!t.have_hdr) return;
    tracked = new[ns];
    for (int s = 0; s < ns; s++) begin
      int n = l + s;
      if (!t.est_re.exists(n) || !t.trk_re.exists(n)) return;
      tracked[s] = 360.0 * wrap_half($atan2(t.est_im[n] * t.trk_re[n] - t.est_re[n] * t.trk_im[n],
                                           t.est_re[n] * t.trk_re[n] + t.est_im[n] * t.trk_im[n]) /
                                    TWO_PI - truth - b.phase_at(real'(n)) + b.phase_at(real'(l)));
    end
    if (!acc_loop(t, b, truth, t.phase_payload, t.freq, 1'b0, loop_hdr, turns_hdr)) return;
    void'(acc_loop(t, b, truth, t.phase_payload, t.freq, 1'b1, loop_follow, turns_follow));
    void'(acc_loop(t, b, truth, theta_ml, f_ml, 1'b0, loop_ml, turns_ml));
    void'(acc_loop(t, b, truth, truth, b.f_off, 1'b0, loop_true, turns_true));
    run_hdr  = longest_turn(turns_hdr, first_hdr, share);
    run_ml   = longest_turn(turns_ml, first_ml, share);
    run_true = longest_turn(turns_true, first_true, share);
    cross_tracked = acc_crossing(tracked, half);
    cross_hdr = acc_crossing(loop_hdr, half);
    upto = ns;
    if (cross_tracked >= 0 && cross_tracked < upto) upto = cross_tracked;
    if (cross_hdr >= 0 && cross_hdr < upto) upto = cross_hdr;
    for (int s = 0; s < upto; s++)
      if (fabs(360.0 * wrap_half((tracked[s] - loop_hdr[s]) / 360.0)) > apart)
        apart = fabs(360.0 * wrap_half((tracked[s] - loop_hdr[s]) / 360.0));
    foreach (loop_follow[s])
      if (fabs(360.0 * wrap_half((tracked[s] - loop_follow[s]) / 360.0)) > follow_apart)
        follow_apart = fabs(360.0 * wrap_half((tracked[s] - loop_follow[s]) / 360.0));
    foreach (loop_follow[s])
      if (gap < 0 && fabs(360.0 * wrap_half((tracked[s] - loop_follow[s]) / 360.0)) > 0.5) gap = s;
    for (int s = (gap > 30) ? gap - 30 : 0; s <= gap; s++) begin
      real to_edge = acc_boundary_margin(b.entry.modulation, t.trk_re[l+s], t.trk_im[l+s]);
      if (closest < 0 || to_edge < margin) begin
        closest = s;
        margin = to_edge;
      end
    end
    if (apart > tally.apart) tally.apart = apart;
    if (follow_apart > tally.follow[b.cfg.win_track]) tally.follow[b.cfg.win_track] = follow_apart;
    if (b.cfg.win_track) mode = "tracking";
    tally.traced++;
    tally.model += (run_hdr >= ACC_TURN_RUN);
    tally.both += (run_hdr >= ACC_TURN_RUN && turned >= ACC_TURN_RUN);
    tally.ml += (run_ml >= ACC_TURN_RUN);
    tally.truth += (run_true >= ACC_TURN_RUN);
    $display(
        "TRACE carrier %0d seq %0d %s %s: at the first payload symbol the header is %.2f degrees and %.3e cycles/symbol off, the maximum-likelihood estimate %.2f and %.3e; sd_trk crosses %.1f degrees at payload symbol %0d and ends %.1f off, run of %0d turned from %0d; loop model from the header crosses at %0d, ends %.1f off, run %0d from %0d, %.2f degrees from sd_trk before that and %.2f at most when it takes sd_trk's decisions (first 0.5 degrees at %0d, after sd_trk's output at %0d, %.2f degrees from a decision boundary); from the maximum-likelihood estimate ends %.1f off, run %0d from %0d; from the truth ends %.1f off, run %0d from %0d",
        r.carrier, r.seq, acc_kind_name(kind), mode,
        360.0 * wrap_half(t.phase_payload - truth), t.freq - b.f_off,
        360.0 * wrap_half(theta_ml - truth), f_ml - b.f_off, half, cross_tracked, tracked[ns-1],
        turned, turn_first, cross_hdr, loop_hdr[ns-1], run_hdr, first_hdr, apart, follow_apart,
        gap, closest, margin, loop_ml[ns-1], run_ml, first_ml, loop_true[ns-1], run_true, first_true);
  endfunction

  task automatic est_accuracy();
    plan_knobs k = all_carriers();
    rec_item r[$];
    tx_burst t[$];
    real esn0_db = 10.0;
    real es;
    real constant[16];
    int n[ACC_KINDS];
    int slips[ACC_KINDS];
    real f_sum[ACC_KINDS];
    real f_sq[ACC_KINDS];
    real f_worst[ACC_KINDS];
    string f_worst_at[ACC_KINDS];
    real off_sum[ACC_KINDS];
    real off_sq[ACC_KINDS];
    real off_err[ACC_KINDS];
    real p0_sum[ACC_KINDS];  // first UW symbol, degrees
    real p0_sq[ACC_KINDS];
    real pc_sq[ACC_KINDS];  // UW centre
    real pp_sum[ACC_KINDS];  // first payload symbol
    real pp_sq[ACC_KINDS];
    real p0_worst[ACC_KINDS];
    real step_sq[ACC_KINDS];  // reference estimates on the model's matched filter
    real ml_sq[ACC_KINDS];
    real ml_phase_sq[ACC_KINDS];
    real uw_step_err[8];
    real uw_off_step[8];
    int uw_n[8];  // frequency error against the offset per UW entry
    real uw_off[8];
    real uw_off_sq[8];
    real uw_err[8];
    real uw_off_err[8];
    string p0_worst_at[ACC_KINDS];
    bit tap = $test$plusargs("tap");
    acc_tally_t tally[ACC_KINDS];
    void'($value$plusargs("esn0_db=%f", esn0_db));
    es = undb(esn0_db);
    k.periods = '{20.0, 32.0};
    k.alternate = 1'b1;
    k.nco_random = 1'b0;
    k.len_min = 96;
    k.len_max = 96;
    k.max_bursts = 40;
    k.b2b_percent = 50;
    k.load = 0.8;
    env.bk.esn0_db = esn0_db;
    env.bk.gain_step_db = 0.0;
    env.bk.strong_mask = 0;
    env.sb.strict_bits = 1'b0;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    env.reset(8, 1'b1);
    env.sig.keep = 1'b1;
    if (tap) begin
      lane_tap::clear();
      lane_tap::enabled = 1'b1;
    end
    begin
      plan_gen g = new(k, env.sf_len);
      plan_bank b = g.make(env.uw);
      // UW entry u holds length code u mod 3, so the 32 and 48-symbol UWs
      // have three entries each and the 64-symbol UW two, taken in turn
      for (int c = 0; c < 16; c++)
        foreach (b.per_carrier[c][i]) begin
          int kind = (i + c) % ACC_KINDS;
          int turn = (i + c) / ACC_KINDS;
          b.per_carrier[c][i].uw = kind % 3 + 3 * (turn % ((kind % 3 == 2) ? 2 : 3));
          b.per_carrier[c][i].modulation = (kind < 3) ? 1 : 2;
        end
      bank_run(b, (frames > 0) ? frames : 5);
    end
    detected(epoch_first, r, t);

    // CARRIER CONSTANTS
    // The circular mean of the error at the UW centre, weighted by L
    for (int c = 0; c < 16; c++) begin
      real sc = 0.0;
      real ss = 0.0;
      foreach (r[i]) begin
        real centre = (t[i].uw_len - 1) / 2.0;
        real e = r[i].phase + r[i].freq * centre - t[i].phase_at(centre);
        if (r[i].carrier != c) continue;
        sc += t[i].uw_len * $cos(TWO_PI * e);
        ss += t[i].uw_len * $sin(TWO_PI * e);
      end
      constant[c] = $atan2(ss, sc) / TWO_PI;
    end

    // ERRORS PER BURST
    foreach (r[i]) begin
      int  kind = acc_kind(t[i].uw_len, t[i].entry.modulation);
      int  l = t[i].uw_len;
      real centre = (l - 1) / 2.0;
      real fe = r[i].freq - t[i].f_off;
      real e0 = 360.0 * wrap_half(r[i].phase - constant[r[i].carrier] - t[i].phase_at(0.0));
      real ec = 360.0 * wrap_half(
          r[i].phase + r[i].freq * centre - constant[r[i].carrier] - t[i].phase_at(centre));
      real ep = 360.0 * wrap_half(
          r[i].phase + r[i].freq * l - constant[r[i].carrier] - t[i].phase_at(real'(l)));
      string at = $sformatf("carrier %0d seq %0d", r[i].carrier, r[i].seq);
      int turn_first;
      real turn_share;
      int turned = turned_run(r[i], t[i], turn_first, turn_share);
      int nbits = t[i].llr_count();
      int late_errors = 0;
      real sd_f = $sqrt(3.0 / (2.0 * PI * PI * l * (l * l - 1.0) * es));
      real f_step;
      real f_ml;
      real ml_centre;
      real em;
      acc_reference(t[i], f_step, f_ml, ml_centre);
      em = 360.0 * wrap_half(ml_centre - t[i].phase_at(centre));
      step_sq[kind] += (f_step - t[i].f_off) ** 2;
      ml_sq[kind] += (f_ml - t[i].f_off) ** 2;
      ml_phase_sq[kind] += em * em;
      uw_step_err[t[i].entry.uw] += f_step - t[i].f_off;
      uw_off_step[t[i].entry.uw] += t[i].f_off * (f_step - t[i].f_off);
      if (r[i].llr.size() == nbits)
        for (int j = nbits / 2; j < nbits; j++) late_errors += ((r[i].llr[j] < 0) != t[i].bits[j]);
      n[kind]++;
      f_sum[kind] += fe;
      f_sq[kind] += fe * fe;
      off_sum[kind] += t[i].f_off;
      off_sq[kind] += t[i].f_off * t[i].f_off;
      off_err[kind] += t[i].f_off * fe;
      uw_n[t[i].entry.uw]++;
      uw_off[t[i].entry.uw] += t[i].f_off;
      uw_off_sq[t[i].entry.uw] += t[i].f_off * t[i].f_off;
      uw_err[t[i].entry.uw] += fe;
      uw_off_err[t[i].entry.uw] += t[i].f_off * fe;
      p0_sum[kind] += e0;
      p0_sq[kind] += e0 * e0;
      pc_sq[kind] += ec * ec;
      pp_sum[kind] += ep;
      pp_sq[kind] += ep * ep;
      if (fabs(fe) > fabs(f_worst[kind])) begin
        f_worst[kind] = fe;
        f_worst_at[kind] = $sformatf("%s (sent %.5f)", at, t[i].f_off);
      end
      if (fabs(e0) > fabs(p0_worst[kind])) begin
        p0_worst[kind] = e0;
        p0_worst_at[kind] = at;
      end
      // Bursts far off in frequency or with many late bit errors, for the record
      if (fabs(fe) > 3.0 * sd_f || turned >= ACC_TURN_RUN || late_errors > nbits / 16)
        $display(
            "burst %s %s: sent %.5f, frequency error %.3e (%.1f bound deviations, the sd_est rule on the model's matched filter %.3e, maximum likelihood %.3e), phase error %.1f at the first UW symbol, %.1f at the centre, %.1f at the first payload symbol, %0d bit errors in the second half of %0d bits, %0d symbols turned alike",
            at, acc_kind_name(kind), t[i].f_off, fe, fe / sd_f, f_step - t[i].f_off,
            f_ml - t[i].f_off, e0, ec, ep, late_errors, nbits - nbits / 2, turned);
      if (tap)
        acc_trace(r[i], t[i], kind, constant[r[i].carrier], turned, turn_first, f_ml, ml_centre,
                  tally[kind]);
      if (turned >= ACC_TURN_RUN) begin
        slips[kind]++;
        env.error($sformatf(
                  "%s: payload symbols from %0d of %0d decided turned alike (%.0f%% of them to the end), a cycle slip (%s)",
                  at, turn_first, t[i].payload_symbols(), 100.0 * turn_share,
                  env.sb.neighbours(t[i])));
      end
    end

    if (tap)
      for (int kind = 0; kind < ACC_KINDS; kind++)
        $display(
            "TRACE %s: %0d bursts traced; sd_trk slips %0d; the loop model on the same sd_est output slips %0d from the header (%0d of them with sd_trk), %0d from the maximum-likelihood estimate and %0d from the true phase and frequency; the model's phase is at most %.2f degrees from sd_trk's before either crosses half the symmetry angle, and %.2f (fixed mode) and %.2f (tracking mode) at any symbol when it takes sd_trk's decisions",
            acc_kind_name(kind), tally[kind].traced, slips[kind], tally[kind].model,
            tally[kind].both, tally[kind].ml, tally[kind].truth, tally[kind].apart,
            tally[kind].follow[0], tally[kind].follow[1]);

    // FREQUENCY ERROR SLOPE PER UW
    for (int u = 0; u < 8; u++) begin
      real m = (uw_n[u] > 0) ? uw_n[u] : 1;
      real v = uw_off_sq[u] / m - (uw_off[u] / m) ** 2;
      int unsigned w[5];
      env.uw[u].words(w);
      $display("UW entry %0d: words 0 to 4 of the table %08x %08x %08x %08x %08x", u, w[0], w[1], w[2],
               w[3], w[4]);
      $display(
          "UW entry %0d (%0d symbols): %0d bursts, frequency error slope on the offset %.4f, bias %.2e; the sd_est rule on the model's matched filter %.4f, %.2e",
          u, uw_length_of(u % 3), uw_n[u],
          (v > 0.0) ? (uw_off_err[u] / m - uw_off[u] / m * uw_err[u] / m) / v : 0.0, uw_err[u] / m,
          (v > 0.0) ? (uw_off_step[u] / m - uw_off[u] / m * uw_step_err[u] / m) / v : 0.0,
          uw_step_err[u] / m);
    end

    // FIGURES AND LIMITS
    $display("Es/N0 %.2f dB, bounds for data-aided estimation from L known symbols", esn0_db);
    for (int kind = 0; kind < ACC_KINDS; kind++) begin
      int  l = uw_length_of(kind % 3);
      real var_f = 3.0 / (2.0 * PI * PI * l * (l * l - 1.0) * es);
      real var_c = 1.0 / (2.0 * l * es);
      real sd_f = $sqrt(var_f);
      real sd_0 = $sqrt(var_c + (PI * (l - 1)) ** 2 * var_f) * 180.0 / PI;
      real sd_c = $sqrt(var_c) * 180.0 / PI;
      real sd_p = $sqrt(var_c + (PI * (l + 1)) ** 2 * var_f) * 180.0 / PI;
      real m = (n[kind] > 0) ? n[kind] : 1;
      real f_rms = $sqrt(f_sq[kind] / m);
      real f_bias = f_sum[kind] / m;
      real off_var = off_sq[kind] / m - (off_sum[kind] / m) ** 2;
      real slope = (off_var > 0.0) ?
          (off_err[kind] / m - off_sum[kind] / m * f_bias) / off_var : 0.0;
      real p0_rms = $sqrt(p0_sq[kind] / m);
      real pc_rms = $sqrt(pc_sq[kind] / m);
      real pp_rms = $sqrt(pp_sq[kind] / m);
      // First payload symbol from the centre and frequency errors, if they are independent
      real pp_from = $sqrt(pc_rms * pc_rms + (180.0 * (l + 1) * f_rms) ** 2);
      string tag = $sformatf("top_est_acc_%0ddb_%s", int'(esn0_db), acc_kind_name(kind));
      $display(
          "%s: %0d bursts, %0d slips; frequency RMS %.3e bias %.2e cycles/symbol, bound %.3e, ratio %.2f, error slope on the offset %.4f, worst %.3e at %s",
          acc_kind_name(kind), n[kind], slips[kind], f_rms, f_bias, sd_f, f_rms / sd_f, slope,
          f_worst[kind], f_worst_at[kind]);
      $display(
          "%s: phase RMS (bias) in degrees at the first UW symbol %.2f (%.2f), bound %.2f, ratio %.2f, worst %.1f at %s; UW centre %.2f, bound %.2f, ratio %.2f; first payload symbol %.2f (%.2f), bound %.2f, ratio %.2f, %.2f from the centre and frequency errors",
          acc_kind_name(kind), p0_rms, p0_sum[kind] / m, sd_0, p0_rms / sd_0, p0_worst[kind],
          p0_worst_at[kind], pc_rms, sd_c, pc_rms / sd_c, pp_rms, pp_sum[kind] / m, sd_p,
          pp_rms / sd_p, pp_from);
      $display(
          "%s: on the model's matched filter at the true timing, frequency RMS %.3e by the sd_est rule (ratio %.2f), %.3e by maximum likelihood (ratio %.2f), phase at the centre %.2f degrees by maximum likelihood (ratio %.2f)",
          acc_kind_name(kind), $sqrt(step_sq[kind] / m), $sqrt(step_sq[kind] / m) / sd_f,
          $sqrt(ml_sq[kind] / m), $sqrt(ml_sq[kind] / m) / sd_f, $sqrt(ml_phase_sq[kind] / m),
          $sqrt(ml_phase_sq[kind] / m) / sd_c);
      env.figure({tag, "_freq_step_rule_rms"}, $sqrt(step_sq[kind] / m), "-");
      env.figure({tag, "_freq_ml_rms"}, $sqrt(ml_sq[kind] / m), "-");
      env.figure({tag, "_bursts"}, n[kind], $sformatf(">=%0d", ACC_MIN_BURSTS));
      env.figure({tag, "_freq_rms"}, f_rms, $sformatf("<=%.3e", ACC_LIMIT * sd_f));
      env.figure({tag, "_freq_bias"}, f_bias, "-");
      env.figure({tag, "_freq_crb_ratio"}, f_rms / sd_f, $sformatf("<=%.1f", ACC_LIMIT));
      env.figure({tag, "_phase_uw0_rms_deg"}, p0_rms, $sformatf("<=%.2f", ACC_LIMIT * sd_0));
      env.figure({tag, "_phase_uw0_bias_deg"}, p0_sum[kind] / m, "-");
      env.figure({tag, "_phase_uw0_crb_ratio"}, p0_rms / sd_0, $sformatf("<=%.1f", ACC_LIMIT));
      env.figure({tag, "_phase_centre_rms_deg"}, pc_rms, "-");
      env.figure({tag, "_phase_payload_rms_deg"}, pp_rms, "-");
      if (n[kind] < ACC_MIN_BURSTS)
        env.error($sformatf("%s: %0d bursts measured, %0d needed", acc_kind_name(kind), n[kind],
                            ACC_MIN_BURSTS));
      if (f_rms > ACC_LIMIT * sd_f)
        env.error($sformatf("%s: frequency error %.3e RMS, above %.1f times the bound's %.3e",
                            acc_kind_name(kind), f_rms, ACC_LIMIT, sd_f));
      if (p0_rms > ACC_LIMIT * sd_0)
        env.error($sformatf(
                  "%s: phase error at the first UW symbol %.2f degrees RMS, above %.1f times the bound's %.2f",
                  acc_kind_name(kind), p0_rms, ACC_LIMIT, sd_0));
    end
  endtask

  // ---------------------------------------------------------------------------
  // 8PSK BIT ERROR RATE
  // ---------------------------------------------------------------------------
  // Bit error rate of Gray 8PSK in AWGN, from the probability of each
  // decision sector under the phase density of a point with noise, averaged
  // over the sent points by the Hamming distance of the labels
  static function real psk8_phase_density(real theta, real es);
    real c = $cos(theta);
    return $exp(-es) / TWO_PI * (1.0 + $sqrt(4.0 * PI * es) * c * $exp(es * c * c) *
                                 qfunc(-$sqrt(2.0 * es) * c));
  endfunction

  static function real psk8_ber(real esn0_db);
    localparam int STEPS = 256;  // Simpson intervals per sector
    int  label[8] = '{0, 1, 3, 2, 6, 7, 5, 4};  // point k to its label b0b1b2
    real es = undb(esn0_db);
    real sector[8];
    real ber = 0.0;
    for (int k = 0; k < 8; k++) begin
      real a = (2 * k - 1) * PI / 8.0;
      real h = PI / 4.0 / STEPS;
      real sum = psk8_phase_density(a, es) + psk8_phase_density(a + PI / 4.0, es);
      for (int s = 1; s < STEPS; s++) sum += ((s % 2) ? 4.0 : 2.0) * psk8_phase_density(a + s * h, es);
      sector[k] = sum * h / 3.0;
    end
    for (int i = 0; i < 8; i++)
      for (int k = 1; k < 8; k++) ber += $countones(label[i] ^ label[(i+k)%8]) * sector[k];
    return ber / 24.0;
  endfunction

  // Es/N0 at which the theory gives a bit error rate
  static function real psk8_esn0_of(real ber);
    real lo = -10.0;
    real hi = 30.0;
    repeat (60) begin
      real mid = (lo + hi) / 2.0;
      if (psk8_ber(mid) > ber) lo = mid;
      else hi = mid;
    end
    return (lo + hi) / 2.0;
  endfunction

  // The plan of top_ber with 8PSK payloads at the Es/N0 of +esn0_db, odd
  // carriers measured and even ones 10 dB up. The loss is the test's Es/N0
  // less the Es/N0 at which the theory gives the measured rate, and the
  // limit of 0.5 dB is the margin of the QPSK target (theory at 6.5 dB for a
  // test at 7 dB), as the requirements set none for 8PSK.
  task automatic ber_8psk();
    localparam real LOSS_LIMIT_DB = 0.5;
    plan_knobs k = all_carriers();
    rec_item r[$];
    tx_burst t[$];
    real esn0_db = 12.06;
    int min_errors = 100;
    int slips = 0;
    real measured;
    real theory;
    real loss;
    void'($value$plusargs("esn0_db=%f", esn0_db));
    void'($value$plusargs("min_errors=%d", min_errors));
    k.periods = '{32.0};
    k.modulation = 2;
    k.uw_len_code = 2;
    k.len_min = 576;
    k.len_max = 576;
    k.max_bursts = 8;
    k.b2b_percent = 60;
    k.load = 0.85;
    env.sf_len = 131072;
    env.bk.esn0_db = esn0_db;
    env.bk.gain_step_db = 0.0;
    env.bk.strong_mask = 16'h5555;
    env.sb.measure_mask = 16'haaaa;
    env.sb.strict_bits = 1'b0;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    env.reset(8, 1'b1);
    knob_run(k, (frames > 0) ? frames : 2);
    detected(epoch_first, r, t);
    foreach (r[i]) begin
      int  turn_first;
      real turn_share;
      if (turned_run(r[i], t[i], turn_first, turn_share) >= ACC_TURN_RUN) begin
        slips++;
        env.error($sformatf(
                  "carrier %0d seq %0d: payload symbols from %0d of %0d decided turned alike (%.0f%% of them to the end), a cycle slip (%s)",
                  r[i].carrier, r[i].seq, turn_first, t[i].payload_symbols(), 100.0 * turn_share,
                  env.sb.neighbours(t[i])));
      end
    end
    measured = (env.sb.bits_measured > 0) ? real'(env.sb.errors_measured) / env.sb.bits_measured : 1.0;
    theory = psk8_ber(esn0_db);
    loss = (env.sb.errors_measured > 0) ? esn0_db - psk8_esn0_of(measured) : 0.0;
    $display("8PSK BER at Es/N0 %.2f dB: %0d errors in %0d bits, %.3e against theory %.3e, loss %.3f dB, %0d slips",
             esn0_db, env.sb.errors_measured, env.sb.bits_measured, measured, theory, loss, slips);
    env.figure($sformatf("top_ber_8psk_esn0_%0d_ber", int'($floor(esn0_db * 100.0 + 0.5))), measured,
               $sformatf("theory %.3e", theory));
    env.figure($sformatf("top_ber_8psk_esn0_%0d_loss_db", int'($floor(esn0_db * 100.0 + 0.5))), loss,
               $sformatf("<=%.1f", LOSS_LIMIT_DB));
    if (env.sb.errors_measured < min_errors)
      env.error($sformatf("%0d bit errors counted, %0d needed", env.sb.errors_measured, min_errors));
    if (loss > LOSS_LIMIT_DB)
      env.error($sformatf("8PSK BER %.3e at Es/N0 %.2f dB, %.2f dB from theory", measured, esn0_db, loss));
  endtask
