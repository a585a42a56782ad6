// Reference model of the estimator testbench: stream generator, timing-loop stand-in, detector and estimate statistics.
package est_tb_pkg;
  import sd_pkg::*;
  import sd_tb_math_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam int PULSE_SPAN = 8;  // symbols either side of a pulse centre
  localparam int NOISE_TAPS = 24;  // quarter symbols either side

  // ---------------------------------------------------------------------------
  // PULSES AND NUMBERS
  // ---------------------------------------------------------------------------
  function automatic real sinc(real x);
    if (x < 1e-9 && x > -1e-9) return 1.0;
    return $sin(PI * x) / (PI * x);
  endfunction

  function automatic real raised_cosine(real t, real a);
    real den;
    den = 1.0 - (2.0 * a * t) * (2.0 * a * t);
    if (den < 1e-6 && den > -1e-6) return PI / 4.0 * sinc(1.0 / (2.0 * a));
    return sinc(t) * $cos(PI * a * t) / den;
  endfunction

  function automatic real root_raised_cosine(real t, real a);
    real den;
    if (t < 1e-9 && t > -1e-9) return 1.0 - a + 4.0 * a / PI;
    den = 1.0 - (4.0 * a * t) * (4.0 * a * t);
    if (den < 1e-6 && den > -1e-6) begin
      return a / $sqrt(2.0) *
          ((1.0 + 2.0 / PI) * $sin(PI / (4.0 * a)) + (1.0 - 2.0 / PI) * $cos(PI / (4.0 * a)));
    end
    return ($sin(PI * t * (1.0 - a)) + 4.0 * a * t * $cos(PI * t * (1.0 + a))) / (PI * t * den);
  endfunction

  function automatic real uniform_in(real low, real high);
    return low + (high - low) * uniform();
  endfunction

  function automatic real wrap_cycles(real x);
    return x - $floor(x + 0.5);
  endfunction

  function automatic int quantize(real x);
    real r;
    r = $floor(x + 0.5);
    if (r > 32767.0) return 32767;
    if (r < -32768.0) return -32768;
    return int'(r);
  endfunction

  // Catmull-Rom cubic between x1 and x2 at fraction mu
  function automatic real cubic(real x0, real x1, real x2, real x3, real mu);
    real c0, c1, c2, c3;
    c0 = x1;
    c1 = (x2 - x0) / 2.0;
    c2 = x0 - 2.5 * x1 + 2.0 * x2 - 0.5 * x3;
    c3 = (x3 - x0) / 2.0 + 1.5 * (x1 - x2);
    return ((c3 * mu + c2) * mu + c1) * mu + c0;
  endfunction

  // slope of the Catmull-Rom cubic, (dy/dmu) / 2, with mu of the last step rounded down to 9 fraction bits
  function automatic real cubic_slope(real x0, real x1, real x2, real x3, real mu);
    real c1, c2, c3, mu_short;
    c1 = (x2 - x0) / 2.0;
    c2 = x0 - 2.5 * x1 + 2.0 * x2 - 0.5 * x3;
    c3 = (x3 - x0) / 2.0 + 1.5 * (x1 - x2);
    mu_short = $floor(mu * 512.0) / 512.0;
    return (c1 + mu_short * (2.0 * c2 + 3.0 * c3 * mu)) / 2.0;
  endfunction

  // the interpolator's output range
  function automatic real saturate(real x);
    if (x > 32767.0) return 32767.0;
    if (x < -32768.0) return -32768.0;
    return x;
  endfunction

  // Seam polynomial across a timing step, on mid(n - 1), mid(n), on(n + 1) and
  // mid(n + 1) at mu = 1 + 2 tau, weights in sixteenths
  function automatic real seam_cubic(real x0, real x1, real x2, real x3, real mu);
    real d1, d2, d3;
    d1 = (-25.0 * x0 + 42.0 * x1 - 25.0 * x2 + 8.0 * x3) / 16.0;
    d2 = (24.0 * x0 - 32.0 * x1 + 11.0 * x2 - 3.0 * x3) / 16.0;
    d3 = (-10.0 * x0 + 11.0 * x1 - x2) / 16.0;
    return x0 + mu * (d1 + mu * (d2 + mu * d3));
  endfunction

  // ---------------------------------------------------------------------------
  // BURST
  // ---------------------------------------------------------------------------
  class burst_c;
    int carrier;
    int seq;
    int uw_index;
    int uw_len;
    int length;
    int aperture;
    bit llr6;
    rolloff_t rolloff;
    real alpha;
    int open_sym;  // symbol of the opening marker
    int u0;  // on-time symbol nearest to the UW start
    real tau;  // fractional timing on the grid at the UW
    real start_time;  // UW start on the model time axis
    real freq;
    real phase;
    real amp;
    real esn0_db;
    real n0;
    int re[];
    int im[];  // points, +-1
    burst_desc_t desc;
    bit placed;  // start_time fixed

    // detection as the detector model reports it
    int peak_sym;
    bit peak_mid;
    longint metric_early;
    longint metric_peak;
    longint metric_late;
    longint power;
    longint seg_re[MAX_SEGS];
    longint seg_im[MAX_SEGS];
    bit detected;
    int detect_at;  // first symbol after which the detection can leave
    longint det_cycle;

    // observations
    bit tcorr_seen;
    bit seam_seen;
    int seam_sym;
    longint seam_cycle;  // clock in which the seam item was sent
    bit discarded;
    bit header_seen;
    burst_hdr_t hdr;
    int next_index;
    bit finished;
    bit dropped;
    longint first_cycle;
    longint last_issue_cycle;
    int straight_count;
    int interp_count;
    bit late_detection;  // sent long after the peak

    function automatic int uw_point(uw_entry_t entry, int k, bit imag);
      logic [1:0] v;
      v = entry.symbols[2*k+:2];
      return imag ? (v[1] ? -1 : 1) : (v[0] ? -1 : 1);
    endfunction

    function void make_points(uw_entry_t entry);
      re = new[length];
      im = new[length];
      for (int k = 0; k < length; k++) begin
        if (k < uw_len) begin
          re[k] = uw_point(entry, k, 1'b0);
          im[k] = uw_point(entry, k, 1'b1);
        end else begin
          re[k] = ($urandom & 1) ? 1 : -1;
          im[k] = ($urandom & 1) ? 1 : -1;
        end
      end
    endfunction

    // Noise-free signal at model time t
    function void signal(real t, output real out_re, output real out_im);
      real rel, base_re, base_im, g, rot;
      int k_low, k_high;
      rel = t - start_time;
      k_low = int'($floor(rel)) - PULSE_SPAN;
      k_high = int'($floor(rel)) + PULSE_SPAN + 1;
      if (k_low < 0) k_low = 0;
      if (k_high > length - 1) k_high = length - 1;
      base_re = 0.0;
      base_im = 0.0;
      for (int k = k_low; k <= k_high; k++) begin
        g = raised_cosine(rel - real'(k), alpha);
        base_re += g * real'(re[k]);
        base_im += g * real'(im[k]);
      end
      rot = 2.0 * PI * (freq * rel + phase);
      out_re = amp / $sqrt(2.0) * (base_re * $cos(rot) - base_im * $sin(rot));
      out_im = amp / $sqrt(2.0) * (base_re * $sin(rot) + base_im * $cos(rot));
    endfunction

    function bit covers(real t);
      return placed && t > start_time - real'(PULSE_SPAN + 1) && t < start_time + real'(length + PULSE_SPAN);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // CARRIER STREAM WITH A TIMING-LOOP STAND-IN
  // ---------------------------------------------------------------------------
  class carrier_c;
    int channel;
    int next_sym;  // model symbol number of the next on-time item
    bit next_mid;
    real grid;  // sampling instants are n + h/2 + grid
    real alpha;
    real noise_n0;
    burst_c bursts[$];
    int on_re[int];
    int on_im[int];
    int mid_re[int];
    int mid_im[int];
    real w_re[longint];
    real w_im[longint];
    real taps[2*NOISE_TAPS+1];
    int tap_quarter;
    bit correction_pending;
    int pending_step;
    int pending_ticket;
    bit seam_next;
    int seam_ticket;
    bit discard_all;
    // sd_mf input samples, for the seam clamp after a negative step
    bit clamp_seam;
    real input_spacing;  // symbols
    real input_phase;
    int clamped_seams;
    int ideal_re[int];  // seam items at the corrected instant, before the clamp
    int ideal_im[int];

    function new(int ch, real a);
      channel = ch;
      alpha = a;
      next_sym = 0;
      next_mid = 1'b0;
      grid = 0.0;
      noise_n0 = 0.0;
      set_taps();
    endfunction

    function void set_taps();
      real frac;
      tap_quarter = int'($floor(grid * 4.0));
      frac = grid - real'(tap_quarter) / 4.0;
      for (int d = -NOISE_TAPS; d <= NOISE_TAPS; d++) begin
        taps[d+NOISE_TAPS] = root_raised_cosine(real'(d) / 4.0 + frac, alpha);
      end
    endfunction

    // noise with the raised-cosine autocorrelation and variance noise_n0
    function void noise(int n, bit mid, output real out_re, output real out_im);
      longint q;
      real sigma;
      q = longint'(4 * n + (mid ? 2 : 0) + tap_quarter);
      // unit-variance sources, scaled at the sample so that a level change is immediate
      sigma = $sqrt(noise_n0 / 8.0);
      out_re = 0.0;
      out_im = 0.0;
      for (int d = -NOISE_TAPS; d <= NOISE_TAPS; d++) begin
        longint m;
        m = q - longint'(d);
        if (!w_re.exists(m)) begin
          w_re[m] = gauss();
          w_im[m] = gauss();
        end
        out_re += sigma * w_re[m] * taps[d+NOISE_TAPS];
        out_im += sigma * w_im[m] * taps[d+NOISE_TAPS];
      end
    endfunction

    function void sample (int n, bit mid, output int out_re, output int out_im);
      sample_at(real'(n) + (mid ? 0.5 : 0.0) + grid, n, mid, out_re, out_im);
    endfunction

    // signal at instant t, noise of the grid sample (n, mid)
    function void sample_at(real t, int n, bit mid, output int out_re, output int out_im);
      real s_re, s_im, x_re, x_im, n_re, n_im;
      x_re = 0.0;
      x_im = 0.0;
      foreach (bursts[b]) begin
        if (bursts[b].covers(t)) begin
          bursts[b].signal(t, s_re, s_im);
          x_re += s_re;
          x_im += s_im;
        end
      end
      noise(n, mid, n_re, n_im);
      out_re = quantize(x_re + n_re);
      out_im = quantize(x_im + n_im);
    endfunction

    // Produces the next item; the pair of a symbol is computed at its on-time item.
    function void next_item(output mf_item_t item, output int model_sym);
      int n;
      n = next_sym;
      item = '0;
      item.valid = 1'b1;
      item.carrier = carrier_t'(channel);
      item.sym = sym_num_t'(n);
      item.mid = next_mid;
      model_sym = n;
      if (!next_mid) begin
        int a_re, a_im, b_re, b_im;
        real seam_time;
        seam_time = -1.0e9;
        if (correction_pending) begin
          real mid_time;
          mid_time = real'(n) - 0.5 + grid;
          grid += real'(pending_step) / 32768.0;
          set_taps();
          correction_pending = 1'b0;
          item.seam = 1'b1;
          item.ticket = seq_t'(pending_ticket);
          // sd_mf moves an instant before its current interval to the first
          // input sample after the previous mid strobe
          if (clamp_seam) begin
            real first_input;
            first_input = input_phase + input_spacing * $ceil((mid_time - input_phase) / input_spacing);
            if (first_input > real'(n) + grid) seam_time = first_input;
          end
        end
        sample (n, 1'b0, a_re, a_im);
        if (item.seam && clamp_seam) begin
          ideal_re[n] = a_re;
          ideal_im[n] = a_im;
          if (seam_time > real'(n) + grid) begin
            sample_at(seam_time, n, 1'b0, a_re, a_im);
            clamped_seams++;
          end
        end
        sample (n, 1'b1, b_re, b_im);
        on_re[n] = a_re;
        on_im[n] = a_im;
        mid_re[n] = b_re;
        mid_im[n] = b_im;
        item.data.re = sample_t'(a_re);
        item.data.im = sample_t'(a_im);
        next_mid = 1'b1;
      end else begin
        item.data.re = sample_t'(mid_re[n]);
        item.data.im = sample_t'(mid_im[n]);
        next_mid = 1'b0;
        next_sym = n + 1;
      end
      foreach (bursts[b]) begin
        if (bursts[b].open_sym == n && item.mid == 1'b0) item.open = 1'b1;
      end
    endfunction

    function void drop_history(int keep_from);
      int keys[$];
      foreach (on_re[k]) if (k < keep_from) keys.push_back(k);
      foreach (keys[i]) begin
        on_re.delete(keys[i]);
        on_im.delete(keys[i]);
        mid_re.delete(keys[i]);
        mid_im.delete(keys[i]);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // DETECTOR MODEL
  // ---------------------------------------------------------------------------
  // C and P of the position whose last UW sample is symbol e on phase h
  function automatic void correlate(carrier_c car, burst_c b, int e, bit h, output longint c,
                                    output longint p, output longint seg_re[MAX_SEGS],
                                    output longint seg_im[MAX_SEGS]);
    c = 0;
    p = 0;
    for (int j = 0; j < MAX_SEGS; j++) begin
      seg_re[j] = 0;
      seg_im[j] = 0;
    end
    for (int k = 0; k < b.uw_len; k++) begin
      int n, r_re, r_im;
      n = e - b.uw_len + 1 + k;
      r_re = h ? car.mid_re[n] : car.on_re[n];
      r_im = h ? car.mid_im[n] : car.on_im[n];
      // r conj(u)
      seg_re[k/16] += longint'(r_re * b.re[k] + r_im * b.im[k]);
      seg_im[k/16] += longint'(r_im * b.re[k] - r_re * b.im[k]);
      p += longint'(r_re) * r_re + longint'(r_im) * r_im;
    end
    for (int j = 0; j < MAX_SEGS; j++) c += seg_re[j] * seg_re[j] + seg_im[j] * seg_im[j];
  endfunction

  // Largest C/P among the positions around the true UW end, with its neighbours
  function automatic void detect(carrier_c car, burst_c b);
    longint c[7], p[7], sr[7][MAX_SEGS], si[7][MAX_SEGS];
    int base, best, shift;
    // positions in time order: index i is symbol base + i/2, phase i%2
    base = b.u0 + b.uw_len - 1 - 2;
    for (int i = 0; i < 7; i++) begin
      correlate(car, b, base + i / 2, 1'(i % 2), c[i], p[i], sr[i], si[i]);
    end
    best = 1;
    for (int i = 2; i <= 5; i++) begin
      // C_i / P_i > C_best / P_best
      if (real'(c[i]) * real'(p[best]) > real'(c[best]) * real'(p[i])) best = i;
    end
    // The detector works on scaled samples, so its C and P come in a coarser
    // unit: the shift keeps them inside their fields with room for make_tie.
    shift = 0;
    while (((c[best-1] | c[best] | c[best+1]) >> (2 * shift)) >= (longint'(1) << (METRIC_W - 2)) ||
           (p[best] >> (2 * shift)) >= (longint'(1) << (POWER_W - 1)))
      shift++;
    b.peak_sym = base + best / 2;
    b.peak_mid = 1'(best % 2);
    b.metric_early = c[best-1] >> (2 * shift);
    b.metric_peak = c[best] >> (2 * shift);
    b.metric_late = c[best+1] >> (2 * shift);
    b.power = p[best] >> (2 * shift);
    for (int j = 0; j < MAX_SEGS; j++) begin
      b.seg_re[j] = sr[best][j] >>> shift;
      b.seg_im[j] = si[best][j] >>> shift;
    end
    b.detected = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // ESTIMATE STATISTICS
  // ---------------------------------------------------------------------------
  class stat_c;
    string name;
    string unit;
    int count;
    real sum;
    real sum_sq;
    real worst;
    real bias_limit;
    real rms_limit;
    real theory_sum;  // sum of per-burst theoretical variances
    real rms_factor;  // allowed RMS over the theoretical RMS, 0 for a fixed limit

    function new(string n, string u, real bias, real rms);
      name = n;
      unit = u;
      bias_limit = bias;
      rms_limit = rms;
      count = 0;
      sum = 0.0;
      sum_sq = 0.0;
      worst = 0.0;
      theory_sum = 0.0;
      rms_factor = 0.0;
    endfunction

    function void add_theory(real error, real variance);
      theory_sum += variance;
      add(error);
    endfunction

    function void add(real error);
      count++;
      sum += error;
      sum_sq += error * error;
      if ((error < 0 ? -error : error) > worst) worst = error < 0 ? -error : error;
    endfunction

    function bit report();
      real bias, rms;
      bit ok;
      bias = count > 0 ? sum / count : 0.0;
      rms  = count > 0 ? $sqrt(sum_sq / count) : 0.0;
      if (rms_factor > 0.0 && count > 0) begin
        $display("ESTIMATE %-14s theoretical rms %10.5f, limit %.2f times", name,
                 $sqrt(theory_sum / count), rms_factor);
        rms_limit = rms_factor * $sqrt(theory_sum / count);
      end
      ok = count > 0 && (bias < 0 ? -bias : bias) <= bias_limit && rms <= rms_limit;
      $display(
          "ESTIMATE %-14s n=%0d bias=%10.5f rms=%10.5f worst=%10.5f %s (limits bias %.5f rms %.5f) %s",
          name, count, bias, rms, worst, unit, bias_limit, rms_limit, ok ? "ok" : "FAIL");
      return ok;
    endfunction
  endclass

endpackage
